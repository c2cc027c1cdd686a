`timescale 1ns / 1ps

module tb;
  import kv_pkg::*;
  import tb_isa_pkg::*;
  import tb_fe_pkg::*;
  import tb_units_pkg::*;
  import tb_check_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4B56_0100;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_MODE = 12'h008;
  localparam logic [11:0] REG_POLICY = 12'h00C;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam int unsigned APB_TIMEOUT = 16;
  localparam int unsigned DRAIN_TIMEOUT = 2000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  // ENGINE PORTS
  uop_t        [NUM_THREADS-1:0][WIDTH-1:0]  fe_uop;
  logic        [NUM_THREADS-1:0][TAKE_W-1:0] fe_count;
  logic        [NUM_THREADS-1:0][TAKE_W-1:0] fe_take;
  redirect_t   [NUM_THREADS-1:0]             fe_redirect;
  issue_t      [NUM_ISSUE_PORTS-1:0]         iss;
  wb_t         [NUM_WB-1:0]                  wb;
  wb_t         [NUM_WB-1:0]                  wb_held;  // everything but same-cycle ALU results
  ld_status_t  [NUM_LOAD_PORTS-1:0]          ld_status;
  st_done_t                                  st_done;
  order_viol_t                               order_viol;
  logic        [NUM_THREADS-1:0][1:0]        st_drained;
  tmask_t                                    miss_pending;
  kill_t       [NUM_THREADS-1:0]             kill;
  commit_t     [WIDTH-1:0]                   cm;
  st_release_t [NUM_STORE_RELEASE-1:0]       st_release;
  trap_t       [NUM_THREADS-1:0]             trap;
  logic        [NUM_THREADS-1:0][XLEN-1:0]   trap_vector;
  tmask_t                                    irq;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic        [APB_ADDR_W-1:0]              paddr;
  logic        [APB_DATA_W-1:0]              pwdata;
  logic        [APB_DATA_W-1:0]              prdata;
  logic                                      pready;
  logic                                      pslverr;

  kv_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_uop(fe_uop),
      .fe_count(fe_count),
      .fe_take(fe_take),
      .fe_redirect(fe_redirect),
      .iss(iss),
      .wb(wb),
      .ld_status(ld_status),
      .st_done(st_done),
      .order_viol(order_viol),
      .st_drained(st_drained),
      .miss_pending(miss_pending),
      .kill(kill),
      .cm(cm),
      .st_release(st_release),
      .trap(trap),
      .trap_vector(trap_vector),
      .irq(irq),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // SAME-CYCLE RESULTS
  always_comb begin
    wb = wb_held;
    for (int p = 0; p < 4; p++) begin
      if (iss[p].valid && (iss[p].uclass == UC_ALU || iss[p].uclass == UC_BR)) begin
        wb[p] = alu_writeback(iss[p]);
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

  // MODELS
  tb_memory images[NUM_THREADS];
  fe_thread fe[NUM_THREADS];
  late_arbiter late;
  exec_model exec;
  lsu_model lsu;
  scoreboard sb;
  replay_tracker tracker;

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
    logic random_image_mode;
    random_image generator;
    logic [63:0] entry;
    rv_model reference;
    int bytes;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("MODE=%s", mode_name)) mode_name = "smt1";
    if (!$value$plusargs("POLICY=%s", policy_name)) policy_name = "rr";
    if (!$value$plusargs("COMMITLOG=%s", log_prefix)) log_prefix = "";
    case (mode_name)
      "smt2": mode = MODE_SMT2;
      "smt4": mode = MODE_SMT4;
      default: mode = MODE_SMT1;
    endcase
    case (policy_name)
      "icount": policy = POLICY_ICOUNT;
      "icount_gate": policy = POLICY_ICOUNT_GATE;
      default: policy = POLICY_RR;
    endcase
    thread_count = (mode == MODE_SMT4) ? 4 : (mode == MODE_SMT2) ? 2 : 1;
    if (thread_count > NUM_THREADS) thread_count = NUM_THREADS;
    seed = plusarg_int("SEED", 0);
    watchdog = plusarg_int("WATCHDOG", 200000);
    reset_at = plusarg_int("RESET_AT", 0);
    ref_only = $test$plusargs("REF_ONLY");
    random_image_mode = $test$plusargs("RANDOM");
    if (!$value$plusargs("MIX=%s", mix_name)) mix_name = "all";
    if (!$value$plusargs("DIRECTED=%s", directed_name)) directed_name = "";
    entry = plusarg_hex("ENTRY", MEM_BASE);
    if (seed != 0) void'($urandom(seed));

    late = new();
    exec = new(late);
    lsu = new(late, plusarg_int("MISS_PCT", 0), plusarg_int("BANK_PCT", 0),
              plusarg_int("DRAIN_STALL_PCT", 20));
    sb = new(log_prefix);
    tracker = new();
    tracker.set_mode(mode);

    for (int t = 0; t < NUM_THREADS; t++) begin
      images[t] = new();
      if (t >= thread_count) continue;
      if (directed_name != "") begin
        entry = build_directed(images[t], directed_name);
      end else if (random_image_mode) begin
        generator = new(images[t], mix_named(mix_name), plusarg_int("LENGTH", 2000),
                        plusarg_int("DEP", 0));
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
      lsu.image[t] = images[t];
    end
    sb.reset();
    lsu.reset();
    models_ready = 1'b1;
  endtask

  // APB
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic error);
    int unsigned wait_cycles;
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

  // Mode and policy, then wait for the drain that a mode write starts
  task automatic configure();
    logic [31:0] status;
    int unsigned polls;
    apb_write(REG_MODE, 32'(mode));
    apb_write(REG_POLICY, 32'(policy));
    polls = 0;
    do begin
      apb_read(REG_STATUS, status);
      polls++;
    end while (status[0] !== 1'b0 && polls < 1000);
    if (status[0] !== 1'b0 || status[2:1] !== mode) begin
      report_error($sformatf("STATUS %h after the mode write: busy or mode not in force", status));
    end
    tracker.set_mode(mode);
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
    if (pready !== 1'b1) report_error("APB read of ID after reset: no pready");
    check_id(prdata, "in the first transfer after reset");
    if (traffic && (setup_in_reset ? fe_count[0] : first_offer) == 0) begin
      report_error("no micro-op offered in the first cycle after reset");
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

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
    view.kill = kill;
    view.cm = cm;
    view.st_release = st_release;
    view.trap = trap;
    for (int t = 0; t < NUM_THREADS; t++) kill_list[t] = kill[t];

    if (models_ready) begin
      if (in_reset) begin
        for (int t = 0; t < thread_count; t++) fe[t].reset();
        exec.reset();
        late.reset();
        lsu.reset();
        sb.reset();
        tracker.reset();
        tracker.set_mode(MODE_SMT1);
      end else begin
        sb.observe(view);
        tracker.observe(view);
        for (int t = 0; t < thread_count; t++) begin
          fe[t].observe(view, taken);
          tracker.take(t, taken);
        end
        lsu.observe(view, kill_list);
        exec.observe(view, kill_list);
        late.drop(kill_list);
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
      for (int b = 0; b < NUM_WB; b++) wb_held[b] <= buses[b];
      for (int l = 0; l < NUM_LOAD_PORTS; l++) ld_status[l] <= status_next[l];
      st_done <= done_next;
      order_viol <= viol_next;
      for (int t = 0; t < NUM_THREADS; t++) begin
        st_drained[t] <= drained_next[t];
        miss_pending[t] <= pending_next[t];
        for (int i = 0; i < WIDTH; i++) slots[i] = '0;
        if (traffic && t < thread_count) begin
          fe_count[t] <= TAKE_W'(fe[t].offer(slots));
        end else begin
          fe_count[t] <= '0;
        end
        for (int i = 0; i < WIDTH; i++) fe_uop[t][i] <= slots[i];
      end
    end

    if (cycle >= watchdog) begin
      report_error($sformatf("watchdog expired after %0d cycles", cycle));
      report_counters();
      $finish;
    end
  end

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
    $display("lsu: %0d misses, %0d bank conflicts, %0d forwarded loads, %0d order violations",
             lsu.misses, lsu.bank_conflicts, lsu.forwards, lsu.violations);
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
    reset_engine(4, 1'b0);
    apb_read(REG_ID, rdata);
    check_id(rdata, "after reset");
    configure();
    traffic <= 1'b1;
    start_cycle = cycle;

    if (reset_at > 0) begin
      while (cycle < reset_at) @(posedge clk);
      reset_engine(3, 1'b1);
      renamed = 0;
      committed = 0;
      full_take_cycles = 0;
      start_cycle = cycle;
      if (mode != MODE_SMT1 || policy != POLICY_RR) configure();
    end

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
    if (error_count == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s: %0d errors", test_name, error_count);
    $finish;
  end

endmodule
