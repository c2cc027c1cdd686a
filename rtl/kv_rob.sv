// Reorder buffer and commit.
module kv_rob
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_ds_if.ds ds_in,
    kv_wb_if.unit wbus,
    input  tmask_t irq,
    kv_commit_if.rob commit,
    output commit_t [WIDTH-1:0] cm_report,
    output st_release_t [NUM_STORE_RELEASE-1:0] st_release,
    output logic idle
);

  assign commit.cm = '0;
  assign commit.old_tag = '0;
  assign commit.count = '0;
  assign commit.int_count = '0;
  assign commit.fp_count = '0;
  assign commit.load_count = '0;
  assign commit.store_count = '0;
  assign commit.head_exc = '0;
  assign commit.head_refetch = '0;
  assign commit.head_irq = '0;
  assign commit.head_cause = '0;
  assign commit.head_tval = '0;
  assign commit.head_pc = '0;
  assign cm_report = '0;
  assign st_release = '0;
  assign idle = 1'b1;

endmodule
