// Kellyville-SMT rename, dispatch, issue, replay and commit engine.
module kv_engine
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FRONT END
    input  uop_t      [NUM_THREADS-1:0][ WIDTH-1:0] fe_uop,
    input  logic      [NUM_THREADS-1:0][TAKE_W-1:0] fe_count,
    output logic      [NUM_THREADS-1:0][TAKE_W-1:0] fe_take,
    output redirect_t [NUM_THREADS-1:0]             fe_redirect,

    // ISSUE PORTS
    output issue_t [NUM_ISSUE_PORTS-1:0] iss,

    // WRITEBACK AND LSU EVENTS
    input wb_t         [        NUM_WB-1:0]      wb,
    input ld_status_t  [NUM_LOAD_PORTS-1:0]      ld_status,
    input st_done_t                              st_done,
    input order_viol_t                           order_viol,
    input logic        [   NUM_THREADS-1:0][1:0] st_drained,
    input tmask_t                                miss_pending,

    // KILL, COMMIT AND TRAP
    output kill_t       [      NUM_THREADS-1:0]           kill,
    output commit_t     [            WIDTH-1:0]           cm,
    output st_release_t [NUM_STORE_RELEASE-1:0]           st_release,
    output trap_t       [      NUM_THREADS-1:0]           trap,
    input  logic        [      NUM_THREADS-1:0][XLEN-1:0] trap_vector,
    input  tmask_t                                        irq,

    // APB
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  // INTERFACES
  kv_cfg_if u_cfg_if ();
  kv_flush_if u_flush_if ();
  kv_wb_if u_wb_if ();
  kv_ds_if u_ds_if ();
  kv_ckpt_if u_ckpt_if ();
  kv_credit_if u_credit_if ();
  kv_iq_if u_iq_a_if ();
  kv_iq_if u_iq_b_if ();
  kv_iq_if u_iq_mem_if ();
  kv_iq_if u_iq_fp_if ();
  kv_bypass_if u_bypass_if ();
  kv_sel_if #(.PORTS(2)) u_sel_a_if ();
  kv_sel_if #(.PORTS(2)) u_sel_b_if ();
  kv_sel_if #(.PORTS(3)) u_sel_mem_if ();
  kv_sel_if #(.PORTS(2)) u_sel_fp_if ();
  kv_commit_if u_commit_if ();
  kv_commit_if u_release_if ();
  kv_perf_if u_perf_if ();

  // UNIT OUTPUTS BEFORE THE RESET MASK
  logic        [      NUM_THREADS-1:0][TAKE_W-1:0] unit_fe_take;
  logic        [       APB_DATA_W-1:0]             unit_prdata;
  logic                                            unit_pready;
  logic                                            unit_pslverr;
  redirect_t   [      NUM_THREADS-1:0]             unit_fe_redirect;
  issue_t      [  NUM_ISSUE_PORTS-1:0]             unit_iss;
  commit_t     [            WIDTH-1:0]             unit_cm;
  st_release_t [NUM_STORE_RELEASE-1:0]             unit_st_release;
  trap_t       [      NUM_THREADS-1:0]             unit_trap;

  // OUTSIDE RESULTS
  assign u_wb_if.wb = wb;
  assign u_wb_if.ld_status = ld_status;
  assign u_wb_if.st_done = st_done;
  assign u_wb_if.order_viol = order_viol;
  assign u_wb_if.st_drained = st_drained;
  assign u_wb_if.miss_pending = miss_pending;

  // RENAME CLUSTER
  kv_rename_cluster u_rename_cluster (
      .clk(clk),
      .rst_n(rst_n),
      .fe_uop(fe_uop),
      .fe_count(fe_count),
      .fe_take(unit_fe_take),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .wbus(u_wb_if.unit),
      .credit(u_credit_if.ts),
      .iq_a(u_iq_a_if.ts),
      .iq_b(u_iq_b_if.ts),
      .iq_mem(u_iq_mem_if.ts),
      .iq_fp(u_iq_fp_if.ts),
      .ckpt_state(u_ckpt_if.state),
      .commit(u_release_if.unit),
      .ds_out(u_ds_if.rn),
      .perf(u_perf_if.ts)
  );

  // DISPATCH
  kv_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .credit(u_credit_if.ds),
      .ckpt(u_ckpt_if.ds),
      .commit(u_release_if.unit),
      .wbus(u_wb_if.unit)
  );

  // SCHEDULERS
  kv_sched_cluster u_sched_cluster (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .ds_in(u_ds_if.ds),
      .wbus(u_wb_if.unit),
      .iq_a(u_iq_a_if.counts),
      .iq_b(u_iq_b_if.counts),
      .iq_mem(u_iq_mem_if.counts),
      .iq_fp(u_iq_fp_if.counts),
      .bypass(u_bypass_if.cluster),
      .sel_a(u_sel_a_if.sched),
      .sel_b(u_sel_b_if.sched),
      .sel_mem(u_sel_mem_if.sched),
      .sel_fp(u_sel_fp_if.sched),
      .perf(u_perf_if.replay)
  );

  // REGISTER READ
  kv_regread u_regread (
      .clk(clk),
      .rst_n(rst_n),
      .flush(u_flush_if.unit),
      .sel_a(u_sel_a_if.rr),
      .sel_b(u_sel_b_if.rr),
      .sel_mem(u_sel_mem_if.rr),
      .sel_fp(u_sel_fp_if.rr),
      .wbus(u_wb_if.unit),
      .bypass(u_bypass_if.rr),
      .iss(unit_iss),
      .perf(u_perf_if.rr)
  );

  // COMMIT AND RECOVERY
  logic rob_idle;

  assign u_cfg_if.idle = rob_idle;

  kv_rob u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .ds_in(u_ds_if.ds),
      .wbus(u_wb_if.unit),
      .irq(irq),
      .commit(u_commit_if.rob),
      .cm_report(unit_cm),
      .st_release(unit_st_release),
      .idle(rob_idle)
  );

  // Releases to the free lists, the committed vector and the counters, and
  // the commit counts of dispatch, leave through this register. The flush
  // controller reads the head events from the reorder buffer.
  kv_commit_stage u_commit_stage (
      .clk(clk),
      .rst_n(rst_n),
      .commit(u_commit_if.unit),
      .release_out(u_release_if.stage)
  );

  kv_flush_ctrl u_flush_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .wbus(u_wb_if.unit),
      .commit(u_commit_if.unit),
      .trap_vector(trap_vector),
      .irq(irq),
      .flush(u_flush_if.ctrl),
      .redirect(unit_fe_redirect),
      .trap(unit_trap)
  );

  // CONTROL
  kv_ctrl_apb u_ctrl_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pready(unit_pready),
      .pslverr(unit_pslverr),
      .cfg(u_cfg_if.ctrl),
      .perf(u_perf_if.ctrl)
  );

  kv_perf_counters u_perf_counters (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .prdata(unit_prdata),
      .cfg(u_cfg_if.counters),
      .commit(u_release_if.unit),
      .perf(u_perf_if.counters)
  );

  // OUTPUTS IN RESET
  // Reset is synchronous, so the units' own state only clears at the first
  // edge with rst_n low. Every valid leaving the engine, and the APB
  // response, is masked by rst_n to keep the ports quiet from the first
  // reset cycle on. The masks sit here rather than in the units, so the
  // reset does not pass through a unit to a port.
  assign prdata  = rst_n ? unit_prdata : '0;
  assign pready  = rst_n && unit_pready;
  assign pslverr = rst_n && unit_pslverr;

  always_comb begin
    fe_take = rst_n ? unit_fe_take : '0;
    fe_redirect = unit_fe_redirect;
    kill = u_flush_if.kill;
    trap = unit_trap;
    iss = unit_iss;
    cm = unit_cm;
    st_release = unit_st_release;
    for (int t = 0; t < NUM_THREADS; t++) begin
      fe_redirect[t].valid = rst_n && unit_fe_redirect[t].valid;
      kill[t].valid = rst_n && u_flush_if.kill[t].valid;
      trap[t].valid = rst_n && unit_trap[t].valid;
    end
    // An issue that the kill of its cycle reaches is dropped here, between
    // the flush controller's register and register read's.
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      iss[p].valid = rst_n && unit_iss[p].valid &&
          !is_killed(u_flush_if.kill[unit_iss[p].tid], unit_iss[p].rob);
    end
    for (int i = 0; i < WIDTH; i++) begin
      cm[i].valid = rst_n && unit_cm[i].valid;
    end
    for (int i = 0; i < NUM_STORE_RELEASE; i++) begin
      st_release[i].valid = rst_n && unit_st_release[i].valid;
    end
  end

endmodule
