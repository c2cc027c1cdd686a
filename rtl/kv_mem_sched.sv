// Memory scheduler with load shadow slots and replay.
module kv_mem_sched
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_iq_if.iq iq,
    kv_wake_if.sink wake,
    kv_wb_if.unit wbus,
    output wakeup_t [1:0] wake_out,
    output shadow_t close_mask,
    output shadow_t cancel_mask,
    kv_sel_if.sched sel,
    kv_perf_if.replay perf
);

  localparam int unsigned ENTRIES = MEM_IQ_ENTRIES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned SRCS = 2;  // base, and store data
  localparam int unsigned PORTS = 3;
  localparam int unsigned SEL_ST = 2;  // select index of the store port
  localparam int unsigned INT_READS = 3;  // integer file ports shared by 4 to 6

  typedef logic [ENTRY_W-1:0] entry_t;

  // Close and cancel come from the replay controller's flops and are used
  // here directly, not through the wakeup interface.
  shadow_t                             close_now;
  shadow_t                             cancel_now;

  // QUEUE CORE
  logic     [  PORTS-1:0]              sel_ok;
  logic     [ENTRIES-1:0]              resolved_free;
  logic     [ENTRIES-1:0]              resolved_retry;
  logic     [  PORTS-1:0][ENTRIES-1:0] pick;
  logic     [ENTRIES-1:0][   SRCS-1:0] int_read;

  // The replay controller takes only the load ports, and the loads wake
  // their dependents from it, not from the core.
  // verilator lint_off UNUSEDSIGNAL
  entry_t   [  PORTS-1:0]              grant_idx;
  sel_uop_t [  PORTS-1:0]              sel_uop;
  wakeup_t  [  PORTS-1:0]              core_wake;
  // verilator lint_on UNUSEDSIGNAL

  kv_sched_core #(
      .ENTRIES(ENTRIES),
      .PORT_LO(PORT_LD0),
      .PORT_HI(PORT_LD1),
      .LATE_WB(WB_LATE_INT),
      .MEMORY (1'b1),
      .KEEP_PC(1'b0),
      .PORTS  (PORTS),
      .SRCS   (SRCS)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .iq           (iq),
      .wake         (wake),
      .wbus         (wbus),
      .close_mask   (close_now),
      .cancel_mask  (cancel_now),
      .issue_ok     (sel_ok),
      .release_entry(resolved_free),
      .retry_entry  (resolved_retry),
      .wake_out     (core_wake),
      .pick_out     (pick),
      .issue_index  (grant_idx),
      .issue_uop    (sel_uop),
      .int_read     (int_read),
      .sel          (sel)
  );

  // READ-PORT BUDGET
  // Two loads and a store with integer base and data need four reads. The
  // store gives way first, and port 5 gives way while the store has been
  // skipped, so neither side can starve. The reads of each pick are taken
  // as two flopped per-entry bits through an OR tree, and the budget is a
  // threshold on those six bits, so no adder follows the pick.
  // The budget and the turn take the pick, so the kill compare stays out of
  // them and is masked last on the issue valid. A pick killed in its select
  // cycle still uses its reads and its turn, and can hold back a live port
  // for that cycle.
  logic             over_budget;
  logic             store_skipped_q;
  logic [PORTS-1:0] picked;
  logic [PORTS-1:0] pick_one_read;
  logic [PORTS-1:0] pick_two_reads;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [ENTRIES-1:0] one_read;
      logic [ENTRIES-1:0] two_reads;
      picked[p] = |pick[p];
      for (int i = 0; i < ENTRIES; i++) begin
        one_read[i]  = |int_read[i];
        two_reads[i] = &int_read[i];
      end
      pick_one_read[p]  = |(pick[p] & one_read);
      pick_two_reads[p] = |(pick[p] & two_reads);
    end
    over_budget = ($countones({pick_one_read, pick_two_reads}) > INT_READS);
    sel_ok = picked;
    if (over_budget) begin
      if (store_skipped_q) begin
        sel_ok[1] = 1'b0;
      end else begin
        sel_ok[SEL_ST] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_skipped_q <= 1'b0;
    end else if (sel_ok[SEL_ST]) begin
      store_skipped_q <= 1'b0;
    end else if (picked[SEL_ST]) begin
      store_skipped_q <= 1'b1;
    end
  end

  // Loads that issue, the kill masked
  logic [NUM_LOAD_PORTS-1:0] load_issued;

  always_comb begin
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      load_issued[l] = sel_uop[l].valid;
    end
  end

  // REPLAY CONTROL
  logic       [1:0] resolve_valid;
  entry_t     [1:0] resolve_entry;
  ld_status_e [1:0] resolve_status;

  kv_replay_ctrl #(
      .ENTRY_W(ENTRY_W)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .kill(flush.kill),
      .ld_valid(load_issued),
      .ld_uop(sel_uop[1:0]),
      .ld_entry(grant_idx[1:0]),
      .ld_status(wbus.ld_status),
      .wake_out(wake_out),
      .close_mask(close_now),
      .cancel_mask(cancel_now),
      .resolve_valid(resolve_valid),
      .resolve_entry(resolve_entry),
      .resolve_status(resolve_status),
      .replay_miss(perf.replay_miss),
      .replay_bank(perf.replay_bank)
  );

  assign close_mask  = close_now;
  assign cancel_mask = cancel_now;

  // LOAD RESOLUTION
  always_comb begin
    resolved_free  = '0;
    resolved_retry = '0;
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      if (resolve_valid[l]) begin
        if (resolve_status[l] == LD_BANK) begin
          resolved_retry[resolve_entry[l]] = 1'b1;
        end else begin
          resolved_free[resolve_entry[l]] = 1'b1;
        end
      end
    end
  end

endmodule
