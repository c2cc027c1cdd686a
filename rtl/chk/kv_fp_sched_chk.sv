// Assertions bound to kv_fp_sched.
module kv_fp_sched_chk
  import kv_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input sel_uop_t [1:0] sel_uop
);

  // THIRD OPERAND PORT
  a_one_three_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sel_uop[0].valid && sel_uop[0].src3_valid && sel_uop[1].valid && sel_uop[1].src3_valid));

endmodule

bind kv_fp_sched kv_fp_sched_chk u_kv_fp_sched_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .sel_uop(sel.uop)
);
