// Unit testbench for the two integer schedulers, checked against a contract model.
module tb_int_sched;
  import kv_pkg::*;
  import tb_sched_pkg::*;

  localparam int unsigned NQ = 2;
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
  kv_iq_if u_iq_if[NQ] ();
  kv_sel_if #(.PORTS(2)) u_sel_if[NQ] ();

  wakeup_t [NQ-1:0][1:0] dut_wake;

  assign u_wake_if.wake_int_a = dut_wake[0];
  assign u_wake_if.wake_int_b = dut_wake[1];

  kv_int_sched #(
      .QUEUE(IQ_A)
  ) u_dut_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (u_cfg_if.unit),
      .flush   (u_flush_if.unit),
      .iq      (u_iq_if[0].iq),
      .wake    (u_wake_if.sink),
      .wbus    (u_wb_if.unit),
      .wake_out(dut_wake[0]),
      .sel     (u_sel_if[0].sched)
  );

  kv_int_sched #(
      .QUEUE(IQ_B)
  ) u_dut_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (u_cfg_if.unit),
      .flush   (u_flush_if.unit),
      .iq      (u_iq_if[1].iq),
      .wake    (u_wake_if.sink),
      .wbus    (u_wb_if.unit),
      .wake_out(dut_wake[1]),
      .sel     (u_sel_if[1].sched)
  );

  // Views of the arrayed interfaces, indexed by queue.
  sel_uop_t [NQ-1:0][1:0]                          sel_view;
  logic     [NQ-1:0][NUM_THREADS-1:0][IQ_COUNT_W-1:0] occ_view;
  logic     [NQ-1:0][IQ_COUNT_W-1:0]               free_view;
  logic     [NQ-1:0][1:0][IQ_COUNT_W-1:0]          port_occ_view;
  logic     [NQ-1:0][WIDTH-1:0]                    wr_valid_drv;
  iq_entry_t [NQ-1:0][WIDTH-1:0]                   wr_entry_drv;

  for (genvar q = 0; q < NQ; q++) begin : g_view
    assign sel_view[q] = u_sel_if[q].uop;
    assign occ_view[q] = u_iq_if[q].occ;
    assign free_view[q] = u_iq_if[q].free_count;
    assign port_occ_view[q] = u_iq_if[q].port_occ;
    assign u_iq_if[q].wr_valid = wr_valid_drv[q];
    assign u_iq_if[q].wr_entry = wr_entry_drv[q];
  end

  // STIMULUS SIGNALS
  wakeup_t [1:0] ext_mem;
  wakeup_t [1:0] ext_fp;
  wakeup_t [1:0] ext_late;
  shadow_t       close_drv;
  shadow_t       cancel_drv;
  kill_t   [NUM_THREADS-1:0] kill_drv;
  wb_t           late_wb;

  assign u_wake_if.wake_mem = ext_mem;
  assign u_wake_if.wake_fp = ext_fp;
  assign u_wake_if.wake_late = ext_late;
  assign u_wake_if.close_mask = close_drv;
  assign u_wake_if.cancel_mask = cancel_drv;
  assign u_flush_if.kill = kill_drv;

  always_comb begin
    u_wb_if.wb = '0;
    u_wb_if.wb[WB_LATE_INT] = late_wb;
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
  int unsigned ext_pct;  // chance of an external wakeup per channel
  int unsigned dep_pct;  // chance that a source names an in-flight producer
  int unsigned mix_alu, mix_br, mix_mul, mix_i2f, mix_div;
  bit writes_on;
  int errors = 0;
  int stat_written = 0;
  int stat_selects = 0;
  int stat_replays = 0;
  int stat_killed = 0;
  int stat_cancels = 0;
  int stat_divides = 0;
  int stat_skipped_slot = 0;
  int stat_killed_wakes = 0;

  // Directed kill and outside wakeup, applied over the random controls
  bit kill_forced = 0;
  kill_t [NUM_THREADS-1:0] kill_force;
  bit ext_forced = 0;
  wakeup_t ext_force;

  // MODEL STATE
  muop_t uops[int];
  int key_of[string];
  int next_id = 0;
  longint next_seq = 0;
  expect_t expects[$];

  sched_regs   regs;
  shadow_slots slots;

  rob_id_t rob_next[NUM_THREADS];
  bit [NQ-1:0][1:0][7:0] bus_reserved;  // bit k: result bus taken k cycles ahead
  bit      divider_busy;
  divide_t divider;
  ptag_t   late_wake_tag;
  bit      late_wake_due;

  function automatic string uop_key(int q, tid_t tid, rob_id_t rob);
    return $sformatf("%0d_%0d_%0d", q, tid, rob);
  endfunction

  function automatic int latency_of(uclass_e uclass);
    case (uclass)
      UC_MUL: return 3;
      UC_I2F: return 4;
      UC_DIV: return 0;
      default: return 1;
    endcase
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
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
  endfunction

  // STIMULUS FOR ONE CYCLE, BEFORE THE DUT OUTPUTS ARE READ
  function automatic void drive_controls(bit allow_kill);
    ext_mem = '0;
    ext_fp = '0;
    ext_late = '0;
    close_drv = '0;
    cancel_drv = '0;
    kill_drv = '0;
    late_wb = '0;

    // Act on slots opened two cycles ago.
    stat_cancels += slots.act(cycle, cancel_pct, close_drv, cancel_drv);

    // Kill
    if (allow_kill) random_kill(kill_pct, rob_next, kill_drv);
    if (kill_forced) kill_drv = kill_force;

    // Divider return and its wakeup a cycle later
    if (late_wake_due) begin
      ext_late[0].valid = 1'b1;
      ext_late[0].rclass = RC_INT;
      ext_late[0].tag = late_wake_tag;
      late_wake_due = 0;
    end
    if (divider_busy && divider.returns == int'(cycle)) begin
      late_wb.valid = 1'b1;
      late_wb.tid = divider.tid;
      late_wb.rob = divider.rob;
      late_wb.dst_valid = 1'b1;
      late_wb.dst_class = RC_INT;
      late_wb.dst_tag = divider.tag;
      if (!killed_by(kill_drv[divider.tid], divider.rob)) begin
        late_wake_due = 1;
        late_wake_tag = divider.tag;
      end
    end

    // Speculative load wakeups open new slots.
    for (int c = 0; c < 2; c++) begin
      if ($urandom_range(99, 0) < spec_pct) begin
        int slot;
        int tag;
        slot = slots.find_free(cycle, close_drv, cancel_drv);
        tag = pick_unready_ext(RC_INT);
        if (slot >= 0 && tag >= 0) begin
          ext_mem[c].valid = 1'b1;
          ext_mem[c].rclass = RC_INT;
          ext_mem[c].tag = ptag_t'(tag);
          ext_mem[c].shadow[slot] = 1'b1;
          ext_mem[c].tid = tid_t'($urandom);
          slots.opened[slot] = cycle;
        end
      end
    end

    if (ext_forced) ext_fp[0] = ext_force;

    // Other outside producers, with masks of open slots on the FP buses
    for (int c = 0; c < 2; c++) begin
      if ($urandom_range(99, 0) < ext_pct) begin
        int tag;
        rclass_e cls;
        cls = rclass_e'($urandom_range(1, 0));
        tag = pick_unready_ext(cls);
        if (tag >= 0) begin
          ext_fp[c].valid = 1'b1;
          ext_fp[c].rclass = cls;
          ext_fp[c].tag = ptag_t'(tag);
          ext_fp[c].shadow = slots.random_mask(cycle);
        end
      end
    end
    if ($urandom_range(99, 0) < ext_pct) begin
      int tag;
      tag = pick_unready_ext(RC_FP);
      if (tag >= 0) begin
        ext_late[1].valid = 1'b1;
        ext_late[1].rclass = RC_FP;
        ext_late[1].tag = ptag_t'(tag);
      end
    end
  endfunction

  // An outside register that is not ready and not already woken this cycle.
  function automatic int pick_unready_ext(rclass_e cls);
    int start;
    start = $urandom_range(EXT_TAGS - 1, 0);
    for (int n = 0; n < EXT_TAGS; n++) begin
      int t;
      bit taken;
      t = (start + n) % EXT_TAGS;
      taken = 0;
      for (int c = 0; c < 2; c++) begin
        if (ext_mem[c].valid && ext_mem[c].rclass == cls && ext_mem[c].tag == ptag_t'(t)) taken = 1;
        if (ext_fp[c].valid && ext_fp[c].rclass == cls && ext_fp[c].tag == ptag_t'(t)) taken = 1;
        if (ext_late[c].valid && ext_late[c].rclass == cls && ext_late[c].tag == ptag_t'(t))
          taken = 1;
      end
      if (!regs.ready[cls][t] && !taken) return t;
    end
    return -1;
  endfunction

  // CHECKS OF THE SELECT CYCLE
  function automatic bit eligible(int id);
    return may_issue(uops[id], kill_drv, cancel_drv);
  endfunction

  function automatic shadow_t uop_mask(int id);
    return sources_mask(uops[id]);
  endfunction

  function automatic void check_selects(input wakeup_t wake[NUM_WAKE]);
    bit any_kill;
    any_kill = 0;
    for (int t = 0; t < NUM_THREADS; t++) any_kill |= kill_drv[t].valid;
    for (int q = 0; q < NQ; q++) begin
      for (int p = 0; p < 2; p++) begin
        sel_uop_t s;
        int id;
        longint sel_seq;
        s = sel_view[q][p];
        sel_seq = -1;
        if (s.valid) begin
          string key;
          key = uop_key(q, s.tid, s.rob);
          if (!key_of.exists(key)) begin
            fail($sformatf("queue %0d port %0d selected unknown tid %0d rob %0d", q, p, s.tid,
                           s.rob));
            continue;
          end
          id = key_of[key];
          if (uops[id].issued) fail($sformatf("%s selected again while issued", key));
          if (uops[id].port != p) fail($sformatf("%s selected on the wrong port", key));
          if (!eligible(id)) fail($sformatf("%s selected while not ready, cancelled or killed", key));
          if (s.shadow != uop_mask(id))
            fail($sformatf("%s shadow %b, expected %b", key, s.shadow, uop_mask(id)));
          if (s.uclass != uops[id].uclass || s.dst_valid != uops[id].dst_valid ||
              (s.dst_valid && s.dst_tag != uops[id].dst_tag) ||
              s.src1_valid != uops[id].src_valid[0] || s.src2_valid != uops[id].src_valid[1] ||
              (s.src1_valid && s.src1_tag != uops[id].src_tag[0]) ||
              (s.src2_valid && s.src2_tag != uops[id].src_tag[1]))
            fail($sformatf("%s selected with wrong fields", key));
          if (latency_of(s.uclass) > 0) begin
            if (bus_reserved[q][p][1+latency_of(s.uclass)])
              fail($sformatf("%s result bus collision", key));
            bus_reserved[q][p][1+latency_of(s.uclass)] = 1'b1;
          end
          if (s.uclass == UC_DIV) begin
            if (divider_busy) fail($sformatf("%s divide selected while the divider is busy", key));
            divider_busy = 1;
            divider.tid = s.tid;
            divider.rob = s.rob;
            divider.tag = s.dst_tag;
            divider.mask = s.shadow & ~close_drv;
            divider.selected = cycle;
            divider.returns = -1;
          end
          if (s.dst_valid && latency_of(s.uclass) > 0) begin
            expect_t e;
            e.q = q;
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
          sel_seq = uops[id].seq;
          stat_selects++;
          if (uops[id].selects > 0) stat_replays++;
          if (s.uclass == UC_DIV) stat_divides++;
          uops[id].issued = 1;
          uops[id].issued_mask = s.shadow;
          uops[id].selects++;
          if (uops[id].first_sel < 0) uops[id].first_sel = cycle;
        end

        // Oldest ready first: no older one-cycle micro-op of the port with a
        // free result slot may be passed over, unless a kill hides the pick.
        if (bus_reserved_before(q, p)) stat_skipped_slot++;
        if (!any_kill && !bus_reserved_before(q, p)) begin
          foreach (uops[j]) begin
            if (uops[j].q == q && uops[j].port == p && latency_of(uops[j].uclass) == 1 &&
                eligible(j) && (sel_seq < 0 || uops[j].seq < sel_seq)) begin
              fail($sformatf("queue %0d port %0d passed over older ready tid %0d rob %0d", q, p,
                             uops[j].tid, uops[j].rob));
              break;
            end
          end
        end
      end
    end
  endfunction

  bit [NQ-1:0][1:0] alu_slot_taken;  // result slot of a select this cycle already reserved

  function automatic bit bus_reserved_before(int q, int p);
    return alu_slot_taken[q][p];
  endfunction

  // A one-cycle micro-op picked in the cycle of its own kill still drives
  // its same-cycle wakeup, and only then.
  function automatic bit killed_pick_wake(int q, int p, wakeup_t got);
    foreach (uops[id]) begin
      if (uops[id].q == q && uops[id].port == p && latency_of(uops[id].uclass) == 1 &&
          uops[id].dst_valid && killed_by(kill_drv[uops[id].tid], uops[id].rob) &&
          may_issue(uops[id], '0, cancel_drv) && got.tag == uops[id].dst_tag &&
          got.rclass == uops[id].dst_class && got.tid == uops[id].tid &&
          got.shadow == uop_mask(id) && !alu_slot_taken[q][p])
        return 1;
    end
    return 0;
  endfunction

  function automatic void check_wakeups();
    for (int q = 0; q < NQ; q++) begin
      for (int p = 0; p < 2; p++) begin
        wakeup_t got;
        int found;
        got = dut_wake[q][p];
        found = -1;
        foreach (expects[n]) begin
          if (expects[n].q == q && expects[n].port == p && expects[n].due == int'(cycle)) begin
            if (found >= 0) fail($sformatf("two wakeups due on queue %0d port %0d", q, p));
            found = n;
          end
        end
        if (found >= 0 && (|(expects[found].wake.shadow & cancel_drv) ||
                           killed_by(kill_drv[expects[found].wake.tid], expects[found].rob))) begin
          found = -1;
        end
        if (found >= 0) begin
          if (!got.valid) begin
            fail($sformatf("queue %0d port %0d missed the wakeup of tag %0d", q, p,
                           expects[found].wake.tag));
          end else if (got.tag != expects[found].wake.tag ||
                       got.rclass != expects[found].wake.rclass ||
                       got.tid != expects[found].wake.tid ||
                       got.shadow != expects[found].wake.shadow) begin
            fail($sformatf("queue %0d port %0d wakeup tag %0d shadow %b, expected tag %0d shadow %b",
                           q, p, got.tag, got.shadow, expects[found].wake.tag,
                           expects[found].wake.shadow));
          end
        end else if (got.valid && killed_pick_wake(q, p, got)) begin
          stat_killed_wakes++;
        end else if (got.valid) begin
          fail($sformatf("queue %0d port %0d unexpected wakeup of tag %0d", q, p, got.tag));
        end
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
      key_of.delete(uop_key(u.q, u.tid, u.rob));
      uops.delete(gone[n]);
    end

    // Result bus reservations move on.
    for (int q = 0; q < NQ; q++) begin
      for (int p = 0; p < 2; p++) begin
        bus_reserved[q][p] = bus_reserved[q][p] >> 1;
      end
    end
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
          if (!pending && !(divider_busy && c == RC_INT && divider.tag == t)) regs.busy[c][t] = 0;
        end
      end
    end
    regs.churn();
  endfunction

  // DISPATCH OF NEW MICRO-OPS
  function automatic uclass_e random_class(int q);
    int total;
    int r;
    total = mix_alu + mix_br + ((q == 0) ? mix_mul + mix_i2f : mix_div);
    r = $urandom_range(total - 1, 0);
    if (r < mix_alu) return UC_ALU;
    r -= mix_alu;
    if (r < mix_br) return UC_BR;
    r -= mix_br;
    if (q == 1) return UC_DIV;
    if (r < mix_mul) return UC_MUL;
    return UC_I2F;
  endfunction

  // A source: an in-flight producer of the same thread, or an outside register.
  function automatic void random_source(tid_t tid, rclass_e want, output rclass_e cls,
                                        output ptag_t tag);
    cls = want;
    tag = ptag_t'($urandom_range(EXT_TAGS - 1, 0));
    if ($urandom_range(99, 0) < dep_pct) begin
      int cands[$];
      foreach (uops[id]) begin
        if (uops[id].tid == tid && uops[id].dst_valid && uops[id].dst_class == want &&
            !regs.dead[want][uops[id].dst_tag])
          cands.push_back(id);
      end
      if (cands.size() > 0) tag = uops[cands[$urandom_range(cands.size() - 1, 0)]].dst_tag;
    end
  endfunction

  function automatic int make_uop(int q, tid_t tid, uclass_e uclass, int port,
                                  iq_entry_t entry_in, bit use_entry, output iq_entry_t entry);
    muop_t u;
    int id;
    int dst;
    u.live = 1;
    u.issued = 0;
    u.issued_mask = '0;
    u.selects = 0;
    u.q = q;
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
      entry.func = FUNC_W'($urandom);
      entry.imm = $urandom;
      entry.pc = {$urandom, $urandom};
      entry.src1_valid = $urandom_range(3, 0) != 0;
      entry.src2_valid = $urandom_range(1, 0) != 0;
      random_source(tid, RC_INT, entry.src1_class, entry.src1_tag);
      random_source(tid, RC_INT, entry.src2_class, entry.src2_tag);
      entry.dst_valid = (uclass == UC_BR) ? ($urandom_range(3, 0) == 0) : ($urandom_range(9, 0) != 0);
      entry.dst_class = (uclass == UC_I2F) ? RC_FP : RC_INT;
    end
    entry.tid = tid;
    entry.rob = u.rob;
    entry.uclass = uclass;
    entry.port = 4'(q * 2 + port);
    if (entry.dst_valid && !use_entry) begin
      dst = regs.free_tag(entry.dst_class);
      if (dst < 0) entry.dst_valid = 1'b0;
      else entry.dst_tag = ptag_t'(dst);
    end
    u.src_valid[0] = entry.src1_valid;
    u.src_class[0] = entry.src1_class;
    u.src_tag[0] = entry.src1_tag;
    u.src_valid[1] = entry.src2_valid;
    u.src_class[1] = entry.src2_class;
    u.src_tag[1] = entry.src2_tag;
    u.src_valid[2] = 0;
    u.src_class[2] = RC_INT;
    u.src_tag[2] = '0;
    entry.src3_valid = 1'b0;
    for (int s = 0; s < 2; s++) begin
      regs.read(u.src_valid[s], u.src_class[s], u.src_tag[s], u.src_ready[s], u.src_mask[s]);
    end
    u.src_ready[2] = 1;
    u.src_mask[2] = '0;
    entry.src1_ready = u.src_ready[0];
    entry.src1_shadow = u.src_mask[0];
    entry.src2_ready = u.src_ready[1];
    entry.src2_shadow = u.src_mask[1];
    entry.src3_ready = 1'b1;
    entry.src3_shadow = '0;
    u.dst_valid = entry.dst_valid;
    u.dst_class = entry.dst_class;
    u.dst_tag = entry.dst_tag;
    if (u.dst_valid) regs.produce(u.dst_class, u.dst_tag);
    id = next_id++;
    stat_written++;
    uops[id] = u;
    key_of[uop_key(q, tid, u.rob)] = id;
    return id;
  endfunction

  function automatic int held_in(int q);
    int n;
    n = 0;
    foreach (uops[id]) if (uops[id].q == q && uops[id].live) n++;
    return n;
  endfunction

  function automatic void random_writes();
    int room[NQ];
    for (int q = 0; q < NQ; q++) room[q] = INT_IQ_ENTRIES - held_in(q);
    for (int s = 0; s < WIDTH; s++) begin
      if ($urandom_range(99, 0) < write_pct) begin
        int q;
        tid_t tid;
        uclass_e uclass;
        int port;
        iq_entry_t entry;
        int id;
        q = $urandom_range(NQ - 1, 0);
        tid = tid_t'($urandom_range(NUM_THREADS - 1, 0));
        if (room[q] == 0 || kill_drv[tid].valid) continue;
        uclass = random_class(q);
        case (uclass)
          UC_BR: port = 0;
          UC_MUL, UC_I2F, UC_DIV: port = 1;
          default: port = $urandom_range(1, 0);
        endcase
        id = make_uop(q, tid, uclass, port, '0, 0, entry);
        wr_valid_drv[q][s] = 1'b1;
        wr_entry_drv[q][s] = entry;
        room[q]--;
      end
    end
  endfunction

  function automatic void check_occupancy();
    for (int q = 0; q < NQ; q++) begin
      int occ[NUM_THREADS];
      int port_n[2];
      int total;
      total = 0;
      port_n = '{0, 0};
      for (int t = 0; t < NUM_THREADS; t++) occ[t] = 0;
      foreach (uops[id]) begin
        if (uops[id].q == q && uops[id].live) begin
          occ[uops[id].tid]++;
          port_n[uops[id].port]++;
          total++;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (occ_view[q][t] != IQ_COUNT_W'(occ[t]))
          fail($sformatf("queue %0d thread %0d occupancy %0d, expected %0d", q, t, occ_view[q][t],
                         occ[t]));
      end
      if (free_view[q] != IQ_COUNT_W'(INT_IQ_ENTRIES - total))
        fail($sformatf("queue %0d free count %0d, expected %0d", q, free_view[q],
                       INT_IQ_ENTRIES - total));
      for (int p = 0; p < 2; p++) begin
        if (port_occ_view[q][p] != IQ_COUNT_W'(port_n[p]))
          fail($sformatf("queue %0d port %0d occupancy %0d, expected %0d", q, p,
                         port_occ_view[q][p], port_n[p]));
      end
    end
  endfunction

  function automatic void check_stuck();
    foreach (uops[id]) begin
      if (int'(cycle) - uops[id].written_at > STUCK_CYCLES) begin
        fail($sformatf("queue %0d tid %0d rob %0d held for %0d cycles", uops[id].q, uops[id].tid,
                       uops[id].rob, STUCK_CYCLES));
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
    for (int q = 0; q < NQ; q++) begin
      for (int p = 0; p < 2; p++) alu_slot_taken[q][p] = bus_reserved[q][p][2];
    end
    check_selects(wake);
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

  // Directed writes from a list of prepared micro-ops.
  function automatic int put(int q, int s, tid_t tid, uclass_e uclass, int port, bit src1_valid,
                             ptag_t src1_tag, bit dst_valid, ptag_t dst_tag);
    iq_entry_t entry;
    iq_entry_t written_entry;
    int id;
    entry = '0;
    entry.src1_valid = src1_valid;
    entry.src1_class = RC_INT;
    entry.src1_tag = src1_tag;
    entry.dst_valid = dst_valid;
    entry.dst_class = (uclass == UC_I2F) ? RC_FP : RC_INT;
    entry.dst_tag = dst_tag;
    if (src1_valid) regs.busy[RC_INT][src1_tag] = 1;
    id = make_uop(q, tid, uclass, port, entry, 1, written_entry);
    wr_valid_drv[q][s] = 1'b1;
    wr_entry_drv[q][s] = written_entry;
    return id;
  endfunction

  // A group of directed micro-ops written in one cycle, chained or independent.
  task automatic step_directed(ref int ids[$], input int q, input int n, input uclass_e uclass,
                               input int port, input bit chain, input ptag_t first_tag);
    wakeup_t wake[NUM_WAKE];
    cycle_begin(wake, 0);
    for (int k = 0; k < n; k++) begin
      ptag_t src;
      ptag_t dst;
      src = chain ? ptag_t'(first_tag + k) : '0;
      dst = ptag_t'(first_tag + k + 1);
      ids.push_back(put(q, k, tid_t'(0), uclass, port, chain, src, 1'b1, dst));
    end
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
    repeat (45) step(0, 0);
    if (divider_busy) fail("divider still busy after draining");
    check_occupancy();
  endtask

  task automatic do_reset(int n);
    rst_n = 1'b0;
    wr_valid_drv = '0;
    wr_entry_drv = '0;
    ext_mem = '0;
    ext_fp = '0;
    ext_late = '0;
    close_drv = '0;
    cancel_drv = '0;
    kill_drv = '0;
    late_wb = '0;
    repeat (n) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
  endtask

  // TESTS
  task automatic test_random(bit mid_reset);
    writes_on = 1;
    for (int n = 0; n < int'(run_cycles); n++) begin
      step(1, 1);
      if (mid_reset && n == int'(run_cycles) / 2) do_reset(3);
    end
    drain(4000);
  endtask

  // A chain of dependent ALU micro-ops must issue one a cycle.
  task automatic test_chain(int q, int port_a, int port_b);
    int ids[$];
    ptag_t base;
    base = ptag_t'(INT_PREGS - 20);
    regs.ready[RC_INT][base] = 1'b1;
    for (int k = 0; k < 12; k++) regs.busy[RC_INT][base + k + 1] = 1;
    step_directed(ids, q, 6, UC_ALU, port_a, 1, base);
    step_directed(ids, q, 6, UC_ALU, port_b, 1, ptag_t'(base + 6));
    // The second group names the first group's last result.
    repeat (20) step(0, 0);
    for (int k = 1; k < 12; k++) begin
      if (uops.exists(ids[k])) fail($sformatf("chain link %0d never issued", k));
    end
    drain(100);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        for (int p = 0; p < 2; p++) begin
          if (sel_view[q][p].valid) chain_log(q, p);
        end
      end
    end
  end

  int sel_cycle_of_tag[ptag_t];

  function automatic void chain_log(int q, int p);
    if (sel_view[q][p].dst_valid) sel_cycle_of_tag[sel_view[q][p].dst_tag] = cycle;
  endfunction

  task automatic check_chain(ptag_t base, int n);
    for (int k = 2; k <= n; k++) begin
      ptag_t t;
      t = ptag_t'(base + k);
      if (!sel_cycle_of_tag.exists(t) || !sel_cycle_of_tag.exists(ptag_t'(t - 1))) begin
        fail($sformatf("chain link %0d not selected", k));
      end else if (sel_cycle_of_tag[t] != sel_cycle_of_tag[ptag_t'(t-1)] + 1) begin
        fail($sformatf("chain link %0d selected %0d cycles after its producer", k,
                       sel_cycle_of_tag[t] - sel_cycle_of_tag[ptag_t'(t-1)]));
      end
    end
  endtask

  // A multiply bound to port 1 every cycle, with one ALU micro-op among them
  // whose result slot is always taken by the multiply of two cycles before.
  task automatic test_dr8();
    int alu_id;
    int alu_written;
    int waited;
    alu_id = -1;
    waited = 0;
    for (int n = 0; n < 60; n++) begin
      wakeup_t wake[NUM_WAKE];
      cycle_begin(wake, 0);
      void'(put(0, 0, tid_t'(1), UC_MUL, 1, 0, '0, 1'b1, ptag_t'(EXT_TAGS + n)));
      if (n == 10) begin
        alu_id = put(0, 1, tid_t'(2), UC_ALU, 1, 0, '0, 1'b1, ptag_t'(EXT_TAGS + 100));
        alu_written = cycle;
      end
      cycle_end(wake);
      if (alu_id >= 0 && !uops.exists(alu_id) && waited == 0) begin
        waited = cycle - alu_written;
        $display("ALU micro-op on port 1 issued %0d cycles after it was written", waited);
        if (waited > 8) fail("ALU micro-op on port 1 waited too long behind multiplies");
      end
    end
    if (alu_id < 0 || uops.exists(alu_id)) fail("ALU micro-op on port 1 never issued");
    drain(200);
  endtask

  // Twelve ready ALU micro-ops on one port must go in the order written.
  task automatic test_age();
    int ids[$];
    int order[$];
    ptag_t base;
    base = ptag_t'(EXT_TAGS + 40);
    step_directed(ids, 1, 6, UC_ALU, 0, 0, base);
    step_directed(ids, 1, 6, UC_ALU, 0, 0, ptag_t'(base + 6));
    for (int n = 0; n < 16; n++) begin
      step(0, 0);
    end
    for (int k = 0; k < 12; k++) begin
      ptag_t t;
      t = ptag_t'(base + k + 1);
      if (!sel_cycle_of_tag.exists(t)) fail($sformatf("age test micro-op %0d not selected", k));
      else if (k > 0 && sel_cycle_of_tag[t] != sel_cycle_of_tag[ptag_t'(t-1)] + 1)
        fail($sformatf("age test micro-op %0d out of order", k));
    end
    // Then random traffic, where every select is checked for age order.
    write_pct = 60;
    ext_pct = 40;
    spec_pct = 30;
    mix_mul = 0;
    mix_i2f = 0;
    mix_div = 0;
    test_random(0);
  endtask

  function automatic int waiting_on(int q, int p);
    int n;
    n = 0;
    foreach (uops[id]) if (uops[id].q == q && uops[id].port == p && uops[id].live && !uops[id].issued) n++;
    return n;
  endfunction

  // With ALU traffic on port 2 and the divider free, a divide on port 3 must
  // go in the first cycle it is ready. Trials alternate a divide ready when
  // written, one behind a port 2 ALU result, and one written in the cycle the
  // previous divide returns.
  task automatic test_div_latency();
    int trials;
    trials = 0;
    for (int k = 0; k < 45; k++) begin
      int kind;
      int gap;
      int free_for;
      int div_id;
      int producer_id;
      int ready_at;
      bit done;
      kind = k % 3;
      gap = $urandom_range(5, 0);
      free_for = 0;
      div_id = -1;
      producer_id = -1;
      ready_at = -1;
      done = 0;
      for (int n = 0; n < 400 && !done; n++) begin
        wakeup_t wake[NUM_WAKE];
        int s;
        bit write_div;
        cycle_begin(wake, 0);
        s = 0;

        // ALU traffic on port 2
        while (s < 2 && waiting_on(1, 0) < 3 && held_in(1) < int'(INT_IQ_ENTRIES) - 3) begin
          void'(put(1, s, tid_t'($urandom_range(NUM_THREADS - 1, 0)), UC_ALU, 0, 0, '0, 1'b1,
                    ptag_t'(regs.free_tag(RC_INT))));
          s++;
        end

        if (!divider_busy) free_for++;
        if (kind == 2 && divider_busy && late_wb.valid) write_div = (div_id < 0);
        else write_div = (div_id < 0) && !divider_busy && free_for > gap;
        if (write_div) begin
          if (kind == 1) begin
            ptag_t link;
            link = ptag_t'(regs.free_tag(RC_INT));
            producer_id = put(1, s, tid_t'(0), UC_ALU, 0, 0, '0, 1'b1, link);
            s++;
            div_id = put(1, s, tid_t'(0), UC_DIV, 1, 1'b1, link, 1'b1, ptag_t'(regs.free_tag(RC_INT)));
          end else begin
            div_id = put(1, s, tid_t'(0), UC_DIV, 1, 0, '0, 1'b1, ptag_t'(regs.free_tag(RC_INT)));
            ready_at = cycle + 1;
          end
        end
        if (producer_id >= 0 && ready_at < 0 && uops.exists(producer_id) &&
            uops[producer_id].first_sel >= 0)
          ready_at = uops[producer_id].first_sel + 1;

        if (div_id >= 0 && uops.exists(div_id) && uops[div_id].first_sel >= 0) begin
          if (uops[div_id].first_sel != ready_at)
            fail($sformatf("divide rob %0d ready in cycle %0d with the divider free, selected in cycle %0d",
                           uops[div_id].rob, ready_at, uops[div_id].first_sel));
          trials++;
          done = 1;
        end
        cycle_end(wake);
      end
      if (!done) fail($sformatf("divide of trial %0d never selected", k));
    end
    $display("%0d divide trials", trials);
    drain(400);
  endtask

  // KILLED SELECT AND TAG REUSE
  // A producer is selected in the cycle its kill arrives, and its tag goes
  // in the next cycle to a new owner in another thread or in its own
  // thread's correct path. The new owner waits on an outside register, so no
  // wakeup of the tag may go out and no consumer of it may be selected
  // before the new owner is. Variants: ALU on port 0 of either queue,
  // multiply on port 1 of queue A, divide on port 1 of queue B.
  function automatic bit selected_now(int q, int id);
    for (int p = 0; p < 2; p++) begin
      if (sel_view[q][p].valid && sel_view[q][p].tid == uops[id].tid &&
          sel_view[q][p].rob == uops[id].rob)
        return 1;
    end
    return 0;
  endfunction

  function automatic bit picked_killed(int q, int p);
    if (q == 0) return |(u_dut_a.u_core.pick[p] & u_dut_a.u_core.killed);
    return |(u_dut_b.u_core.pick[p] & u_dut_b.u_core.killed);
  endfunction

  task automatic test_kill_reuse();
    int trials;
    trials = 0;
    for (int k = 0; k < 36; k++) begin
      wakeup_t wake[NUM_WAKE];
      int variant;
      bit same_thread;
      int q;
      int port;
      uclass_e uclass;
      tid_t tid_old;
      tid_t tid_new;
      ptag_t tag;
      ptag_t outside;
      rob_id_t old_rob;
      int producer_id;
      int owner_id;
      int consumer_id;
      int owner_sel;
      int consumer_sel;
      int wake_at;
      bit picked;

      variant = k % 3;
      same_thread = ((k / 3) % 2) == 1;
      q = (variant == 0) ? (k / 6) % 2 : variant - 1;
      port = (variant == 0) ? 0 : 1;
      uclass = (variant == 0) ? UC_ALU : (variant == 1) ? UC_MUL : UC_DIV;
      tid_old = tid_t'(k % NUM_THREADS);
      tid_new = same_thread ? tid_old : tid_t'((k + 1) % NUM_THREADS);
      drain(400);

      // Producer and a consumer of its tag, both on the wrong path
      cycle_begin(wake, 0);
      tag = ptag_t'(regs.free_tag(RC_INT));
      producer_id = put(q, 0, tid_old, uclass, port, 0, '0, 1'b1, tag);
      old_rob = uops[producer_id].rob;
      void'(put(q, 1, tid_old, UC_ALU, 0, 1'b1, tag, 1'b1, ptag_t'(regs.free_tag(RC_INT))));
      cycle_end(wake);

      // Kill cycle, in which the producer is the only ready entry of its port
      kill_force = '0;
      kill_force[tid_old].valid = 1'b1;
      kill_force[tid_old].rob = old_rob - 1'b1;
      kill_forced = 1;
      cycle_begin(wake, 0);
      picked = picked_killed(q, port);
      if (!picked) fail($sformatf("trial %0d: producer not picked in its kill cycle", k));
      if (selected_now(q, producer_id)) fail($sformatf("trial %0d: killed producer issued", k));
      cycle_end(wake);
      kill_forced = 0;
      if (same_thread) rob_next[tid_old] = old_rob;

      // New owner of the tag and its consumer, written in the next cycle
      cycle_begin(wake, 0);
      outside = ptag_t'(pick_unready_ext(RC_INT));
      owner_id = put(q, 0, tid_new, uclass, port, 1'b1, outside, 1'b1, tag);
      consumer_id = put(q, 1, tid_new, UC_ALU, 0, 1'b1, tag, 1'b1, ptag_t'(regs.free_tag(RC_INT)));
      cycle_end(wake);

      wake_at = cycle + 1 + $urandom_range(4, 0);
      owner_sel = -1;
      consumer_sel = -1;
      for (int n = 0; n < 200 && consumer_sel < 0; n++) begin
        ext_forced = (int'(cycle) + 1 == wake_at);
        ext_force = '0;
        ext_force.valid = 1'b1;
        ext_force.rclass = RC_INT;
        ext_force.tag = outside;
        cycle_begin(wake, 0);
        ext_forced = 0;
        if (owner_sel < 0 && uops.exists(owner_id) && selected_now(q, owner_id)) owner_sel = cycle;
        if (uops.exists(consumer_id) && selected_now(q, consumer_id)) consumer_sel = cycle;
        if (owner_sel < 0 || int'(cycle) < owner_sel + latency_of(uclass) - 1) begin
          for (int wq = 0; wq < NQ; wq++) begin
            for (int wp = 0; wp < 2; wp++) begin
              if (dut_wake[wq][wp].valid && dut_wake[wq][wp].rclass == RC_INT &&
                  dut_wake[wq][wp].tag == tag)
                fail($sformatf("trial %0d: stale wakeup of tag %0d on queue %0d port %0d", k,
                               tag, wq, wp));
            end
          end
        end
        if (consumer_sel >= 0 && (owner_sel < 0 || consumer_sel <= owner_sel))
          fail($sformatf("trial %0d: consumer of the new owner selected before it", k));
        cycle_end(wake);
      end
      if (owner_sel < 0) fail($sformatf("trial %0d: new owner of tag %0d never selected", k, tag));
      else if (owner_sel != wake_at + 1)
        fail($sformatf("trial %0d: new owner ready in cycle %0d, selected in cycle %0d", k,
                       wake_at + 1, owner_sel));
      if (consumer_sel < 0) fail($sformatf("trial %0d: consumer never selected", k));
      else if (latency_of(uclass) > 0 && consumer_sel != owner_sel + latency_of(uclass))
        fail($sformatf("trial %0d: consumer selected %0d cycles after the new owner", k,
                       consumer_sel - owner_sel));
      if (picked) trials++;
    end
    $display("%0d killed selects with the tag reused", trials);
    drain(400);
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
    write_pct = 35;
    kill_pct = 8;
    spec_pct = 30;
    cancel_pct = 30;
    ext_pct = 40;
    dep_pct = 60;
    mix_alu = 6;
    mix_br = 2;
    mix_mul = 2;
    mix_i2f = 1;
    mix_div = 1;
    writes_on = 1;
    alu_slot_taken = '0;
    wr_valid_drv = '0;
    wr_entry_drv = '0;
    model_reset();
    do_reset(5);

    case (test_name)
      "random": test_random(1);
      "chain": begin
        ptag_t base;
        base = ptag_t'(INT_PREGS - 20);
        spec_pct = 0;
        ext_pct = 0;
        test_chain(0, 0, 1);
        check_chain(base, 12);
        sel_cycle_of_tag.delete();
        test_chain(1, 0, 1);
        check_chain(base, 12);
      end
      "mulalu": begin
        mix_alu = 5;
        mix_br = 0;
        mix_mul = 5;
        mix_i2f = 3;
        mix_div = 0;
        write_pct = 60;
        dep_pct = 20;
        test_random(0);
      end
      "dr8": begin
        spec_pct = 0;
        ext_pct = 0;
        test_dr8();
      end
      "age": begin
        spec_pct = 0;
        ext_pct = 0;
        test_age();
      end
      "kill": begin
        kill_pct = 60;
        write_pct = 50;
        test_random(0);
      end
      "div": begin
        mix_alu = 1;
        mix_br = 0;
        mix_div = 6;
        write_pct = 25;
        cancel_pct = 50;
        test_random(0);
      end
      "div_latency": begin
        spec_pct = 0;
        ext_pct = 0;
        test_div_latency();
      end
      "kill_reuse": begin
        spec_pct = 0;
        ext_pct = 0;
        test_kill_reuse();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("written %0d, selects %0d, replays %0d, killed %0d, cancels %0d, divides %0d",
             stat_written, stat_selects, stat_replays, stat_killed, stat_cancels, stat_divides);
    $display("wakeups of picks killed in their select cycle %0d", stat_killed_wakes);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
