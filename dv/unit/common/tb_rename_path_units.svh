  // CLOCK, RESET AND WATCHDOG
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // INTERFACES
  kv_cfg_if u_cfg_if ();
  assign u_cfg_if.part = mode_partition(u_cfg_if.mode);
  kv_flush_if u_flush_if ();
  kv_wb_if u_wb_if ();
  kv_fl_if u_int_fl_if ();
  kv_fl_if u_fp_fl_if ();
  kv_ckpt_if u_ckpt_if ();
  kv_credit_if u_credit_if ();
  kv_iq_if u_iq_a_if ();
  kv_iq_if u_iq_b_if ();
  kv_iq_if u_iq_mem_if ();
  kv_iq_if u_iq_fp_if ();
  kv_ts_if u_ts_if ();
  kv_perf_if u_perf_if ();
  kv_map_if u_map_if ();
  kv_commit_if u_commit_if ();

  // UNITS
`ifdef TB_THREAD_SELECT
  uop_t [NUM_THREADS-1:0][WIDTH-1:0]  fe_uop;
  logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_count;
  logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_take;

  kv_thread_select u_thread_select (
      .clk(clk),
      .rst_n(rst_n),
      .fe_uop(fe_uop),
      .fe_count(fe_count),
      .fe_take(fe_take),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .wbus(u_wb_if.unit),
      .int_fl(u_int_fl_if.ts),
      .fp_fl(u_fp_fl_if.ts),
      .ckpt(u_ckpt_if.ts),
      .credit(u_credit_if.ts),
      .iq_a(u_iq_a_if.ts),
      .iq_b(u_iq_b_if.ts),
      .iq_mem(u_iq_mem_if.ts),
      .iq_fp(u_iq_fp_if.ts),
      .ts_out(u_ts_if.ts),
      .perf(u_perf_if.ts)
  );
`endif

`ifdef TB_CHECKPOINT_STORE
  kv_checkpoint_store u_checkpoint_store (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .ckpt(u_ckpt_if.store),
      .map(u_map_if.store),
      .commit(u_commit_if.unit)
  );
`endif

`ifdef TB_FREE_LISTS
  kv_free_list #(
      .RCLASS(RC_INT),
      .NUM_REGS(INT_PREGS)
  ) u_int_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .flush(u_flush_if.unit),
      .fl(u_int_fl_if.fl),
      .commit(u_commit_if.unit)
  );

  kv_free_list #(
      .RCLASS(RC_FP),
      .NUM_REGS(FP_PREGS)
  ) u_fp_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .flush(u_flush_if.unit),
      .fl(u_fp_fl_if.fl),
      .commit(u_commit_if.unit)
  );
`endif
