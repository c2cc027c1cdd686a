// Multi-ported flop array with asynchronous read.
module kv_ram_mp #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned DATA_W = 64,
    parameter int unsigned WRITE_PORTS = 1,
    parameter int unsigned READ_PORTS = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                               clk,
    input  logic [WRITE_PORTS-1:0]             we,
    input  logic [WRITE_PORTS-1:0][ADDR_W-1:0] waddr,
    input  logic [WRITE_PORTS-1:0][DATA_W-1:0] wdata,
    input  logic [ READ_PORTS-1:0][ADDR_W-1:0] raddr,
    output logic [ READ_PORTS-1:0][DATA_W-1:0] rdata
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
  // A depth that is no power of two is read through a view padded with
  // zero entries to the full address range, so an address past the end reads
  // zero in the simulator and in a netlist alike.
  localparam int unsigned SPAN = 1 << ADDR_W;

  if (DEPTH == SPAN) begin : g_full
    always_comb begin
      for (int port = 0; port < READ_PORTS; port++) begin
        rdata[port] = mem[raddr[port]];
      end
    end
  end else begin : g_padded
    logic [DATA_W-1:0] padded[SPAN];

    for (genvar e = 0; e < SPAN; e++) begin : g_entry
      if (e < DEPTH) begin : g_real
        assign padded[e] = mem[e];
      end else begin : g_zero
        assign padded[e] = '0;
      end
    end

    always_comb begin
      for (int port = 0; port < READ_PORTS; port++) begin
        rdata[port] = padded[raddr[port]];
      end
    end
  end

endmodule
