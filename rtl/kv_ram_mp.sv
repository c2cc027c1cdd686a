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
  // An address past the end of a depth that is no power of two reads entry
  // 0. The index is clamped before the array, so a netlist and the simulator
  // return the same data for it.
  localparam bit FULL_RANGE = DEPTH == (1 << ADDR_W);

  logic [READ_PORTS-1:0][ADDR_W-1:0] read_index;

  always_comb begin
    for (int port = 0; port < READ_PORTS; port++) begin
      if (FULL_RANGE || raddr[port] < ADDR_W'(DEPTH)) begin
        read_index[port] = raddr[port];
      end else begin
        read_index[port] = '0;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < READ_PORTS; port++) begin
      rdata[port] = mem[read_index[port]];
    end
  end

endmodule
