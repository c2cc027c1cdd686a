// Multi-ported flop array with asynchronous read.
module kv_ram_mp #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned DATA_W = 64,
    parameter int unsigned WRITE_PORTS = 1,
    parameter int unsigned READ_PORTS = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                clk,
    input  logic [WRITE_PORTS-1:0]              we,
    input  logic [WRITE_PORTS-1:0][ADDR_W-1:0]  waddr,
    input  logic [WRITE_PORTS-1:0][DATA_W-1:0]  wdata,
    input  logic [READ_PORTS-1:0][ADDR_W-1:0]   raddr,
    output logic [READ_PORTS-1:0][DATA_W-1:0]   rdata
);

  logic [DATA_W-1:0] mem[DEPTH];

  // WRITE
  // The highest-numbered port wins when two ports write one entry in a cycle.
  always_ff @(posedge clk) begin
    for (int port = 0; port < WRITE_PORTS; port++) begin
      if (we[port]) begin
        mem[waddr[port]] <= wdata[port];
      end
    end
  end

  // READ
  always_comb begin
    for (int port = 0; port < READ_PORTS; port++) begin
      rdata[port] = mem[raddr[port]];
    end
  end

endmodule
