// Thread select: picks up to two threads and six micro-ops a cycle.
module kv_thread_select
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  uop_t [NUM_THREADS-1:0][WIDTH-1:0] fe_uop,
    input  logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_count,
    output logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_take,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_wb_if.unit wbus,
    kv_fl_if.ts int_fl,
    kv_fl_if.ts fp_fl,
    kv_ckpt_if.ts ckpt,
    kv_credit_if.ts credit,
    kv_iq_if.ts iq_a,
    kv_iq_if.ts iq_b,
    kv_iq_if.ts iq_mem,
    kv_iq_if.ts iq_fp,
    kv_ts_if.ts ts_out,
    kv_perf_if.ts perf
);

  assign fe_take = '0;
  assign ckpt.alloc_valid = '0;
  assign ckpt.alloc_id = '0;
  assign ckpt.alloc_tid = '0;
  assign ckpt.alloc_rob = '0;
  assign ckpt.alloc_state = '0;
  assign credit.grant_rob = '0;
  assign credit.grant_lq = '0;
  assign credit.grant_sq = '0;
  assign credit.grant_int = '0;
  assign credit.grant_fp = '0;
  assign ts_out.slot = '0;
  assign perf.renamed = '0;
  assign perf.stall = {NUM_THREADS{STALL_NONE}};

endmodule
