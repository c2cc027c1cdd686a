// Free list of one register class with pre-picked tags and recovery release.
module kv_free_list
  import kv_pkg::*;
#(
    parameter kv_pkg::rclass_e RCLASS = kv_pkg::RC_INT,
    parameter int unsigned NUM_REGS = kv_pkg::INT_PREGS
) (
    input  logic clk,
    input  logic rst_n,
    kv_flush_if.unit flush,
    kv_fl_if.fl fl,
    kv_commit_if.unit commit
);

  assign fl.free_count = '0;
  assign fl.prepick_count = '0;
  assign fl.prepick_tag = '0;

endmodule
