// Unit testbench of the APB register block and the performance counters.
module tb_ctrl_apb;
  import kv_pkg::*;

  localparam int unsigned MAX_CYCLES = 150000;
  localparam int unsigned RANDOM_TRANSFERS = 3000;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // DUT
  logic  psel;
  logic  penable;
  logic  pwrite;
  addr_t paddr;
  data_t pwdata;
  data_t prdata;
  logic  pready;
  logic  pslverr;
  data_t unit_prdata;
  logic  unit_pready;
  logic  unit_pslverr;

  kv_cfg_if cfg_if ();
  kv_perf_if perf_if ();
  kv_commit_if commit_if ();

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
      .cfg(cfg_if.ctrl),
      .perf(perf_if.ctrl)
  );

  kv_perf_counters u_perf_counters (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .prdata(unit_prdata),
      .cfg(cfg_if.counters),
      .commit(commit_if.unit),
      .perf(perf_if.counters)
  );

  // The engine masks the response with rst_n at its ports, as here.
  assign prdata  = rst_n ? unit_prdata : '0;
  assign pready  = rst_n && unit_pready;
  assign pslverr = rst_n && unit_pslverr;

  // STALL CANDIDATES
  // Thread select shows the stall candidates of every take, and the counters
  // pick by the take. Each thread's cause is built here in one of the ways
  // thread select can show it, over random candidates, and the model counts
  // the cause that was meant. A resource or arbitration cause needs a take
  // below six, so the take is lowered for it.
  stall_e stall_meant[NUM_THREADS];

  function automatic stall_e random_lack();
    if ($urandom_range(0, 3) == 0) return STALL_NONE;
    return stall_e'($urandom_range(int'(STALL_ROB), int'(STALL_CKPT)));
  endfunction

  task automatic drive_stalls(input stall_e cause[NUM_THREADS]);
    stall_source_t source;
    int second;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int n = 1; n <= WIDTH; n++) source.solo[t][n] = random_lack();
      source.early[t] = STALL_ARB;
      source.max_take[t] = TAKE_W'($urandom_range(0, WIDTH));
      source.gated[t] = ($urandom_range(0, 1) == 0);
    end
    for (int k = 0; k <= WIDTH; k++) begin
      for (int n = 1; n <= WIDTH; n++) source.paired[k][n] = random_lack();
    end
    source.first_take = TAKE_W'($urandom_range(0, WIDTH));
    source.second = '0;
    second = ($urandom_range(0, 1) == 0) ? int'($urandom_range(0, NUM_THREADS - 1)) : -1;
    if (second >= 0) source.second[second] = 1'b1;

    for (int t = 0; t < NUM_THREADS; t++) begin
      int take;
      stall_e lack;
      take = int'(perf_if.renamed[t]);
      unique case (cause[t])
        STALL_NONE: begin
          if ($urandom_range(0, 1) == 0) source.early[t] = STALL_NONE;
          else source.max_take[t] = TAKE_W'($urandom_range(0, take));
        end
        STALL_RECOVERY, STALL_DRAIN: source.early[t] = cause[t];
        default: begin
          if (take == WIDTH) begin
            take = int'($urandom_range(0, WIDTH - 1));
            perf_if.renamed[t] = TAKE_W'(take);
          end
          source.max_take[t] = TAKE_W'($urandom_range(take + 1, WIDTH));
          lack = (cause[t] inside {[STALL_ROB : STALL_CKPT]}) ? cause[t] : STALL_NONE;
          if (cause[t] == STALL_GATED) source.gated[t] = 1'b1;
          if (cause[t] == STALL_ARB) source.gated[t] = 1'b0;
          if (t == second) source.paired[source.first_take][take+1] = lack;
          else source.solo[t][take+1] = lack;
        end
      endcase
    end
    perf_if.stall_source = source;
    stall_meant = cause;
  endtask

  // EVENT SOURCE
  // Counted events are drawn at every falling edge while enabled.
  logic events_on = 1'b0;

  // Both load ports can give a status of one thread in one cycle.
  function automatic logic [LOAD_COUNT_W-1:0] replay_count();
    if ($urandom_range(0, 3) != 0) return '0;
    return LOAD_COUNT_W'($urandom_range(1, NUM_LOAD_PORTS));
  endfunction

  task automatic drive_events();
    stall_e cause[NUM_THREADS];
    for (int t = 0; t < NUM_THREADS; t++) begin
      perf_if.renamed[t] = events_on ? TAKE_W'($urandom_range(0, WIDTH)) : '0;
      commit_if.count[t] = events_on ? TAKE_W'($urandom_range(0, WIDTH)) : '0;
      perf_if.replay_miss[t] = events_on ? replay_count() : '0;
      perf_if.replay_bank[t] = events_on ? replay_count() : '0;
      if (!events_on || $urandom_range(0, 11) == 0) begin
        cause[t] = STALL_NONE;
      end else begin
        cause[t] = stall_e'($urandom_range(0, NUM_STALL_CAUSES - 1));
      end
    end
    drive_stalls(cause);
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      // Whole idle cycles are made common so vertical waste moves.
      perf_if.issued[p] = events_on && ($urandom_range(0, 1) == 0);
      perf_if.issued_tid[p] = tid_t'($urandom_range(0, NUM_THREADS - 1));
    end
    if (events_on && $urandom_range(0, 3) == 0) begin
      perf_if.issued = '0;
    end
  endtask

  logic idle_random = 1'b0;  // idle toggles at random
  logic idle_level = 1'b1;

  logic events_manual = 1'b0;  // a sequence drives the events itself

  // ENGINE AROUND THE DRAIN
  // Thread select takes a group in any cycle in which the drain is low and
  // a thread offers. The group is in the reorder buffer from four cycles
  // later (RN1, RN2 and DS in between) until it commits, and idle leaves a
  // flop one cycle after the reorder buffer state it shows.
  localparam int unsigned TS_TO_ROB = 4;

  typedef struct {
    int unsigned taken;
    int unsigned leaves;
  } group_t;

  logic        engine_model = 1'b0;
  int unsigned offer_permille = 0;
  group_t      groups[$];
  logic        engine_idle_q = 1'b1;
  int unsigned lone_groups = 0;  // taken in a MODE write's completion cycle, nothing else in flight

  always @(posedge clk) begin
    logic offer;
    logic mode_write;
    logic in_flight;
    int unsigned occupancy;
    if (!rst_n || !engine_model) begin
      groups.delete();
      engine_idle_q <= 1'b1;
    end else begin
      if (cfg_if.repartition) begin
        foreach (groups[i]) begin
          check(groups[i].leaves <= cycle, $sformatf(
                "repartition with the group taken in cycle %0d still in flight", groups[i].taken));
        end
      end

      mode_write = psel && penable && pready && pwrite && paddr == 12'h008 && !pslverr;
      offer = mode_write || ($urandom_range(0, 999) < offer_permille);
      if (offer && !cfg_if.drain) begin
        in_flight = 1'b0;
        foreach (groups[i]) in_flight |= groups[i].leaves > cycle;
        if (mode_write && !in_flight) lone_groups++;
        groups.push_back('{taken: cycle, leaves: cycle + TS_TO_ROB + $urandom_range(1, 3)});
      end

      occupancy = 0;
      foreach (groups[i]) begin
        if (groups[i].taken + TS_TO_ROB <= cycle && cycle < groups[i].leaves) occupancy++;
      end
      engine_idle_q <= occupancy == 0;
      while (groups.size() > 0 && groups[0].leaves + 1 < cycle) void'(groups.pop_front());
    end
  end

  always @(negedge clk) begin
    if (!events_manual) drive_events();
    if (engine_model) cfg_if.idle = engine_idle_q;
    else cfg_if.idle = idle_random ? ($urandom_range(0, 3) != 0) : idle_level;
  end

  // REFERENCE MODEL
  typedef enum int {
    M_IDLE,
    M_WAIT,
    M_SWITCH
  } m_drain_e;

  mode_e              m_mode_written;
  mode_e              m_mode;
  policy_e            m_policy;
  logic        [ 9:0] m_cap_int_reg;
  logic        [ 9:0] m_cap_fp_reg;
  logic        [ 5:0] m_cap_iq               [    NUM_IQS];
  logic        [ 5:0] m_cap_ckpt;
  m_drain_e           m_drain;
  int unsigned        m_drain_cycles;
  logic               m_clear_armed;
  logic               m_stall_drop;  // cycle after a clear
  logic               m_first_cycle;  // first cycle after reset
  logic        [63:0] m_cycles;
  logic        [31:0] m_cycles_hi;
  logic        [31:0] m_issue_used;
  logic        [31:0] m_horizontal;
  logic        [31:0] m_vertical;
  logic        [31:0] m_renamed              [NUM_THREADS];
  logic        [31:0] m_issued               [NUM_THREADS];
  logic        [31:0] m_committed            [NUM_THREADS];
  logic        [31:0] m_replay_miss          [NUM_THREADS];
  logic        [31:0] m_replay_bank          [NUM_THREADS];
  logic        [31:0] m_stall                [NUM_THREADS] [NUM_STALL_CAUSES];
  int unsigned        m_repartitions = 0;
  logic               m_forced_cycles = 1'b0;
  logic        [63:0] m_forced_value;

  // COUNTER PRESETS
  // The wrap test loads values near 2^32 into the counter registers with
  // force and release, then lets the model and the counters run on from the
  // same value. The registers hold the events up to two cycles back, so a
  // preset stands for those and the model applies it before counting.
  localparam int unsigned P_RENAMED = 0;
  localparam int unsigned P_ISSUED = 1;
  localparam int unsigned P_COMMITTED = 2;
  localparam int unsigned P_REPLAY_MISS = 3;
  localparam int unsigned P_REPLAY_BANK = 4;
  localparam int unsigned P_STALL = 5;
  localparam int unsigned P_ISSUE_USED = 6;
  localparam int unsigned P_HORIZONTAL = 7;
  localparam int unsigned P_VERTICAL = 8;
  localparam int unsigned P_CYCLES = 9;
  localparam int unsigned COUNTER_KINDS = 10;

  logic [NUM_THREADS-1:0][31:0]                       preset_renamed;
  logic [NUM_THREADS-1:0][31:0]                       preset_issued;
  logic [NUM_THREADS-1:0][31:0]                       preset_committed;
  logic [NUM_THREADS-1:0][31:0]                       preset_replay_miss;
  logic [NUM_THREADS-1:0][31:0]                       preset_replay_bank;
  logic [NUM_THREADS-1:0][NUM_STALL_CAUSES-1:0][31:0] preset_stall;
  logic [31:0]                                        preset_issue_used;
  logic [31:0]                                        preset_horizontal;
  logic [31:0]                                        preset_vertical;
  logic [63:0]                                        preset_cycles;
  logic [COUNTER_KINDS-1:0]                           m_preset_which = '0;
  logic                                               m_preset_pending = 1'b0;
  logic                                               m_preset_shown = 1'b0;

  // A counter read (a read at 0x100 or above) is sampled in its wait state.
  // STATUS.idle is sampled in the decode cycle of a register read, and the
  // rest of the register map is judged in the access cycle.
  data_t       setup_data;
  logic        setup_idle;

  // Transfer phases. A transfer is decoded in the first selected cycle out
  // of reset, and a counter read then waits one cycle.
  logic        m_decoded = 1'b0;
  logic        m_wait = 1'b0;
  int unsigned m_transfers = 0;
  int unsigned m_waits = 0;
  int unsigned m_last_decode;  // cycle of the last decode

  function automatic logic model_counter_wait(input logic write, input addr_t addr);
    return !write && addr >= 12'h100;
  endfunction

  // Reads sampled in the cycle at the end of which the register wraps, found
  // from the model value of the cycle before the sample
  addr_t       prior_addr;
  data_t       prior_data;
  logic        prior_valid = 1'b0;
  logic        setup_wraps = 1'b0;
  int unsigned wrap_reads[COUNTER_KINDS];

  function automatic tmask_t m_active();
    return mode_active(m_mode);
  endfunction

  task automatic model_clear_counters();
    m_cycles = '0;
    m_cycles_hi = '0;
    m_issue_used = '0;
    m_horizontal = '0;
    m_vertical = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      m_renamed[t] = '0;
      m_issued[t] = '0;
      m_committed[t] = '0;
      m_replay_miss[t] = '0;
      m_replay_bank[t] = '0;
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        m_stall[t][c] = '0;
      end
    end
  endtask

  task automatic model_reset();
    m_mode_written = MODE_SMT1;
    m_mode = MODE_SMT1;
    m_policy = POLICY_RR;
    m_cap_int_reg = 10'(INT_PREGS - NUM_THREADS * ARCH_REGS);
    m_cap_fp_reg = 10'(FP_PREGS - NUM_THREADS * ARCH_REGS);
    m_cap_iq[IQ_A] = 6'(INT_IQ_ENTRIES);
    m_cap_iq[IQ_B] = 6'(INT_IQ_ENTRIES);
    m_cap_iq[IQ_MEM] = 6'(MEM_IQ_ENTRIES);
    m_cap_iq[IQ_FP] = 6'(FP_IQ_ENTRIES);
    m_cap_ckpt = 6'(CHECKPOINTS);
    m_drain = M_IDLE;
    m_drain_cycles = 0;
    m_clear_armed = 1'b0;
    m_stall_drop = 1'b0;
    m_first_cycle = 1'b1;
    model_clear_counters();
  endtask

  // A forced register keeps its preset over the rising edge before the
  // release, so the kinds counted in the cycle they are shown lose what that
  // cycle shows, and their presets are applied again in the next cycle.
  task automatic model_apply_preset(input logic shown_only);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (m_preset_which[P_RENAMED]) m_renamed[t] = preset_renamed[t];
      if (m_preset_which[P_ISSUED]) m_issued[t] = preset_issued[t];
      if (m_preset_which[P_COMMITTED]) m_committed[t] = preset_committed[t];
      if (m_preset_which[P_REPLAY_MISS] && !shown_only) m_replay_miss[t] = preset_replay_miss[t];
      if (m_preset_which[P_REPLAY_BANK] && !shown_only) m_replay_bank[t] = preset_replay_bank[t];
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        if (m_preset_which[P_STALL] && !shown_only) m_stall[t][c] = preset_stall[t][c];
      end
    end
    if (m_preset_which[P_ISSUE_USED]) m_issue_used = preset_issue_used;
    if (m_preset_which[P_HORIZONTAL]) m_horizontal = preset_horizontal;
    if (m_preset_which[P_VERTICAL]) m_vertical = preset_vertical;
    m_preset_pending = 1'b0;
    m_preset_shown   = !shown_only;
  endtask

  function automatic int counter_kind(input addr_t addr);
    int thread;
    int offset;
    case (addr)
      12'h100: return P_CYCLES;
      12'h108: return P_ISSUE_USED;
      12'h10C: return P_HORIZONTAL;
      12'h110: return P_VERTICAL;
      default: ;
    endcase
    if (!is_thread_counter(addr, thread, offset) || thread >= NUM_THREADS) return -1;
    case (offset)
      'h00: return P_RENAMED;
      'h04: return P_ISSUED;
      'h08: return P_COMMITTED;
      'h0C: return P_REPLAY_MISS;
      'h10: return P_REPLAY_BANK;
      default: return (offset >= 'h20 && offset < 'h20 + 4 * NUM_STALL_CAUSES) ? int'(P_STALL) : -1;
    endcase
  endfunction

  function automatic logic is_thread_counter(input addr_t addr, output int thread,
                                             output int offset);
    thread = 0;
    offset = 0;
    if (int'(addr) < 'h200 || int'(addr) >= 'h200 + 'h80 * NUM_THREADS) begin
      return 1'b0;
    end
    thread = (int'(addr) - 'h200) / 'h80;
    offset = (int'(addr) - 'h200) % 'h80;
    return 1'b1;
  endfunction

  // Register map as software sees it.
  function automatic void model_read(input addr_t addr, output data_t data, output logic err);
    int thread;
    int offset;
    data = '0;
    err  = 1'b0;
    if (addr[1:0] != 2'b00) begin
      err = 1'b1;
    end else if (is_thread_counter(addr, thread, offset)) begin
      case (offset)
        'h00: data = m_renamed[thread];
        'h04: data = m_issued[thread];
        'h08: data = m_committed[thread];
        'h0C: data = m_replay_miss[thread];
        'h10: data = m_replay_bank[thread];
        default: begin
          if (offset >= 'h20 && offset < 'h20 + 4 * NUM_STALL_CAUSES) begin
            data = m_stall[thread][(offset-'h20)/4];
          end else begin
            err = 1'b1;
          end
        end
      endcase
    end else begin
      case (addr)
        12'h000: data = 32'h4B56_0100;
        12'h004: data = {16'(ROB_ENTRIES), 8'(CHECKPOINTS), 4'(WIDTH), 4'(NUM_THREADS)};
        12'h008: data = 32'(m_mode_written);
        12'h00C: data = 32'(m_policy);
        12'h010: begin
          data[0]   = m_drain != M_IDLE;
          data[2:1] = m_mode;
          data[7:4] = 4'(m_active());
          data[8]   = cfg_if.idle;
        end
        12'h014: data = '0;
        12'h020: data = 32'(m_cap_int_reg);
        12'h024: data = 32'(m_cap_fp_reg);
        12'h028: data = 32'(m_cap_iq[IQ_A]);
        12'h02C: data = 32'(m_cap_iq[IQ_B]);
        12'h030: data = 32'(m_cap_iq[IQ_MEM]);
        12'h034: data = 32'(m_cap_iq[IQ_FP]);
        12'h038: data = 32'(m_cap_ckpt);
        12'h100: data = m_cycles[31:0];
        12'h104: data = m_cycles_hi;
        12'h108: data = m_issue_used;
        12'h10C: data = m_horizontal;
        12'h110: data = m_vertical;
        default: err = 1'b1;
      endcase
    end
  endfunction

  function automatic logic model_mode_legal(input data_t value);
    case (value[1:0])
      2'd0, 2'd1: return 1'b1;
      2'd2: return NUM_THREADS >= 4;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic model_write_err(input addr_t addr, input data_t value);
    case (addr)
      12'h008: return !model_mode_legal(value) || m_drain != M_IDLE;
      12'h00C: return value[1:0] == 2'd3;
      12'h014, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034, 12'h038: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  task automatic model_write(input addr_t addr, input data_t value);
    case (addr)
      12'h008: begin
        m_mode_written = mode_e'(value[1:0]);
        m_drain = M_WAIT;
        m_drain_cycles = 0;
      end
      12'h00C: m_policy = policy_e'(value[1:0]);
      12'h014: m_clear_armed = value[0];
      12'h020: m_cap_int_reg = value[9:0];
      12'h024: m_cap_fp_reg = value[9:0];
      12'h028: m_cap_iq[IQ_A] = value[5:0];
      12'h02C: m_cap_iq[IQ_B] = value[5:0];
      12'h030: m_cap_iq[IQ_MEM] = value[5:0];
      12'h034: m_cap_iq[IQ_FP] = value[5:0];
      12'h038: m_cap_ckpt = value[5:0];
      default: ;
    endcase
  endtask

  // A cap wider than the consumer's count saturates.
  function automatic logic [31:0] cap_out(input logic [31:0] value, input int unsigned width);
    if (value >= (32'd1 << width)) begin
      return (32'd1 << width) - 1;
    end
    return value;
  endfunction

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Outputs that the model predicts in every cycle.
  task automatic check_outputs();
    check(cfg_if.mode == m_mode, $sformatf("cfg.mode %0d, expected %0d", cfg_if.mode, m_mode));
    check(cfg_if.active == m_active(), $sformatf(
          "cfg.active %b, expected %b", cfg_if.active, m_active()));
    check(cfg_if.policy == m_policy, $sformatf(
          "cfg.policy %0d, expected %0d", cfg_if.policy, m_policy));
    check(32'(cfg_if.cap_int_reg) == cap_out(32'(m_cap_int_reg), PCOUNT_W), $sformatf(
          "cfg.cap_int_reg %0d", cfg_if.cap_int_reg));
    check(32'(cfg_if.cap_fp_reg) == cap_out(32'(m_cap_fp_reg), PCOUNT_W), $sformatf(
          "cfg.cap_fp_reg %0d", cfg_if.cap_fp_reg));
    for (int q = 0; q < NUM_IQS; q++) begin
      check(32'(cfg_if.cap_iq[q]) == cap_out(32'(m_cap_iq[q]), IQ_COUNT_W), $sformatf(
            "cfg.cap_iq[%0d] %0d", q, cfg_if.cap_iq[q]));
    end
    check(32'(cfg_if.cap_ckpt) == cap_out(32'(m_cap_ckpt), CKPT_COUNT_W), $sformatf(
          "cfg.cap_ckpt %0d", cfg_if.cap_ckpt));
    check(cfg_if.drain == (m_drain != M_IDLE), $sformatf("cfg.drain %b", cfg_if.drain));
    check(cfg_if.repartition == (m_drain == M_SWITCH), $sformatf(
          "cfg.repartition %b", cfg_if.repartition));
  endtask

  task automatic model_count(input tmask_t active);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (active[t]) begin
        m_replay_miss[t] += 32'(perf_if.replay_miss[t]);
        m_replay_bank[t] += 32'(perf_if.replay_bank[t]);
      end
    end
  endtask

  // Thread select shows each take and stall cause a cycle after its own, the
  // stall cause already masked by the active threads, register read shows the issues of the
  // cycle before from its flops, and the commit counts come from the commit
  // register a cycle late as well. All count in the cycle they are shown,
  // and a read of that cycle sees them. The issue flops show no issue cycle
  // in the first cycle after reset.
  task automatic model_shown(input tmask_t active);
    logic [3:0] used;
    if (!m_first_cycle) begin
      used = 4'($countones(perf_if.issued));
      m_issue_used += 32'(used);
      if (used != 0) begin
        m_horizontal += 32'(NUM_ISSUE_PORTS - used);
      end else begin
        m_vertical += 1;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
          if (active[t] && perf_if.issued[p] && perf_if.issued_tid[p] == tid_t'(t)) begin
            m_issued[t] += 1;
          end
        end
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      stall_e picked;
      picked = stall_pick(perf_if.stall_source, t, perf_if.renamed[t]);
      check(picked == stall_meant[t], $sformatf(
            "thread %0d: stall candidates pick %0d, built for %0d", t, picked, stall_meant[t]));
      if (stall_meant[t] != STALL_NONE) begin
        m_stall[t][stall_meant[t]] += 1;
      end
      if (active[t]) begin
        m_committed[t] += 32'(commit_if.count[t]);
        m_renamed[t] += 32'(perf_if.renamed[t]);
      end
    end
  endtask

  // The counters show zero while a clear is applied, and a read of CYCLES_LO
  // latches CYCLES_HI at the same sample.
  task automatic model_setup(input logic clearing);
    logic err;
    setup_wraps = 1'b0;
    if (pwrite) return;
    model_read(paddr, setup_data, err);
    setup_idle = cfg_if.idle;
    if (clearing && (counter_kind(paddr) >= 0 || paddr == 12'h104)) begin
      setup_data = '0;
    end
    if (!err && !clearing && prior_valid && prior_addr == paddr && counter_kind(paddr) >= 0) begin
      setup_wraps = setup_data < prior_data;
    end
    if (paddr == 12'h100) begin
      m_cycles_hi = m_cycles[63:32];
    end
  endtask

  // Bus monitor and model step, once per cycle on the sampled values.
  always @(posedge clk) begin
    data_t  exp_data;
    logic   exp_err;
    logic   clear_now;
    logic   write_done;
    logic   exp_ready;
    logic   complete;
    tmask_t active;
    active = m_active();
    if (!rst_n) begin
      check(pready === 1'b0, "pready high in reset");
      model_reset();

      // A transfer held or set up in reset is decoded after it
      m_decoded   = 1'b0;
      m_wait      = 1'b0;
      prior_valid = 1'b0;
    end else begin
      check(!$isunknown({pready, pslverr, prdata}), "APB output unknown");
      check(!$isunknown(
            {
              cfg_if.mode,
              cfg_if.active,
              cfg_if.policy,
              cfg_if.drain,
              cfg_if.repartition,
              cfg_if.cap_int_reg,
              cfg_if.cap_fp_reg,
              cfg_if.cap_iq,
              cfg_if.cap_ckpt,
              perf_if.clear
            }
            ), "cfg output unknown");
      exp_ready = m_decoded && !m_wait;
      check(pready === exp_ready, $sformatf("pready %b, expected %b", pready, exp_ready));
      check(!pslverr || pready, "pslverr without pready");
      check_outputs();

      if (m_preset_shown) model_apply_preset(1'b1);
      if (m_preset_pending) model_apply_preset(1'b0);

      // Counters move first on the values that this cycle shows.
      clear_now = m_clear_armed;
      m_clear_armed = 1'b0;
      if (!m_stall_drop) model_shown(active);
      m_stall_drop  = 1'b0;
      m_first_cycle = 1'b0;

      // Transfer completing in this cycle, judged on the state before it
      write_done = 1'b0;
      complete   = psel && penable && exp_ready;
      if (complete) begin
        m_transfers++;
        if (pwrite) begin
          exp_err = model_write_err(paddr, pwdata);
          check(pslverr == exp_err, $sformatf(
                "write %h: pslverr %b, expected %b", paddr, pslverr, exp_err));
          write_done = !exp_err;
        end else begin
          model_read(paddr, exp_data, exp_err);
          if (counter_kind(paddr) >= 0 || paddr == 12'h104) begin
            exp_data = setup_data;
          end else if (paddr == 12'h010) begin
            exp_data[8] = setup_idle;
          end
          check(pslverr == exp_err, $sformatf(
                "read %h: pslverr %b, expected %b", paddr, pslverr, exp_err));
          if (!exp_err) begin
            check(prdata == exp_data, $sformatf("read %h: %h, expected %h", paddr, prdata, exp_data
                  ));
          end
          if (!exp_err && setup_wraps) begin
            wrap_reads[counter_kind(paddr)]++;
          end
        end
      end

      // Decode and wait state, before this cycle's events count
      if (psel && !m_decoded && !model_counter_wait(pwrite, paddr)) model_setup(clear_now);
      if (m_wait) begin
        model_setup(clear_now);
        m_waits++;
      end
      if (psel && !m_decoded) m_last_decode = cycle;
      m_wait = psel && !m_decoded && model_counter_wait(pwrite, paddr);
      m_decoded = psel && !complete;
      prior_valid = !clear_now;
      prior_addr = paddr;
      model_read(paddr, prior_data, exp_err);
      prior_valid = prior_valid && !exp_err;

      // Mode drain
      case (m_drain)
        M_WAIT: begin
          m_drain_cycles++;
          if (m_drain_cycles >= 5 && cfg_if.idle) begin
            m_drain = M_SWITCH;
          end
        end
        M_SWITCH: begin
          m_mode  = m_mode_written;
          m_drain = M_IDLE;
          m_repartitions++;
        end
        default: ;
      endcase

      if (write_done) begin
        model_write(paddr, pwdata);
      end

      // Counters
      if (clear_now) begin
        model_clear_counters();
        m_stall_drop = 1'b1;
      end else begin
        m_cycles += 1;
        model_count(active);
      end
      if (m_forced_cycles) begin
        m_cycles = m_forced_value;
        m_forced_cycles = 1'b0;
      end
    end
  end

  // APB DRIVER
  // Every sequence step starts at a falling edge.
  task automatic apb_idle_bus();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr_t'($urandom);
    pwdata = $urandom;
  endtask

  // The setup phase ends at the falling edge, where the access phase begins.
  task automatic apb_setup(input logic write, input addr_t addr);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    @(negedge clk);
  endtask

  int unsigned xfer_cycles;  // of the last transfer, setup phase included

  task automatic apb_xfer(input logic write, input addr_t addr, input data_t wdata,
                          output data_t rdata, output logic err);
    pwdata = write ? wdata : $urandom;
    apb_setup(write, addr);
    penable = 1'b1;
    xfer_cycles = 2;
    @(posedge clk);
    while (!pready) begin
      @(posedge clk);
      xfer_cycles++;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    apb_idle_bus();
  endtask

  task automatic apb_write(input addr_t addr, input data_t wdata, input logic exp_err);
    data_t rdata;
    logic  err;
    apb_xfer(1'b1, addr, wdata, rdata, err);
    check(err == exp_err, $sformatf("write %h: pslverr %b, test expected %b", addr, err, exp_err));
  endtask

  task automatic apb_read(input addr_t addr, output data_t rdata, input logic exp_err);
    logic err;
    apb_xfer(1'b0, addr, '0, rdata, err);
    check(err == exp_err, $sformatf("read %h: pslverr %b, test expected %b", addr, err, exp_err));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // ADDRESS LISTS
  addr_t mapped[$];
  addr_t read_only[$];
  addr_t writable[$];
  addr_t unmapped[$];

  task automatic build_lists();
    data_t data;
    logic  err;
    addr_t candidates[$];
    candidates = '{12'h000, 12'h004, 12'h010, 12'h100, 12'h104, 12'h108, 12'h10C, 12'h110};
    foreach (candidates[i]) read_only.push_back(candidates[i]);
    writable = '{
        12'h008,
        12'h00C,
        12'h014,
        12'h020,
        12'h024,
        12'h028,
        12'h02C,
        12'h030,
        12'h034,
        12'h038
    };
    for (int t = 0; t < 4; t++) begin
      for (int offset = 0; offset < 'h80; offset += 4) begin
        addr_t addr;
        addr = addr_t'('h200 + 'h80 * t + offset);
        if (t < NUM_THREADS && (offset <= 'h10 || (offset >= 'h20
                                                   && offset < 'h20 + 4 * NUM_STALL_CAUSES))) begin
          read_only.push_back(addr);
        end else begin
          unmapped.push_back(addr);
        end
      end
    end
    foreach (read_only[i]) mapped.push_back(read_only[i]);
    foreach (writable[i]) mapped.push_back(writable[i]);
    foreach (mapped[i]) begin
      for (int low = 1; low < 4; low++) unmapped.push_back(mapped[i] | addr_t'(low));
    end
    candidates = '{
        12'h018,
        12'h01C,
        12'h03C,
        12'h040,
        12'h0FC,
        12'h114,
        12'h180,
        12'h1FC,
        12'h400,
        12'h800,
        12'hFFC
    };
    foreach (candidates[i]) unmapped.push_back(candidates[i]);
    foreach (unmapped[i]) begin
      model_read(unmapped[i], data, err);
      check(err, $sformatf("address list: %h is mapped", unmapped[i]));
    end
  endtask

  task automatic read_all();
    data_t data;
    foreach (mapped[i]) apb_read(mapped[i], data, 1'b0);
  endtask

  // SEQUENCES
  task automatic reset_for(input int unsigned count);
    rst_n = 1'b0;
    wait_cycles(count);
    rst_n = 1'b1;
  endtask

  // Waits for pready in an access phase, from a rising edge, and gives the
  // number of access cycles, the completing one included.
  task automatic wait_ready(output data_t rdata, output logic err, output int unsigned cycles);
    cycles = 1;
    while (!pready && cycles < 8) begin
      @(posedge clk);
      cycles++;
    end
    check(pready, "no pready within eight access cycles");
    rdata = prdata;
    err   = pslverr;
  endtask

  // Setup phase in the last reset cycle, access phase from the first cycle
  // after. The decode is loaded in that first cycle, so a register transfer
  // completes in the second cycle after reset and a counter read in the third.
  task automatic transfer_across_reset(input int unsigned count, input logic write, input addr_t addr,
                                       input data_t wdata, output data_t rdata, output logic err);
    int unsigned cycles;
    rst_n = 1'b0;
    apb_idle_bus();
    wait_cycles(count);
    pwdata = wdata;
    apb_setup(write, addr);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    wait_ready(rdata, err, cycles);
    check(cycles == (model_counter_wait(write, addr) ? 3 : 2), $sformatf(
          "%s %h set up in reset: %0d access cycles after reset", write ? "write" : "read", addr,
          cycles));
    @(negedge clk);
    apb_idle_bus();
  endtask

  task automatic read_across_reset(input int unsigned count, input addr_t addr, output data_t rdata,
                                   output logic completed);
    logic err;
    transfer_across_reset(count, 1'b0, addr, '0, rdata, err);
    completed = !err;
  endtask

  task automatic seq_first_access();
    data_t data;
    logic  completed;
    logic  err;
    read_across_reset(2, 12'h000, data, completed);
    check(completed && data == 32'h4B56_0100, "ID read in first cycle after reset");
    apb_read(12'h004, data, 1'b0);

    // A counter read, a write and refused transfers set up in the last reset
    // cycle, with events running
    events_on = 1'b1;
    wait_cycles(20);
    read_across_reset(1, 12'h200, data, completed);
    check(completed, "RENAMED read set up in reset");
    wait_cycles(20);
    read_across_reset(3, 12'h100, data, completed);
    check(completed && data == 32'd1, $sformatf("CYCLES_LO read set up in reset: %h", data));
    transfer_across_reset(1, 1'b1, 12'h00C, 32'(POLICY_ICOUNT), data, err);
    check(!err, "POLICY write set up in reset refused");
    apb_read(12'h00C, data, 1'b0);
    check(data == 32'(POLICY_ICOUNT), "POLICY write set up in reset lost");
    transfer_across_reset(1, 1'b0, 12'h114, '0, data, err);
    check(err, "unmapped counter read set up in reset accepted");
    transfer_across_reset(1, 1'b1, 12'h100, 32'h1, data, err);
    check(err, "CYCLES_LO write set up in reset accepted");
    transfer_across_reset(2, 1'b0, 12'h018, '0, data, err);
    check(err, "unmapped register read set up in reset accepted");
    events_on = 1'b0;
  endtask

  task automatic seq_registers();
    data_t data;
    read_all();
    for (int round = 0; round < 8; round++) begin
      foreach (writable[i]) begin
        if (writable[i] == 12'h008) continue;
        if (writable[i] == 12'h00C) begin
          apb_write(writable[i], {$urandom & 32'hFFFF_FFFC} | 32'($urandom_range(0, 2)), 1'b0);
        end else if (writable[i] == 12'h014) begin
          apb_write(writable[i], $urandom & 32'hFFFF_FFFE, 1'b0);
        end else begin
          apb_write(writable[i], $urandom, 1'b0);
        end
        apb_read(writable[i], data, 1'b0);
      end
    end
    apb_read(12'h014, data, 1'b0);
    check(data == '0, "COUNTER_CTRL reads zero");
  endtask

  task automatic seq_errors();
    data_t data;
    foreach (read_only[i]) begin
      apb_write(read_only[i], $urandom, 1'b1);
    end
    foreach (unmapped[i]) begin
      apb_write(unmapped[i], $urandom, 1'b1);
      apb_read(unmapped[i], data, 1'b1);
    end
    apb_write(12'h008, 32'h3, 1'b1);
    apb_write(12'h008, 32'hFFFF_FFFF, 1'b1);
    if (NUM_THREADS < 4) begin
      apb_write(12'h008, 32'h2, 1'b1);
    end
    apb_write(12'h00C, 32'h3, 1'b1);
    apb_write(12'h00C, 32'h7, 1'b1);
    check(m_drain == M_IDLE, "illegal mode write started a drain");
    read_all();
  endtask

  task automatic wait_drain_done();
    int unsigned limit;
    limit = 0;
    while (cfg_if.drain && limit < 1000) begin
      @(negedge clk);
      limit++;
    end
    check(!cfg_if.drain, "drain never ended");
  endtask

  task automatic seq_drain(input mode_e mode, input int unsigned idle_low_cycles);
    data_t data;
    int unsigned repartitions_before;
    repartitions_before = m_repartitions;
    idle_level = idle_low_cycles == 0;
    apb_write(12'h008, 32'(mode), 1'b0);
    apb_read(12'h010, data, 1'b0);
    check(data[0], "busy not set during drain");
    apb_write(12'h008, 32'(MODE_SMT1), 1'b1);
    apb_write(12'h00C, 32'($urandom_range(0, 2)), 1'b0);
    if (idle_low_cycles > 0) begin
      wait_cycles(idle_low_cycles);
      check(cfg_if.drain && m_repartitions == repartitions_before, "drain ended while not idle");
      idle_level = 1'b1;
    end
    wait_drain_done();
    check(m_repartitions == repartitions_before + 1, "no repartition");
    apb_read(12'h010, data, 1'b0);
    check(!data[0] && data[2:1] == mode, "mode not in force after drain");
    apb_read(12'h008, data, 1'b0);
  endtask

  task automatic seq_modes();
    events_on = 1'b1;
    seq_drain(MODE_SMT2, 30);
    seq_drain(MODE_SMT1, 0);
    if (NUM_THREADS >= 4) begin
      seq_drain(MODE_SMT4, 7);
    end
    seq_drain(MODE_SMT2, 0);
  endtask

  task automatic seq_counters();
    data_t data;
    events_on = 1'b1;
    wait_cycles(200);
    read_all();
    apb_write(12'h014, 32'h0, 1'b0);
    read_all();
    apb_write(12'h014, 32'h1, 1'b0);
    apb_read(12'h100, data, 1'b0);
    check(data == '0, "CYCLES_LO not zero in first read after clear");
    read_all();
    wait_cycles(50);
    read_all();
  endtask

  // EVENTS NEXT TO A READ OR A CLEAR
  // One cycle of events is placed one cycle before, in, one and two cycles
  // after the access phase of a counter read or of a clear. The model checks
  // every read, and the reads that follow show what each counter kept.
  task automatic seq_adjacent();
    addr_t targets[$];
    data_t data;
    logic  err;
    targets = '{12'h108, 12'h10C, 12'h110, 12'h200, 12'h204, 12'h208, 12'h20C, 12'h210, 12'h220};
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        targets.push_back(addr_t'('h220 + 'h80 * t + 4 * c));
      end
      targets.push_back(addr_t'('h200 + 'h80 * t));
    end
    events_on = 1'b0;
    for (int clear = 0; clear < 2; clear++) begin
      foreach (targets[i]) begin
        for (int lead = 1; lead <= 4; lead++) begin
          wait_cycles(2);
          @(posedge clk);
          fork
            begin
              repeat (lead) @(posedge clk);
              events_on = 1'b1;
              @(posedge clk);
              events_on = 1'b0;

              // The next setup phase must start on a falling edge.
              @(negedge clk);
            end
            begin
              @(negedge clk);
              if (clear == 1) begin
                apb_xfer(1'b1, 12'h014, 32'h1, data, err);
              end else begin
                apb_xfer(1'b0, targets[i], '0, data, err);
              end
            end
          join
          apb_read(targets[i], data, 1'b0);
          apb_read(12'h110, data, 1'b0);
        end
      end
    end
  endtask

  // The cycle counter is preset by force, since its upper half would take
  // 2^32 cycles to move. Assertions pause until a clear, because the jump
  // breaks the checker's tie between slot counts and cycles.
  task automatic seq_cycles_high();
    data_t data;
    $assertoff;
    force u_perf_counters.cycles = 64'h0000_0005_FFFF_FFF0;
    m_forced_value  = 64'h0000_0005_FFFF_FFF0;
    m_forced_cycles = 1'b1;
    @(negedge clk);
    release u_perf_counters.cycles;
    apb_read(12'h100, data, 1'b0);
    apb_read(12'h104, data, 1'b0);
    check(data == 32'h5, "CYCLES_HI did not latch 5");
    wait_cycles(20);
    apb_read(12'h104, data, 1'b0);
    check(data == 32'h5, "CYCLES_HI moved without a CYCLES_LO read");
    apb_read(12'h100, data, 1'b0);
    apb_read(12'h104, data, 1'b0);
    check(data == 32'h6, "CYCLES_HI did not latch 6");
    apb_write(12'h014, 32'h1, 1'b0);
    wait_cycles(2);
    $asserton;
  endtask

  task automatic seq_reset_in_transfer();
    data_t data;
    logic err;
    int unsigned cycles;
    addr_t targets[$];
    targets = '{12'h100, 12'h108, 12'h110, 12'h200, 12'h208, 12'h220, 12'h000, 12'h010, 12'h114};
    apb_write(12'h00C, 32'(POLICY_ICOUNT), 1'b0);

    // Reset during the access phase, master gives up in reset
    pwdata = 32'(POLICY_ICOUNT_GATE);
    apb_setup(1'b1, 12'h00C);
    penable = 1'b1;
    rst_n   = 1'b0;
    wait_cycles(2);
    apb_idle_bus();
    wait_cycles(1);
    rst_n = 1'b1;
    apb_read(12'h00C, data, 1'b0);
    check(data == 32'(POLICY_RR), "write completed in reset");

    // Master holds the access phase through reset, so it completes after it
    pwdata = 32'h55;
    apb_setup(1'b1, 12'h020);
    penable = 1'b1;
    rst_n   = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    @(posedge clk);
    wait_ready(data, err, cycles);
    check(!err && cycles == 2, $sformatf("held write: pslverr %b, %0d access cycles after reset", err,
                                         cycles));
    @(negedge clk);
    apb_idle_bus();
    apb_read(12'h020, data, 1'b0);
    check(data == 32'h55, "held write lost");

    // Counter reads held through reset, set up before it and in its access
    // phase or wait state when it comes. The data is that of the counters
    // after reset.
    events_on = 1'b1;
    for (int hold = 0; hold < 2; hold++) begin
      foreach (targets[i]) begin
        wait_cycles(4 + i);
        apb_setup(1'b0, targets[i]);
        penable = 1'b1;
        if (hold == 1) wait_cycles(1);
        rst_n = 1'b0;
        wait_cycles(1 + i % 3);
        rst_n = 1'b1;
        @(posedge clk);
        wait_ready(data, err, cycles);
        check(err == (targets[i] == 12'h114) && cycles == (targets[i] >= 12'h100 ? 3 : 2), $sformatf(
              "read %h held through reset: pslverr %b, %0d access cycles after reset", targets[i],
              err, cycles));
        @(negedge clk);
        apb_idle_bus();
      end
    end
    events_on = 1'b0;
    wait_cycles(4);
  endtask

  // Setup phases left without an access phase, which breaks the protocol
  // checks, so they pause. Nothing may change.
  task automatic seq_abandoned_setup();
    data_t data;
    $assertoff;
    apb_write(12'h00C, 32'(POLICY_RR), 1'b0);
    pwdata = 32'(POLICY_ICOUNT);
    apb_setup(1'b1, 12'h00C);
    apb_idle_bus();
    pwdata = 32'h1;
    apb_setup(1'b1, 12'h014);
    apb_idle_bus();
    apb_setup(1'b0, 12'h100);
    apb_idle_bus();
    wait_cycles(2);
    $asserton;
    apb_read(12'h00C, data, 1'b0);
    check(data == 32'(POLICY_RR), "write without an access phase took effect");
    read_all();
  endtask

  task automatic seq_reset_in_drain();
    data_t data;
    logic  completed;
    idle_level = 1'b0;
    apb_write(12'h008, 32'(MODE_SMT2), 1'b0);
    wait_cycles(12);
    check(cfg_if.drain, "no drain repartitions_before reset");
    read_across_reset(1, 12'h010, data, completed);
    check(completed && data[2:0] == 3'b000, "STATUS after reset in drain");
    idle_level = 1'b1;
    apb_read(12'h008, data, 1'b0);
    check(data == 32'(MODE_SMT1), "MODE after reset in drain");
  endtask

  // A reset of one cycle with a read set up in it. The registers still hold
  // written values in that cycle, two threads are in force and a drain is
  // waiting, but the read must return the reset values.
  task automatic seq_read_in_one_reset_cycle();
    data_t data;
    logic  completed;
    addr_t targets[$];
    targets = '{
        12'h008,
        12'h00C,
        12'h010,
        12'h020,
        12'h024,
        12'h028,
        12'h02C,
        12'h030,
        12'h034,
        12'h038,
        12'h100,
        12'h108
    };
    events_on = 1'b1;
    foreach (targets[i]) begin
      foreach (writable[w]) begin
        if (writable[w] inside {12'h008, 12'h014}) continue;
        apb_write(writable[w], (writable[w] == 12'h00C) ? 32'(POLICY_ICOUNT) : 32'h5, 1'b0);
      end
      apb_write(12'h008, 32'(MODE_SMT2), 1'b0);
      wait_drain_done();
      idle_level = 1'b0;
      apb_write(12'h008, 32'(MODE_SMT2), 1'b0);
      wait_cycles(2);
      read_across_reset(0, targets[i], data, completed);
      check(completed, $sformatf("read %h across a one-cycle reset did not complete", targets[i]));
      idle_level = 1'b1;
    end
    events_on = 1'b0;
  endtask

  // A read set up in a reset of one cycle and dropped in the first cycle
  // after it. Nothing may show on prdata outside a completion, although the
  // registers held written values when the setup was seen.
  task automatic seq_setup_in_one_reset_cycle();
    data_t data;
    addr_t targets[$];
    targets = '{12'h000, 12'h008, 12'h00C, 12'h020};
    foreach (targets[i]) begin
      apb_write(12'h00C, 32'(POLICY_ICOUNT), 1'b0);
      apb_write(12'h020, 32'h5, 1'b0);
      rst_n = 1'b0;
      apb_setup(1'b0, targets[i]);
      rst_n = 1'b1;
      apb_idle_bus();
      check(unit_prdata == '0, $sformatf(
            "prdata %h after a read of %h set up in a one-cycle reset and dropped", unit_prdata,
            targets[i]));
      @(negedge clk);
      check(unit_prdata == '0, $sformatf(
            "prdata %h in the second cycle after a read of %h was dropped", unit_prdata,
            targets[i]));
      apb_read(targets[i], data, 1'b0);
    end
  endtask

  task automatic seq_random();
    data_t data;
    logic  err;
    addr_t addr;
    idle_random = 1'b1;
    events_on   = 1'b1;
    for (int n = 0; n < RANDOM_TRANSFERS; n++) begin
      int unsigned pick;
      pick = $urandom_range(0, 99);
      if (pick < 55) begin
        addr = mapped[$urandom_range(0, mapped.size()-1)];
      end else if (pick < 70) begin
        addr = unmapped[$urandom_range(0, unmapped.size()-1)];
      end else if (pick < 80) begin
        addr = 12'h008;
      end else if (pick < 85) begin
        addr = 12'h014;
      end else begin
        addr = addr_t'($urandom);
      end
      if ($urandom_range(0, 2) == 0) begin
        data = $urandom;
        if ($urandom_range(0, 1) == 0) begin
          data[31:2] = '0;
        end
        apb_xfer(1'b1, addr, data, data, err);
      end else begin
        apb_xfer(1'b0, addr, '0, data, err);
      end
      if ($urandom_range(0, 3) == 0) begin
        wait_cycles($urandom_range(1, 8));
      end
      if ($urandom_range(0, 499) == 0) begin
        reset_for($urandom_range(1, 3));
      end
    end
    idle_random = 1'b0;
    idle_level  = 1'b1;
    wait_drain_done();
    read_all();
  endtask

  // BACK-TO-BACK TRANSFERS
  // Every transfer starts in the cycle after the last one completed. A read
  // at 0x100 or above takes three cycles and every other transfer two,
  // refused ones included.
  task automatic seq_back_to_back();
    data_t data;
    logic err;
    addr_t addr;
    logic write;
    int unsigned waits_before;
    int unsigned counter_reads;
    events_on = 1'b1;
    waits_before = m_waits;
    counter_reads = 0;
    for (int n = 0; n < 400; n++) begin
      unique case ($urandom_range(0, 5))
        0, 1: addr = read_only[$urandom_range(0, read_only.size() - 1)];
        2: addr = writable[$urandom_range(0, writable.size() - 1)];
        3: addr = unmapped[$urandom_range(0, unmapped.size() - 1)];
        default: addr = mapped[$urandom_range(0, mapped.size() - 1)];
      endcase
      write = $urandom_range(0, 3) == 0;
      if (write && addr == 12'h008) addr = 12'h00C;
      data = $urandom & 32'h0000_0003;
      apb_xfer(write, addr, data, data, err);
      check(xfer_cycles == (model_counter_wait(write, addr) ? 3 : 2), $sformatf(
            "%s %h took %0d cycles", write ? "write" : "read", addr, xfer_cycles));
      if (model_counter_wait(write, addr)) counter_reads++;
    end
    check(m_waits - waits_before == counter_reads, $sformatf(
          "%0d wait states seen, %0d counter reads", m_waits - waits_before, counter_reads));
    events_on = 1'b0;
  endtask

  // Every counter of every thread, back to back with events running
  task automatic seq_every_counter();
    data_t data;
    events_on = 1'b1;
    for (int round = 0; round < 3; round++) begin
      foreach (read_only[i]) begin
        if (read_only[i] >= 12'h100) apb_read(read_only[i], data, 1'b0);
      end
    end
    events_on = 1'b0;
  endtask

  // MODE WRITE WITH A TAKE IN ITS COMPLETION CYCLE
  // The engine model takes a group in the cycle a MODE write completes,
  // which the drain must wait for although the reorder buffer was empty.
  task automatic seq_mode_take();
    data_t data;
    int unsigned lone_before;
    lone_before = lone_groups;
    engine_model = 1'b1;
    for (int n = 0; n < 24; n++) begin
      offer_permille = (n % 2 == 0) ? 0 : 200;

      // A write meant to take a lone group waits until the groups taken at
      // 200 per mille have left, or the case is built only by chance.
      wait_cycles((n % 2 == 0) ? $urandom_range(TS_TO_ROB + 4, 12) : $urandom_range(1, 12));
      apb_write(12'h008, 32'((n % 2 == 0) ? MODE_SMT2 : MODE_SMT1), 1'b0);
      wait_drain_done();
      apb_read(12'h010, data, 1'b0);
    end
    offer_permille = 0;
    wait_cycles(12);
    engine_model = 1'b0;
    check(lone_groups - lone_before >= 12, $sformatf(
          "%0d MODE writes with a lone group taken in their last cycle", lone_groups - lone_before));
  endtask

  // COUNTER WRAP
  task automatic zero_events();
    stall_e cause[NUM_THREADS];
    for (int t = 0; t < NUM_THREADS; t++) begin
      perf_if.renamed[t] = '0;
      commit_if.count[t] = '0;
      perf_if.replay_miss[t] = 1'b0;
      perf_if.replay_bank[t] = 1'b0;
      cause[t] = STALL_NONE;
    end
    drive_stalls(cause);
    perf_if.issued = '0;
    perf_if.issued_tid = '0;
  endtask

  // Presets start from the model, which equals the registers once the events
  // have been quiet for three cycles
  task automatic preset_from_model();
    for (int t = 0; t < NUM_THREADS; t++) begin
      preset_renamed[t] = m_renamed[t];
      preset_issued[t] = m_issued[t];
      preset_committed[t] = m_committed[t];
      preset_replay_miss[t] = m_replay_miss[t];
      preset_replay_bank[t] = m_replay_bank[t];
      for (int c = 0; c < NUM_STALL_CAUSES; c++) preset_stall[t][c] = m_stall[t][c];
    end
    preset_issue_used = m_issue_used;
    preset_horizontal = m_horizontal;
    preset_vertical = m_vertical;
  endtask

  // Called at a falling edge; the values are in the registers from the next
  // rising edge, and the force is released at the falling edge after it
  task automatic force_presets(input logic [COUNTER_KINDS-1:0] which, input logic [63:0] cycles);
    if (which[P_RENAMED]) force u_perf_counters.renamed = preset_renamed;
    if (which[P_ISSUED]) force u_perf_counters.issued = preset_issued;
    if (which[P_COMMITTED]) force u_perf_counters.committed = preset_committed;
    if (which[P_REPLAY_MISS]) force u_perf_counters.replay_miss = preset_replay_miss;
    if (which[P_REPLAY_BANK]) force u_perf_counters.replay_bank = preset_replay_bank;
    if (which[P_STALL]) force u_perf_counters.stall_cycles = preset_stall;
    if (which[P_ISSUE_USED]) force u_perf_counters.issue_used = preset_issue_used;
    if (which[P_HORIZONTAL]) force u_perf_counters.horizontal_waste = preset_horizontal;
    if (which[P_VERTICAL]) force u_perf_counters.vertical_waste = preset_vertical;
    if (which[P_CYCLES]) begin
      preset_cycles = cycles;
      force u_perf_counters.cycles = preset_cycles;
      m_forced_value  = cycles;
      m_forced_cycles = 1'b1;
    end
    m_preset_which   = which;
    m_preset_pending = 1'b1;
  endtask

  task automatic release_presets();
    release u_perf_counters.renamed;
    release u_perf_counters.issued;
    release u_perf_counters.committed;
    release u_perf_counters.replay_miss;
    release u_perf_counters.replay_bank;
    release u_perf_counters.stall_cycles;
    release u_perf_counters.issue_used;
    release u_perf_counters.horizontal_waste;
    release u_perf_counters.vertical_waste;
    release u_perf_counters.cycles;
  endtask

  // One event of the given kind for thread t (stall cause c)
  task automatic drive_one_event(input int kind, input int t, input int c);
    stall_e cause[NUM_THREADS];
    case (kind)
      P_RENAMED: perf_if.renamed[t] = TAKE_W'(3);
      P_ISSUED: begin
        perf_if.issued[0] = 1'b1;
        perf_if.issued[4] = 1'b1;
        perf_if.issued_tid[0] = tid_t'(t);
        perf_if.issued_tid[4] = tid_t'(t);
      end
      P_COMMITTED: commit_if.count[t] = TAKE_W'(4);
      P_REPLAY_MISS: perf_if.replay_miss[t] = 1'b1;
      P_REPLAY_BANK: perf_if.replay_bank[t] = 1'b1;
      P_STALL: begin
        foreach (cause[i]) cause[i] = STALL_NONE;
        cause[t] = stall_e'(c);
        drive_stalls(cause);
      end
      P_ISSUE_USED: for (int p = 0; p < 5; p++) perf_if.issued[p] = 1'b1;
      P_HORIZONTAL: perf_if.issued[7] = 1'b1;
      default: ;  // vertical waste and cycles move without events
    endcase
  endtask

  // Kinds whose events count in the cycle they are shown
  function automatic logic shown_kind(input int kind);
    return kind inside {P_RENAMED, P_ISSUED, P_COMMITTED, P_STALL, P_ISSUE_USED, P_HORIZONTAL};
  endfunction

  // Places the event that wraps a counter in the wait state of its read (a
  // shown event) or in its setup cycle (a flopped event), so that the read
  // samples the wrapped sum while the register still holds the old value.
  task automatic wrap_in_read(input addr_t addr, input int t, input int c);
    data_t data;
    int kind;
    int unsigned wraps_before;
    logic [31:0] start;
    kind = counter_kind(addr);
    case (kind)
      P_RENAMED: start = 32'hFFFF_FFFE;
      P_COMMITTED: start = 32'hFFFF_FFFD;
      P_ISSUE_USED: start = 32'hFFFF_FFFC;
      P_HORIZONTAL: start = 32'hFFFF_FFF9;
      P_VERTICAL: start = 32'hFFFF_FFFE;  // one idle cycle counts before the address is shown
      default: start = 32'hFFFF_FFFF;
    endcase
    wraps_before = wrap_reads[kind];
    zero_events();
    wait_cycles(3);
    preset_from_model();
    case (kind)
      P_RENAMED: preset_renamed[t] = start;
      P_ISSUED: preset_issued[t] = start;
      P_COMMITTED: preset_committed[t] = start;
      P_REPLAY_MISS: preset_replay_miss[t] = start;
      P_REPLAY_BANK: preset_replay_bank[t] = start;
      P_STALL: preset_stall[t][c] = start;
      P_ISSUE_USED: preset_issue_used = start;
      P_HORIZONTAL: preset_horizontal = start;
      P_VERTICAL: preset_vertical = start;
      default: ;
    endcase
    force_presets(COUNTER_KINDS'(1) << kind, {32'h0000_0009, 32'hFFFF_FFFE});

    @(negedge clk);
    release_presets();
    if (kind == P_CYCLES) @(negedge clk);
    if (!shown_kind(kind)) drive_one_event(kind, t, c);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;

    @(negedge clk);
    zero_events();
    if (shown_kind(kind)) drive_one_event(kind, t, c);
    penable = 1'b1;

    @(negedge clk);
    zero_events();
    check(pready, "counter read not ready after one wait state");

    @(negedge clk);
    apb_idle_bus();
    check(wrap_reads[kind] == wraps_before + 1, $sformatf("read of %h did not fall in its wrap cycle", addr));
    apb_read(addr, data, 1'b0);
    if (kind == P_CYCLES) begin
      apb_read(12'h104, data, 1'b0);
      check(data == 32'hA, "CYCLES_HI did not carry in the wrap of CYCLES_LO");
    end
  endtask

  task automatic seq_counter_wrap();
    data_t data;
    addr_t counters[$];
    logic [63:0] cycles_start;
    int random_cycles;

    // Every thread active, so that every thread counter counts
    events_on = 1'b0;
    seq_drain((NUM_THREADS >= 4) ? MODE_SMT4 : MODE_SMT2, 0);
    $assertoff;

    foreach (read_only[i]) begin
      if (counter_kind(read_only[i]) >= 0) counters.push_back(read_only[i]);
    end

    // Random events over presets a few events short of the wrap
    wait_cycles(3);
    for (int t = 0; t < NUM_THREADS; t++) begin
      preset_renamed[t] = 32'hFFFF_FFFF - 32'($urandom_range(0, 40));
      preset_issued[t] = 32'hFFFF_FFFF - 32'($urandom_range(0, 20));
      preset_committed[t] = 32'hFFFF_FFFF - 32'($urandom_range(0, 40));
      preset_replay_miss[t] = 32'hFFFF_FFFF - 32'($urandom_range(0, 8));
      preset_replay_bank[t] = 32'hFFFF_FFFF - 32'($urandom_range(0, 8));
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        preset_stall[t][c] = 32'hFFFF_FFFF - 32'($urandom_range(0, 2));
      end
    end
    preset_issue_used = 32'hFFFF_FFFF - 32'($urandom_range(0, 60));
    preset_horizontal = 32'hFFFF_FFFF - 32'($urandom_range(0, 60));
    preset_vertical = 32'hFFFF_FFFF - 32'($urandom_range(0, 10));
    cycles_start = {32'($urandom_range(32'h100, 32'hFFFF_FF00)), 32'hFFFF_FFFF - 32'($urandom_range(2, 60))};
    force_presets('1, cycles_start);
    @(negedge clk);
    release_presets();
    events_on = 1'b1;
    random_cycles = 0;
    while (random_cycles < 400) begin
      apb_read(counters[$urandom_range(0, counters.size() - 1)], data, 1'b0);
      random_cycles += 2;
    end
    events_on = 1'b0;
    wait_cycles(3);
    apb_read(12'h100, data, 1'b0);
    apb_read(12'h104, data, 1'b0);
    check(data == cycles_start[63:32] + 1, "CYCLES_HI did not carry");
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(m_renamed[t] < preset_renamed[t], $sformatf("RENAMED of thread %0d did not wrap", t));
      check(m_issued[t] < preset_issued[t], $sformatf("ISSUED of thread %0d did not wrap", t));
      check(m_committed[t] < preset_committed[t], $sformatf("COMMITTED of thread %0d did not wrap", t));
      check(m_replay_miss[t] < preset_replay_miss[t], $sformatf("REPLAY_MISS of thread %0d did not wrap", t));
      check(m_replay_bank[t] < preset_replay_bank[t], $sformatf("REPLAY_BANK of thread %0d did not wrap", t));
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        check(m_stall[t][c] < preset_stall[t][c], $sformatf("STALL_%0d of thread %0d did not wrap", c, t));
      end
    end
    check(m_issue_used < preset_issue_used, "ISSUE_USED did not wrap");
    check(m_horizontal < preset_horizontal, "HORIZONTAL_WASTE did not wrap");
    check(m_vertical < preset_vertical, "VERTICAL_WASTE did not wrap");
    read_all();

    // A read in the wrap cycle of every counter
    events_manual = 1'b1;
    foreach (counters[i]) begin
      int thread;
      int offset;
      void'(is_thread_counter(counters[i], thread, offset));
      wrap_in_read(counters[i], thread, (offset - 'h20) / 4);
    end
    events_manual = 1'b0;
    read_all();
    foreach (wrap_reads[k]) begin
      check(wrap_reads[k] > 0, $sformatf("no read in the wrap cycle of counter kind %0d", k));
    end

    // The jumps broke the checker's tie between slot counts and cycles
    apb_write(12'h014, 32'h1, 1'b0);
    wait_cycles(2);
    $asserton;
  endtask

  // MAIN
  string test_name;

  initial begin
    rst_n = 1'b0;
    psel = 1'bx;
    penable = 1'bx;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
    @(negedge clk);
    @(negedge clk);
    build_lists();
    void'($value$plusargs("TEST=%s", test_name));
    if (test_name == "wrap") begin
      apb_idle_bus();
      reset_for(2);
      seq_counter_wrap();
      wait_cycles(4);
      if (errors != 0) begin
        $fatal(1, "%0d errors", errors);
      end
      $display("TEST PASSED ctrl_apb_wrap");
      $finish;
    end
    if (test_name inside {"reset", "back_to_back", "mode_take"}) begin
      apb_idle_bus();
      reset_for(2);
      unique case (test_name)
        "reset": begin
          seq_first_access();
          seq_reset_in_transfer();
          seq_reset_in_drain();
          seq_read_in_one_reset_cycle();
          seq_setup_in_one_reset_cycle();
        end
        "back_to_back": begin
          seq_back_to_back();
          seq_every_counter();
          seq_errors();
        end
        default: seq_mode_take();
      endcase
      wait_cycles(4);
      $display("ctrl_apb: %0d transfers, %0d wait states, %0d mode changes, %0d lone groups at a MODE write",
               m_transfers, m_waits, m_repartitions, lone_groups);
      if (errors != 0) begin
        $fatal(1, "%0d errors", errors);
      end
      $display("TEST PASSED ctrl_apb_%s", test_name);
      $finish;
    end
    seq_first_access();
    seq_registers();
    seq_errors();
    seq_modes();
    seq_counters();
    seq_adjacent();
    seq_cycles_high();
    seq_reset_in_transfer();
    seq_abandoned_setup();
    seq_reset_in_drain();
    seq_random();
    seq_read_in_one_reset_cycle();
    seq_back_to_back();
    seq_every_counter();
    seq_mode_take();
    check(m_repartitions > 4, "too few mode changes");
    $display("ctrl_apb: %0d transfers, %0d wait states, %0d mode changes, %0d lone groups at a MODE write",
             m_transfers, m_waits, m_repartitions, lone_groups);
    wait_cycles(4);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED ctrl_apb");
    $finish;
  end

endmodule
