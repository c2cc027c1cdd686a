`timescale 1ns / 1ps

// Inputs move after the clock edge by the skew of the registered-output check
`ifdef VERILATOR
// Delayed nonblocking writes to ports picked by a loop index are lost in the
// coverage simulator, so its runs drive the inputs at the clock edge, unskewed.
`define DRIVE(target, value) target <= value
`else
`define DRIVE(target, value) if (input_skew > 0.0) target <= #(input_skew) value; else target <= value
`endif

module tb;
  import kv_pkg::*;
  import tb_isa_pkg::*;
  import tb_fe_pkg::*;
  import tb_units_pkg::*;
  import tb_check_pkg::*;
  import tb_perf_pkg::*;
  import tb_probe_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4B56_0100;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_MODE = 12'h008;
  localparam logic [11:0] REG_POLICY = 12'h00C;
  localparam logic [11:0] REG_CONFIG = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_COUNTER_CTRL = 12'h014;
  localparam logic [11:0] REG_CAP_INT = 12'h020;
  localparam logic [11:0] REG_CAP_FP = 12'h024;
  localparam logic [11:0] REG_CAP_IQ_A = 12'h028;
  localparam logic [11:0] REG_CAP_IQ_B = 12'h02C;
  localparam logic [11:0] REG_CAP_IQ_MEM = 12'h030;
  localparam logic [11:0] REG_CAP_IQ_FP = 12'h034;
  localparam logic [11:0] REG_CAP_CKPT = 12'h038;
  localparam logic [11:0] REG_CYCLES_LO = 12'h100;
  localparam logic [11:0] REG_CYCLES_HI = 12'h104;
  localparam logic [11:0] REG_ISSUE_USED = 12'h108;
  localparam logic [11:0] REG_HORIZONTAL = 12'h10C;
  localparam logic [11:0] REG_VERTICAL = 12'h110;
  localparam logic [11:0] REG_THREAD = 12'h200;
  localparam logic [11:0] THREAD_STRIDE = 12'h080;
  localparam logic [11:0] REG_STALL = 12'h020;  // in the thread block
  localparam int unsigned APB_TIMEOUT = 16;
  localparam int unsigned DRAIN_TIMEOUT = 2000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  // ENGINE PORTS
  `include "tb_engine_ports.svh"

  wb_t [NUM_WB-1:0] wb_held;  // everything but same-cycle ALU results

  // FORCED CORNERS
  // With +FORCE_CORNERS the branch unit makes both branches mispredict when ports 0 and 2
  // resolve branches of two threads in one cycle, and makes a branch mispredict when it resolves
  // in the restore cycle of a younger branch of its thread. An ALU micro-op at the head of a
  // thread can be given an injected fault, which traps three cycles later, in the cycle of the
  // kills of a double recovery that resolves two cycles after it.
  localparam int unsigned INJECT_GAP = 24;  // cycles between injections into one thread
  logic force_corners = 1'b0;
  logic inject_faults = 1'b0;
  logic [63:0] head_pc[NUM_THREADS];
  logic inject_open[NUM_THREADS];
  logic force_valid[NUM_THREADS];  // a scenario's branch to mispredict
  logic [63:0] force_pc[NUM_THREADS];
  logic [1:0] forced_double;  // ports 0 and 2
  logic [1:0] forced_overtake;
  int inject_port;

  function automatic logic ckpt_branch(input issue_t slot);
    kill_t kills[NUM_THREADS];
    for (int t = 0; t < NUM_THREADS; t++) kills[t] = kill[t];
    return slot.valid && slot.uclass == UC_BR && slot.ckpt_valid && !killed_by(kills, slot.tid, slot.rob);
  endfunction

  // SAME-CYCLE RESULTS
  always_comb begin
    wb = wb_held;
    forced_double = '0;
    forced_overtake = '0;
    inject_port = -1;
    for (int p = 0; p < 4; p++) begin
      if (iss[p].valid && (iss[p].uclass == UC_ALU || iss[p].uclass == UC_BR)) begin
        wb[p] = alu_writeback(iss[p]);
      end
    end
    if (force_corners && rst_n) begin
      if (ckpt_branch(iss[PORT_ALU0]) && ckpt_branch(iss[PORT_ALU2]) && iss[PORT_ALU0].tid != iss[PORT_ALU2].tid) begin
        forced_double = 2'b11;
      end
      for (int k = 0; k < 2; k++) begin
        if (ckpt_branch(iss[2*k]) && kill[iss[2*k].tid].valid && !kill[iss[2*k].tid].all &&
            rob_younger(kill[iss[2*k].tid].rob, iss[2*k].rob)) begin
          forced_overtake[k] = 1'b1;
        end
        if (forced_double[k] || forced_overtake[k]) wb[2*k].br_mispredict = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (ckpt_branch(iss[2*k]) && force_valid[iss[2*k].tid] && iss[2*k].pc == force_pc[iss[2*k].tid]) begin
        wb[2*k].br_mispredict = 1'b1;
      end
    end
    if (inject_faults && rst_n) begin
      for (int p = 0; p < 4 && inject_port < 0; p++) begin
        if (iss[p].valid && iss[p].uclass == UC_ALU && inject_open[iss[p].tid] && iss[p].pc == head_pc[iss[p].tid]) begin
          inject_port = p;
          wb[p].exc_valid = 1'b1;
          wb[p].exc_cause = INJECT_CAUSE;
          wb[p].exc_tval = iss[p].pc;
        end
      end
    end
  end

  // SETTINGS
  string test_name;
  string mode_name;
  string policy_name;
  string log_prefix;
  mode_e mode;
  policy_e policy;
  int unsigned seed;
  longint watchdog;
  longint reset_at;
  logic ref_only;
  int unsigned thread_count;
  logic counters_on;
  int unsigned irq_permille;
  logic check_recovery;
  longint switch_at;
  longint switch_hold;
  longint rate_cycles;
  longint apb_cycle;
  realtime input_skew = 0.0;  // inputs change this long after the clock edge
  longint forced_doubles = 0;
  longint forced_triples = 0;
  longint forced_overtakes = 0;
  longint injections = 0;
  longint inject_at[NUM_THREADS];

  // MODELS
  tb_memory images[NUM_THREADS];
  fe_thread fe[NUM_THREADS];
  late_arbiter late;
  exec_model exec;
  lsu_model lsu;
  scoreboard sb;
  replay_tracker tracker;
  perf_monitor perf;
  scenario_driver scenario;
  sharing_driver sharing;
  kill_monitor kills_seen;
  commit_monitor commits;
  logic commit_checks;
  limit_monitor limits;

  // STATE
  longint cycle = 0;
  logic traffic = 1'b0;
  logic models_ready = 1'b0;
  longint start_cycle;
  longint renamed;
  longint committed;
  longint full_take_cycles;

  function automatic logic [63:0] plusarg_hex(input string name, input logic [63:0] fallback);
    logic [63:0] value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return fallback;
  endfunction

  function automatic int unsigned plusarg_int(input string name, input int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic mix_t mix_named(input string name);
    mix_t mix;
    // ALU, BR, MUL, DIV, I2F, LOAD, STORE, FP, FDIV, NONE
    case (name)
      "alu": mix = '{100, 0, 0, 0, 0, 0, 0, 0, 0, 0};
      "mem": mix = '{20, 0, 0, 0, 0, 40, 40, 0, 0, 0};
      "fp": mix = '{10, 0, 0, 0, 10, 10, 5, 60, 5, 0};
      "ctrl": mix = '{50, 40, 0, 0, 0, 5, 5, 0, 0, 0};
      "int": mix = '{40, 10, 20, 10, 0, 10, 10, 0, 0, 0};
      "ports": mix = '{20, 8, 10, 3, 8, 16, 10, 20, 2, 3};
      default: mix = '{30, 8, 6, 2, 4, 14, 10, 12, 1, 1};
    endcase
    return mix;
  endfunction

  // SETUP
  task automatic build_models();
    string path;
    string mix_name;
    string directed_name;
    string scenario_name;
    logic [63:0] scenario_entry;
    logic random_image_mode;
    random_image generator;
    stream_image stream;
    load_chain_image chains;
    logic [63:0] entry;
    rv_model reference;
    int bytes;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("MODE=%s", mode_name)) mode_name = "smt1";
    if (!$value$plusargs("POLICY=%s", policy_name)) policy_name = "rr";
    if (!$value$plusargs("COMMITLOG=%s", log_prefix)) log_prefix = "";
    case (mode_name)
      "smt1": mode = MODE_SMT1;
      "smt2": mode = MODE_SMT2;
      "smt4": mode = MODE_SMT4;
      default: $fatal(1, "unknown +MODE=%s (smt1, smt2 or smt4)", mode_name);
    endcase
    case (policy_name)
      "rr": policy = POLICY_RR;
      "icount": policy = POLICY_ICOUNT;
      "icount_gate": policy = POLICY_ICOUNT_GATE;
      default: $fatal(1, "unknown +POLICY=%s (rr, icount or icount_gate)", policy_name);
    endcase
    thread_count = (mode == MODE_SMT4) ? 4 : (mode == MODE_SMT2) ? 2 : 1;
    if (thread_count > NUM_THREADS) thread_count = NUM_THREADS;
    seed = plusarg_int("SEED", 0);
    watchdog = plusarg_int("WATCHDOG", 200000);
    reset_at = plusarg_int("RESET_AT", 0);
    ref_only = $test$plusargs("REF_ONLY");
    counters_on = $test$plusargs("COUNTERS");
    check_recovery = $test$plusargs("CHECK_RECOVERY");
    switch_at = plusarg_int("SWITCH_AT", 0);
    irq_permille = plusarg_int("IRQ_PERMILLE", 0);
    switch_hold = plusarg_int("SWITCH_HOLD", 1500);
    rate_cycles = plusarg_int("RATE_CYCLES", 0);
    random_image_mode = $test$plusargs("RANDOM");
    if (!$value$plusargs("MIX=%s", mix_name)) mix_name = "all";
    if (!$value$plusargs("DIRECTED=%s", directed_name)) directed_name = "";
    if (!$value$plusargs("SCENARIO=%s", scenario_name)) scenario_name = "";
    entry = plusarg_hex("ENTRY", MEM_BASE);
    if (seed != 0) void'($urandom(seed));

    late = new();
    exec = new(late);
    lsu = new(late, plusarg_int("MISS_PCT", 0), plusarg_int("BANK_PCT", 0),
              plusarg_int("DRAIN_STALL_PCT", 20));
    lsu.miss_latency = plusarg_int("MISS_LATENCY", MISS_CYCLES);
    exec.div_cycles = plusarg_int("DIV_CYCLES", 0);
    lsu.miss_threads = NUM_THREADS'(plusarg_int("MISS_THREADS", (1 << NUM_THREADS) - 1));
    sb = new(log_prefix);
    sb.resume = $test$plusargs("RESUME");
    sb.fe_tval = $test$plusargs("FE_TVAL");
    tracker = new();
    tracker.set_mode(mode);
    tracker.check_ids = (switch_at == 0);
    tracker.measure_select = $test$plusargs("MEASURE_SELECT");
    kills_seen = new();
    // Built only where it checks, so the other tests keep their random streams
    commit_checks = $test$plusargs("KILL_COMMIT_CHECKS");
    if (commit_checks) commits = new(tracker);
    perf = new();
    for (int t = 0; t < thread_count; t++) perf.active[t] = 1'b1;

    for (int t = 0; t < NUM_THREADS; t++) begin
      images[t] = new();
      if (t >= thread_count) continue;
      scenario_entry = (scenario_name != "") ? build_scenario(images[t], scenario_name, t) : '0;
      if (scenario_entry != '0) begin
        entry = scenario_entry;
      end else if (probe_named() != "") begin
        entry = build_probe(images[t], probe_named());
      end else if (directed_name != "") begin
        entry = build_directed(images[t], directed_name);
      end else if ($test$plusargs("LOAD_CHAINS")) begin
        chains = new(images[t], plusarg_int("LENGTH", 500), plusarg_int("SLOW_BRANCH_PCT", 50));
        entry = chains.build();
      end else if ($test$plusargs("STREAM")) begin
        stream = new(images[t], plusarg_int("LENGTH", 2000), plusarg_int("BRANCH_PCT", 10));
        entry = stream.build();
      end else if (random_image_mode) begin
        generator = new(images[t], mix_named(mix_name), plusarg_int("LENGTH", 2000),
                        plusarg_int("DEP", 0));
        generator.fault_pct = plusarg_int("FAULT_PCT", 0);
        entry = generator.build();
      end else begin
        if (!$value$plusargs($sformatf("PROG%0d=%%s", t), path) &&
            !$value$plusargs("PROG=%s", path)) begin
          $fatal(1, "no program for thread %0d (+PROG=file.hex or +RANDOM)", t);
        end
        bytes = images[t].load_hex(path);
        if (bytes <= 0) $fatal(1, "cannot read %s", path);
      end
      fe[t] = new(t, images[t], entry, plusarg_int("MISPREDICT_PCT", 0),
                  plusarg_int("FE_THROTTLE_PCT", 0));
      reference = new(images[t], entry);
      sb.add_thread(t, reference);
      sb.irq_ok[t] = (irq_permille != 0);
      fe[t].irq_ok = (irq_permille != 0);
      fe[t].resume = $test$plusargs("RESUME");
      lsu.image[t] = images[t];
    end
    if ($test$plusargs("HOLD_FILLS")) lsu.hold_fills = NUM_THREADS'(plusarg_int("HOLD_THREADS", (1 << NUM_THREADS) - 1));
    force_corners = $test$plusargs("FORCE_CORNERS");
    if ($test$plusargs("INPUT_SKEW")) input_skew = 0.9;
    inject_faults = $test$plusargs("INJECT_FAULTS");
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_pc[t] = '0;
      inject_open[t] = 1'b0;
      force_valid[t] = 1'b0;
      force_pc[t] = '0;
      inject_at[t] = -10;
      if (fe[t] != null) fe[t].vector = trap_vector[t];
    end
    if ($test$plusargs("CHECK_LIMITS") || scenario_name == "limit_held" || probe_named() == "cap_write") begin
      limits = new(tracker, lsu, thread_count);
      limits.checking = $test$plusargs("CHECK_LIMITS");
    end
    if (sharing_driver::handles(scenario_name)) begin
      sharing = new(scenario_name, lsu, tracker, thread_count);
      scenario = sharing;
    end else if (scenario_name != "") begin
      scenario = new(scenario_name, lsu, tracker, thread_count);
    end
    if (scenario_name != "") begin
      scenario.check_rob_limit = $test$plusargs("CHECK_ROB_LIMIT");
      scenario.limits = limits;
    end
    sb.reset();
    lsu.reset();
    models_ready = 1'b1;
  endtask

  // APB
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic error);
    int unsigned wait_cycles;
    // Start each transfer at a falling edge. Back-to-back calls otherwise
    // let one simulator apply the previous transfer's psel clear after the
    // next setup in the same time step.
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    wait_cycles = 0;
    while (pready !== 1'b1 && wait_cycles < APB_TIMEOUT) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (pready !== 1'b1) report_error($sformatf("APB %s of %h: no pready", write ? "write" : "read", addr));
    apb_cycle = cycle;
    rdata = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb_access(1'b1, addr, data, rdata, error);
    if (error !== 1'b0) report_error($sformatf("APB write of %h to %h: pslverr", data, addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, '0, data, error);
    if (error !== 1'b0) report_error($sformatf("APB read of %h: pslverr", addr));
  endtask

  // Holds an access phase, from a rising edge, until pready
  task automatic apb_wait_ready(input string what);
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (pready !== 1'b1 && wait_cycles < APB_TIMEOUT) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (pready !== 1'b1) report_error($sformatf("%s: no pready", what));
  endtask

  // Mode and policy, then wait for the drain that a mode write starts
  task automatic configure();
    logic [31:0] status;
    int unsigned polls;
    apb_write(REG_MODE, 32'(mode));
    apb_write(REG_POLICY, 32'(policy));
    if (plusarg_int("CAP_INT_REG", 0) != 0) apb_write(REG_CAP_INT, plusarg_int("CAP_INT_REG", 0));
    if (plusarg_int("CAP_FP_REG", 0) != 0) apb_write(REG_CAP_FP, plusarg_int("CAP_FP_REG", 0));
    if (plusarg_int("CAP_IQ_A", 0) != 0) apb_write(REG_CAP_IQ_A, plusarg_int("CAP_IQ_A", 0));
    if (plusarg_int("CAP_IQ_B", 0) != 0) apb_write(REG_CAP_IQ_B, plusarg_int("CAP_IQ_B", 0));
    if (plusarg_int("CAP_IQ_MEM", 0) != 0) apb_write(REG_CAP_IQ_MEM, plusarg_int("CAP_IQ_MEM", 0));
    if (plusarg_int("CAP_IQ_FP", 0) != 0) apb_write(REG_CAP_IQ_FP, plusarg_int("CAP_IQ_FP", 0));
    if (plusarg_int("CAP_CKPT", 0) != 0) apb_write(REG_CAP_CKPT, plusarg_int("CAP_CKPT", 0));
    polls = 0;
    do begin
      apb_read(REG_STATUS, status);
      polls++;
    end while (status[0] !== 1'b0 && polls < 1000);
    if (status[0] !== 1'b0 || status[2:1] !== mode) begin
      report_error($sformatf("STATUS %h after the mode write: busy or mode not in force", status));
    end
    tracker.set_mode(mode);
    if (counters_on) begin
      apb_write(REG_COUNTER_CTRL, 32'h1);
      perf.counting_from = apb_cycle + 2;
      @(posedge clk);
    end
  endtask

  task automatic check_id(input logic [31:0] value, input string when);
    if (value !== ID_VALUE) report_error($sformatf("ID reads %h %s, expected %h", value, when, ID_VALUE));
  endtask

  // Reset rises in the middle of the first normal cycle, away from the sampling edge of the
  // checkers, and the engine first sees it high at the end of that cycle.
  task automatic release_reset();
    fork
      begin
        @(negedge clk);
        rst_n <= 1'b1;
      end
    join_none
  endtask

  // A reset, with an ID read and a micro-op offer in the first cycle after it. The read's setup
  // phase is either in the first cycle or already in the last reset cycle, where pready must
  // stay low.
  task automatic reset_engine(input int unsigned cycles, input logic setup_in_reset);
    rst_n <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (cycles) @(posedge clk);

    if (setup_in_reset) begin
      psel <= 1'b1;
      pwrite <= 1'b0;
      paddr <= REG_ID;
      @(posedge clk);
      if (pready !== 1'b0) report_error("pready high during reset");
      release_reset();
      penable <= 1'b1;
    end else begin
      release_reset();
      psel <= 1'b1;
      pwrite <= 1'b0;
      paddr <= REG_ID;
      @(posedge clk);
      penable <= 1'b1;
    end
    @(posedge clk);
    if (traffic && (setup_in_reset ? fe_count[0] : first_offer) == 0) begin
      report_error("no micro-op offered in the first cycle after reset");
    end
    if (reset_checks && traffic && setup_in_reset && fe_count[0] != 0 && fe_take[0] == 0) begin
      report_error($sformatf("cycle %0d: nothing taken of thread 0's offer of %0d in the first cycle after reset",
                             cycle, fe_count[0]));
    end else if (reset_checks && traffic && setup_in_reset && fe_uop[0][0].dst.valid && taken_with_destinations() == 0) begin
      report_error($sformatf("cycle %0d: no micro-op with a destination taken in the first cycle after reset", cycle));
    end
    if (reset_checks) fresh_map = 1'b1;
    apb_wait_ready("APB read of ID after reset");
    check_id(prdata, "in the first transfer after reset");
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // RESET AT THE PORTS
  logic reset_checks = 1'b0;  // outputs low in every reset cycle, inputs then ignored
  int unsigned garbage_left = 0;
  int unsigned reset_faults = 0;
  logic fresh_map = 1'b0;  // no commit yet since reset, so tags 0 to 32 x threads - 1 are mapped
  logic inactive_quiet = 1'b0;  // one-thread mode since reset, so threads 1 to 3 get nothing

  function automatic void reset_fault(input string reason);
    reset_faults++;
    if (reset_faults <= 8) report_error(reason);
  endfunction

  function automatic void check_reset_outputs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (fe_take[t] !== '0) reset_fault($sformatf("cycle %0d: fe_take[%0d] is %0d during reset", cycle, t, fe_take[t]));
      if (kill[t].valid !== 1'b0 || trap[t].valid !== 1'b0 || fe_redirect[t].valid !== 1'b0) begin
        reset_fault($sformatf("cycle %0d: kill, trap or redirect of thread %0d valid during reset", cycle, t));
      end
    end
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      if (iss[p].valid !== 1'b0) reset_fault($sformatf("cycle %0d: issue port %0d valid during reset", cycle, p));
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (cm[i].valid !== 1'b0) reset_fault($sformatf("cycle %0d: commit slot %0d valid during reset", cycle, i));
    end
    for (int i = 0; i < NUM_STORE_RELEASE; i++) begin
      if (st_release[i].valid !== 1'b0) reset_fault($sformatf("cycle %0d: store release %0d valid during reset", cycle, i));
    end
    if (pready !== 1'b0) reset_fault($sformatf("cycle %0d: pready high during reset", cycle));
  endfunction

  // Tags mapped at reset are never handed out before the first commit frees one
  function automatic void check_fresh_map();
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      if (iss[p].valid && iss[p].dst_valid && iss[p].dst_tag < 32 * NUM_THREADS) begin
        reset_fault($sformatf("cycle %0d: port %0d writes register %0d of class %0d, mapped since reset",
                              cycle, p, iss[p].dst_tag, iss[p].dst_class));
      end
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (!cm[i].valid) continue;
      if (cm[i].dst_valid && cm[i].dst_tag < 32 * NUM_THREADS) begin
        reset_fault($sformatf("cycle %0d: first commit after reset names register %0d, mapped since reset", cycle, cm[i].dst_tag));
      end
      fresh_map = 1'b0;
    end
  endfunction

  // Reset cycles carry random writebacks, statuses and LSU events, which must be ignored
  task automatic drive_garbage();
    wb_t bus;
    ld_status_t status;
    for (int b = 0; b < NUM_WB; b++) begin
      bus = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      bus.valid = 1'b1;
      wb_held[b] <= bus;
    end
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      status = {$urandom(), $urandom()};
      status.valid = 1'b1;
      ld_status[l] <= status;
    end
    st_done <= {$urandom(), $urandom(), $urandom()};
    order_viol <= {$urandom(), $urandom()};
    for (int t = 0; t < NUM_THREADS; t++) begin
      st_drained[t] <= 2'($urandom());
      miss_pending[t] <= 1'($urandom());
    end
  endtask

  // Power-up reset with a POLICY write whose access phase is the first cycle after it
  task automatic reset_with_write(input int unsigned cycles);
    logic [31:0] rdata;
    rst_n <= 1'b0;
    reset_checks = 1'b1;
    garbage_left = cycles - 1;
    repeat (cycles) @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= REG_POLICY;
    pwdata <= 32'h1;
    @(posedge clk);
    release_reset();
    penable <= 1'b1;
    @(posedge clk);
    apb_wait_ready("POLICY write in the first cycle after reset");
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      report_error($sformatf("POLICY write in the first cycle after reset: pready %b pslverr %b", pready, pslverr));
    end
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    apb_read(REG_POLICY, rdata);
    if (rdata !== 32'h1) report_error($sformatf("POLICY reads %h after a write in the first cycle after reset", rdata));
  endtask

  // Reset of a few cycles in mid-traffic, asserted in the access phase of a CAP_CKPT write that
  // the master holds until it completes in the first cycle after the reset
  task automatic reset_in_transfer(input int unsigned cycles);
    logic [31:0] rdata;
    logic [31:0] status;
    logic [31:0] caps[7];
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= REG_CAP_CKPT;
    pwdata <= 32'd5;
    @(posedge clk);
    penable <= 1'b1;
    rst_n <= 1'b0;
    garbage_left = cycles - 1;
    repeat (cycles) @(posedge clk);
    release_reset();
    fresh_map = 1'b1;
    inactive_quiet = 1'b1;
    @(posedge clk);
    if (fe_count[0] == 0) report_error("no micro-op offered in the first cycle after reset");
    else if (fe_take[0] == 0) begin
      report_error($sformatf("cycle %0d: nothing taken of thread 0's offer of %0d in the first cycle after reset, slot 0 pc %h class %0d dst %h",
                             cycle, fe_count[0], fe_uop[0][0].pc, fe_uop[0][0].uclass, fe_uop[0][0].dst));
    end else if (fe_uop[0][0].dst.valid && taken_with_destinations() == 0) begin
      report_error($sformatf("cycle %0d: no micro-op with a destination taken in the first cycle after reset", cycle));
    end
    apb_wait_ready("CAP_CKPT write held through reset");
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      report_error($sformatf("CAP_CKPT write held through reset: pready %b pslverr %b after it",
                             pready, pslverr));
    end
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;

    // Reset values, and the write of the first cycle
    caps = '{192, 128, 32, 32, 40, 32, 5};
    for (int i = 0; i < 7; i++) expect_read(REG_CAP_INT + 12'(4 * i), caps[i]);
    expect_read(REG_MODE, 32'h0);
    expect_read(REG_POLICY, 32'h0);
    apb_read(REG_STATUS, status);
    if (status[0] !== 1'b0 || status[2:1] !== 2'd0) report_error($sformatf("STATUS %h after reset: busy or mode wrong", status));
    for (int t = 1; t < NUM_THREADS; t++) begin
      for (int i = 0; i < 3; i++) expect_read(REG_THREAD + THREAD_STRIDE * t + 12'(4 * i), 32'h0);
    end
    apb_write(REG_CAP_CKPT, 32'd32);
  endtask

  // REGISTERED OUTPUTS
  // With the inputs moved to the middle of the cycle, every output other than fe_take and the
  // issue valids must hold from just after the clock edge to the next one, unless reset moves.
  typedef struct packed {
    redirect_t [NUM_THREADS-1:0]          redirect;
    issue_t [NUM_ISSUE_PORTS-1:0]         ports;
    kill_t [NUM_THREADS-1:0]              kills;
    commit_t [WIDTH-1:0]                  commits;
    st_release_t [NUM_STORE_RELEASE-1:0]  releases;
    trap_t [NUM_THREADS-1:0]              traps;
    logic [APB_DATA_W-1:0]                rdata;
    logic                                 ready;
    logic                                 error;
  } outputs_t;

  logic output_checks = 1'b0;
  int unsigned output_faults = 0;

  function automatic outputs_t registered_outputs();
    outputs_t o;
    o.redirect = fe_redirect;
    o.ports = iss;
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) o.ports[p].valid = 1'b0;
    o.kills = kill;
    o.commits = cm;
    o.releases = st_release;
    o.traps = trap;
    o.rdata = prdata;
    o.ready = pready;
    o.error = pslverr;
    return o;
  endfunction

  always @(posedge clk) begin
    outputs_t early;
    logic reset_early;
    if (output_checks) begin
      #0.2;
      early = registered_outputs();
      reset_early = rst_n;
      #2.4;
      if (rst_n === reset_early && registered_outputs() !== early) begin
        output_faults++;
        if (output_faults <= 8) begin
          report_error($sformatf("cycle %0d: an output other than fe_take and the issue valids changed after the clock edge%s",
                                 cycle - 1, describe_change(early, registered_outputs())));
        end
      end
    end
  end

  function automatic string describe_change(input outputs_t prior, input outputs_t later);
    string names;
    names = "";
    if (prior.redirect !== later.redirect) names = {names, " fe_redirect"};
    if (prior.ports !== later.ports) names = {names, " iss"};
    if (prior.kills !== later.kills) names = {names, " kill"};
    if (prior.commits !== later.commits) names = {names, " cm"};
    if (prior.releases !== later.releases) names = {names, " st_release"};
    if (prior.traps !== later.traps) names = {names, " trap"};
    if (prior.rdata !== later.rdata) names = {names, " prdata"};
    if (prior.ready !== later.ready) names = {names, " pready"};
    if (prior.error !== later.error) names = {names, " pslverr"};
    return {":", names};
  endfunction

  // Micro-ops with destinations among those taken from thread 0 in this cycle
  function automatic int unsigned taken_with_destinations();
    int unsigned count;
    count = 0;
    for (int i = 0; i < WIDTH && i < int'(fe_take[0]); i++) begin
      if (fe_uop[0][i].dst.valid && !(fe_uop[0][i].dst.rclass == RC_INT && fe_uop[0][i].dst.areg == 0)) count++;
    end
    return count;
  endfunction

  // PER-CYCLE MODELS
  port_view_t view;
  kill_t kill_list[NUM_THREADS];
  fe_entry_t taken[$];
  uop_t slots[WIDTH];
  wb_t buses[NUM_WB];
  ld_status_t status_next[NUM_LOAD_PORTS];
  st_done_t done_next;
  order_viol_t viol_next;
  logic [1:0] drained_next[NUM_THREADS];
  logic pending_next[NUM_THREADS];
  logic picked;
  logic fill;
  wb_t late_wb;
  logic in_reset;
  logic in_reset_before;
  int unsigned first_offer;
  int unsigned take_sum;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_reset = !rst_n;
    if (rst_n && in_reset_before) first_offer = fe_count[0];
    in_reset_before = in_reset;

    // Everything seen in the cycle that ends here
    view.cycle = cycle;
    view.take = fe_take;
    view.count = fe_count;
    view.uops = fe_uop;
    view.redirect = fe_redirect;
    view.iss = iss;
    view.wb = wb;
    view.ld_status = ld_status;
    view.st_done = st_done;
    view.kill = kill;
    view.cm = cm;
    view.st_release = st_release;
    view.trap = trap;
    for (int t = 0; t < NUM_THREADS; t++) kill_list[t] = kill[t];

    if (reset_checks && in_reset) check_reset_outputs();
    if (fresh_map && !in_reset) check_fresh_map();
    if (inactive_quiet && !in_reset) begin
      for (int t = 1; t < NUM_THREADS; t++) begin
        if (fe_take[t] != 0) reset_fault($sformatf("cycle %0d: thread %0d taken in one-thread mode after reset", cycle, t));
      end
    end

    if (models_ready) begin
      if (in_reset) begin
        for (int t = 0; t < thread_count; t++) fe[t].reset();
        exec.reset();
        late.reset();
        lsu.reset();
        sb.reset();
        tracker.reset();
        tracker.set_mode(MODE_SMT1);
        if (commit_checks) commits.reset();
      end else begin
        sb.observe(view);
        if (commit_checks) commits.check_ports(view);
        tracker.observe(view);
        if (commit_checks) commits.follow(view);
        perf.observe(view, traffic);
        kills_seen.observe(view);
        for (int t = 0; t < thread_count; t++) begin
          fe[t].observe(view, taken);
          tracker.take(t, taken);
          if (commit_checks) commits.taken(t, taken.size(), cycle);
          if (limits != null) limits.take(t, taken, cycle);
        end
        foreach (tracker.stale[p]) lsu.stale_port[p] = tracker.stale[p];
        lsu.observe(view, kill_list);
        exec.observe(view, kill_list);
        late.drop(kill_list);
        if (limits != null && traffic) limits.observe(view);
        if (sharing != null) sharing.watch(view);
        if (scenario != null) begin
          scenario.step(view);
          for (int t = 0; t < NUM_THREADS; t++) begin
            force_valid[t] = scenario.force_valid[t];
            force_pc[t] = scenario.force_pc[t];
            if (fe[t] != null) begin
              fe[t].hold_valid = scenario.hold_valid[t];
              fe[t].hold_pc = scenario.hold_pc[t];
              fe[t].offer_limit = scenario.offer_limit[t];
            end
          end
        end
        count_corners();
        for (int p = 0; p < 4; p++) begin
          if (wb_held[p].valid && iss[p].valid && (iss[p].uclass == UC_ALU || iss[p].uclass == UC_BR)) begin
            report_error($sformatf("ALU result and a later result both due on bus %0d", p));
          end
        end
        if (traffic) begin
          take_sum = 0;
          for (int t = 0; t < NUM_THREADS; t++) take_sum += fe_take[t];
          renamed += take_sum;
          if (take_sum == WIDTH) full_take_cycles++;
          for (int i = 0; i < WIDTH; i++) committed += cm[i].valid;
        end
      end

      // Inputs for the coming cycle
      for (int b = 0; b < NUM_WB; b++) buses[b] = '0;
      exec.drive(cycle + 1, buses);
      lsu.drive(cycle + 1, buses, status_next, done_next, viol_next, drained_next, pending_next);
      for (int c = 0; c < 2; c++) begin
        late_wb = late.pick(c, cycle + 1, picked, fill);
        if (!picked) continue;
        buses[c ? WB_LATE_FP : WB_LATE_INT] = late_wb;
        if (fill) lsu.fill_sent(late_wb);
        else exec.late_sent(c, late_wb);
      end
      // Interrupts. The front-end model folds the handler at the fixed vector into a return.
      if (irq_permille != 0) begin
        for (int t = 0; t < thread_count; t++) begin
          if (!traffic || sb.done[t] || (view.trap[t].valid && view.trap[t].is_irq)) `DRIVE(irq[t], 1'b0);
          else if (!irq[t] && $urandom_range(999) < irq_permille) `DRIVE(irq[t], 1'b1);
        end
      end
      for (int b = 0; b < NUM_WB; b++) `DRIVE(wb_held[b], buses[b]);
      for (int l = 0; l < NUM_LOAD_PORTS; l++) `DRIVE(ld_status[l], status_next[l]);
      `DRIVE(st_done, done_next);
      `DRIVE(order_viol, viol_next);
      for (int t = 0; t < NUM_THREADS; t++) begin
        `DRIVE(st_drained[t], drained_next[t]);
        `DRIVE(miss_pending[t], pending_next[t]);
        for (int i = 0; i < WIDTH; i++) slots[i] = '0;
        if (traffic && t < thread_count) begin
          `DRIVE(fe_count[t], TAKE_W'(fe[t].offer(slots)));
        end else begin
          `DRIVE(fe_count[t], '0);
        end
        for (int i = 0; i < WIDTH; i++) `DRIVE(fe_uop[t][i], slots[i]);
      end
    end
    if (in_reset && garbage_left > 0) begin
      drive_garbage();
      garbage_left--;
    end

    if (cycle >= watchdog) begin
      report_error($sformatf("watchdog expired after %0d cycles", cycle));
      report_counters();
      $finish;
    end
  end

  // CORNER ACCOUNTING
  // Counts the corners of the cycle that ends, then opens the heads of the next cycle to
  // injection.
  function automatic void count_corners();
    int a;
    int b;
    if (forced_double == 2'b11) begin
      forced_doubles++;
      a = iss[PORT_ALU0].tid;
      b = iss[PORT_ALU2].tid;
      for (int c = 0; c < NUM_THREADS; c++) begin
        if (c != a && c != b && inject_at[c] == cycle - 2) begin
          forced_triples++;
          break;
        end
      end
    end
    forced_overtakes += forced_overtake[0] + forced_overtake[1];
    if (inject_port >= 0) begin
      injections++;
      inject_at[iss[inject_port].tid] = cycle;
      sb.injected[iss[inject_port].tid].push_back(iss[inject_port].pc);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_pc[t] = (t < thread_count) ? sb.reference[t].pc : '0;
      inject_open[t] = inject_faults && traffic && t < thread_count && !sb.done[t] &&
                       cycle + 1 >= inject_at[t] + INJECT_GAP;
    end
  endfunction

  // RESULTS
  function automatic void report_counters();
    longint cycles;
    cycles = cycle - start_cycle;
    if (cycles <= 0) cycles = 1;
    $display("counters: %0d cycles, %0d renamed (%0.3f per cycle), %0d committed (%0.3f per cycle)",
             cycles, renamed, real'(renamed) / real'(cycles), committed,
             real'(committed) / real'(cycles));
    $display("counters: %0d cycles took six micro-ops", full_take_cycles);
    $display("counters: %0d replays, %0d outside a missing load's chain, %0d id mirror mismatches",
             tracker.replays, tracker.unexplained, tracker.mismatches);
    for (int t = 0; t < thread_count; t++) begin
      $display("thread %0d: %0d commits, %0d injected mispredicts, %0d on stale data, %0d recoveries, %0.2f mean and %0d max cycles from resolution to take",
               t, sb.commits[t], fe[t].injected, fe[t].stale_redirects, fe[t].recoveries,
               (fe[t].recoveries > 0) ? real'(fe[t].recovery_sum) / real'(fe[t].recoveries) : 0.0,
               fe[t].recovery_max);
    end
    if (irq_permille != 0) begin
      for (int t = 0; t < thread_count; t++) $display("thread %0d: %0d interrupts", t, sb.interrupts[t]);
    end
    if (sb.resume) begin
      for (int t = 0; t < thread_count; t++) $display("thread %0d: %0d exceptions resumed", t, sb.resumed[t]);
    end
    $display("lsu: %0d misses, %0d bank conflicts, %0d forwarded loads, %0d order violations",
             lsu.misses, lsu.bank_conflicts, lsu.forwards, lsu.violations);
    $display("lsu: released stores waiting through %0d thread flushes and %0d branch kills that they compare younger to",
             lsu.released_kill_all, lsu.released_kill_younger);
  endfunction

  function automatic int compare_memory(input int t);
    int differences;
    tb_memory engine_side;
    tb_memory model_side;
    engine_side = lsu.memory[t];
    model_side = sb.reference[t].dmem;
    differences = 0;
    foreach (model_side.words[index]) begin
      if (engine_side.read64(index << 3) !== model_side.words[index]) differences++;
    end
    foreach (engine_side.words[index]) begin
      if (!model_side.words.exists(index) && engine_side.words[index] !== 64'h0) differences++;
    end
    return differences;
  endfunction

  function automatic real plusarg_real(input string name, input real fallback);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return fallback;
  endfunction

  // COUNTER REGISTERS
  function automatic string thread_counter_name(input int index);
    case (index)
      0: return "RENAMED";
      1: return "ISSUED";
      2: return "COMMITTED";
      3: return "REPLAY_MISS";
      default: return "REPLAY_BANK";
    endcase
  endfunction

  function automatic string stall_name(input int cause);
    case (cause)
      0: return "STALL_RECOVERY";
      1: return "STALL_DRAIN";
      2: return "STALL_ROB";
      3: return "STALL_LQ";
      4: return "STALL_SQ";
      5: return "STALL_IQ";
      6: return "STALL_INT_REG";
      7: return "STALL_FP_REG";
      8: return "STALL_CKPT";
      9: return "STALL_GATED";
      default: return "STALL_ARB";
    endcase
  endfunction

  function automatic longint port_count(input int index, input int t);
    case (index)
      0: return perf.taken[t];
      1: return perf.issued[t];
      2: return perf.committed[t];
      3: return perf.miss_status[t];
      default: return perf.bank_status[t];
    endcase
  endfunction

  // A register read whose access phase is in cycle X may count up to X - 2 or up to X - 1
  function automatic void compare_running(input string name, input longint value, input int kind,
                                          input longint read_cycle);
    longint earlier;
    longint now;
    earlier = perf.count_at(kind, read_cycle - 2);
    now = perf.count_at(kind, read_cycle - 1);
    $display("perf: %-18s %12d %12d", name, value, now);
    if (value != (earlier & 64'hFFFF_FFFF) && value != (now & 64'hFFFF_FFFF)) begin
      report_error($sformatf("%s reads %0d in cycle %0d, the ports give %0d or %0d", name, value,
                             read_cycle, earlier, now));
    end
  endfunction

  task automatic read_counters();
    logic [31:0] value;
    logic [31:0] high;
    logic [31:0] thread_value[NUM_THREADS][5];
    logic [31:0] stall_value[NUM_THREADS][NUM_STALL_CAUSES];
    logic [31:0] used;
    logic [31:0] horizontal;
    logic [31:0] vertical;
    longint stall_sum;
    longint read_cycle;
    longint horizontal_cycle;
    longint vertical_cycle;
    string line;

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < 5; i++) begin
        apb_read(REG_THREAD + THREAD_STRIDE * t + 12'(4 * i), thread_value[t][i]);
      end
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        apb_read(REG_THREAD + THREAD_STRIDE * t + REG_STALL + 12'(4 * c), stall_value[t][c]);
      end
    end

    $display("perf: mode %s, policy %s, counters from cycle %0d", mode_name, policy_name, perf.counting_from);
    line = "perf: register          ";
    for (int t = 0; t < NUM_THREADS; t++) line = {line, $sformatf("    thread %0d", t)};
    $display("%s", line);
    for (int i = 0; i < 5; i++) begin
      line = $sformatf("perf: %-18s", thread_counter_name(i));
      for (int t = 0; t < NUM_THREADS; t++) line = {line, $sformatf(" %11d", thread_value[t][i])};
      $display("%s", line);
      line = $sformatf("perf:   %-16s", (i < 3) ? "at the ports" : (i == 3) ? "miss status" : "bank status");
      for (int t = 0; t < NUM_THREADS; t++) line = {line, $sformatf(" %11d", port_count(i, t))};
      $display("%s", line);
    end
    for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
      line = $sformatf("perf: %-18s", stall_name(c));
      for (int t = 0; t < NUM_THREADS; t++) line = {line, $sformatf(" %11d", stall_value[t][c])};
      $display("%s", line);
    end
    line = "perf:   offered, not all ";
    for (int t = 0; t < NUM_THREADS; t++) line = {line, $sformatf(" %11d", perf.short_offer[t])};
    $display("%s", line);

    // Thread checks
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < 3; i++) begin
        if (thread_value[t][i] != 32'(port_count(i, t))) begin
          report_error($sformatf("thread %0d: %s reads %0d, the ports give %0d", t, thread_counter_name(i),
                                 thread_value[t][i], port_count(i, t)));
        end
      end
      if (thread_value[t][3] > port_count(3, t) || thread_value[t][4] > port_count(4, t)) begin
        report_error($sformatf("thread %0d: more replays counted than miss or bank status", t));
      end
      stall_sum = 0;
      for (int c = 0; c < NUM_STALL_CAUSES; c++) stall_sum += stall_value[t][c];
      if (stall_sum > perf.short_offer[t]) begin
        report_error($sformatf("thread %0d: %0d stall cycles counted, only %0d cycles with micro-ops left over",
                               t, stall_sum, perf.short_offer[t]));
      end
      if (policy != POLICY_ICOUNT_GATE && stall_value[t][STALL_GATED] != 0) begin
        report_error($sformatf("thread %0d: gated stalls outside the gating policy", t));
      end
    end

    // Engine counters, compared once the monitor has seen the read cycles
    apb_read(REG_CYCLES_LO, value);
    read_cycle = apb_cycle;
    apb_read(REG_CYCLES_HI, high);
    apb_read(REG_ISSUE_USED, used);
    apb_read(REG_HORIZONTAL, horizontal);
    horizontal_cycle = apb_cycle;
    apb_read(REG_VERTICAL, vertical);
    vertical_cycle = apb_cycle;
    repeat (2) @(posedge clk);
    $display("perf: register                 value        ports");
    compare_running("CYCLES", {high, value}, 0, read_cycle);
    $display("perf: %-18s %12d %12d", "ISSUE_USED", used, perf.issue_used);
    if (used != 32'(perf.issue_used)) report_error($sformatf("ISSUE_USED reads %0d, the ports give %0d", used, perf.issue_used));
    compare_running("HORIZONTAL_WASTE", horizontal, 1, horizontal_cycle);
    compare_running("VERTICAL_WASTE", vertical, 2, vertical_cycle);
  endtask

  // MODE SWITCH
  // A MODE write in mid-traffic, a second write refused during the drain, and no take from
  // the cycle after the write to the last busy STATUS read.
  // Polls STATUS until the drain of a MODE write ends, and checks that the
  // new mode is in force. last_busy is the last cycle that showed busy.
  task automatic wait_drain(input mode_e next, inout longint last_busy);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      apb_read(REG_STATUS, status);
      if (status[0] === 1'b1) last_busy = apb_cycle;
      polls++;
    end while (status[0] !== 1'b0 && polls < DRAIN_TIMEOUT);
    if (status[0] !== 1'b0 || status[2:1] !== next) begin
      report_error($sformatf("STATUS %h after the drain: busy or mode %0d not in force", status, next));
    end
  endtask

  task automatic switch_mode(input mode_e next);
    logic [31:0] rdata;
    logic [31:0] status;
    logic error;
    longint write_cycle;
    longint last_busy;
    longint takes;

    apb_write(REG_MODE, 32'(next));
    write_cycle = apb_cycle;
    apb_access(1'b1, REG_MODE, 32'(mode), rdata, error);
    if (error !== 1'b1) report_error("MODE write during a drain completed without pslverr");
    apb_read(REG_STATUS, status);
    if (status[0] !== 1'b1) report_error($sformatf("STATUS %h in cycle %0d, busy expected during the drain", status, apb_cycle));
    last_busy = apb_cycle;
    apb_read(REG_MODE, rdata);
    if (rdata[1:0] !== next) report_error($sformatf("MODE reads %h after a refused write, %0d expected", rdata, next));
    wait_drain(next, last_busy);
    repeat (2) @(posedge clk);
    takes = 0;
    for (longint c = write_cycle + 1; c <= last_busy; c++) begin
      if (perf.take_sum_at.exists(c)) takes += perf.take_sum_at[c];
    end
    $display("switch: mode %0d written in cycle %0d, busy seen until cycle %0d, %0d micro-ops taken meanwhile",
             next, write_cycle, last_busy, takes);
    if (takes != 0) report_error($sformatf("%0d micro-ops taken during the drain", takes));
    tracker.set_mode(next);
    perf.active = '0;
    for (int t = 0; t < NUM_THREADS; t++) perf.active[t] = mode_active(next)[t] && t < thread_count;
    mode = next;
  endtask

  // REGISTER BLOCK
  task automatic expect_error(input logic write, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb_access(write, addr, data, rdata, error);
    if (error !== 1'b1) report_error($sformatf("APB %s of %h: no pslverr", write ? "write" : "read", addr));
    if (rdata !== 32'h0) report_error($sformatf("APB %s of %h: prdata %h with pslverr", write ? "write" : "read", addr, rdata));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    if (rdata !== expected) report_error($sformatf("register %h reads %h, %h expected", addr, rdata, expected));
  endtask

  task automatic apb_checks();
    logic [31:0] rdata;
    logic [31:0] status;
    logic error;
    longint write_cycle;
    logic [11:0] unmapped[$];
    logic [11:0] read_only[$];
    logic [31:0] cap_reset[7];

    // Reset values
    cap_reset = '{192, 128, 32, 32, 40, 32, 32};
    expect_read(REG_ID, ID_VALUE);
    expect_read(REG_CONFIG, 32'h0100_2064);
    expect_read(REG_MODE, 32'h0);
    expect_read(REG_POLICY, 32'h0);
    expect_read(REG_COUNTER_CTRL, 32'h0);
    for (int i = 0; i < 7; i++) expect_read(REG_CAP_INT + 12'(4 * i), cap_reset[i]);
    apb_read(REG_STATUS, status);
    if (status[0] !== 1'b0 || status[2:1] !== 2'd0 || status[8] !== 1'b1) begin
      report_error($sformatf("STATUS %h after reset: busy, mode or idle wrong", status));
    end

    // Caps, fields and the bits outside them
    apb_write(REG_CAP_INT, 32'hFFFF_FC00 | 32'd100);
    expect_read(REG_CAP_INT, 32'd100);
    apb_write(REG_CAP_INT + 12'h18, 32'hFFFF_FFC0 | 32'd7);
    expect_read(REG_CAP_INT + 12'h18, 32'd7);
    for (int i = 0; i < 7; i++) apb_write(REG_CAP_INT + 12'(4 * i), cap_reset[i]);
    for (int i = 0; i < 7; i++) expect_read(REG_CAP_INT + 12'(4 * i), cap_reset[i]);
    apb_write(REG_POLICY, 32'hFFFF_FFF1);
    expect_read(REG_POLICY, 32'h1);

    // Refused transfers, nothing changes
    unmapped = '{12'h018, 12'h01C, 12'h03C, 12'h040, 12'h0FC, 12'h114, 12'h1FC, 12'h214, 12'h21C,
                 12'h24C, 12'h27C, 12'h400, 12'hFFC, 12'h002, 12'h009, 12'h101, 12'h203, 12'h222};
    foreach (unmapped[i]) begin
      expect_error(1'b0, unmapped[i], '0);
      expect_error(1'b1, unmapped[i], 32'h1);
    end
    read_only = '{REG_ID, REG_CONFIG, REG_STATUS, REG_CYCLES_LO, REG_CYCLES_HI, REG_ISSUE_USED,
                  REG_HORIZONTAL, REG_VERTICAL, 12'h200, 12'h204, 12'h208, 12'h20C, 12'h210, 12'h220,
                  12'h248, 12'h380, 12'h3C8};
    foreach (read_only[i]) expect_error(1'b1, read_only[i], 32'h2);
    expect_read(REG_ID, ID_VALUE);
    expect_read(REG_CONFIG, 32'h0100_2064);
    expect_error(1'b1, REG_MODE, 32'h3);
    expect_error(1'b1, REG_MODE, 32'hFFFF_FFFF);
    expect_error(1'b1, REG_POLICY, 32'h3);
    expect_error(1'b1, REG_POLICY, 32'h7);
    expect_read(REG_MODE, 32'h0);
    expect_read(REG_POLICY, 32'h1);
    apb_write(REG_POLICY, 32'h0);

    // Drain of an idle engine: busy from W+1 and clear from W+7
    apb_write(REG_MODE, 32'h0);
    write_cycle = apb_cycle;
    apb_read(REG_STATUS, status);
    if (status[0] !== 1'b1) report_error($sformatf("STATUS %h in cycle W+%0d, busy expected", status, apb_cycle - write_cycle));
    apb_access(1'b1, REG_MODE, 32'h2, rdata, error);
    if (error !== 1'b1) report_error($sformatf("MODE write in cycle W+%0d of a drain: no pslverr", apb_cycle - write_cycle));
    apb_read(REG_STATUS, status);
    if (status[0] !== 1'b1) report_error($sformatf("STATUS %h in cycle W+%0d, busy expected", status, apb_cycle - write_cycle));
    apb_read(REG_STATUS, status);
    if (status[0] !== 1'b0 || status[2:1] !== 2'd0) begin
      report_error($sformatf("STATUS %h in cycle W+%0d, idle engine still busy", status, apb_cycle - write_cycle));
    end
    expect_read(REG_MODE, 32'h0);
  endtask

  // MODE WRITES WHILE EVERY THREAD OFFERS
  // With +MODE_STEPS (thread counts, such as 4,1,2,4) the modes are written in turn while all
  // four front ends offer. The first write completes +EARLY_OFFSET cycles into the first offers
  // after reset, from +MODE_START, and the others +SWITCH_HOLD cycles apart in mid-traffic.
  // Takes before the write's access cycle W belong to the old mode and those after it to the
  // new one. The drain empties every queue before the switch, so a commit is of the new mode
  // once a take after W was seen in an earlier cycle. Each commit must name an index in its
  // thread's queue of that mode.
  logic offers_monitor = 1'b0;
  mode_e offers_mode;  // mode of takes up to next_from - 1
  mode_e offers_next;
  longint offers_next_from = 64'h7FFF_FFFF_FFFF_FFFF;
  logic offers_new_taken = 1'b0;
  longint offers_faults = 0;
  longint offers_commits_checked = 0;
  int unsigned offers_takes_at[longint];
  logic [NUM_THREADS-1:0] offers_at[longint];

  function automatic logic thread_in_mode(input mode_e m, input int t);
    return t < ((m == MODE_SMT4) ? 4 : (m == MODE_SMT2) ? 2 : 1);
  endfunction

  function automatic void offers_fault(input string reason);
    offers_faults++;
    if (offers_faults <= 8) report_error(reason);
  endfunction

  always @(posedge clk) begin
    mode_e take_mode;
    mode_e commit_mode;
    int unsigned queue;
    int unsigned index;
    int unsigned takes;
    if (offers_monitor && rst_n === 1'b1) begin
      take_mode = (cycle >= offers_next_from) ? offers_next : offers_mode;
      commit_mode = offers_new_taken ? offers_next : offers_mode;
      takes = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        offers_at[cycle][t] = (fe_count[t] != 0);
        takes += fe_take[t];
        if (fe_take[t] != 0 && !thread_in_mode(take_mode, t)) begin
          offers_fault($sformatf("cycle %0d: thread %0d taken, not active with %0d threads", cycle, t, 1 << mode_shift(take_mode)));
        end
      end
      offers_takes_at[cycle] = takes;
      queue = ROB_ENTRIES >> mode_shift(commit_mode);
      for (int i = 0; i < WIDTH; i++) begin
        if (cm[i].valid !== 1'b1) continue;
        offers_commits_checked++;
        index = cm[i].rob[ROB_IDX_W-1:0];
        if (!thread_in_mode(commit_mode, cm[i].tid) || index < cm[i].tid * queue || index >= (cm[i].tid + 1) * queue) begin
          offers_fault($sformatf("cycle %0d: thread %0d commits reorder buffer index %0d, outside its queue of %0d entries with %0d threads",
                                 cycle, cm[i].tid, index, queue, 1 << mode_shift(commit_mode)));
        end
      end
      if (cycle >= offers_next_from && takes != 0) offers_new_taken = 1'b1;
    end
  end

  function automatic mode_e mode_of_count(input int count);
    return (count == 4) ? MODE_SMT4 : (count == 2) ? MODE_SMT2 : MODE_SMT1;
  endfunction

  // A MODE write, a refused write during its drain, and the mode in force once busy clears.
  // The takes around it are judged at the end, so that the next write can follow at once.
  longint switch_write[$];
  longint switch_busy[$];
  int switch_from[$];
  int switch_to[$];

  task automatic offers_switch(input mode_e next);
    logic [31:0] rdata;
    logic error;
    longint write_cycle;
    longint last_busy;
    mode_e previous;
    previous = mode;
    offers_next = next;
    offers_new_taken = 1'b0;
    apb_write(REG_MODE, 32'(next));
    write_cycle = apb_cycle;
    offers_next_from = write_cycle + 1;
    apb_access(1'b1, REG_MODE, 32'(previous), rdata, error);
    if (error !== 1'b1) report_error("MODE write during a drain completed without pslverr");
    last_busy = write_cycle;
    wait_drain(next, last_busy);
    tracker.set_mode(next);
    perf.active = '0;
    for (int t = 0; t < NUM_THREADS; t++) perf.active[t] = thread_in_mode(next, t) && t < thread_count;
    mode = next;
    offers_mode = next;
    offers_next_from = 64'h7FFF_FFFF_FFFF_FFFF;
    offers_new_taken = 1'b0;
    switch_write.push_back(write_cycle);
    switch_busy.push_back(last_busy);
    switch_from.push_back(1 << mode_shift(previous));
    switch_to.push_back(1 << mode_shift(next));
  endtask

  // Offers of each write cycle, what was taken in it, and nothing taken in the drain
  task automatic offers_report();
    longint takes;
    longint first_take;
    int unsigned chained_takes;
    chained_takes = 0;
    repeat (8) @(posedge clk);
    foreach (switch_write[i]) begin
      takes = 0;
      first_take = -1;
      for (longint c = switch_write[i] + 1; c <= switch_busy[i]; c++) takes += offers_takes_at[c];
      for (longint c = switch_busy[i] + 1; c <= cycle - 2 && first_take < 0; c++) if (offers_takes_at[c] != 0) first_take = c;
      $display("offers: %0d to %0d threads %s, written in cycle %0d with offers from threads %b and %0d micro-ops taken in it, busy seen until cycle %0d, first take in cycle %0d, %0d taken in the drain",
               switch_from[i], switch_to[i],
               (i == 0) ? "in the first cycles of offers" : (switch_hold == 0) ? "right after the drain before" : "in mid-traffic",
               switch_write[i],
               offers_at[switch_write[i]], offers_takes_at[switch_write[i]], switch_busy[i], first_take, takes);
      if (takes != 0) report_error($sformatf("%0d micro-ops taken during the drain of the write in cycle %0d", takes, switch_write[i]));
      if (offers_at[switch_write[i]] !== '1) report_error($sformatf("not every thread offered in the write cycle %0d", switch_write[i]));
      if (i == 0 && offers_takes_at[switch_write[i]] == 0) report_error("nothing taken in the cycle of the first MODE write");
      if (i > 0 && offers_takes_at[switch_write[i]] != 0) chained_takes++;
    end
    if (switch_hold == 0 && switch_write.size() > 1 && chained_takes == 0) begin
      report_error("no MODE write right after a drain met a take in its access cycle");
    end
  endtask

  // With +SWITCH_HOLD=0 each write follows the STATUS read that ends the drain before it, so
  // that its access cycle meets the first takes into empty queues.
  task automatic mode_offers();
    string text;
    string start_name;
    int steps[$];
    int value;
    mode_e target;

    if (!$value$plusargs("MODE_STEPS=%s", text)) text = "";
    value = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] >= "0" && text[i] <= "9") begin
        value = value * 10 + (text[i] - "0");
      end else if (value != 0) begin
        steps.push_back(value);
        value = 0;
      end
    end
    if (steps.size() == 0 || mode_of_count(steps[$]) != mode) begin
      report_error($sformatf("+MODE_STEPS=%s must end in the mode of +MODE", text));
      return;
    end
    target = mode;
    if (!$value$plusargs("MODE_START=%s", start_name)) start_name = "smt1";
    mode = (start_name == "smt4") ? MODE_SMT4 : (start_name == "smt2") ? MODE_SMT2 : MODE_SMT1;
    tracker.check_ids = 1'b0;

    // From reset the engine is in one-thread mode, so only the policy is written then
    if (mode != MODE_SMT1) begin
      configure();
    end else begin
      apb_write(REG_POLICY, 32'(policy));
      tracker.set_mode(mode);
    end
    perf.active = '0;
    for (int t = 0; t < NUM_THREADS; t++) perf.active[t] = thread_in_mode(mode, t) && t < thread_count;
    offers_mode = mode;
    offers_monitor = 1'b1;

    // First write in the first cycles of offers, while every reorder buffer queue is empty
    @(posedge clk);
    traffic <= 1'b1;
    repeat (plusarg_int("EARLY_OFFSET", 0)) @(posedge clk);
    foreach (steps[i]) begin
      if (i > 0) repeat (switch_hold) @(posedge clk);
      offers_switch(mode_of_count(steps[i]));
    end
    offers_report();
    mode = target;
  endtask

  task automatic finish_offers();
    if (!offers_monitor) return;
    $display("events: %0d commits checked against their thread's queue in the mode of their take, %0d outside it or from an inactive thread",
             offers_commits_checked, offers_faults);
    if (offers_commits_checked == 0) report_error("no commit checked against the queues of its mode");
  endtask

  // APB ACROSS RESET
  // With +APB_RESET_CHECKS the register block is read and written around resets before
  // traffic starts, and a monitor checks that the bus keeps every transfer until pready.
  // Data and pslverr are judged only in the cycle with pready, so any number of wait states
  // passes.
  logic apb_monitor = 1'b0;
  longint apb_wait_states = 0;
  longint apb_completions = 0;
  longint apb_back_to_back = 0;
  longint apb_bus_faults = 0;
  longint apb_reset_transfers = 0;  // completed in the first cycle after a reset, or later with waits
  logic bus_open = 1'b0;  // a transfer is on the bus and has not completed
  logic bus_done_last = 1'b0;  // a transfer completed at the end of the previous cycle
  logic [APB_ADDR_W-1:0] bus_addr;
  logic bus_write;
  logic [APB_DATA_W-1:0] bus_wdata;
  longint normal_cycles = 0;  // cycles since the last reset
  longint quiet_cycles = 0;  // of them, cycles that issued nothing
  longint cycles_through[longint];
  longint quiet_through[longint];
  logic [31:0] model_caps[7];
  logic [1:0] model_mode;
  logic [1:0] model_policy;

  function automatic void bus_fault(input string reason);
    apb_bus_faults++;
    if (apb_bus_faults <= 8) report_error(reason);
  endfunction

  always @(posedge clk) begin
    logic issued;
    issued = 1'b0;
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) if (iss[p].valid === 1'b1) issued = 1'b1;
    if (rst_n !== 1'b1) begin
      normal_cycles = 0;
      quiet_cycles = 0;
    end else begin
      normal_cycles++;
      if (!issued) quiet_cycles++;
    end
    if (apb_monitor) begin
      if (rst_n !== 1'b1 && pready !== 1'b0) bus_fault($sformatf("cycle %0d: pready high in a reset cycle", cycle));
      cycles_through[cycle] = normal_cycles;
      quiet_through[cycle] = quiet_cycles;

      // The master holds a transfer, unchanged, from its setup to the cycle with pready
      if (bus_open && (psel !== 1'b1 || penable !== 1'b1 || paddr !== bus_addr || pwrite !== bus_write ||
                       (bus_write && pwdata !== bus_wdata))) begin
        bus_fault($sformatf("cycle %0d: the APB master dropped or changed a transfer of %h before pready", cycle, bus_addr));
      end
      if (!bus_open && psel === 1'b1 && penable === 1'b1) begin
        bus_fault($sformatf("cycle %0d: APB access phase of %h without a setup phase", cycle, paddr));
      end
      if (!bus_open && psel === 1'b1 && penable === 1'b0 && bus_done_last) apb_back_to_back++;
      bus_done_last = 1'b0;
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && rst_n === 1'b1) begin
        apb_completions++;
        bus_open = 1'b0;
        bus_done_last = 1'b1;
      end else if (psel === 1'b1) begin
        if (penable === 1'b1 && pready !== 1'b1 && rst_n === 1'b1) apb_wait_states++;
        bus_open = 1'b1;
        bus_addr = paddr;
        bus_write = pwrite;
        bus_wdata = pwdata;
      end
    end
  end

  function automatic void model_reset();
    model_caps = '{192, 128, 32, 32, 40, 32, 32};
    model_mode = 2'd0;
    model_policy = 2'd0;
  endfunction

  int unsigned apb_wait_cycles;  // wait states of the last checked transfer

  // Counter registers of the block, by offset, that count nothing before traffic
  function automatic logic silent_counter(input logic [11:0] addr);
    if (addr == REG_ISSUE_USED || addr == REG_HORIZONTAL) return 1'b1;
    if (addr < REG_THREAD || addr >= REG_THREAD + THREAD_STRIDE * NUM_THREADS) return 1'b0;
    return (addr[6:0] <= 7'h10) || (addr[6:0] >= 7'h20 && addr[6:0] < 7'h20 + 7'(4 * NUM_STALL_CAUSES));
  endfunction

  // Expected answer to a transfer of an idle engine in one-thread mode that has had no traffic
  // since its last reset. A read that completes in cycle X holds the counts up to X-2, and X is
  // the cycle after the setup cycle (or the last reset cycle) plus the wait states seen.
  function automatic void expected_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                                            input longint decode_cycle, output logic error,
                                            output logic [31:0] value);
    longint counted;
    longint quiet;
    longint through;
    through = decode_cycle - 1 + apb_wait_cycles;
    counted = cycles_through.exists(through) ? cycles_through[through] : 0;
    quiet = quiet_through.exists(through) ? quiet_through[through] : 0;
    error = 1'b0;
    value = '0;
    if (addr[1:0] != 2'b00) begin
      error = 1'b1;
    end else if (addr >= REG_CAP_INT && addr <= REG_CAP_CKPT) begin
      value = model_caps[(addr - REG_CAP_INT) >> 2];
    end else if (write) begin
      case (addr)
        REG_MODE: error = (data[1:0] == 2'd3);
        REG_POLICY: error = (data[1:0] == 2'd3);
        REG_COUNTER_CTRL: error = 1'b0;
        default: error = 1'b1;
      endcase
    end else begin
      case (addr)
        REG_ID: value = ID_VALUE;
        REG_CONFIG: value = 32'h0100_2064;
        REG_MODE: value = 32'(model_mode);
        REG_POLICY: value = 32'(model_policy);
        REG_STATUS: value = 32'h0000_0110;  // idle, one active thread, one-thread mode, not busy
        REG_COUNTER_CTRL: value = '0;
        REG_CYCLES_LO: value = counted[31:0];
        REG_CYCLES_HI: value = '0;
        REG_VERTICAL: value = quiet[31:0];
        default: begin
          if (silent_counter(addr)) value = '0;
          else error = 1'b1;
        end
      endcase
    end
    if (error) value = '0;
  endfunction

  // Writes that complete change the model as the block must
  function automatic void model_write(input logic [11:0] addr, input logic [31:0] data);
    if (addr >= REG_CAP_INT && addr <= REG_CAP_CKPT && addr[1:0] == 2'b00) begin
      model_caps[(addr - REG_CAP_INT) >> 2] = (addr == REG_CAP_INT || addr == REG_CAP_FP) ? {22'd0, data[9:0]} : {26'd0, data[5:0]};
    end
    if (addr == REG_POLICY) model_policy = data[1:0];
    if (addr == REG_MODE) model_mode = data[1:0];
  endfunction

  // Waits in the access phase until pready, then samples prdata and pslverr
  task automatic apb_complete(input logic [11:0] addr, output logic [31:0] rdata, output logic error);
    int unsigned wait_cycles;
    @(posedge clk);
    wait_cycles = 0;
    while (pready !== 1'b1 && wait_cycles < APB_TIMEOUT) begin
      @(posedge clk);
      wait_cycles++;
    end
    apb_wait_cycles = wait_cycles;
    if (pready !== 1'b1) report_error($sformatf("cycle %0d: APB transfer of %h never completed", cycle, addr));
    rdata = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic judge_transfer(input string when, input logic write, input logic [11:0] addr, input logic [31:0] data,
                                input longint decode_cycle, input logic [31:0] rdata, input logic error);
    logic error_expected;
    logic [31:0] value;
    expected_transfer(write, addr, data, decode_cycle, error_expected, value);
    if (error !== error_expected) begin
      report_error($sformatf("%s: APB %s of %h: pslverr %b, %b expected", when, write ? "write" : "read", addr, error, error_expected));
    end else if ((!write || error) && rdata !== value) begin
      report_error($sformatf("%s: APB %s of %h: prdata %h, %h expected (decoded in cycle %0d)", when, write ? "write" : "read",
                             addr, rdata, value, decode_cycle));
    end
    if (write && !error_expected) model_write(addr, data);
  endtask

  // One transfer right behind the one before, set up at a falling edge as apb_access does
  task automatic checked_transfer(input string when, input logic write, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    longint setup_cycle;
    @(negedge clk);
    setup_cycle = cycle;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    apb_complete(addr, rdata, error);
    judge_transfer(when, write, addr, data, setup_cycle, rdata, error);
  endtask

  // Setup phase in the last cycle of a reset, access phase from the first cycle after it
  task automatic setup_in_reset(input int unsigned cycles, input logic write, input logic [11:0] addr,
                                input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    longint last_reset;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    last_reset = cycle + 1;
    @(posedge clk);
    release_reset();
    penable <= 1'b1;
    model_reset();
    apb_complete(addr, rdata, error);
    apb_reset_transfers++;
    judge_transfer($sformatf("setup in the last cycle of a %0d-cycle reset", cycles), write, addr, data, last_reset,
                   rdata, error);
  endtask

  // A transfer held through a reset, which starts in its setup cycle or in its access phase
  task automatic held_through_reset(input int unsigned cycles, input logic from_setup, input logic write,
                                    input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    longint last_reset;
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    if (from_setup) rst_n <= 1'b0;
    last_reset = cycle + cycles - 1;
    @(posedge clk);
    penable <= 1'b1;
    if (!from_setup) begin
      rst_n <= 1'b0;
      last_reset++;
    end
    repeat (from_setup ? cycles - 1 : cycles) @(posedge clk);
    release_reset();
    model_reset();
    apb_complete(addr, rdata, error);
    apb_reset_transfers++;
    judge_transfer($sformatf("held through a %0d-cycle reset from its %s phase", cycles, from_setup ? "setup" : "access"),
                   write, addr, data, last_reset, rdata, error);
  endtask

  // Every word of the map and some past it
  task automatic sweep_registers(input string when);
    logic [11:0] beyond[$];
    for (int a = 0; a < 12'h400; a += 4) checked_transfer(when, 1'b0, 12'(a), '0);
    beyond = '{12'h400, 12'h47C, 12'h480, 12'h800, 12'hFFC, 12'h001, 12'h00A, 12'h103, 12'h202, 12'h3C9};
    foreach (beyond[i]) checked_transfer(when, 1'b0, beyond[i], '0);
  endtask

  // Values that differ from the reset values, so that a stale decode shows
  task automatic dirty_registers();
    checked_transfer("before a reset", 1'b1, REG_CAP_INT, 32'd77);
    checked_transfer("before a reset", 1'b1, REG_POLICY, 32'd2);
    checked_transfer("before a reset", 1'b1, REG_CAP_CKPT, 32'd9);
  endtask

  task automatic apb_reset_checks();
    logic [11:0] targets[$];
    logic [11:0] read_only[$];
    @(negedge clk);
    apb_monitor = 1'b1;
    model_reset();

    // Every register and counter after the power-up reset
    sweep_registers("after reset");

    // Back-to-back transfers, each read right behind the write to its register
    checked_transfer("back to back", 1'b1, REG_CAP_INT, 32'hFFFF_FC00 | 32'd77);
    checked_transfer("back to back", 1'b0, REG_CAP_INT, '0);
    checked_transfer("back to back", 1'b1, REG_CAP_FP, 32'd60);
    checked_transfer("back to back", 1'b0, REG_CAP_FP, '0);
    checked_transfer("back to back", 1'b1, REG_POLICY, 32'hFFFF_FFF2);
    checked_transfer("back to back", 1'b0, REG_POLICY, '0);
    checked_transfer("back to back", 1'b1, REG_POLICY, 32'h3);
    checked_transfer("back to back", 1'b0, REG_POLICY, '0);
    checked_transfer("back to back", 1'b1, REG_MODE, 32'h3);
    checked_transfer("back to back", 1'b0, REG_MODE, '0);
    checked_transfer("back to back", 1'b0, 12'h214, '0);
    checked_transfer("back to back", 1'b0, REG_ID, '0);
    checked_transfer("back to back", 1'b1, REG_ID, 32'h1);
    checked_transfer("back to back", 1'b0, REG_CYCLES_LO, '0);
    checked_transfer("back to back", 1'b0, REG_CYCLES_HI, '0);
    checked_transfer("back to back", 1'b0, REG_VERTICAL, '0);
    checked_transfer("back to back", 1'b1, REG_COUNTER_CTRL, 32'h0);
    checked_transfer("back to back", 1'b0, REG_COUNTER_CTRL, '0);
    checked_transfer("back to back", 1'b1, REG_CAP_IQ_A, 32'hFFFF_FFD4);
    checked_transfer("back to back", 1'b0, REG_CAP_IQ_A, '0);

    // Setup phase in the last reset cycle. A one-cycle reset leaves out the counters, whose
    // registers are cleared only at the end of that cycle.
    targets = '{REG_CAP_INT, REG_POLICY, REG_CAP_CKPT, REG_STATUS, REG_MODE, REG_ID, REG_CONFIG, 12'h018, 12'h404, 12'h002,
                REG_CYCLES_LO, REG_CYCLES_HI, REG_VERTICAL, REG_ISSUE_USED, 12'h288, 12'h3C8};
    for (int cycles = 1; cycles <= 3; cycles++) begin
      foreach (targets[i]) begin
        if (cycles == 1 && (targets[i] >= REG_CYCLES_LO && targets[i] <= REG_VERTICAL || targets[i] >= REG_THREAD)) continue;
        dirty_registers();
        setup_in_reset(cycles, 1'b0, targets[i], '0);
      end
      read_only = '{REG_ID, REG_STATUS, REG_CYCLES_LO, 12'h208};
      foreach (read_only[i]) begin
        dirty_registers();
        setup_in_reset(cycles, 1'b1, read_only[i], 32'h5);
      end
      dirty_registers();
      setup_in_reset(cycles, 1'b1, REG_MODE, 32'h3);
      dirty_registers();
      setup_in_reset(cycles, 1'b1, 12'h01C, 32'h5);
      dirty_registers();
      setup_in_reset(cycles, 1'b1, REG_CAP_IQ_B, 32'd21);
      checked_transfer("after a write completed in the first cycle after reset", 1'b0, REG_CAP_IQ_B, '0);
      dirty_registers();
      setup_in_reset(cycles, 1'b1, REG_POLICY, 32'h1);
      checked_transfer("after a write completed in the first cycle after reset", 1'b0, REG_POLICY, '0);
    end

    // Transfers held through a reset
    for (int cycles = 1; cycles <= 3; cycles++) begin
      for (int from_setup = 0; from_setup < 2; from_setup++) begin
        dirty_registers();
        held_through_reset(cycles, from_setup[0], 1'b0, REG_CAP_INT, '0);
        dirty_registers();
        held_through_reset(cycles, from_setup[0], 1'b0, REG_POLICY, '0);
        dirty_registers();
        held_through_reset(cycles, from_setup[0], 1'b1, REG_CAP_IQ_MEM, 32'd17);
        checked_transfer("after a write held through reset", 1'b0, REG_CAP_IQ_MEM, '0);
        dirty_registers();
        held_through_reset(cycles, from_setup[0], 1'b1, REG_CONFIG, 32'd1);
        if (cycles > 1) begin
          held_through_reset(cycles, from_setup[0], 1'b0, REG_CYCLES_LO, '0);
          held_through_reset(cycles, from_setup[0], 1'b0, REG_VERTICAL, '0);
        end
      end
    end

    // Every register and counter again, then the reset values back for the test
    sweep_registers("after the resets");
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    release_reset();
    model_reset();
    sweep_registers("after a plain reset");
    $display("events: %0d APB transfers completed, %0d back to back, %0d completed after a reset they were set up or held in, %0d wait states, %0d bus faults",
             apb_completions, apb_back_to_back, apb_reset_transfers, apb_wait_states, apb_bus_faults);
    if (apb_back_to_back == 0 || apb_reset_transfers == 0) report_error("no back-to-back transfer or none across a reset");
  endtask

  // APB PORTS ACROSS RESET
  // With +APB_RESET_PORTS every cycle of the APB outputs is judged from the transfer on the bus:
  // pready and pslverr low in every reset cycle and in the decode cycle, pready exactly in the
  // cycle after the decode (two after it for a counter read) and pslverr never without pready.
  // The sequences hold reads of a counter, of MODE and of unmapped addresses across resets.
  logic apb_ports_on = 1'b0;
  logic port_decoded = 1'b0;
  logic port_after_reset = 1'b0;
  longint port_decode_cycle;
  logic [11:0] port_addr;
  logic port_write;
  longint port_reset_cycles = 0;
  longint port_first_decodes = 0;  // transfers decoded in the first cycle after a reset
  longint port_completions = 0;
  longint port_reset_prdata = 0;  // reset cycles with prdata other than zero
  longint port_masked = 0;  // transfers due to complete in a reset cycle
  int unsigned port_faults = 0;

  function automatic void port_fault(input string reason);
    report_capped(port_faults, reason);
  endfunction

  always @(posedge clk) begin
    longint due;
    if (apb_ports_on) begin
      if (pready !== 1'b1 && pslverr !== 1'b0) port_fault($sformatf("cycle %0d: pslverr %b without pready", cycle, pslverr));
      if (rst_n !== 1'b1) begin
        port_reset_cycles++;
        if (pready !== 1'b0 || pslverr !== 1'b0) begin
          port_fault($sformatf("cycle %0d: reset cycle with pready %b and pslverr %b", cycle, pready, pslverr));
        end
        if (prdata !== '0) port_reset_prdata++;
        if (port_decoded) begin
          due = port_decode_cycle + ((!port_write && port_addr >= 12'h100) ? 2 : 1);
          if (due == cycle) port_masked++;
        end
        port_decoded = 1'b0;
        port_after_reset = 1'b1;
      end else begin
        if (port_decoded) begin
          due = port_decode_cycle + ((!port_write && port_addr >= 12'h100) ? 2 : 1);
          if (cycle == due) begin
            if (pready !== 1'b1) port_fault($sformatf("cycle %0d: no pready for the transfer of %h decoded in cycle %0d", cycle, port_addr, port_decode_cycle));
            port_completions++;
            port_decoded = 1'b0;
          end else if (pready !== 1'b0 || pslverr !== 1'b0) begin
            port_fault($sformatf("cycle %0d: pready %b and pslverr %b for the transfer of %h decoded in cycle %0d",
                                 cycle, pready, pslverr, port_addr, port_decode_cycle));
          end
        end else if (psel === 1'b1) begin
          port_decoded = 1'b1;
          port_decode_cycle = cycle;
          port_addr = paddr;
          port_write = pwrite;
          if (port_after_reset) port_first_decodes++;
          if (pready !== 1'b0 || pslverr !== 1'b0) begin
            port_fault($sformatf("cycle %0d: pready %b and pslverr %b in the decode cycle of %h%s", cycle, pready, pslverr, paddr,
                                 port_after_reset ? ", the first after reset" : ""));
          end
        end
        if (port_decoded && psel !== 1'b1) port_decoded = 1'b0;
        port_after_reset = 1'b0;
      end
    end
  end

  // Read setup phase from now, access phase from the next rising edge
  task automatic read_setup(input logic [11:0] addr);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    @(posedge clk);
    penable <= 1'b1;
  endtask

  // Setup phase in the first cycle after a reset
  task automatic setup_after_reset(input int unsigned cycles, input logic [11:0] addr);
    logic [31:0] rdata;
    logic error;
    longint setup_cycle;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    model_reset();
    setup_cycle = cycle;
    read_setup(addr);
    apb_complete(addr, rdata, error);
    apb_reset_transfers++;
    judge_transfer($sformatf("set up in the first cycle after a %0d-cycle reset", cycles), 1'b0, addr, '0, setup_cycle,
                   rdata, error);
  endtask

  // A counter read whose reset starts in the cycle after its wait state, when it would complete
  task automatic reset_after_wait(input int unsigned cycles, input logic [11:0] addr);
    logic [31:0] rdata;
    logic error;
    longint last_reset;
    @(negedge clk);
    last_reset = cycle + 1 + cycles;
    read_setup(addr);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    release_reset();
    model_reset();
    apb_complete(addr, rdata, error);
    apb_reset_transfers++;
    judge_transfer($sformatf("read due in the first cycle of a %0d-cycle reset", cycles), 1'b0, addr, '0, last_reset,
                   rdata, error);
  endtask

  // MODE other than its reset value and counters running, so that a reset that leaks shows
  task automatic dirty_ports();
    checked_transfer("before a reset", 1'b1, REG_MODE, 32'h1);
    repeat (10) @(posedge clk);
    checked_transfer("before a reset", 1'b0, REG_MODE, '0);
  endtask

  task automatic apb_reset_ports();
    logic [11:0] targets[$];
    @(negedge clk);
    apb_monitor = 1'b1;
    apb_ports_on = 1'b1;
    model_reset();
    targets = '{REG_MODE, 12'h018, REG_CYCLES_LO, REG_THREAD + 12'h008, 12'h114, REG_VERTICAL};
    for (int cycles = 1; cycles <= 3; cycles++) begin
      foreach (targets[i]) begin
        dirty_ports();
        setup_in_reset(cycles, 1'b0, targets[i], '0);
        dirty_ports();
        setup_after_reset(cycles, targets[i]);
        dirty_ports();
        held_through_reset(cycles, 1'b1, 1'b0, targets[i], '0);
        dirty_ports();
        held_through_reset(cycles, 1'b0, 1'b0, targets[i], '0);
        if (targets[i] >= 12'h100) begin
          dirty_ports();
          reset_after_wait(cycles, targets[i]);
        end
      end
    end
    $display("events: %0d reset cycles judged at the APB ports, %0d with prdata other than zero, %0d transfers due in a reset cycle, %0d decoded in the first cycle after a reset, %0d completions, %0d faults",
             port_reset_cycles, port_reset_prdata, port_masked, port_first_decodes, port_completions, port_faults);
    if (port_masked == 0 || port_first_decodes == 0) report_error("no transfer due in a reset cycle or decoded right after one");
    apb_ports_on = 1'b0;
  endtask

  // TARGETS
  function automatic void require_count(input string name, input longint seen, input string what);
    int unsigned needed;
    needed = plusarg_int(name, 0);
    if (needed > 0 && seen < needed) report_error($sformatf("%0d %s seen, at least %0d required", seen, what, needed));
  endfunction

  function automatic void check_targets();
    real rate;
    real target;
    real share;
    longint worst;
    longint recoveries;

    if (rate_cycles > 0) begin
      rate = real'(perf.window_takes) / real'((perf.window_cycles > 0) ? perf.window_cycles : 1);
      share = perf.branch_share();
      target = plusarg_real("TARGET_RENAME", 0.0);
      $display("target: renamed %0.3f per cycle over %0d cycles from cycle %0d (target %0.2f), branch share %0.3f, best possible %0.3f",
               rate, perf.window_cycles, perf.window_first, target, share, ideal_take(share));
      if (perf.window_cycles != rate_cycles) begin
        report_error($sformatf("rename window of %0d cycles not reached", rate_cycles));
      end else if (perf.first_done >= 0 && perf.first_done <= perf.window_last) begin
        report_error($sformatf("a thread ended in cycle %0d, inside the rename window", perf.first_done));
      end else if (rate < target) begin
        report_error($sformatf("target missed: %0.3f micro-ops renamed per cycle, target %0.2f", rate, target));
      end
    end

    target = plusarg_real("TARGET_COMMIT", 0.0);
    if (target > 0.0) begin
      rate = real'(perf.all_running_commits) / real'((perf.all_running_cycles > 0) ? perf.all_running_cycles : 1);
      $display("target: committed %0.3f per cycle over %0d cycles with every thread running (target %0.2f)",
               rate, perf.all_running_cycles, target);
      if (rate < target) report_error($sformatf("target missed: %0.3f micro-ops committed per cycle, target %0.2f", rate, target));
    end

    if ($test$plusargs("TARGET_REPLAY")) begin
      $display("target: %0d replays, %0d outside a missing load's chain (target 0), %0d id mirror mismatches",
               tracker.replays, tracker.unexplained, tracker.mismatches);
      if (tracker.unexplained != 0) report_error($sformatf("target missed: %0d replays outside a missing load's chain", tracker.unexplained));
      if (tracker.mismatches != 0) report_error("replay accounting lost the reorder buffer ids");
    end

    if ($test$plusargs("TARGET_RECOVERY")) begin
      worst = 0;
      recoveries = 0;
      for (int t = 0; t < thread_count; t++) begin
        recoveries += fe[t].recoveries;
        if (fe[t].recovery_max > worst) worst = fe[t].recovery_max;
      end
      $display("target: %0d recoveries, first correct-path take at most %0d cycles after the resolution (target 2, renamed at R+3)",
               recoveries, worst);
      $display("target: %0d checks of other threads, at most %0d rename cycles lost (target 1), histogram %0d %0d %0d %0d",
               perf.loss_events, perf.loss_max, perf.loss_histogram[0], perf.loss_histogram[1],
               perf.loss_histogram[2], perf.loss_histogram[3]);
      if (recoveries == 0 || perf.loss_events == 0) report_error("no recovery measured");
      if (worst > 2) report_error($sformatf("target missed: correct path taken %0d cycles after a resolution", worst));
      if (perf.loss_max > 1) begin
        report_error($sformatf("target missed: thread %0d lost %0d rename cycles to the recovery resolved in cycle %0d",
                               perf.loss_worst_tid, perf.loss_max, perf.loss_worst_cycle));
      end
    end

    // Threads outside the bound ones of a limit scenario lose at most one rename cycle to each recovery
    if ($test$plusargs("TARGET_LOSS")) begin
      $display("target: %0d checks of other threads, at most %0d rename cycles lost (target 1), histogram %0d %0d %0d %0d",
               perf.loss_events, perf.loss_max, perf.loss_histogram[0], perf.loss_histogram[1],
               perf.loss_histogram[2], perf.loss_histogram[3]);
      if (perf.loss_max > 1) begin
        report_error($sformatf("target missed: thread %0d lost %0d rename cycles to the recovery resolved in cycle %0d",
                               perf.loss_worst_tid, perf.loss_max, perf.loss_worst_cycle));
      end
      if (perf.loss_events == 0 && $countones(plusarg_bound() & ((1 << thread_count) - 1)) < thread_count) begin
        report_error("no rename loss of another thread measured");
      end
    end

    target = plusarg_real("TARGET_GAP", 0.0);
    if (target > 0.0) begin
      for (int t = 0; t < thread_count; t++) begin
        $display("target: thread %0d went at most %0d cycles without a commit, up to cycle %0d (target below %0.0f)",
                 t, perf.max_gap[t], perf.max_gap_at[t], target);
        if (real'(perf.max_gap[t]) >= target) report_error($sformatf("target missed: thread %0d went %0d cycles without a commit", t, perf.max_gap[t]));
      end
    end

    if (check_recovery) begin
      $display("events: %0d cycles with two or more recoveries (%0d with an exception in another thread), %0d threads without slots two cycles later (first in cycle %0d), %0d restores overtaken by an older branch",
               perf.double_recoveries, perf.triple_events, perf.double_late, perf.double_late_cycle,
               perf.overtaken_restores);
      if (perf.double_late != 0) report_error("a thread of simultaneous recoveries got no slots two cycles after its resolution");
      if ($test$plusargs("REQUIRE_DOUBLE") && perf.double_recoveries == 0) report_error("no simultaneous recoveries seen");
      if ($test$plusargs("REQUIRE_TRIPLE") && perf.triple_events == 0) report_error("no two recoveries with an exception seen");
      if ($test$plusargs("REQUIRE_OVERTAKE") && perf.overtaken_restores == 0) report_error("no overtaken restore seen");
    end
    if (force_corners || inject_faults) begin
      $display("events: forced %0d double recoveries, %0d of them two cycles after a fault injected at the head of a third thread, %0d overtaking mispredicts; %0d faults injected",
               forced_doubles, forced_triples, forced_overtakes, injections);
      require_count("REQUIRE_FORCED_DOUBLE", forced_doubles, "forced double recoveries");
      require_count("REQUIRE_FORCED_TRIPLE", forced_triples, "forced double recoveries with a fault in a third thread");
      require_count("REQUIRE_FORCED_OVERTAKE", forced_overtakes, "forced overtaking mispredicts");
    end
    $display("events: %0d older micro-ops reported in their thread's kill cycle, %0d stores released in it (%0d of a refetch, %0d in one of the two cycles before a refetch)",
             sb.kill_reports.sum(), lsu.released_in_kill, lsu.released_in_refetch, lsu.released_near_refetch);
    $display("events: %0d trap cycles checked, %0d exact, %0d later than an exception result allows, %0d exceptions flushed in the cycle after a report, %0d interrupts with a report in their kill cycle and %0d in the cycle after one",
             sb.late_checks, sb.exact_traps, sb.delayed_traps, sb.flush_after_report, sb.irq_with_report, sb.irq_after_report);
    $display("events: %0d mispredict kills with a killed load issued in the cycle before, %0d killed destination tags given to a new micro-op within %0d cycles, %0d killed micro-ops issued",
             kills_seen.kills_with_loads, kills_seen.tag_reuses, REUSE_WINDOW, lsu.killed_issues);
    $display("events: %0d kills, %0d with a killed load issued in the cycle before, %0d with one due for select in the kill cycle (%0d loads), %0d with one due a cycle before it, %0d with one due two cycles before it",
             tracker.kills, tracker.kills_load_issued, tracker.kills_load_due[0], tracker.loads_due_in_kill,
             tracker.kills_load_due[1], tracker.kills_load_due[2]);
    $display("events: %0d killed destination tags given to a new micro-op within %0d cycles, %0d issues of no micro-op in flight, %0d commits of a value written by another micro-op",
             kills_seen.tag_reuses_soon, REUSE_SOON, tracker.stale_issues, sb.stale_values);
    if (tracker.measure_select) begin
      $display("events: %0d loads due for select by the issue timing of their producers, %0d issued two cycles later, %0d killed first",
               tracker.due_loads, tracker.due_issued, tracker.due_killed);
    end
    require_count("REQUIRE_KILL_LOADS", kills_seen.kills_with_loads, "mispredict kills with a killed load issued in the cycle before");
    require_count("REQUIRE_KILL_SELECT", tracker.kills_load_due[0], "kills with a killed load due for select in the kill cycle");
    require_count("REQUIRE_TAG_REUSE", kills_seen.tag_reuses, "killed destination tags given to a new micro-op");
    require_count("REQUIRE_TAG_REUSE_SOON", kills_seen.tag_reuses_soon, "killed destination tags given to a new micro-op soon after the kill");
    require_count("REQUIRE_FLUSH_REPORT", sb.flush_after_report, "exception flushes in the cycle after a commit report");
    require_count("REQUIRE_IRQ_REPORT", sb.irq_with_report + sb.irq_after_report,
                  "interrupts with a commit report in their kill cycle or the cycle before");
    require_count("REQUIRE_REFETCH_RELEASE", lsu.released_in_refetch + lsu.released_near_refetch,
                  "stores released in or up to two cycles before the kill cycle of a refetch");
    if ($test$plusargs("REQUIRE_RELEASED_KILL") && (lsu.released_kill_all == 0 || lsu.released_kill_younger == 0)) begin
      report_error("no released store waited through both a thread flush and a branch kill it compares younger to");
    end
    if ($test$plusargs("REQUIRE_IRQ")) begin
      for (int t = 0; t < thread_count; t++) begin
        if (sb.interrupts[t] == 0) report_error($sformatf("thread %0d took no interrupt", t));
      end
    end
    if (commit_checks) begin
      $display("events: %0d branch kills, %0d with an older micro-op ready at the head (%0d after a cycle that committed six with the thread, %0d reported after the quiet kill cycle), %0d older commits and %0d redirect targets checked after them",
               commits.branch_kills, commits.older_ready, commits.older_ready_after_six, commits.older_held,
               commits.owed_checked, commits.targets_checked);
      $display("events: kills while another thread committed six: %0d branch, %0d exception, %0d interrupt, %0d refetch; %0d branch kills of two threads in adjacent cycles with ready heads",
               commits.other_six[KILL_BRANCH], commits.other_six[KILL_TRAP], commits.other_six[KILL_IRQ],
               commits.other_six[KILL_REFETCH], commits.adjacent);
      $display("events: %0d kills with killed micro-ops due on a port in the kill cycle: %0d ALU or branch, %0d load, %0d store, %0d on port 1, %0d FP; %0d commit and issue faults",
               commits.kills_with_due, commits.due_in_kill[0], commits.due_in_kill[1], commits.due_in_kill[2],
               commits.due_in_kill[3], commits.due_in_kill[4], commits.faults);
      require_count("REQUIRE_OLDER_READY", commits.older_ready, "branch kills with an older micro-op ready at the head");
      require_count("REQUIRE_OLDER_AFTER_SIX", commits.older_ready_after_six,
                    "branch kills with an older micro-op ready after a six-wide commit with the thread");
      require_count("REQUIRE_OTHER_SIX_BRANCH", commits.other_six[KILL_BRANCH], "branch kills while another thread committed six");
      require_count("REQUIRE_OTHER_SIX_FLUSH", commits.other_six[KILL_TRAP] + commits.other_six[KILL_IRQ],
                    "exception or interrupt flushes while another thread committed six");
      require_count("REQUIRE_OTHER_SIX_IRQ", commits.other_six[KILL_IRQ], "interrupt flushes while another thread committed six");
      require_count("REQUIRE_OTHER_SIX_TRAP", commits.other_six[KILL_TRAP], "exception flushes while another thread committed six");
      require_count("REQUIRE_ADJACENT", commits.adjacent, "branch kills of two threads in adjacent cycles with ready heads");
      for (int g = 0; g < 4; g++) begin
        require_count("REQUIRE_DUE_IN_KILL", commits.due_in_kill[g], $sformatf("killed micro-ops of port group %0d due in their kill cycle", g));
      end
      require_count("REQUIRE_DUE_FP", commits.due_in_kill[4], "killed FP micro-ops due in their kill cycle");
    end
    if ($test$plusargs("REQUIRE_GRANDCHILD") && tracker.grandchild_near_cancel == 0) begin
      report_error("no dependent's dependent issued around a load cancel");
    end
  endfunction

  // CAP WRITES IN FLIGHT
  // A cap written below what thread 0 holds must refuse every micro-op of its kind from W+2,
  // two cycles after the write's access cycle W, while the thread still holds the new cap.
  logic cap_watch = 1'b0;
  limit_e cap_kind;
  int unsigned cap_value;
  longint cap_from;
  int cap_round = -1;  // latest round whose blocking load was taken
  longint cap_refusals;
  longint cap_faults = 0;
  int unsigned cap_judged = 0;

  always @(negedge clk) begin
    int unsigned taken_kind;
    if (cap_round_pc.size() > 0 && models_ready && rst_n && traffic) begin
      for (int i = 0; i < int'(fe_take[0]); i++) begin
        if (cap_round + 1 < cap_round_pc.size() && fe_uop[0][i].pc == cap_round_pc[cap_round+1]) cap_round++;
      end
      if (cap_watch && cycle >= cap_from) begin
        taken_kind = 0;
        for (int i = 0; i < int'(fe_take[0]); i++) if (limit_needs(fe_uop[0][i], cap_kind)) taken_kind++;
        if (taken_kind > 0 && limits.held[0][cap_kind] >= cap_value) begin
          report_capped(cap_faults, $sformatf("cycle %0d: thread 0 took %0d of %s while holding %0d under a cap of %0d written in cycle %0d",
                                              cycle, taken_kind, cap_kind.name(), limits.held[0][cap_kind], cap_value, cap_from - 2));
        end
        if (fe_count[0] > fe_take[0] && limit_needs(fe_uop[0][fe_take[0]], cap_kind)) cap_refusals++;
      end

      // Loads outside the blocking ones are filled at once
      for (int i = lsu.held.size() - 1; i >= 0; i--) begin
        if (lsu.held[i].addr >= LIMIT_POINTER) lsu.release_fill(i, cycle + 1);
      end
    end
  end

  task automatic cap_write_rounds();
    int unsigned waited;
    foreach (cap_rounds[r]) begin
      waited = 0;
      while ((cap_round < r || cap_rounds[r].trigger > 0 && limits.held[0][cap_rounds[r].kind] <= cap_rounds[r].trigger) &&
             waited < 3000) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 3000) begin
        report_error($sformatf("cap round %0d: thread 0 never held more than %0d of %s", r, cap_rounds[r].trigger,
                               cap_rounds[r].kind.name()));
        break;
      end
      cap_kind = cap_rounds[r].kind;
      cap_value = cap_rounds[r].lowered;
      apb_write(cap_address(cap_kind), cap_value);
      cap_from = apb_cycle + 2;
      cap_refusals = 0;
      cap_watch = 1'b1;
      $display("cap: round %0d, %s cap written to %0d in access cycle %0d, thread 0 holding %0d", r, cap_kind.name(),
               cap_value, apb_cycle, limits.held[0][cap_kind]);
      while (cycle < cap_from + CAP_CHECK_SPAN) @(negedge clk);
      cap_watch = 1'b0;
      $display("cap: round %0d, %0d cycles from W+2 with the next micro-op of %s refused, thread 0 holding %0d",
               r, cap_refusals, cap_kind.name(), limits.held[0][cap_kind]);
      if (cap_refusals == 0) report_error($sformatf("cap round %0d: no micro-op of %s refused after the write", r, cap_kind.name()));
      else cap_judged++;

      // Back to the reset value, then the round's blocking load
      apb_write(cap_address(cap_kind), cap_reset_value(cap_kind));
      @(negedge clk);
      for (int i = lsu.held.size() - 1; i >= 0; i--) begin
        if (lsu.held[i].fill.wb.tid == 0) lsu.release_fill(i, cycle + 1);
      end
    end
    $display("cap: %0d of %0d rounds judged, %0d takes past a lowered cap", cap_judged, cap_rounds.size(), cap_faults);
    if (cap_judged != cap_rounds.size()) report_error($sformatf("cap writes judged in %0d of %0d rounds", cap_judged, cap_rounds.size()));
  endtask

  // SHORT RESETS
  // A short reset in mid-traffic, one cycle unless +SHORT_RESET_CYCLES says otherwise, with six
  // micro-ops with destinations offered in the first cycle after it. The engine is empty then,
  // so all six must be taken.
  int unsigned short_judged = 0;

  task automatic short_resets(input int unsigned count);
    int unsigned gap;
    int unsigned length;
    int unsigned offered;
    gap = plusarg_int("SHORT_RESET_GAP", 300);
    length = plusarg_int("SHORT_RESET_CYCLES", 1);
    for (int unsigned n = 1; n <= count; n++) begin
      while (cycle < start_cycle + n * gap) @(posedge clk);
      rst_n <= 1'b0;
      repeat (length) @(posedge clk);
      release_reset();
      @(posedge clk);
      offered = 0;
      for (int i = 0; i < int'(fe_count[0]); i++) begin
        if (fe_uop[0][i].dst.valid && !(fe_uop[0][i].dst.rclass == RC_INT && fe_uop[0][i].dst.areg == 0)) offered++;
      end
      if (offered != WIDTH) begin
        report_error($sformatf("cycle %0d: %0d micro-ops with destinations offered in the first cycle after a %0d-cycle reset, six needed",
                               cycle, offered, length));
      end else begin
        short_judged++;
        if (fe_take[0] != WIDTH) begin
          report_error($sformatf("cycle %0d: %0d of the six micro-ops with destinations offered in the first cycle after a %0d-cycle reset taken",
                                 cycle, fe_take[0], length));
        end
      end
    end
    $display("reset: %0d resets of %0d cycles judged in mid-traffic", short_judged, length);
  endtask

  // A counter read whose wait state is a one-cycle reset, abandoned by the master in it, then a
  // CYCLES_LO read that must count from the first cycle after the reset
  task automatic short_reset_reads(input int unsigned count);
    logic [31:0] rdata;
    longint setup;
    longint expected;
    for (int unsigned n = 0; n < count; n++) begin
      repeat (4 + n) @(posedge clk);
      @(negedge clk);
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= REG_CYCLES_LO;
      @(posedge clk);
      setup = cycle;
      penable <= 1'b1;
      rst_n <= 1'b0;
      @(negedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
      @(posedge clk);
      if (pready !== 1'b0) report_error($sformatf("cycle %0d: pready high in a one-cycle reset", setup + 1));
      release_reset();
      repeat (2) begin
        @(posedge clk);
        if (pready !== 1'b0 || pslverr !== 1'b0) begin
          report_error($sformatf("cycle %0d: pready %b pslverr %b after a read abandoned in a one-cycle reset",
                                 cycle, pready, pslverr));
        end
      end
      apb_read(REG_CYCLES_LO, rdata);
      expected = apb_cycle - 1 - (setup + 2);
      if (rdata != 32'(expected)) begin
        report_error($sformatf("CYCLES_LO reads %0d in cycle %0d after a one-cycle reset in cycle %0d, expected %0d",
                               rdata, apb_cycle, setup + 1, expected));
      end
    end
    $display("reset: %0d counter reads abandoned in a one-cycle reset", count);
  endtask

  // REPLAY PAIRS
  // Each group's two loads and their dependents are offered alone, at least PAIR_GAP cycles
  // after the group before. Every miss or bank conflict of a group cancels its own dependent's
  // wakeup, so the thread's replay counter must count two a group.
  int unsigned pair_taken = 0;
  int unsigned pair_whole = 0;
  longint pair_take_at = 0;
  longint pair_both[2] = '{0, 0};  // cycles with a miss, or a bank conflict, of thread 0 on both load ports
  logic pair_armed = 1'b0;

  always @(negedge clk) begin
    logic open;
    if (pair_pc.size() > 0 && models_ready) begin
      if (!pair_armed && $test$plusargs("PAIR_BANK")) begin
        for (int unsigned g = 0; g < PAIR_GROUPS; g++) begin
          for (int unsigned l = 0; l < 2; l++) lsu.bank_once[0][pair_address(g, l)] = 1'b1;
        end
      end
      pair_armed = 1'b1;
      if (rst_n && traffic) begin
        for (int i = 0; i < int'(fe_take[0]); i++) begin
          if (pair_taken < PAIR_GROUPS && fe_uop[0][i].pc == pair_pc[pair_taken]) begin
            if (i == 0 && fe_take[0] == 4) pair_whole++;
            pair_taken++;
            pair_take_at = cycle;
          end
        end
        if (ld_status[0].valid && ld_status[1].valid && ld_status[0].tid == 0 && ld_status[1].tid == 0) begin
          if (ld_status[0].status == LD_MISS && ld_status[1].status == LD_MISS) pair_both[0]++;
          if (ld_status[0].status == LD_BANK && ld_status[1].status == LD_BANK) pair_both[1]++;
        end
        open = (pair_taken == 0) ? cycle >= start_cycle + 100 : cycle + 1 >= pair_take_at + PAIR_GAP + pair_taken % 11;
        fe[0].hold_valid = pair_taken < PAIR_GROUPS;
        if (pair_taken < PAIR_GROUPS) fe[0].hold_pc = open ? pair_pc[pair_taken+1] : pair_pc[pair_taken];
      end
    end
  end

  task automatic probe_report();
    logic [31:0] value;
    logic bank;
    if (pair_pc.size() == 0) return;
    bank = $test$plusargs("PAIR_BANK");
    apb_read(REG_THREAD + (bank ? 12'h010 : 12'h00C), value);
    $display("pairs: %0d of %0d groups taken, %0d whole in one cycle, %0d cycles with two %s of thread 0, %s reads %0d",
             pair_taken, PAIR_GROUPS, pair_whole, pair_both[bank], bank ? "bank conflicts" : "misses",
             bank ? "REPLAY_BANK" : "REPLAY_MISS", value);
    if (pair_whole != PAIR_GROUPS || pair_both[bank] != PAIR_GROUPS) begin
      report_error($sformatf("pairs: %0d groups taken whole and %0d cycles with both loads of a group refused, %0d of each needed",
                             pair_whole, pair_both[bank], PAIR_GROUPS));
    end
    if (value != 2 * PAIR_GROUPS) begin
      report_error($sformatf("%s reads %0d after %0d groups of two loads that each cancelled a dependent's wakeup, expected %0d",
                             bank ? "REPLAY_BANK" : "REPLAY_MISS", value, PAIR_GROUPS, 2 * PAIR_GROUPS));
    end
  endtask

  // TEST SEQUENCE
  initial begin
    logic [31:0] rdata;
    int differences;
    int unsigned waited;
    string dump_path;
    int dump_fd;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    irq = '0;
    fe_count = '0;
    fe_uop = '0;
    wb_held = '0;
    ld_status = '0;
    st_done = '0;
    order_viol = '0;
    st_drained = '0;
    miss_pending = '0;
    for (int t = 0; t < NUM_THREADS; t++) trap_vector[t] = 64'h100 + 64'(t) * 64'h40;
    renamed = 0;
    committed = 0;
    full_take_cycles = 0;

    build_models();

    if ($value$plusargs("DUMP_IMAGE=%s", dump_path)) begin
      dump_fd = $fopen(dump_path, "w");
      images[0].dump_hex(dump_fd, images[0].image_low, images[0].image_high);
      images[0].dump_hex(dump_fd, RANDOM_DATA, RANDOM_DATA + 64'h2000);
      $fclose(dump_fd);
    end

    if (ref_only) begin
      for (int t = 0; t < thread_count; t++) sb.run_alone(t, 64'd50_000_000);
      $display("TEST PASSED %s", test_name);
      $finish;
    end

    repeat (2) @(posedge clk);
    output_checks = $test$plusargs("OUTPUT_CHECKS");
    if ($test$plusargs("RESET_PORTS")) reset_with_write(4);
    else reset_engine(4, 1'b0);
    apb_read(REG_ID, rdata);
    check_id(rdata, "after reset");
    if ($test$plusargs("APB_RESET_CHECKS")) apb_reset_checks();
    if ($test$plusargs("APB_RESET_PORTS")) apb_reset_ports();
    if (plusarg_int("SHORT_RESET_READS", 0) > 0) short_reset_reads(plusarg_int("SHORT_RESET_READS", 0));
    if ($test$plusargs("APB_CHECKS")) apb_checks();
    if ($test$plusargs("MODE_STEPS")) mode_offers();
    else configure();
    traffic <= 1'b1;
    start_cycle = cycle;
    perf.start_threads(cycle + 1);
    if (rate_cycles > 0) perf.start_window(cycle + 1 + plusarg_int("RATE_START", 500), rate_cycles);

    if (reset_at > 0) begin
      while (cycle < reset_at) @(posedge clk);
      reset_engine(3, 1'b1);
      renamed = 0;
      committed = 0;
      full_take_cycles = 0;
      start_cycle = cycle;
      if (mode != MODE_SMT1 || policy != POLICY_RR) configure();
    end

    if (plusarg_int("RESET_TRANSFER_AT", 0) > 0) begin
      while (cycle < plusarg_int("RESET_TRANSFER_AT", 0)) @(posedge clk);
      reset_in_transfer(3);
      renamed = 0;
      committed = 0;
      full_take_cycles = 0;
      start_cycle = cycle;
      inactive_quiet = 1'b0;
      if (mode != MODE_SMT1 || policy != POLICY_RR) configure();
    end

    if (switch_at > 0) begin
      while (cycle < start_cycle + switch_at) @(posedge clk);
      switch_mode(MODE_SMT1);
      repeat (switch_hold) @(posedge clk);
      switch_mode(mode_e'(plusarg_int("SWITCH_BACK", MODE_SMT4)));
    end

    if (probe_named() == "cap_write") cap_write_rounds();
    if (plusarg_int("SHORT_RESETS", 0) > 0) short_resets(plusarg_int("SHORT_RESETS", 0));

    while (!sb.all_done()) @(posedge clk);
    traffic <= 1'b0;

    // Released stores reach memory before the comparison
    waited = 0;
    for (int t = 0; t < thread_count; t++) begin
      while (!lsu.idle(t) && waited < DRAIN_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      if (!lsu.idle(t)) report_error($sformatf("thread %0d: released stores not drained", t));
      differences = compare_memory(t);
      if (differences != 0) begin
        report_error($sformatf("thread %0d: %0d memory doublewords differ from the reference", t, differences));
      end
    end
    report_counters();
    if (counters_on) read_counters();
    if (scenario != null) scenario.finish();
    if (sharing != null) sharing.report();
    if (limits != null) limits.report();
    finish_offers();
    probe_report();
    check_targets();
    if (output_checks) $display("events: %0d cycles with an output changing away from the clock edge", output_faults);
    if (error_count == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s: %0d errors", test_name, error_count);
    $finish;
  end

endmodule
