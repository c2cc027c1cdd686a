// Physical register file on the multi-ported flop array.
module kv_prf
  import kv_pkg::*;
#(
    parameter int unsigned NUM_REGS = INT_PREGS,
    parameter int unsigned READ_PORTS = 11,
    parameter int unsigned WRITE_PORTS = 9
) (
    input  logic                     clk,
    input  logic   [WRITE_PORTS-1:0] we,
    input  ptag_t  [WRITE_PORTS-1:0] waddr,
    input  xdata_t [WRITE_PORTS-1:0] wdata,
    input  ptag_t  [ READ_PORTS-1:0] raddr,
    output xdata_t [ READ_PORTS-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(NUM_REGS);

  // Tags are as wide as the larger file needs, and the smaller file drops the top bit.
  logic [WRITE_PORTS-1:0][ADDR_W-1:0] write_addr;
  logic [ READ_PORTS-1:0][ADDR_W-1:0] read_addr;

  always_comb begin
    for (int port = 0; port < WRITE_PORTS; port++) begin
      write_addr[port] = waddr[port][ADDR_W-1:0];
    end
    for (int port = 0; port < READ_PORTS; port++) begin
      read_addr[port] = raddr[port][ADDR_W-1:0];
    end
  end

  kv_ram_mp #(
      .DEPTH(NUM_REGS),
      .DATA_W(XLEN),
      .WRITE_PORTS(WRITE_PORTS),
      .READ_PORTS(READ_PORTS)
  ) u_array (
      .clk(clk),
      .we(we),
      .waddr(write_addr),
      .wdata(wdata),
      .raddr(read_addr),
      .rdata(rdata)
  );

endmodule
