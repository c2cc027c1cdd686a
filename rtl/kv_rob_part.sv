// Partition decode registers of the reorder buffer.
module kv_rob_part
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  part_t     part,
    input  logic      repartition,
    output rob_part_t decode,
    output logic      settle        // queues held empty
);

  // DECODE
  // The partition registers change at the end of the repartition cycle, so
  // the decode is stale in the cycle after it, and the window ids built from
  // it in that cycle are stale in the next. The queues are held empty for
  // those two cycles as well. Dispatch can write no group before the fourth
  // cycle after the repartition, so the hold costs nothing.
  localparam rob_part_t RESET_DECODE = rob_decode(mode_partition(MODE_SMT1));

  rob_part_t       decode_q;
  logic      [1:0] after_q;  // cycles after the repartition

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_q <= RESET_DECODE;
      after_q  <= '0;
    end else begin
      decode_q <= rob_decode(part);
      after_q  <= {after_q[0], repartition};
    end
  end

  assign decode = decode_q;
  assign settle = repartition || (|after_q);

endmodule
