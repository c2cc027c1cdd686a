module tb_regread;
  import kv_pkg::*;
  import tb_kill_pkg::*;

  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RUN_CYCLES = 6000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  kv_flush_if flush_if ();
  kv_sel_if #(.PORTS(2)) sel_a_if ();
  kv_sel_if #(.PORTS(2)) sel_b_if ();
  kv_sel_if #(.PORTS(3)) sel_mem_if ();
  kv_sel_if #(.PORTS(2)) sel_fp_if ();
  kv_wb_if wb_if ();
  kv_bypass_if bypass_if ();
  kv_perf_if perf_if ();

  issue_t  [NUM_ISSUE_PORTS-1:0] iss;

  kv_regread u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush_if.unit),
      .sel_a(sel_a_if.rr),
      .sel_b(sel_b_if.rr),
      .sel_mem(sel_mem_if.rr),
      .sel_fp(sel_fp_if.rr),
      .wbus(wb_if.unit),
      .bypass(bypass_if.rr),
      .iss(iss),
      .perf(perf_if.rr)
  );

  // MODEL STATE
  xdata_t   int_file                             [      INT_PREGS];
  xdata_t   fp_file                              [       FP_PREGS];
  sel_uop_t rr                                   [NUM_ISSUE_PORTS];  // selected last cycle
  issue_t   issue_next                           [NUM_ISSUE_PORTS];  // expected issue flops
  string    test_name;
  string    report_name;
  int       errors;
  int       cycles;
  int       bypass_hits;
  int       kill_drops;
  int       cancel_drops;
  bit       warm;  // every register written once
  bit       release_reset;
  int       int_fill;
  int       fp_fill;
  wb_t      plan                                 [3][NUM_WB];  // this cycle and two ahead
  bit       quiet;  // directed cycles: no random selects, buses, kills or masks
  sel_uop_t directed_sel                         [$];
  int       directed_port                        [$];
  wb_t      directed_wb                          [$];
  int       directed_bus                         [$];
  int       directed_cases;
  issue_t   issued_seen                          [NUM_ISSUE_PORTS];
  bit       perf_valid_next                      [NUM_ISSUE_PORTS];  // shown a cycle later
  tid_t     perf_tid_next                        [NUM_ISSUE_PORTS];

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $error("watchdog: %0d cycles", MAX_CYCLES);
    $fatal(1, "TEST FAILED %s", report_name);
  end

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycles, what);
    if (errors >= MAX_ERRORS) $fatal(1, "TEST FAILED %s", report_name);
  endfunction

  function automatic xdata_t random_data();
    return {$urandom, $urandom};
  endfunction

  function automatic ptag_t random_tag(input rclass_e rclass);
    return ptag_t'($urandom_range(0, (rclass == RC_INT ? INT_PREGS : FP_PREGS) - 1));
  endfunction

  // STIMULUS
  // Sources obey the read-port budget: integer sources only on ports 0 to 5,
  // loads read one base, the store has no third source, at most three
  // integer reads on ports 4 to 6 and one three-source FP micro-op a cycle.
  function automatic sel_uop_t random_uop(input int p, input bit third_free, input int rate);
    sel_uop_t u;
    logic [255:0] raw;
    raw = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    u = raw[$bits(sel_uop_t)-1:0];
    u.valid = $urandom_range(0, 99) < rate;
    u.tid = tid_t'($urandom_range(0, NUM_THREADS - 1));
    u.shadow = ($urandom_range(0, 3) == 0) ? shadow_t'($urandom) : '0;
    u.src1_class = (p >= PORT_FP0) ? RC_FP : RC_INT;
    u.src2_class = (p >= PORT_FP0) ? RC_FP : RC_INT;
    u.src3_class = RC_FP;
    if (p == PORT_ST) u.src2_class = rclass_e'($urandom_range(0, 1));
    u.src1_tag = random_tag(u.src1_class);
    u.src2_tag = random_tag(u.src2_class);
    u.src3_tag = random_tag(u.src3_class);
    if (p == PORT_LD0 || p == PORT_LD1) u.src2_valid = 1'b0;
    if (p < PORT_FP0 || !third_free) u.src3_valid = 1'b0;
    return u;
  endfunction

  task automatic drive_cycle(output sel_uop_t sel[NUM_ISSUE_PORTS], output wb_t wb[NUM_WB],
                             output kill_t kill[NUM_THREADS], output shadow_t close_mask,
                             output shadow_t cancel_mask, input int rate, input int init_step);
    bit    third_free;
    int    mem_reads;
    ptag_t used_int   [$];
    ptag_t used_fp    [$];

    third_free = 1;
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      sel[p] = random_uop(p, third_free, rate);
      if (sel[p].valid && sel[p].src3_valid) third_free = 0;
    end
    mem_reads = 0;
    for (int p = PORT_LD0; p <= PORT_ST; p++) begin
      if (sel[p].valid && sel[p].src1_valid) mem_reads++;
    end
    if (sel[PORT_ST].valid && sel[PORT_ST].src2_valid && sel[PORT_ST].src2_class == RC_INT
        && mem_reads >= 3) begin
      sel[PORT_ST].src2_valid = 1'b0;
    end

    // Buses are planned two cycles ahead, since each bus but the late ones
    // has its wakeup two cycles before it. One producer per tag and class,
    // and the first cycles write every register.
    for (int b = 0; b < NUM_WB; b++) begin
      plan[0][b] = plan[1][b];
      plan[1][b] = plan[2][b];
    end
    for (int b = 0; b < NUM_WB; b++) begin
      rclass_e rclass;
      ptag_t tag;
      logic [255:0] raw;
      raw   = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      wb[b] = raw[$bits(wb_t)-1:0];
      case (b)
        WB_P0, WB_P2, WB_P3, WB_LATE_INT: rclass = RC_INT;
        WB_LATE_FP: rclass = RC_FP;
        default: rclass = rclass_e'($urandom_range(0, 1));
      endcase
      if (init_step >= 0) begin
        if (!(b inside {WB_P0, WB_P2, WB_P3, WB_LATE_INT, WB_LATE_FP})) begin
          rclass = (fp_fill < FP_PREGS) ? RC_FP : RC_INT;
        end
        if (rclass == RC_INT) begin
          tag = ptag_t'(int_fill % INT_PREGS);
          int_fill++;
        end else begin
          tag = ptag_t'(fp_fill % FP_PREGS);
          fp_fill++;
        end
        wb[b].valid = 1'b1;
        wb[b].dst_valid = 1'b1;
      end else begin
        tag = random_tag(rclass);
        wb[b].valid = !quiet && $urandom_range(0, 99) < 60;
        wb[b].dst_valid = $urandom_range(0, 9) != 0;
      end
      wb[b].dst_class = rclass;
      wb[b].dst_tag   = tag;
      if (wb[b].valid && wb[b].dst_valid) begin
        if (rclass == RC_INT && tag inside {used_int}) wb[b].valid = 1'b0;
        if (rclass == RC_FP && tag inside {used_fp}) wb[b].valid = 1'b0;
        if (wb[b].valid && rclass == RC_INT) used_int.push_back(tag);
        if (wb[b].valid && rclass == RC_FP) used_fp.push_back(tag);
      end
      plan[2][b] = wb[b];
    end
    while (directed_bus.size() > 0) begin
      plan[2][directed_bus.pop_front()] = directed_wb.pop_front();
    end
    for (int b = 0; b < NUM_WB; b++) wb[b] = plan[0][b];

    // A late result wakes its dependents a cycle after its bus, so no source
    // in register read names a tag on a late bus of the same cycle.
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      for (int c = 0; c < 2; c++) begin
        wb_t late;
        late = plan[1][c == 0 ? WB_LATE_INT : WB_LATE_FP];
        if (late.valid && late.dst_valid) begin
          if (sel[p].src1_class == late.dst_class && sel[p].src1_tag == late.dst_tag)
            sel[p].src1_valid = 1'b0;
          if (sel[p].src2_class == late.dst_class && sel[p].src2_tag == late.dst_tag)
            sel[p].src2_valid = 1'b0;
          if (sel[p].src3_class == late.dst_class && sel[p].src3_tag == late.dst_tag)
            sel[p].src3_valid = 1'b0;
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      kill[t] = '0;
      if (!quiet && $urandom_range(0, 99) < 4) begin
        kill[t].valid = 1'b1;
        kill[t].all   = $urandom_range(0, 3) == 0;
        kill[t].rob   = rob_id_t'($urandom);
      end
    end
    close_mask = shadow_t'($urandom) & shadow_t'($urandom);
    cancel_mask = shadow_t'($urandom) & shadow_t'($urandom) & ~close_mask;
    if (quiet) cancel_mask = '0;
    while (directed_port.size() > 0) sel[directed_port.pop_front()] = directed_sel.pop_front();

    sel_a_if.uop = {sel[1], sel[0]};
    sel_b_if.uop = {sel[3], sel[2]};
    sel_mem_if.uop = {sel[6], sel[5], sel[4]};
    sel_fp_if.uop = {sel[8], sel[7]};
    for (int b = 0; b < NUM_WB; b++) wb_if.wb[b] = wb[b];
    wb_if.ld_status = '0;
    wb_if.st_done = '0;
    wb_if.order_viol = '0;
    wb_if.st_drained = '0;
    wb_if.miss_pending = '0;
    for (int t = 0; t < NUM_THREADS; t++) flush_if.kill[t] = kill[t];
    flush_if.restore_ckpt = '0;
    flush_if.ckpt = '0;
    flush_if.ckpt_free = '0;
    flush_if.ckpt_free_id = '0;
    bypass_if.close_mask = close_mask;
    bypass_if.cancel_mask = cancel_mask;
    for (int b = 0; b < WB_LATE_INT; b++) begin
      bypass_if.next_valid[b] = plan[1][b].valid && plan[1][b].dst_valid;
      bypass_if.next_class[b] = plan[1][b].dst_class;
      bypass_if.next_tag[b]   = plan[1][b].dst_tag;
    end
  endtask

  // MODEL
  function automatic xdata_t read(input logic valid, input rclass_e rclass, input ptag_t tag,
                                  input wb_t wb[NUM_WB]);
    if (!valid) return '0;
    for (int b = 0; b < NUM_WB; b++) begin
      bit carries;
      carries = (rclass == RC_INT) ? !(b == WB_LATE_FP) : (b inside {WB_P1, WB_LD0, WB_LD1,
                                                                     WB_FP0, WB_FP1, WB_LATE_FP});
      if (carries && wb[b].valid && wb[b].dst_valid && wb[b].dst_class == rclass
          && wb[b].dst_tag == tag) begin
        bypass_hits++;
        return wb[b].data;
      end
    end
    return (rclass == RC_INT) ? int_file[tag] : fp_file[tag];
  endfunction

  function automatic issue_t expected_issue(input int p, input sel_uop_t u, input wb_t wb[NUM_WB]);
    issue_t e;
    e = '0;
    e.valid = 1'b1;
    e.tid = u.tid;
    e.rob = u.rob;
    e.uclass = u.uclass;
    e.func = u.func;
    e.imm = u.imm;
    e.pc = (p < PORT_LD0) ? u.pc : '0;
    e.fe_tag = (p < PORT_LD0) ? u.fe_tag : '0;
    e.dst_valid = u.dst_valid;
    e.dst_class = u.dst_class;
    e.dst_tag = u.dst_tag;
    e.ckpt_valid = u.ckpt_valid;
    e.ckpt = u.ckpt;
    e.lq_id = u.lq_id;
    e.sq_id = u.sq_id;
    e.opnd_a = read(u.src1_valid, u.src1_class, u.src1_tag, wb);
    e.opnd_b = read(u.src2_valid, u.src2_class, u.src2_tag, wb);
    e.opnd_c = read(u.src3_valid, u.src3_class, u.src3_tag, wb);
    return e;
  endfunction

  // ONE CYCLE
  task automatic step(input int rate, input int init_step);
    sel_uop_t sel         [NUM_ISSUE_PORTS];
    wb_t      wb          [         NUM_WB];
    kill_t    kill        [    NUM_THREADS];
    shadow_t  close_mask;
    shadow_t  cancel_mask;

    @(negedge clk);
    drive_cycle(sel, wb, kill, close_mask, cancel_mask, rate, init_step);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 0;
    end
    #1;

    // issue ports and late wakeups from the flops. The engine drops an
    // issue that this cycle's kill reaches at its own port, so the unit
    // still shows it, and only the issue events leave it out.
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      issue_t e;
      logic   live;
      e = issue_next[p];
      live = e.valid;
      if (e.valid && bench_killed(kill[e.tid], e.rob)) begin
        live = 1'b0;
        kill_drops++;
      end
      if (e.valid !== iss[p].valid || (e.valid && e !== iss[p])) begin
        fail($sformatf("port %0d issued %p, expected %p", p, iss[p], e));
      end
      issued_seen[p] = iss[p];
      if (perf_if.issued[p] !== perf_valid_next[p]) fail($sformatf("perf issued[%0d]", p));
      if (perf_valid_next[p] && perf_if.issued_tid[p] !== perf_tid_next[p]) begin
        fail($sformatf("perf issued_tid[%0d]", p));
      end
      perf_valid_next[p] = live;
      perf_tid_next[p]   = e.tid;
    end
    // register read of this cycle
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      issue_next[p] = '0;
      if (rr[p].valid) begin
        if (bench_killed(kill[rr[p].tid], rr[p].rob)) begin
          kill_drops++;
        end else if ((rr[p].shadow & cancel_mask) != '0) begin
          cancel_drops++;
        end else if (warm) begin
          issue_next[p] = expected_issue(p, rr[p], wb);
        end
      end
    end
    // file writes and the select of this cycle
    for (int b = 0; b < NUM_WB; b++) begin
      if (wb[b].valid && wb[b].dst_valid) begin
        if (wb[b].dst_class == RC_INT && b != WB_LATE_FP) int_file[wb[b].dst_tag] = wb[b].data;
        if (wb[b].dst_class == RC_FP
            && (b inside {WB_P1, WB_LD0, WB_LD1, WB_FP0, WB_FP1, WB_LATE_FP})) begin
          fp_file[wb[b].dst_tag] = wb[b].data;
        end
      end
    end
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      rr[p] = sel[p];
      rr[p].shadow = sel[p].shadow & ~close_mask;
    end
    cycles++;
  endtask

  // DIRECTED BYPASS
  // Each bus writes a register that one source reads in register read of the
  // same cycle, of the next cycle or of the cycle after, on every port and
  // source that reads the bus's class. Same-cycle reads of a late bus are
  // left out because its dependents are woken a cycle after it.
  function automatic bit reads_class(input int p, input int s, input rclass_e rclass);
    if (p >= PORT_FP0) return rclass == RC_FP;
    if (p == PORT_ST) return s == 0 ? rclass == RC_INT : s == 1;
    if (p == PORT_LD0 || p == PORT_LD1) return s == 0 && rclass == RC_INT;
    return s < 2 && rclass == RC_INT;
  endfunction

  function automatic bit bus_carries(input int b, input rclass_e rclass);
    if (rclass == RC_INT) return b != WB_LATE_FP;
    return b inside {WB_P1, WB_LD0, WB_LD1, WB_FP0, WB_FP1, WB_LATE_FP};
  endfunction

  task automatic directed_case(input int b, input rclass_e rclass, input int delta, input int p,
                               input int s);
    wb_t      w;
    sel_uop_t u;
    xdata_t   got;
    logic [255:0] raw;

    raw = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    w = raw[$bits(wb_t)-1:0];
    w.valid = 1'b1;
    w.dst_valid = 1'b1;
    w.dst_class = rclass;
    w.dst_tag = random_tag(rclass);
    u = random_uop(p, 1, 100);
    u.shadow = '0;
    u.src1_valid = 1'b0;
    u.src2_valid = 1'b0;
    u.src3_valid = 1'b0;
    case (s)
      0: begin
        u.src1_valid = 1'b1;
        u.src1_class = rclass;
        u.src1_tag = w.dst_tag;
      end
      1: begin
        u.src2_valid = 1'b1;
        u.src2_class = rclass;
        u.src2_tag = w.dst_tag;
      end
      default: begin
        u.src3_valid = 1'b1;
        u.src3_class = rclass;
        u.src3_tag = w.dst_tag;
      end
    endcase

    // bus at k+2, select at k+1+delta, register read at k+2+delta
    directed_bus.push_back(b);
    directed_wb.push_back(w);
    step(0, -1);
    repeat (delta) step(0, -1);
    directed_port.push_back(p);
    directed_sel.push_back(u);
    step(0, -1);
    step(0, -1);
    step(0, -1);

    got = (s == 0) ? issued_seen[p].opnd_a : (s == 1) ? issued_seen[p].opnd_b : issued_seen[p].opnd_c;
    if (issued_seen[p].valid !== 1'b1 || got !== w.data) begin
      fail($sformatf("bus %0d read %0d cycles later on port %0d source %0d gave %h, wrote %h", b,
                     delta, p, s, got, w.data));
    end
    directed_cases++;
  endtask

  task automatic directed_bypass();
    quiet = 1;
    repeat (3) step(0, -1);
    for (int b = 0; b < NUM_WB; b++) begin
      for (int c = 0; c < 2; c++) begin
        rclass_e rclass;
        rclass = rclass_e'(c);
        if (!bus_carries(b, rclass)) continue;
        for (int delta = 0; delta <= 2; delta++) begin
          if (delta == 0 && (b == WB_LATE_INT || b == WB_LATE_FP)) continue;
          for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
            for (int s = 0; s < NUM_SRCS; s++) begin
              if (reads_class(p, s, rclass)) directed_case(b, rclass, delta, p, s);
            end
          end
        end
      end
    end
    quiet = 0;
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regread_random";
    if (!$value$plusargs("NAME=%s", report_name)) report_name = test_name;
    errors = 0;
    cycles = 0;
    bypass_hits = 0;
    kill_drops = 0;
    cancel_drops = 0;
    directed_cases = 0;
    quiet = 0;
    warm = 0;
    foreach (plan[i, b]) plan[i][b] = '0;
    foreach (rr[p]) rr[p] = '0;
    foreach (issue_next[p]) issue_next[p] = '0;
    foreach (perf_valid_next[p]) perf_valid_next[p] = 0;

    // reset with noise on the inputs
    repeat (4) begin
      sel_uop_t sel         [NUM_ISSUE_PORTS];
      wb_t      wb          [         NUM_WB];
      kill_t    kill        [    NUM_THREADS];
      shadow_t  close_mask;
      shadow_t  cancel_mask;
      @(negedge clk);
      drive_cycle(sel, wb, kill, close_mask, cancel_mask, 100, -1);
    end

    // the first cycles write every register and select nothing
    int_fill = 0;
    fp_fill = 0;
    release_reset = 1;
    while (int_fill < INT_PREGS || fp_fill < FP_PREGS) step(0, 0);
    repeat (2) step(0, -1);
    foreach (int_file[r])
    if (int_file[r] === 'x) fail($sformatf("integer register %0d not set", r));
    foreach (fp_file[r]) if (fp_file[r] === 'x) fail($sformatf("FP register %0d not set", r));
    warm = 1;
    step(0, -1);

    directed_bypass();

    for (int i = 0; i < RUN_CYCLES; i++) step(70, -1);
    step(0, -1);
    step(0, -1);

    if (bypass_hits == 0) fail("no operand taken from a bus");
    if (kill_drops == 0) fail("no micro-op dropped by a kill");
    if (cancel_drops == 0) fail("no micro-op dropped by a cancel");
    if (directed_cases == 0) fail("no directed bypass case ran");
    $display("directed bypass cases: %0d, bus hits: %0d", directed_cases, bypass_hits);
    if (errors == 0) begin
      $display("TEST PASSED %s", report_name);
      $finish;
    end
    $fatal(1, "TEST FAILED %s", report_name);
  end

endmodule
