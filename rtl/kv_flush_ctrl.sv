// Flush and trap controller.
module kv_flush_ctrl
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    kv_cfg_if.unit cfg,
    kv_wb_if.unit wbus,
    kv_commit_if.unit commit,
    input  logic [NUM_THREADS-1:0][XLEN-1:0] trap_vector,
    kv_flush_if.ctrl flush,
    output redirect_t [NUM_THREADS-1:0] redirect,
    output trap_t [NUM_THREADS-1:0] trap
);

  assign flush.kill = '0;
  assign flush.restore_ckpt = '0;
  assign flush.ckpt = '0;
  assign flush.ckpt_free = '0;
  assign flush.ckpt_free_id = '0;
  assign redirect = '0;
  assign trap = '0;

endmodule
