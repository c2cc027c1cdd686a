module tb_cover
  import kv_pkg::*;
(
    input logic clk
);

  localparam logic [11:0] REG_MODE = 12'h008;
  localparam logic [11:0] REG_POLICY = 12'h00C;
  localparam int unsigned INT_POOL = INT_PREGS - NUM_THREADS * ARCH_REGS;
  localparam int unsigned FP_POOL = FP_PREGS - NUM_THREADS * ARCH_REGS;

  typedef enum int {
    COMBO_TWO_MISPREDICTS_EXCEPTION,
    COMBO_MISPREDICT_EXCEPTION,
    COMBO_MISPREDICT_ORDER,
    COMBO_MISPREDICT_INTERRUPT,
    COMBO_EXCEPTION_OVER_BRANCH,
    COMBO_ORDER_OVER_BRANCH,
    COMBO_INTERRUPT_OVER_BRANCH,
    COMBO_TWO_BRANCHES_ONE_THREAD,
    COMBO_OVERTAKEN_RESTORE
  } combo_e;

  typedef enum int {
    CANCEL_GRANDCHILD_IN_FLIGHT,
    CANCEL_BLOCKS_READY_SELECT,
    CANCEL_RETURNS_SELECTED
  } cancel_e;

  typedef enum int {
    APB_READ_UNMAPPED,
    APB_WRITE_UNMAPPED,
    APB_WRITE_READ_ONLY,
    APB_MODE_VALUE,
    APB_MODE_IN_DRAIN,
    APB_POLICY_VALUE
  } apb_error_e;

  // MODE AND POLICY
  covergroup mode_policy_cg with function sample (mode_e mode, policy_e policy);
    mode_cp: coverpoint mode {
      bins smt1 = {MODE_SMT1};
      bins smt2 = {MODE_SMT2};
      bins smt4 = {MODE_SMT4};
    }
    policy_cp: coverpoint policy {
      bins rr = {POLICY_RR};
      bins icount = {POLICY_ICOUNT};
      bins icount_gate = {POLICY_ICOUNT_GATE};
    }
    mode_x_policy: cross mode_cp, policy_cp;
  endgroup

  // STALL CAUSES
  covergroup stall_cg with function sample (int thread, stall_e cause);
    thread_cp: coverpoint thread {bins thread[] = {[0 : NUM_THREADS - 1]};}
    cause_cp: coverpoint cause {
      bins recovery = {STALL_RECOVERY};
      bins drain = {STALL_DRAIN};
      bins rob = {STALL_ROB};
      bins load_queue = {STALL_LQ};
      bins store_queue = {STALL_SQ};
      bins issue_queue = {STALL_IQ};
      bins int_reg = {STALL_INT_REG};
      bins fp_reg = {STALL_FP_REG};
      bins checkpoint = {STALL_CKPT};
      bins gated = {STALL_GATED};
      bins arbitration = {STALL_ARB};
    }
    thread_x_cause: cross thread_cp, cause_cp;
  endgroup

  // RECOVERIES
  covergroup recovery_cg with function sample (redirect_e cause, int together);
    cause_cp: coverpoint cause {
      bins mispredict = {RD_MISPREDICT};
      bins exception = {RD_TRAP};
      bins order_violation = {RD_REFETCH};
      bins interrupt = {RD_INTERRUPT};
    }
    together_cp: coverpoint together {
      bins alone = {1};
      bins two = {2};
      bins three_or_more = {[3 : NUM_THREADS]};
    }
    cause_x_together: cross cause_cp, together_cp;
  endgroup

  covergroup combo_cg with function sample (combo_e combo);
    combo_cp: coverpoint combo {
      bins two_mispredicts_and_exception = {COMBO_TWO_MISPREDICTS_EXCEPTION};
      bins mispredict_and_exception = {COMBO_MISPREDICT_EXCEPTION};
      bins mispredict_and_order_violation = {COMBO_MISPREDICT_ORDER};
      bins mispredict_and_interrupt = {COMBO_MISPREDICT_INTERRUPT};
      bins exception_over_branch = {COMBO_EXCEPTION_OVER_BRANCH};
      bins order_violation_over_branch = {COMBO_ORDER_OVER_BRANCH};
      bins interrupt_over_branch = {COMBO_INTERRUPT_OVER_BRANCH};
      bins two_branches_one_thread = {COMBO_TWO_BRANCHES_ONE_THREAD};
      bins overtaken_restore = {COMBO_OVERTAKEN_RESTORE};
    }
  endgroup

  // LOAD CANCEL
  covergroup cancel_cg with function sample (cancel_e event_kind);
    cancel_cp: coverpoint event_kind {
      bins grandchild_in_flight = {CANCEL_GRANDCHILD_IN_FLIGHT};
      bins blocks_ready_select = {CANCEL_BLOCKS_READY_SELECT};
      bins returns_selected = {CANCEL_RETURNS_SELECTED};
    }
  endgroup

  // SHARED RESOURCES
  covergroup queue_full_cg with function sample (int queue_index, logic shared);
    queue_cp: coverpoint queue_index {
      bins int_a = {IQ_A};
      bins int_b = {IQ_B};
      bins mem = {IQ_MEM};
      bins fp = {IQ_FP};
    }
    shared_cp: coverpoint shared {
      bins whole_queue = {1'b0};
      bins up_to_reserves = {1'b1};
    }
    queue_x_shared: cross queue_cp, shared_cp;
  endgroup

  covergroup miss_hold_cg with function sample (int int_percent, int fp_percent);
    int_cp: coverpoint int_percent {
      bins under_half = {[0 : 49]};
      bins half_to_ninety = {[50 : 89]};
      bins nearly_all = {[90 : $]};
    }
    fp_cp: coverpoint fp_percent {
      bins under_half = {[0 : 49]};
      bins half_to_ninety = {[50 : 89]};
      bins nearly_all = {[90 : $]};
    }
  endgroup

  // MODE SWITCH AND REGISTER ERRORS
  covergroup mode_switch_cg with function sample (mode_e from, mode_e to, logic in_traffic);
    switch_cp: coverpoint {in_traffic, from, to} {
      bins one_to_two_idle = {{1'b0, MODE_SMT1, MODE_SMT2}};
      bins one_to_four_idle = {{1'b0, MODE_SMT1, MODE_SMT4}};
      bins four_to_one = {{1'b1, MODE_SMT4, MODE_SMT1}};
      bins one_to_four = {{1'b1, MODE_SMT1, MODE_SMT4}};
      bins two_to_one = {{1'b1, MODE_SMT2, MODE_SMT1}};
      bins one_to_two = {{1'b1, MODE_SMT1, MODE_SMT2}};
    }
  endgroup

  covergroup apb_error_cg with function sample (apb_error_e error);
    error_cp: coverpoint error {
      bins read_unmapped = {APB_READ_UNMAPPED};
      bins write_unmapped = {APB_WRITE_UNMAPPED};
      bins write_read_only = {APB_WRITE_READ_ONLY};
      bins mode_value = {APB_MODE_VALUE};
      bins mode_in_drain = {APB_MODE_IN_DRAIN};
      bins policy_value = {APB_POLICY_VALUE};
    }
  endgroup

  mode_policy_cg mode_policy = new();
  stall_cg stall = new();
  recovery_cg recovery = new();
  combo_cg combo = new();
  cancel_cg cancel = new();
  queue_full_cg queue_full = new();
  miss_hold_cg miss_hold = new();
  mode_switch_cg mode_switch = new();
  apb_error_cg apb_error = new();

  // REGISTER MAP
  function automatic logic apb_mapped(input logic [11:0] addr);
    logic [11:0] offset;
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr <= 12'h014 || (addr >= 12'h020 && addr <= 12'h038)) return 1'b1;
    if (addr >= 12'h100 && addr <= 12'h110) return 1'b1;
    if (addr < 12'h200 || addr >= 12'h200 + 12'(NUM_THREADS * 12'h080)) return 1'b0;
    offset = addr & 12'h07F;
    return offset <= 12'h010 || (offset >= 12'h020 && offset < 12'h020 + 12'(4 * NUM_STALL_CAUSES));
  endfunction

  function automatic logic apb_writable(input logic [11:0] addr);
    return addr == REG_MODE || addr == REG_POLICY || addr == 12'h014 ||
           (addr >= 12'h020 && addr <= 12'h038 && addr[1:0] == 2'b00);
  endfunction

  function automatic int threads_of(input mode_e mode);
    return (mode == MODE_SMT4) ? 4 : (mode == MODE_SMT2) ? 2 : 1;
  endfunction

  // SAMPLING
  // Ports and internal signals are read before the edge's nonblocking updates. The
  // testbench's own counts are compared with the previous cycle's, so the order of the
  // two processes at the edge only moves a bin by a cycle.
  int unsigned redirects;
  int unsigned mispredicts;
  int unsigned iq_size[NUM_IQS];
  int unsigned active_threads;
  int unsigned limit;
  int unsigned int_most;
  int unsigned fp_most;
  logic [NUM_THREADS-1:0] branch_mispredict;
  logic [NUM_THREADS-1:0] branch_mispredict_before;
  logic [NUM_THREADS-1:0] trapped;
  mode_e mode_accepted;
  longint overtaken_before;
  longint grandchild_before;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][IQ_COUNT_W-1:0] occupancy;

  initial begin
    iq_size = '{INT_IQ_ENTRIES, INT_IQ_ENTRIES, MEM_IQ_ENTRIES, FP_IQ_ENTRIES};
    mode_accepted = MODE_SMT1;
    overtaken_before = 0;
    grandchild_before = 0;
    branch_mispredict_before = '0;
  end

  always @(posedge clk) begin
    if (!tb.rst_n) begin
      mode_accepted = MODE_SMT1;
      branch_mispredict_before = '0;
    end else begin

      // Mode and policy of every cycle that takes a micro-op
      if (tb.traffic && |tb.fe_take) mode_policy.sample(tb.mode, tb.policy);

      // Stall cause per thread, picked from the counters' event input
      for (int t = 0; t < NUM_THREADS; t++) begin
        stall_e cause;
        cause = stall_pick(tb.dut.u_perf_if.stall_source, t, tb.dut.u_perf_if.renamed[t]);
        if (cause != STALL_NONE) stall.sample(t, cause);
      end

      // Redirects of the cycle, by cause and by how many threads recover together
      redirects = 0;
      mispredicts = 0;
      trapped = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!tb.fe_redirect[t].valid) continue;
        redirects++;
        if (tb.fe_redirect[t].cause == RD_MISPREDICT) mispredicts++;
        if (tb.trap[t].valid && !tb.trap[t].is_irq) trapped[t] = 1'b1;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (tb.fe_redirect[t].valid) recovery.sample(tb.fe_redirect[t].cause, redirects);
      end
      if (mispredicts >= 2 && trapped != '0) combo.sample(COMBO_TWO_MISPREDICTS_EXCEPTION);
      if (mispredicts >= 1) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (!tb.fe_redirect[t].valid) continue;
          case (tb.fe_redirect[t].cause)
            RD_TRAP: combo.sample(COMBO_MISPREDICT_EXCEPTION);
            RD_REFETCH: combo.sample(COMBO_MISPREDICT_ORDER);
            RD_INTERRUPT: combo.sample(COMBO_MISPREDICT_INTERRUPT);
            default: ;
          endcase
        end
      end

      // A head event decided in the cycle of a mispredict of the same thread wins over it
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!branch_mispredict_before[t] || !tb.fe_redirect[t].valid) continue;
        case (tb.fe_redirect[t].cause)
          RD_TRAP: combo.sample(COMBO_EXCEPTION_OVER_BRANCH);
          RD_REFETCH: combo.sample(COMBO_ORDER_OVER_BRANCH);
          RD_INTERRUPT: combo.sample(COMBO_INTERRUPT_OVER_BRANCH);
          default: ;
        endcase
      end
      branch_mispredict = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (tb.wb[WB_P0].valid && tb.wb[WB_P0].br_valid && tb.wb[WB_P0].br_mispredict &&
            tb.wb[WB_P0].tid == tid_t'(t)) begin
          branch_mispredict[t] = 1'b1;
        end
        if (tb.wb[WB_P2].valid && tb.wb[WB_P2].br_valid && tb.wb[WB_P2].br_mispredict &&
            tb.wb[WB_P2].tid == tid_t'(t)) begin
          if (branch_mispredict[t]) combo.sample(COMBO_TWO_BRANCHES_ONE_THREAD);
          branch_mispredict[t] = 1'b1;
        end
      end
      branch_mispredict_before = branch_mispredict;
      if (tb.perf != null && tb.perf.overtaken_restores > overtaken_before) begin
        combo.sample(COMBO_OVERTAKEN_RESTORE);
      end

      // Load cancels. Select is not seen at the ports, so the cancel and select of the
      // integer queues are read inside the schedulers.
      if (tb.tracker != null && tb.tracker.grandchild_near_cancel > grandchild_before) begin
        cancel.sample(CANCEL_GRANDCHILD_IN_FLIGHT);
      end
      if (tb.dut.u_bypass_if.cancel_mask != '0) begin
        if (|(tb.dut.u_sched_cluster.u_int_sched_a.u_core.valid_q &
              ~tb.dut.u_sched_cluster.u_int_sched_a.u_core.issued_q &
              tb.dut.u_sched_cluster.u_int_sched_a.u_core.all_ready &
              tb.dut.u_sched_cluster.u_int_sched_a.u_core.cancel_hit) ||
            |(tb.dut.u_sched_cluster.u_int_sched_b.u_core.valid_q &
              ~tb.dut.u_sched_cluster.u_int_sched_b.u_core.issued_q &
              tb.dut.u_sched_cluster.u_int_sched_b.u_core.all_ready &
              tb.dut.u_sched_cluster.u_int_sched_b.u_core.cancel_hit)) begin
          cancel.sample(CANCEL_BLOCKS_READY_SELECT);
        end
        if (|tb.dut.u_sched_cluster.u_int_sched_a.u_core.issued_cancel ||
            |tb.dut.u_sched_cluster.u_int_sched_b.u_core.issued_cancel) begin
          cancel.sample(CANCEL_RETURNS_SELECTED);
        end
      end

      // Issue queues full of one thread's entries, or of all but the others' reserves
      active_threads = threads_of(tb.dut.u_cfg_if.mode);
      occupancy[IQ_A] = tb.dut.u_iq_a_if.occ;
      occupancy[IQ_B] = tb.dut.u_iq_b_if.occ;
      occupancy[IQ_MEM] = tb.dut.u_iq_mem_if.occ;
      occupancy[IQ_FP] = tb.dut.u_iq_fp_if.occ;
      for (int q = 0; q < NUM_IQS; q++) begin
        limit = iq_size[q] - IQ_RESERVE * (active_threads - 1);
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (active_threads == 1 && occupancy[q][t] == iq_size[q]) queue_full.sample(q, 1'b0);
          if (active_threads > 1 && occupancy[q][t] >= limit) queue_full.sample(q, 1'b1);
        end
      end

      // Registers held by a thread with a miss outstanding. The share is taken of the most it
      // can hold, which is its reorder buffer queue when that is smaller than the pool less
      // the other threads' reserves (128 of 186 integer registers in two-thread mode).
      if (active_threads > 1) begin
        int_most = INT_POOL - REG_RESERVE * (active_threads - 1);
        fp_most = FP_POOL - REG_RESERVE * (active_threads - 1);
        if (ROB_ENTRIES / active_threads < int_most) int_most = ROB_ENTRIES / active_threads;
        if (ROB_ENTRIES / active_threads < fp_most) fp_most = ROB_ENTRIES / active_threads;
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (!tb.miss_pending[t]) continue;
          miss_hold.sample(int'(tb.dut.u_credit_if.int_inflight[t]) * 100 / int_most,
                           int'(tb.dut.u_credit_if.fp_inflight[t]) * 100 / fp_most);
        end
      end

      // Completed APB transfers
      if (tb.psel && tb.penable && tb.pready) begin
        if (tb.pwrite && tb.paddr == REG_MODE && !tb.pslverr) begin
          mode_switch.sample(mode_accepted, mode_e'(tb.pwdata[1:0]), tb.traffic);
          mode_accepted = mode_e'(tb.pwdata[1:0]);
        end
        if (tb.pslverr) begin
          if (!tb.pwrite) apb_error.sample(APB_READ_UNMAPPED);
          else if (tb.paddr == REG_MODE) begin
            apb_error.sample((tb.pwdata[1:0] == 2'd3) ? APB_MODE_VALUE : APB_MODE_IN_DRAIN);
          end else if (tb.paddr == REG_POLICY) apb_error.sample(APB_POLICY_VALUE);
          else if (apb_mapped(tb.paddr) && !apb_writable(tb.paddr)) apb_error.sample(APB_WRITE_READ_ONLY);
          else apb_error.sample(APB_WRITE_UNMAPPED);
        end
      end
    end
    if (tb.perf != null) overtaken_before = tb.perf.overtaken_restores;
    if (tb.tracker != null) grandchild_before = tb.tracker.grandchild_near_cancel;
  end

endmodule

// Only the coverage build adds this file and its bind, because the internal signals it
// reads do not exist when the same testbench runs a netlist.
bind tb tb_cover u_cover (.clk(clk));
