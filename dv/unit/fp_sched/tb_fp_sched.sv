// Unit testbench for the FP scheduler, checked against a contract model.
module tb_fp_sched;
  import kv_pkg::*;
  import tb_sched_pkg::*;

  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned STUCK_CYCLES = 3000;

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $error("watchdog: no end after %0d cycles", MAX_CYCLES);
      $fatal(1);
    end
  end

  // DUT
  kv_cfg_if u_cfg_if ();
  kv_flush_if u_flush_if ();
  kv_wb_if u_wb_if ();
  kv_wake_if u_wake_if ();
  kv_iq_if u_iq_if ();
  kv_sel_if #(.PORTS(2)) u_sel_if ();

  wakeup_t [1:0] dut_wake;

  assign u_wake_if.wake_fp = dut_wake;

  kv_fp_sched u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (u_cfg_if.unit),
      .flush   (u_flush_if.unit),
      .iq      (u_iq_if.iq),
      .wake    (u_wake_if.sink),
      .wbus    (u_wb_if.unit),
      .wake_out(dut_wake),
      .sel     (u_sel_if.sched)
  );

  sel_uop_t  [1:0]                             sel_view;
  logic      [NUM_THREADS-1:0][IQ_COUNT_W-1:0] occ_view;
  logic      [IQ_COUNT_W-1:0]                  free_view;
  logic      [1:0][IQ_COUNT_W-1:0]             port_occ_view;
  logic      [WIDTH-1:0]                       wr_valid_drv;
  iq_entry_t [WIDTH-1:0]                       wr_entry_drv;

  assign sel_view = u_sel_if.uop;
  assign occ_view = u_iq_if.occ;
  assign free_view = u_iq_if.free_count;
  assign port_occ_view = u_iq_if.port_occ;
  assign u_iq_if.wr_valid = wr_valid_drv;
  assign u_iq_if.wr_entry = wr_entry_drv;

  // STIMULUS SIGNALS
  wakeup_t [1:0] ext_int_a;
  wakeup_t [1:0] ext_int_b;
  wakeup_t [1:0] ext_mem;
  wakeup_t [1:0] ext_late;
  shadow_t       close_drv;
  shadow_t       cancel_drv;
  kill_t   [NUM_THREADS-1:0] kill_drv;
  wb_t           late_fp_wb;
  wb_t           late_int_wb;

  assign u_wake_if.wake_int_a = ext_int_a;
  assign u_wake_if.wake_int_b = ext_int_b;
  assign u_wake_if.wake_mem = ext_mem;
  assign u_wake_if.wake_late = ext_late;
  assign u_wake_if.close_mask = close_drv;
  assign u_wake_if.cancel_mask = cancel_drv;
  assign u_flush_if.kill = kill_drv;

  always_comb begin
    u_wb_if.wb = '0;
    u_wb_if.wb[WB_LATE_FP] = late_fp_wb;
    u_wb_if.wb[WB_LATE_INT] = late_int_wb;
  end

  tb_sched_idle u_idle (
      .cfg  (u_cfg_if),
      .flush(u_flush_if),
      .wbus (u_wb_if)
  );

  // TEST KNOBS
  string test_name;
  int unsigned run_cycles;
  int unsigned write_pct;  // chance that a slot carries a micro-op
  int unsigned kill_pct;  // per mille of cycles with a kill
  int unsigned spec_pct;  // chance of a speculative wakeup per load channel
  int unsigned cancel_pct;  // share of slots that cancel instead of close
  int unsigned ext_pct;  // chance of an outside wakeup per channel
  int unsigned dep_pct;  // chance that a source names an in-flight producer
  int unsigned three_pct;  // share of FP micro-ops with a third source
  int unsigned noise_pct;  // chance of an unrelated late-bus completion
  int unsigned long_pct;  // share of FP divides that take far longer than usual
  int unsigned mix_fp, mix_fdiv;
  bit writes_on;
  bit ext_churn;  // outside registers fall back to not ready at random
  bit check_three;  // per-cycle three-source checks of the three_source test
  int errors = 0;
  int stat_written = 0;
  int stat_selects = 0;
  int stat_replays = 0;
  int stat_killed = 0;
  int stat_cancels = 0;
  int stat_divides = 0;
  int stat_three = 0;
  int stat_three_cycles = 0;
  int stat_three_held = 0;  // cycles a ready three-source micro-op lost to the other port

  // MODEL STATE
  muop_t uops[int];
  int key_of[string];
  int next_id = 0;
  longint next_seq = 0;
  expect_t expects[$];

  sched_regs   regs;
  shadow_slots slots;

  rob_id_t rob_next[NUM_THREADS];
  bit [1:0][7:0] bus_reserved;  // bit k: result bus taken k cycles ahead
  bit      divider_busy;
  divide_t divider;
  ptag_t   late_wake_tag;
  bit      late_wake_due;
  int      forced_wake_at;  // directed FP wakeup on the late channel, or -1
  ptag_t   forced_wake_tag;

  function automatic string uop_key(tid_t tid, rob_id_t rob);
    return $sformatf("%0d_%0d", tid, rob);
  endfunction

  function automatic int latency_of(uclass_e uclass);
    return (uclass == UC_FDIV) ? 0 : LAT_FP;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic string port_name(int p);
    return $sformatf("port %0d", PORT_FP0 + p);
  endfunction

  function automatic void model_reset();
    uops.delete();
    key_of.delete();
    expects.delete();
    regs.reset();
    for (int t = 0; t < NUM_THREADS; t++) rob_next[t] = ROB_ID_W'($urandom);
    bus_reserved = '0;
    divider_busy = 0;
    slots.reset();
    late_wake_due = 0;
    forced_wake_at = -1;
  endfunction

  // OUTSIDE PRODUCERS
  function automatic bit ext_taken(rclass_e cls, int t);
    for (int c = 0; c < 2; c++) begin
      if (ext_int_a[c].valid && ext_int_a[c].rclass == cls && ext_int_a[c].tag == ptag_t'(t)) return 1;
      if (ext_int_b[c].valid && ext_int_b[c].rclass == cls && ext_int_b[c].tag == ptag_t'(t)) return 1;
      if (ext_mem[c].valid && ext_mem[c].rclass == cls && ext_mem[c].tag == ptag_t'(t)) return 1;
      if (ext_late[c].valid && ext_late[c].rclass == cls && ext_late[c].tag == ptag_t'(t)) return 1;
    end
    return 0;
  endfunction

  // An outside register that is not ready and not already woken this cycle.
  function automatic int pick_unready_ext(rclass_e cls);
    int start;
    start = $urandom_range(EXT_TAGS - 1, 0);
    for (int n = 0; n < EXT_TAGS; n++) begin
      int t;
      t = (start + n) % EXT_TAGS;
      if (!regs.ready[cls][t] && !ext_taken(cls, t)) return t;
    end
    return -1;
  endfunction

  function automatic bit rob_in_use(tid_t tid, rob_id_t rob);
    if (key_of.exists(uop_key(tid, rob))) return 1;
    return divider_busy && divider.tid == tid && divider.rob == rob;
  endfunction

  // A late completion of something outside this queue, such as a load fill.
  function automatic wb_t unrelated_wb(rclass_e cls);
    wb_t wb;
    wb = '0;
    wb.valid = 1'b1;
    wb.tid = tid_t'($urandom_range(NUM_THREADS - 1, 0));
    do wb.rob = ROB_ID_W'($urandom); while (rob_in_use(wb.tid, wb.rob));
    wb.dst_valid = 1'b1;
    wb.dst_class = cls;
    wb.dst_tag = ptag_t'($urandom_range(EXT_TAGS - 1, 0));
    wb.data = {$urandom, $urandom};
    return wb;
  endfunction

  // An integer wakeup, which no source of this queue may take.
  function automatic wakeup_t int_noise();
    wakeup_t w;
    w = '0;
    w.valid = 1'b1;
    w.rclass = RC_INT;
    w.tag = ptag_t'($urandom_range(EXT_TAGS - 1, 0));
    w.tid = tid_t'($urandom);
    return w;
  endfunction

  // STIMULUS FOR ONE CYCLE, BEFORE THE DUT OUTPUTS ARE READ
  function automatic void drive_controls(bit allow_kill);
    ext_int_a = '0;
    ext_int_b = '0;
    ext_mem = '0;
    ext_late = '0;
    close_drv = '0;
    cancel_drv = '0;
    kill_drv = '0;
    late_fp_wb = '0;
    late_int_wb = '0;

    // Act on slots opened two cycles ago.
    stat_cancels += slots.act(cycle, cancel_pct, close_drv, cancel_drv);

    // Kill
    if (allow_kill) random_kill(kill_pct, rob_next, kill_drv);

    // Divider return and its wakeup a cycle later
    if (late_wake_due) begin
      ext_late[1].valid = 1'b1;
      ext_late[1].rclass = RC_FP;
      ext_late[1].tag = late_wake_tag;
      late_wake_due = 0;
    end else if (forced_wake_at == int'(cycle)) begin
      ext_late[1].valid = 1'b1;
      ext_late[1].rclass = RC_FP;
      ext_late[1].tag = forced_wake_tag;
      forced_wake_at = -1;
    end
    if (divider_busy && divider.returns == int'(cycle)) begin
      late_fp_wb.valid = 1'b1;
      late_fp_wb.tid = divider.tid;
      late_fp_wb.rob = divider.rob;
      late_fp_wb.dst_valid = 1'b1;
      late_fp_wb.dst_class = RC_FP;
      late_fp_wb.dst_tag = divider.tag;
      late_fp_wb.data = {$urandom, $urandom};
      if (!killed_by(kill_drv[divider.tid], divider.rob)) begin
        late_wake_due = 1;
        late_wake_tag = divider.tag;
      end
    end else if ($urandom_range(99, 0) < noise_pct) begin
      late_fp_wb = unrelated_wb(RC_FP);
    end
    if ($urandom_range(99, 0) < noise_pct) late_int_wb = unrelated_wb(RC_INT);

    // Speculative load wakeups open new slots.
    for (int c = 0; c < 2; c++) begin
      if ($urandom_range(99, 0) < spec_pct) begin
        int slot;
        int tag;
        rclass_e cls;
        slot = slots.find_free(cycle, close_drv, cancel_drv);
        cls = ($urandom_range(3, 0) == 0) ? RC_INT : RC_FP;
        tag = pick_unready_ext(cls);
        if (slot >= 0 && tag >= 0) begin
          ext_mem[c].valid = 1'b1;
          ext_mem[c].rclass = cls;
          ext_mem[c].tag = ptag_t'(tag);
          ext_mem[c].shadow[slot] = 1'b1;
          ext_mem[c].tid = tid_t'($urandom);
          slots.opened[slot] = cycle;
        end
      end
    end

    // Integer to FP results on port 1, with masks of open slots
    if ($urandom_range(99, 0) < ext_pct) begin
      int tag;
      tag = pick_unready_ext(RC_FP);
      if (tag >= 0) begin
        ext_int_a[1].valid = 1'b1;
        ext_int_a[1].rclass = RC_FP;
        ext_int_a[1].tag = ptag_t'(tag);
        ext_int_a[1].tid = tid_t'($urandom);
        ext_int_a[1].shadow = slots.random_mask(cycle);
      end
    end

    // FP load fills on the late channel
    if (!ext_late[1].valid && $urandom_range(99, 0) < ext_pct / 2) begin
      int tag;
      tag = pick_unready_ext(RC_FP);
      if (tag >= 0) begin
        ext_late[1].valid = 1'b1;
        ext_late[1].rclass = RC_FP;
        ext_late[1].tag = ptag_t'(tag);
      end
    end

    // Integer traffic on the other channels
    if ($urandom_range(99, 0) < ext_pct) ext_int_a[0] = int_noise();
    if ($urandom_range(99, 0) < ext_pct) ext_int_b[0] = int_noise();
    if ($urandom_range(99, 0) < ext_pct) ext_int_b[1] = int_noise();
    if ($urandom_range(99, 0) < ext_pct) ext_late[0] = int_noise();
  endfunction

  // CHECKS OF THE SELECT CYCLE
  function automatic bit eligible(int id);
    return may_issue(uops[id], kill_drv, cancel_drv);
  endfunction

  function automatic bit is_three(int id);
    return uops[id].src_valid[2];
  endfunction

  function automatic string describe(int id);
    return $sformatf("tid %0d rob %0d (%s%s)", uops[id].tid, uops[id].rob, uops[id].uclass.name(),
                     is_three(id) ? ", three sources" : "");
  endfunction

  function automatic shadow_t uop_mask(int id);
    return sources_mask(uops[id]);
  endfunction

  // A port may pass over a ready micro-op only for the divider, or when the
  // other port takes the one third-operand read of the cycle.
  function automatic bit excluded(int id, bit div_busy_start);
    int other;
    other = 1 - uops[id].port;
    if (uops[id].uclass == UC_FDIV &&
        (div_busy_start || (sel_view[other].valid && sel_view[other].uclass == UC_FDIV)))
      return 1;
    if (is_three(id) && sel_view[other].valid && sel_view[other].src3_valid) return 1;
    return 0;
  endfunction

  function automatic void check_selects();
    bit any_kill;
    bit div_busy_start;
    int oldest[2];
    bit three_ready[2];
    int three_selected;

    any_kill = 0;
    for (int t = 0; t < NUM_THREADS; t++) any_kill |= kill_drv[t].valid;
    div_busy_start = divider_busy;

    // Expected picks, before this cycle's selects are marked
    for (int p = 0; p < 2; p++) begin
      oldest[p] = -1;
      three_ready[p] = 0;
      foreach (uops[j]) begin
        if (uops[j].port != p || !eligible(j)) continue;
        if (is_three(j)) three_ready[p] = 1;
        if (excluded(j, div_busy_start)) continue;
        if (oldest[p] < 0 || uops[j].seq < uops[oldest[p]].seq) oldest[p] = j;
      end
    end

    three_selected = 0;
    for (int p = 0; p < 2; p++) begin
      sel_uop_t s;
      int id;
      string key;
      s = sel_view[p];
      id = -1;
      if (s.valid) begin
        key = uop_key(s.tid, s.rob);
        if (!key_of.exists(key)) begin
          fail($sformatf("%s selected unknown tid %0d rob %0d", port_name(p), s.tid, s.rob));
        end else begin
          id = key_of[key];
          check_one_select(p, id, s);
        end
        if (s.src3_valid) three_selected++;
      end

      // Oldest ready first, unless a kill hides the pick
      if (!any_kill && oldest[p] >= 0 && id != oldest[p]) begin
        if (!s.valid)
          fail($sformatf("%s selected nothing with %s ready", port_name(p), describe(oldest[p])));
        else
          fail($sformatf("%s passed over older ready %s for rob %0d", port_name(p),
                         describe(oldest[p]), s.rob));
      end
    end

    if (three_selected > 1) fail("two three-source micro-ops selected in one cycle");
    if (three_ready[0] || three_ready[1]) begin
      stat_three_cycles++;
      for (int p = 0; p < 2; p++) begin
        if (three_ready[p] && !(sel_view[p].valid && sel_view[p].src3_valid)) stat_three_held++;
      end
    end
    if (check_three && !any_kill && (three_ready[0] || three_ready[1])) begin
      if (three_selected != 1)
        fail($sformatf("%0d three-source micro-ops selected with one ready", three_selected));
      for (int p = 0; p < 2; p++) begin
        if (three_ready[p] && !three_ready[1-p] && !(sel_view[p].valid && sel_view[p].src3_valid))
          fail($sformatf("%s alone holds a ready three-source micro-op and selected none",
                         port_name(p)));
      end
    end
  endfunction

  function automatic void check_one_select(int p, int id, sel_uop_t s);
    string key;
    key = uop_key(s.tid, s.rob);
    if (uops[id].issued) fail($sformatf("%s selected again while issued", key));
    if (uops[id].port != p) fail($sformatf("%s selected on the wrong port", key));
    if (!eligible(id)) fail($sformatf("%s selected while not ready, cancelled or killed", key));
    if (s.shadow != uop_mask(id))
      fail($sformatf("%s shadow %b, expected %b", key, s.shadow, uop_mask(id)));
    if (s.uclass != uops[id].uclass || s.dst_valid != uops[id].dst_valid ||
        (s.dst_valid && (s.dst_tag != uops[id].dst_tag || s.dst_class != uops[id].dst_class)) ||
        s.src1_valid != uops[id].src_valid[0] || s.src2_valid != uops[id].src_valid[1] ||
        s.src3_valid != uops[id].src_valid[2] ||
        (s.src1_valid && (s.src1_tag != uops[id].src_tag[0] || s.src1_class != uops[id].src_class[0])) ||
        (s.src2_valid && (s.src2_tag != uops[id].src_tag[1] || s.src2_class != uops[id].src_class[1])) ||
        (s.src3_valid && (s.src3_tag != uops[id].src_tag[2] || s.src3_class != uops[id].src_class[2])) ||
        s.func != uops[id].func || s.imm != uops[id].imm)
      fail($sformatf("%s selected with wrong fields", key));

    // Result slot
    if (latency_of(s.uclass) > 0) begin
      if (bus_reserved[p][1+latency_of(s.uclass)]) fail($sformatf("%s result bus collision", key));
      bus_reserved[p][1+latency_of(s.uclass)] = 1'b1;
    end

    // Divider
    if (s.uclass == UC_FDIV) begin
      if (divider_busy) fail($sformatf("%s FP divide selected while the divider is busy", key));
      divider_busy = 1;
      divider.tid = s.tid;
      divider.rob = s.rob;
      divider.tag = s.dst_tag;
      divider.mask = s.shadow & ~close_drv;
      divider.selected = cycle;
      divider.returns = -1;
      stat_divides++;
    end

    if (s.dst_valid && latency_of(s.uclass) > 0) begin
      expect_t e;
      e.port = p;
      e.due = cycle + latency_of(s.uclass) - 1;
      e.wake.valid = 1'b1;
      e.wake.rclass = s.dst_class;
      e.wake.tag = s.dst_tag;
      e.wake.shadow = s.shadow;
      e.wake.tid = s.tid;
      e.rob = s.rob;
      expects.push_back(e);
    end

    stat_selects++;
    if (uops[id].selects > 0) stat_replays++;
    if (s.src3_valid) stat_three++;
    uops[id].issued = 1;
    uops[id].issued_mask = s.shadow;
    uops[id].selects++;
    if (uops[id].first_sel < 0) uops[id].first_sel = cycle;
  endfunction

  function automatic void check_wakeups();
    for (int p = 0; p < 2; p++) begin
      wakeup_t got;
      int found;
      got = dut_wake[p];
      found = -1;
      foreach (expects[n]) begin
        if (expects[n].port == p && expects[n].due == int'(cycle)) begin
          if (found >= 0) fail($sformatf("two wakeups due on %s", port_name(p)));
          found = n;
        end
      end
      if (found >= 0 && (|(expects[found].wake.shadow & cancel_drv) ||
                         killed_by(kill_drv[expects[found].wake.tid], expects[found].rob))) begin
        found = -1;
      end
      if (found >= 0) begin
        if (!got.valid) begin
          fail($sformatf("%s missed the wakeup of tag %0d", port_name(p), expects[found].wake.tag));
        end else if (got.tag != expects[found].wake.tag ||
                     got.rclass != expects[found].wake.rclass ||
                     got.tid != expects[found].wake.tid ||
                     got.shadow != expects[found].wake.shadow) begin
          fail($sformatf("%s wakeup tag %0d class %0d shadow %b, expected tag %0d class %0d shadow %b",
                         port_name(p), got.tag, got.rclass, got.shadow, expects[found].wake.tag,
                         expects[found].wake.rclass, expects[found].wake.shadow));
        end
      end else if (got.valid) begin
        fail($sformatf("%s unexpected wakeup of tag %0d", port_name(p), got.tag));
      end
    end
  endfunction

  // MODEL UPDATE AT THE END OF A CYCLE
  function automatic void update_model(input wakeup_t wake[NUM_WAKE]);
    int gone[$];

    // Pending wakeups
    expects = pending_wakeups(expects, cycle, kill_drv, cancel_drv, close_drv);

    // Divider
    if (divider_step(divider_busy, divider, cycle, kill_drv, cancel_drv, close_drv)) begin
      if ($urandom_range(99, 0) < long_pct)
        divider.returns = cycle + 1 + $urandom_range(3 * DIV_MAX_CYCLES, DIV_MAX_CYCLES);
      else
        divider.returns = cycle + 1 + $urandom_range(DIV_MAX_CYCLES, DIV_MIN_CYCLES);
    end

    // Entries
    foreach (uops[id]) begin
      muop_t u;
      u = uops[id];
      if (!u.live) continue;
      if (killed_by(kill_drv[u.tid], u.rob)) begin
        if (u.dst_valid) regs.killed[u.dst_class][u.dst_tag] = 1;
        stat_killed++;
        gone.push_back(id);
        continue;
      end
      advance_uop(u, wake, cancel_drv, close_drv);
      uops[id] = u;
      if (!u.live) gone.push_back(id);
    end
    foreach (gone[n]) begin
      muop_t u;
      u = uops[gone[n]];
      regs.leave(u);
      key_of.delete(uop_key(u.tid, u.rob));
      uops.delete(gone[n]);
    end

    for (int p = 0; p < 2; p++) bus_reserved[p] = bus_reserved[p] >> 1;
  endfunction

  // Release finished producer tags once nothing refers to them, and let
  // outside registers become pending again.
  function automatic void recycle_tags();
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < TAGS; t++) begin
        if (regs.finished(c, t)) begin
          bit pending;
          pending = 0;
          foreach (expects[n]) if (expects[n].wake.rclass == c && expects[n].wake.tag == t) pending = 1;
          if (divider_busy && c == RC_FP && divider.tag == t) pending = 1;
          if (late_wake_due && c == RC_FP && late_wake_tag == t) pending = 1;
          if (!pending) regs.busy[c][t] = 0;
        end
      end
    end
    if (ext_churn) regs.churn();
  endfunction

  // DISPATCH OF NEW MICRO-OPS
  // A source: an in-flight FP producer of the same thread, or an outside register.
  function automatic ptag_t random_source(tid_t tid);
    ptag_t tag;
    tag = ptag_t'($urandom_range(EXT_TAGS - 1, 0));
    if ($urandom_range(99, 0) < dep_pct) begin
      int cands[$];
      foreach (uops[id]) begin
        if (uops[id].tid == tid && uops[id].dst_valid && uops[id].dst_class == RC_FP &&
            !regs.dead[RC_FP][uops[id].dst_tag])
          cands.push_back(id);
      end
      if (cands.size() > 0) tag = uops[cands[$urandom_range(cands.size() - 1, 0)]].dst_tag;
      else if (divider_busy && divider.tid == tid) tag = divider.tag;
    end
    return tag;
  endfunction

  // Writes one micro-op into slot s. Sources and destination come from the
  // prepared entry when use_entry is set, else they are drawn here.
  function automatic int write_uop(int s, tid_t tid, uclass_e uclass, int port, bit three,
                                   iq_entry_t entry_in, bit use_entry);
    muop_t u;
    iq_entry_t entry;
    int id;
    int dst;
    u.live = 1;
    u.issued = 0;
    u.issued_mask = '0;
    u.selects = 0;
    u.tid = tid;
    u.rob = rob_next[tid];
    rob_next[tid] = rob_next[tid] + 1'b1;
    u.uclass = uclass;
    u.port = port;
    u.seq = next_seq++;
    u.written_at = cycle;
    u.first_sel = -1;
    if (use_entry) begin
      entry = entry_in;
    end else begin
      entry = '0;
      entry.src1_valid = (uclass == UC_FDIV) || three || $urandom_range(9, 0) != 0;
      entry.src2_valid = three || (uclass == UC_FDIV ? $urandom_range(3, 0) != 0 :
                                                       $urandom_range(9, 0) < 7);
      entry.src3_valid = three;
      entry.src1_tag = random_source(tid);
      entry.src2_tag = random_source(tid);
      entry.src3_tag = random_source(tid);
      entry.dst_valid = (uclass == UC_FDIV) || $urandom_range(19, 0) != 0;
      entry.dst_class = (uclass == UC_FP && $urandom_range(6, 0) == 0) ? RC_INT : RC_FP;
      if (entry.dst_valid) begin
        dst = regs.free_tag(entry.dst_class);
        if (dst < 0) entry.dst_valid = 1'b0;
        else entry.dst_tag = ptag_t'(dst);
      end
    end
    entry.src1_class = RC_FP;
    entry.src2_class = RC_FP;
    entry.src3_class = RC_FP;
    entry.func = FUNC_W'($urandom);
    entry.imm = $urandom;
    entry.pc = {$urandom, $urandom};
    entry.fe_tag = FE_TAG_W'($urandom);
    entry.tid = tid;
    entry.rob = u.rob;
    entry.uclass = uclass;
    entry.port = 4'(PORT_FP0 + port);
    u.func = entry.func;
    u.imm = entry.imm;
    u.src_valid[0] = entry.src1_valid;
    u.src_tag[0] = entry.src1_tag;
    u.src_valid[1] = entry.src2_valid;
    u.src_tag[1] = entry.src2_tag;
    u.src_valid[2] = entry.src3_valid;
    u.src_tag[2] = entry.src3_tag;
    for (int k = 0; k < 3; k++) u.src_class[k] = RC_FP;

    for (int k = 0; k < 3; k++) begin
      regs.read(u.src_valid[k], RC_FP, u.src_tag[k], u.src_ready[k], u.src_mask[k]);
    end
    entry.src1_ready = u.src_ready[0];
    entry.src1_shadow = u.src_mask[0];
    entry.src2_ready = u.src_ready[1];
    entry.src2_shadow = u.src_mask[1];
    entry.src3_ready = u.src_ready[2];
    entry.src3_shadow = u.src_mask[2];

    u.dst_valid = entry.dst_valid;
    u.dst_class = entry.dst_class;
    u.dst_tag = entry.dst_tag;
    if (u.dst_valid) regs.produce(u.dst_class, u.dst_tag);
    id = next_id++;
    stat_written++;
    uops[id] = u;
    key_of[uop_key(tid, u.rob)] = id;
    wr_valid_drv[s] = 1'b1;
    wr_entry_drv[s] = entry;
    return id;
  endfunction

  // Dispatch binds three-source micro-ops to port 7 and FP divides to port 8.
  function automatic int port_for(uclass_e uclass, bit three);
    if (three) return 0;
    if (uclass == UC_FDIV) return 1;
    return $urandom_range(1, 0);
  endfunction

  function automatic int held();
    int n;
    n = 0;
    foreach (uops[id]) if (uops[id].live) n++;
    return n;
  endfunction

  function automatic void random_writes();
    int room;
    room = FP_IQ_ENTRIES - held();
    for (int s = 0; s < WIDTH; s++) begin
      if ($urandom_range(99, 0) < write_pct) begin
        tid_t tid;
        uclass_e uclass;
        bit three;
        tid = tid_t'($urandom_range(NUM_THREADS - 1, 0));
        if (room == 0 || kill_drv[tid].valid) continue;
        uclass = ($urandom_range(mix_fp + mix_fdiv - 1, 0) < mix_fp) ? UC_FP : UC_FDIV;
        three = (uclass == UC_FP) && $urandom_range(99, 0) < three_pct;
        void'(write_uop(s, tid, uclass, port_for(uclass, three), three, '0, 0));
        room--;
      end
    end
  endfunction

  function automatic void check_occupancy();
    int occ[NUM_THREADS];
    int port_n[2];
    int total;
    total = 0;
    port_n = '{0, 0};
    for (int t = 0; t < NUM_THREADS; t++) occ[t] = 0;
    foreach (uops[id]) begin
      if (uops[id].live) begin
        occ[uops[id].tid]++;
        port_n[uops[id].port]++;
        total++;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (port_occ_view[p] != IQ_COUNT_W'(port_n[p]))
        fail($sformatf("port %0d occupancy %0d, expected %0d", p, port_occ_view[p], port_n[p]));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (occ_view[t] != IQ_COUNT_W'(occ[t]))
        fail($sformatf("thread %0d occupancy %0d, expected %0d", t, occ_view[t], occ[t]));
    end
    if (free_view != IQ_COUNT_W'(FP_IQ_ENTRIES - total))
      fail($sformatf("free count %0d, expected %0d", free_view, FP_IQ_ENTRIES - total));
  endfunction

  function automatic void check_stuck();
    foreach (uops[id]) begin
      if (int'(cycle) - uops[id].written_at > STUCK_CYCLES) begin
        fail($sformatf("tid %0d rob %0d held for %0d cycles", uops[id].tid, uops[id].rob,
                       STUCK_CYCLES));
        uops[id].written_at = cycle;
      end
    end
  endfunction

  // ONE CLOCK CYCLE
  // Controls are driven just after the edge, DUT outputs are checked once
  // they settle, and dispatch writes follow so they can catch this cycle's
  // wakeups.
  task automatic cycle_begin(output wakeup_t wake[NUM_WAKE], input bit allow_kill);
    @(posedge clk);
    #1;
    wr_valid_drv = '0;
    wr_entry_drv = '0;
    drive_controls(allow_kill);
    #1;
    check_occupancy();
    for (int c = 0; c < NUM_WAKE; c++) wake[c] = u_wake_if.wake[c];
    check_selects();
    check_wakeups();
    regs.update(wake, cancel_drv, close_drv);
  endtask

  task automatic cycle_end(input wakeup_t wake[NUM_WAKE]);
    update_model(wake);
    recycle_tags();
    check_stuck();
  endtask

  task automatic step(bit allow_kill, bit random_write);
    wakeup_t wake[NUM_WAKE];
    cycle_begin(wake, allow_kill);
    if (random_write && writes_on) random_writes();
    cycle_end(wake);
  endtask

  task automatic drain(int limit);
    int n;
    writes_on = 0;
    n = 0;
    while (uops.size() > 0 && n < limit) begin
      step(0, 0);
      n++;
    end
    if (uops.size() > 0) fail($sformatf("%0d micro-ops still held after draining", uops.size()));
    n = 0;
    while (divider_busy && n < 4 * DIV_MAX_CYCLES) begin
      step(0, 0);
      n++;
    end
    repeat (8) step(0, 0);
    if (divider_busy) fail("divider still busy after draining");
    check_occupancy();
  endtask

  task automatic do_reset(int n);
    rst_n = 1'b0;
    wr_valid_drv = '0;
    wr_entry_drv = '0;
    ext_int_a = '0;
    ext_int_b = '0;
    ext_mem = '0;
    ext_late = '0;
    close_drv = '0;
    cancel_drv = '0;
    kill_drv = '0;
    late_fp_wb = '0;
    late_int_wb = '0;
    repeat (n) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
  endtask

  // Makes every outside FP register ready and keeps it so.
  function automatic void settle_outside();
    ext_churn = 0;
    for (int t = 0; t < EXT_TAGS; t++) begin
      regs.ready[RC_FP][t] = 1'b1;
      regs.mask[RC_FP][t] = '0;
    end
  endfunction

  // A directed micro-op whose sources are outside registers, ready unless
  // wait_tag names one that is not.
  function automatic int put(int s, tid_t tid, uclass_e uclass, int port, bit three, int wait_tag);
    iq_entry_t entry;
    int dst;
    entry = '0;
    entry.src1_valid = 1'b1;
    entry.src1_tag = (wait_tag >= 0) ? ptag_t'(wait_tag) : ptag_t'($urandom_range(EXT_TAGS - 2, 0));
    entry.src2_valid = 1'b1;
    entry.src2_tag = ptag_t'($urandom_range(EXT_TAGS - 2, 0));
    entry.src3_valid = three;
    entry.src3_tag = ptag_t'($urandom_range(EXT_TAGS - 2, 0));
    dst = regs.free_tag(RC_FP);
    entry.dst_valid = dst >= 0;
    entry.dst_class = RC_FP;
    entry.dst_tag = ptag_t'(dst);
    return write_uop(s, tid, uclass, port, three, entry, 1);
  endfunction

  function automatic int held_on(int port, int three);
    int n;
    n = 0;
    foreach (uops[id]) begin
      if (uops[id].live && !uops[id].issued && uops[id].port == port &&
          (three < 0 || is_three(id) == three))
        n++;
    end
    return n;
  endfunction

  // TESTS
  task automatic test_random(bit mid_reset);
    writes_on = 1;
    for (int n = 0; n < int'(run_cycles); n++) begin
      step(1, 1);
      if (mid_reset && n == int'(run_cycles) / 2) do_reset(3);
    end
    drain(4000);
  endtask

  // Keeps up to depth ready micro-ops waiting per port, three-source or plain
  // as asked, optionally with a blocked three-source micro-op on one port.
  // Thread 0 is left to the blocked micro-op, because its ROB numbers would
  // otherwise wrap onto it in the smaller configuration.
  task automatic three_phase(int cycles, bit three_on[2], int blocked_port, int blocked_tag);
    int blocked_id;
    int first_tid;
    blocked_id = -1;
    first_tid = (blocked_port >= 0) ? 1 : 0;
    for (int n = 0; n < cycles; n++) begin
      wakeup_t wake[NUM_WAKE];
      int s;
      cycle_begin(wake, 0);
      s = 0;
      for (int p = 0; p < 2; p++) begin
        while (s < WIDTH && held_on(p, -1) < 4 && held() < int'(FP_IQ_ENTRIES) - 2) begin
          void'(put(s, tid_t'($urandom_range(NUM_THREADS - 1, first_tid)), UC_FP, p, three_on[p],
                    -1));
          s++;
        end
      end
      if (blocked_port >= 0 && (blocked_id < 0 || !uops.exists(blocked_id)) && s < WIDTH &&
          held() < int'(FP_IQ_ENTRIES) - 1) begin
        blocked_id = put(s, tid_t'(0), UC_FP, blocked_port, 1, blocked_tag);
      end
      cycle_end(wake);
    end
  endtask

  task automatic test_three_source();
    bit lo[2];
    int blocked_tag;
    settle_outside();
    spec_pct = 0;
    ext_pct = 0;
    noise_pct = 0;
    check_three = 1;
    lo = '{1, 0};
    repeat (4) step(0, 0);

    // Port 7 must take a three-source micro-op every cycle it has one ready.
    three_phase(700, lo, -1, -1);

    // A three-source micro-op waits on port 7 while younger ready ones pass it.
    blocked_tag = EXT_TAGS - 1;
    regs.ready[RC_FP][blocked_tag] = 1'b0;
    three_phase(300, lo, 0, blocked_tag);
    repeat (20) step(0, 0);
    forced_wake_tag = ptag_t'(blocked_tag);
    forced_wake_at = cycle + 2;
    repeat (20) step(0, 0);

    // Then random traffic rich in three-source micro-ops
    check_three = 0;
    ext_churn = 1;
    spec_pct = 30;
    ext_pct = 40;
    noise_pct = 20;
    three_pct = 70;
    mix_fdiv = 0;
    write_pct = 15;
    test_random(0);
  endtask

  // A three-source micro-op on port 7, plain traffic on port 8, and the
  // three-source one must go in the first cycle it is ready.
  task automatic test_three_source_latency();
    int trials;
    settle_outside();
    spec_pct = 0;
    ext_pct = 0;
    noise_pct = 0;
    trials = 0;
    repeat (4) step(0, 0);
    for (int k = 0; k < 48; k++) begin
      int port;
      int kind;
      int gap;
      int three_id;
      int producer_id;
      int ready_at;
      int wait_tag;
      bit done;
      port = 0;
      kind = (k / 2) % 3;
      gap = $urandom_range(5, 0);
      three_id = -1;
      producer_id = -1;
      ready_at = -1;
      wait_tag = EXT_TAGS - 1;
      done = 0;
      for (int n = 0; n < 200 && !done; n++) begin
        wakeup_t wake[NUM_WAKE];
        int s;
        cycle_begin(wake, 0);
        s = 0;

        // Plain traffic on the other port
        if (held_on(1 - port, -1) < 3) begin
          void'(put(s, tid_t'($urandom_range(NUM_THREADS - 1, 0)), UC_FP, 1 - port, 0, -1));
          s++;
        end

        // The three-source micro-op: ready when written, behind a plain FP
        // producer on the other port, or behind an outside register
        if (n == gap) begin
          case (kind)
            0: begin
              three_id = put(s, tid_t'(1), UC_FP, port, 1, -1);
              ready_at = cycle + 1;
            end
            1: begin
              producer_id = put(s, tid_t'(1), UC_FP, 1 - port, 0, -1);
              s++;
              three_id = put(s, tid_t'(1), UC_FP, port, 1, uops[producer_id].dst_tag);
            end
            default: begin
              regs.ready[RC_FP][wait_tag] = 1'b0;
              three_id = put(s, tid_t'(1), UC_FP, port, 1, wait_tag);
              forced_wake_tag = ptag_t'(wait_tag);
              forced_wake_at = cycle + 1 + $urandom_range(4, 0);
              ready_at = forced_wake_at + 1;
            end
          endcase
        end
        if (producer_id >= 0 && uops.exists(producer_id) && uops[producer_id].first_sel >= 0 &&
            ready_at < 0)
          ready_at = uops[producer_id].first_sel + LAT_FP;

        if (three_id >= 0 && uops.exists(three_id) && uops[three_id].first_sel >= 0) begin
          if (uops[three_id].first_sel != ready_at)
            fail($sformatf("three-source rob %0d on %s ready in cycle %0d, selected in cycle %0d",
                           uops[three_id].rob, port_name(port), ready_at,
                           uops[three_id].first_sel));
          trials++;
          done = 1;
        end
        cycle_end(wake);
      end
      if (!done) fail($sformatf("three-source micro-op of trial %0d never selected", k));
    end
    $display("%0d three-source trials", trials);
    drain(200);
  endtask

  task automatic test_fdiv();
    mix_fp = 3;
    mix_fdiv = 4;
    three_pct = 20;
    write_pct = 10;
    cancel_pct = 50;
    long_pct = 20;
    test_random(0);
  endtask

  initial begin
    string seed_state;

    // Construction draws from this thread's random generator. Its state is
    // put back so that a seed keeps giving the same stimulus.
    seed_state = process::self().get_randstate();
    regs = new();
    slots = new();
    process::self().set_randstate(seed_state);

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    run_cycles = 20000;
    void'($value$plusargs("CYCLES=%d", run_cycles));
    write_pct = 12;
    kill_pct = 8;
    spec_pct = 30;
    cancel_pct = 30;
    ext_pct = 40;
    dep_pct = 60;
    three_pct = 25;
    noise_pct = 20;
    long_pct = 10;
    mix_fp = 10;
    mix_fdiv = 1;
    writes_on = 1;
    ext_churn = 1;
    check_three = 0;
    wr_valid_drv = '0;
    wr_entry_drv = '0;
    model_reset();
    do_reset(5);

    void'($value$plusargs("THREE_PCT=%d", three_pct));
    void'($value$plusargs("FDIV_MIX=%d", mix_fdiv));

    case (test_name)
      "random": test_random(1);
      "three_source": test_three_source();
      "three_source_latency": test_three_source_latency();
      "fdiv": test_fdiv();
      "kill": begin
        kill_pct = 60;
        write_pct = 18;
        test_random(0);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("written %0d, selects %0d, replays %0d, killed %0d, cancels %0d, divides %0d",
             stat_written, stat_selects, stat_replays, stat_killed, stat_cancels, stat_divides);
    $display("three-source selects %0d, cycles with one ready %0d, held for the other port %0d",
             stat_three, stat_three_cycles, stat_three_held);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
