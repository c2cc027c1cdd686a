// Unit testbench of the memory scheduler against a model of the replay contract.
module tb_mem_sched;
  import kv_pkg::*;
  import tb_sched_pkg::killed_by;

  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned MAX_UOPS = 4096;
  localparam int unsigned NO_SLOT = SHADOW_SLOTS;

  typedef enum int {
    K_LOAD,
    K_STORE,
    K_ALU,  // played by the testbench as queue A or B, wakes at S
    K_MUL  // played by the testbench on port 1, wakes at S+2
  } kind_e;

  typedef enum int {
    U_NEW,
    U_DS,  // written this cycle, valid from the next
    U_WAIT,
    U_ISSUED,
    U_MISSED,
    U_DONE,
    U_KILLED
  } ustate_e;

  // MICRO-OP TABLE OF THE MODEL
  typedef struct {
    kind_e   kind;
    tid_t    tid;
    rob_id_t rob;
    int      port;  // select index 0 to 2 for the memory queue
    logic    src_valid[2];
    rclass_e src_class[2];
    ptag_t   src_tag[2];
    logic    src_ready[2];
    shadow_t src_shadow[2];
    logic    dst_valid;
    rclass_e dst_class;
    ptag_t   dst_tag;
    ustate_e state;
    int      sel_cycle;
    shadow_t sel_shadow;
    int      slot;
    ld_status_e status;
    int      fill_cycle;
    int      completions;
  } uop_s;

  uop_s uops[MAX_UOPS];
  int   num_uops;

  // Ready table as dispatch keeps it, per class and tag
  logic    reg_ready[2][2**PTAG_W];
  shadow_t reg_shadow[2][2**PTAG_W];

  // CLOCK, RESET AND INTERFACES
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  // Event counts, printed at the end
  int   n_select = 0;
  int   n_close = 0;
  int   n_cancel = 0;
  int   n_sel_killed = 0;
  int   n_budget = 0;
  int   n_budget_killed = 0;  // live pick yields to a budget that a killed pick used
  int   n_kill = 0;
  int   n_ds_slot = 0;
  int   n_release_kill = 0;  // loads resolved in the cycle a kill removes them
  int   n_status_pair = 0;  // two misses or bank conflicts of one thread in a cycle
  int   n_replay_miss = 0;  // sums of the replay counts shown
  int   n_replay_bank = 0;

  always #5 clk = ~clk;

  kv_cfg_if cfg_if ();

  assign cfg_if.part = mode_partition(cfg_if.mode);
  kv_flush_if flush_if ();
  kv_iq_if iq_if ();
  kv_wake_if wake_if ();
  kv_wb_if wb_if ();
  kv_sel_if #(.PORTS(3)) sel_if ();
  kv_perf_if perf_if ();

  wakeup_t [1:0] dut_wake;
  shadow_t       dut_close;
  shadow_t       dut_cancel;

  assign wake_if.wake_mem = dut_wake;
  assign wake_if.close_mask = dut_close;
  assign wake_if.cancel_mask = dut_cancel;

  kv_mem_sched dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if.unit),
      .flush(flush_if.unit),
      .iq(iq_if.iq),
      .wake(wake_if.sink),
      .wbus(wb_if.unit),
      .wake_out(dut_wake),
      .close_mask(dut_close),
      .cancel_mask(dut_cancel),
      .sel(sel_if.sched),
      .perf(perf_if.replay)
  );

  // Inputs the testbench drives each cycle
  wakeup_t [1:0] drv_int_a;
  wakeup_t [1:0] drv_int_b;
  wakeup_t [1:0] drv_fp;
  wakeup_t [1:0] drv_late;

  assign wake_if.wake_int_a = drv_int_a;
  assign wake_if.wake_int_b = drv_int_b;
  assign wake_if.wake_fp = drv_fp;
  assign wake_if.wake_late = drv_late;

  initial begin
    cfg_if.mode = MODE_SMT4;
    cfg_if.active = '1;
    cfg_if.policy = POLICY_RR;
    cfg_if.cap_int_reg = '0;
    cfg_if.cap_fp_reg = '0;
    cfg_if.cap_iq = '0;
    cfg_if.cap_ckpt = '0;
    cfg_if.drain = 1'b0;
    cfg_if.repartition = 1'b0;
    flush_if.restore_ckpt = '0;
    flush_if.ckpt = '0;
    flush_if.ckpt_free = '0;
    flush_if.ckpt_free_id = '0;
    wb_if.wb = '0;
    wb_if.st_done = '0;
    wb_if.order_viol = '0;
    wb_if.st_drained = '0;
    wb_if.miss_pending = '0;
    perf_if.clear = 1'b0;
  end

  // STIMULUS QUEUES
  int      ds_queue[$];  // micro-ops waiting for dispatch, in program order
  int      ext_wait[$];  // testbench-played integer micro-ops
  kill_t   kill_now[NUM_THREADS];
  kill_t   kill_pending[NUM_THREADS];
  bit      fill_used[int];
  rob_id_t rob_next[NUM_THREADS];
  int      tag_next;
  int      hit_pct;
  int      miss_pct;
  int      ds_pct;
  int      fill_delay;
  bit      force_status;
  ld_status_e forced_status[$];

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic ptag_t new_tag();
    tag_next++;
    if (tag_next >= INT_PREGS) begin
      tag_next = 1;
    end
    return ptag_t'(tag_next);
  endfunction

  // Adds a micro-op to the table; a source of -1 is ready from the start.
  function automatic int add_uop(kind_e kind, int tid, int src0, int src1, bit fp_data = 0);
    int id;
    id = num_uops++;
    uops[id].kind = kind;
    uops[id].sel_cycle = 0;
    uops[id].sel_shadow = '0;
    uops[id].status = LD_HIT;
    uops[id].completions = 0;
    uops[id].tid = tid_t'(tid);
    uops[id].rob = rob_next[tid];
    rob_next[tid] = rob_next[tid] + 1'b1;
    uops[id].port = (kind == K_STORE) ? 2 : ((id % 2 == 0) ? 0 : 1);
    uops[id].state = U_NEW;
    uops[id].slot = NO_SLOT;
    uops[id].fill_cycle = -1;
    for (int s = 0; s < 2; s++) begin
      int src;
      src = (s == 0) ? src0 : src1;
      uops[id].src_valid[s] = (s == 0) || kind == K_STORE || kind == K_ALU || kind == K_MUL;
      uops[id].src_class[s] = RC_INT;
      uops[id].src_ready[s] = 1'b0;
      uops[id].src_shadow[s] = '0;
      if (s == 1 && kind == K_STORE && fp_data) begin
        uops[id].src_class[s] = RC_FP;
      end
      if (src >= 0) begin
        uops[id].src_tag[s] = uops[src].dst_tag;
        uops[id].src_class[s] = uops[src].dst_class;
      end else begin
        uops[id].src_tag[s] = '0;  // architectural value, ready
      end
    end
    uops[id].dst_valid = kind != K_STORE;
    uops[id].dst_class = RC_INT;
    uops[id].dst_tag = uops[id].dst_valid ? new_tag() : '0;
    if (uops[id].dst_valid) begin
      reg_ready[uops[id].dst_class][uops[id].dst_tag] = 1'b0;
      reg_shadow[uops[id].dst_class][uops[id].dst_tag] = '0;
    end
    if (kind == K_ALU || kind == K_MUL) begin
      ext_wait.push_back(id);
    end else begin
      ds_queue.push_back(id);
    end
    return id;
  endfunction

  // A source whose tag is zero is an architectural value.
  function automatic logic tag_ready(rclass_e cls, ptag_t tag);
    return tag == '0 || reg_ready[cls][tag];
  endfunction

  function automatic shadow_t uop_shadow(int id);
    shadow_t m;
    m = '0;
    for (int s = 0; s < 2; s++) begin
      if (uops[id].src_valid[s] && uops[id].src_ready[s]) begin
        m |= uops[id].src_shadow[s];
      end
    end
    return m;
  endfunction

  function automatic logic uop_ready(int id);
    for (int s = 0; s < 2; s++) begin
      if (uops[id].src_valid[s] && !uops[id].src_ready[s]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int int_reads(int id);
    int n;
    n = 0;
    for (int s = 0; s < 2; s++) begin
      if (uops[id].src_valid[s] && uops[id].src_class[s] == RC_INT) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic logic killed_now(int id);
    return killed_by(kill_now[uops[id].tid], uops[id].rob);
  endfunction

  // ONE CYCLE OF THE MODEL
  // Wakeups seen this cycle, on every channel
  wakeup_t cyc_wake[NUM_WAKE];
  shadow_t exp_close;
  shadow_t exp_cancel;
  shadow_t next_close;
  shadow_t next_cancel;
  logic [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] exp_miss;  // statuses per thread
  logic [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] exp_bank;
  logic [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] next_miss;
  logic [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] next_bank;
  int mem_order[$];  // memory queue micro-ops, oldest first

  task automatic drive_cycle_inputs();
    int used_a;
    int used_late;
    drv_int_a = '0;
    drv_int_b = '0;
    drv_fp = '0;
    drv_late = '0;
    wb_if.ld_status = '0;
    used_a = 0;
    used_late = 0;

    // Testbench-played integer micro-ops: an ALU is selected in the first
    // cycle its sources are ready and wakes then, a multiply wakes two
    // cycles later unless a cancel catches it in RR.
    // One multiply and three ALU micro-ops a cycle at most, so that every
    // wakeup finds a channel: ALU on int A 0 and 1 and int B 0, multiply on
    // int B 1.
    begin
      int alu_sel;
      int mul_sel;
      alu_sel = 0;
      mul_sel = 0;
      foreach (ext_wait[n]) begin
        int id;
        id = ext_wait[n];
        if (uops[id].state == U_WAIT && uop_ready(id) && !killed_now(id) &&
            (uop_shadow(id) & dut_cancel) == '0 &&
            ((uops[id].kind == K_ALU && alu_sel < 3) || (uops[id].kind == K_MUL && mul_sel < 1))) begin
          uops[id].state = U_ISSUED;
          uops[id].sel_cycle = cycle;
          uops[id].sel_shadow = uop_shadow(id);  // close not applied, on purpose
          if (uops[id].kind == K_ALU) begin
            alu_sel++;
          end else begin
            mul_sel++;
          end
        end
        if (uops[id].state == U_ISSUED && !killed_now(id)) begin
          wakeup_t w;
          w.valid = 1'b1;
          w.rclass = uops[id].dst_class;
          w.tag = uops[id].dst_tag;
          w.shadow = uops[id].sel_shadow;
          w.tid = uops[id].tid;
          if (uops[id].kind == K_ALU && uops[id].sel_cycle == cycle) begin
            if (used_a < 2) begin
              drv_int_a[used_a] = w;
            end else begin
              drv_int_b[0] = w;
            end
            used_a++;
          end
          if (uops[id].kind == K_MUL && uops[id].sel_cycle + 2 == cycle) begin
            drv_int_b[1] = w;
          end
        end
      end
    end

    // Late bus for fills
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].state == U_MISSED && uops[id].fill_cycle == cycle && used_late < 1 &&
          !killed_now(id)) begin
        drv_late[0].valid = 1'b1;
        drv_late[0].rclass = uops[id].dst_class;
        drv_late[0].tag = uops[id].dst_tag;
        drv_late[0].shadow = '0;
        drv_late[0].tid = uops[id].tid;
        used_late++;
      end
    end

    // LSU status at S+4 for loads still alive
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].kind == K_LOAD && uops[id].state == U_ISSUED &&
          uops[id].sel_cycle + 4 == cycle && uops[id].slot != NO_SLOT) begin
        int p;
        int r;
        ld_status_e st;
        p = uops[id].port;
        if (force_status && forced_status.size() > 0) begin
          st = forced_status.pop_front();
        end else begin
          r = $urandom_range(99);
          st = (r < hit_pct) ? LD_HIT : ((r < hit_pct + miss_pct) ? LD_MISS : LD_BANK);
        end
        uops[id].status = st;
        wb_if.ld_status[p].valid = 1'b1;
        wb_if.ld_status[p].tid = uops[id].tid;
        wb_if.ld_status[p].rob = uops[id].rob;
        wb_if.ld_status[p].status = st;
      end
    end
  endtask

  task automatic drive_dispatch();
    int taken;
    iq_if.wr_valid = '0;
    iq_if.wr_entry = '0;
    taken = 0;
    while (ds_queue.size() > 0 && taken < WIDTH && $urandom_range(99) < ds_pct &&
           int'(iq_if.free_count) - taken > 0 && dut_free_guess() - taken > 0) begin
      int id;
      iq_entry_t e;
      id = ds_queue[0];
      if (killed_by(kill_now[uops[id].tid], uops[id].rob)) begin
        break;
      end
      void'(ds_queue.pop_front());
      e = '0;
      e.tid = uops[id].tid;
      e.rob = uops[id].rob;
      e.uclass = (uops[id].kind == K_LOAD) ? UC_LOAD : UC_STORE;
      e.func = FUNC_W'(id);
      e.imm = IMM_W'(id * 3);
      e.port = (uops[id].port == 0) ? 4'(PORT_LD0) : ((uops[id].port == 1) ? 4'(PORT_LD1) : 4'(PORT_ST));
      e.src1_valid = uops[id].src_valid[0];
      e.src1_class = uops[id].src_class[0];
      e.src1_tag = uops[id].src_tag[0];
      e.src2_valid = uops[id].src_valid[1];
      e.src2_class = uops[id].src_class[1];
      e.src2_tag = uops[id].src_tag[1];
      // Ready reads with the wakeups, close and cancel of this cycle
      for (int s = 0; s < 2; s++) begin
        logic    rdy;
        shadow_t m;
        rdy = tag_ready(uops[id].src_class[s], uops[id].src_tag[s]);
        m = (uops[id].src_tag[s] == '0) ? '0 : reg_shadow[uops[id].src_class[s]][uops[id].src_tag[s]];
        for (int c = 0; c < NUM_WAKE; c++) begin
          if (cyc_wake[c].valid && cyc_wake[c].rclass == uops[id].src_class[s] &&
              cyc_wake[c].tag == uops[id].src_tag[s] && uops[id].src_tag[s] != '0) begin
            rdy = 1'b1;
            m = cyc_wake[c].shadow;
          end
        end
        if (rdy && (m & dut_cancel) != '0) begin
          rdy = 1'b0;
          m = '0;
        end
        m &= ~dut_close;
        if (!uops[id].src_valid[s]) begin
          rdy = 1'b0;
          m = '0;
        end
        uops[id].src_ready[s] = rdy;
        uops[id].src_shadow[s] = rdy ? m : '0;
      end
      e.src1_ready = uops[id].src_ready[0];
      e.src1_shadow = uops[id].src_shadow[0];
      e.src2_ready = uops[id].src_ready[1];
      e.src2_shadow = uops[id].src_shadow[1];
      e.dst_valid = uops[id].dst_valid;
      e.dst_class = uops[id].dst_class;
      e.dst_tag = uops[id].dst_tag;
      e.lq_id = lq_id_t'(id);
      e.sq_id = sq_id_t'(id);
      iq_if.wr_valid[taken] = 1'b1;
      iq_if.wr_entry[taken] = e;
      uops[id].state = U_DS;
      mem_order.push_back(id);
      taken++;
    end
  endtask

  // Entries the model holds, an upper bound for what the queue may take
  function automatic int dut_free_guess();
    return MEM_IQ_ENTRIES;
  endfunction

  // Pick of one port: the oldest model-ready entry, killed or not
  function automatic int oldest_pick(int port);
    foreach (mem_order[n]) begin
      int id;
      id = mem_order[n];
      if (uops[id].port == port && uops[id].state == U_WAIT && uop_ready(id) &&
          (uop_shadow(id) & exp_cancel) == '0) begin
        return id;
      end
    end
    return -1;
  endfunction

  // Expected select of one port before the read budget. The kill of the
  // cycle is applied after the pick, so a killed oldest entry leaves the
  // port without a select.
  function automatic int oldest_ready(int port);
    int id;
    id = oldest_pick(port);
    return (id >= 0 && killed_now(id)) ? -1 : id;
  endfunction

  // Store turn of the read budget, as the queue keeps it
  logic store_skipped = 1'b0;

  task automatic check_and_update();
    int      pick_id[3];
    int      expect_id[3];
    int      got_id[3];
    int      reads;
    int      live_reads;
    int      yield_port;
    sel_uop_t s;

    // Close, cancel and counters
    if (dut_close !== exp_close) begin
      fail($sformatf("close_mask %b, model %b", dut_close, exp_close));
    end
    if (dut_cancel !== exp_cancel) begin
      fail($sformatf("cancel_mask %b, model %b", dut_cancel, exp_cancel));
    end
    if (perf_if.replay_miss !== exp_miss || perf_if.replay_bank !== exp_bank) begin
      fail($sformatf("replay counts %h/%h, model %h/%h", perf_if.replay_miss,
                     perf_if.replay_bank, exp_miss, exp_bank));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      n_replay_miss += int'(perf_if.replay_miss[t]);
      n_replay_bank += int'(perf_if.replay_bank[t]);
    end

    // Load wakeups at S+3
    for (int p = 0; p < 2; p++) begin
      int found;
      found = -1;
      for (int id = 0; id < num_uops; id++) begin
        if (uops[id].kind == K_LOAD && uops[id].state == U_ISSUED && uops[id].port == p &&
            uops[id].sel_cycle + 3 == cycle && !killed_now(id)) begin
          found = id;
        end
      end
      if (found < 0) begin
        if (dut_wake[p].valid !== 1'b0) begin
          fail($sformatf("load port %0d wakes tag %0d, model has none", p, dut_wake[p].tag));
        end
      end else begin
        shadow_t own;
        own = dut_wake[p].shadow & ~(uops[found].sel_shadow & ~exp_close);
        if (dut_wake[p].valid !== 1'b1 || dut_wake[p].tag !== uops[found].dst_tag ||
            (dut_wake[p].shadow & ~own) !== (uops[found].sel_shadow & ~exp_close) ||
            !$onehot(own)) begin
          fail($sformatf("load %0d wakeup %p, model mask %b", found, dut_wake[p],
                         uops[found].sel_shadow & ~exp_close));
        end else begin
          uops[found].slot = $clog2(own);
          // The slot must not be held by any mask the model knows of.
          for (int id = 0; id < num_uops; id++) begin
            if ((uops[id].state == U_WAIT || uops[id].state == U_ISSUED) && id != found &&
                ((uop_shadow(id) & own) != '0 ||
                 (uops[id].state == U_ISSUED && (uops[id].sel_shadow & own) != '0))) begin
              fail($sformatf("slot %0d opened while micro-op %0d holds it", uops[found].slot, id));
            end
            if (uops[id].kind == K_LOAD && uops[id].state == U_ISSUED && id != found &&
                uops[id].slot == uops[found].slot && cycle - uops[id].sel_cycle <= 5) begin
              fail($sformatf("slot %0d still owned by load %0d", uops[found].slot, id));
            end
          end
        end
      end
    end

    // Select
    // The read budget counts the picks, killed ones included. Over budget,
    // the store yields unless it yielded last, and then port 5 yields.
    reads = 0;
    live_reads = 0;
    for (int p = 0; p < 3; p++) begin
      pick_id[p] = oldest_pick(p);
      s = sel_if.uop[p];
      got_id[p] = s.valid ? int'(s.func) : -1;
      if (pick_id[p] >= 0) begin
        reads += int_reads(pick_id[p]);
        if (!killed_now(pick_id[p])) live_reads += int_reads(pick_id[p]);
      end
    end
    yield_port = (reads <= 3) ? -1 : (store_skipped ? 1 : 2);
    for (int p = 0; p < 3; p++) begin
      expect_id[p] = pick_id[p];
      if (p == yield_port || (pick_id[p] >= 0 && killed_now(pick_id[p]))) begin
        expect_id[p] = -1;
      end
    end
    if (yield_port != 2 && pick_id[2] >= 0) begin
      store_skipped = 1'b0;
    end else if (pick_id[2] >= 0) begin
      store_skipped = 1'b1;
    end
    if (yield_port >= 0 && expect_id[yield_port] == -1 && pick_id[yield_port] >= 0 &&
        !killed_now(pick_id[yield_port]) && live_reads <= 3) begin
      n_budget_killed++;
    end
    for (int p = 0; p < 3; p++) begin
      if (got_id[p] != expect_id[p]) begin
        fail($sformatf("port %0d selects %0d, model expects %0d", p + 4, got_id[p], expect_id[p]));
      end
      if (got_id[p] >= 0 && got_id[p] == expect_id[p]) begin
        int id;
        id = got_id[p];
        s = sel_if.uop[p];
        if (s.tid !== uops[id].tid || s.rob !== uops[id].rob || s.dst_tag !== uops[id].dst_tag ||
            s.src1_tag !== uops[id].src_tag[0] || s.shadow !== (uop_shadow(id) & ~exp_close) ||
            s.imm !== IMM_W'(id * 3)) begin
          fail($sformatf("port %0d payload of %0d: %p", p + 4, id, s));
        end
      end
    end
    // Event counts
    if (exp_close != '0) n_close++;
    if (exp_cancel != '0) n_cancel++;
    if (reads > 3) n_budget++;
    foreach (kill_now[t]) if (kill_now[t].valid) n_kill++;
    for (int p = 0; p < 3; p++) begin
      if (got_id[p] >= 0) n_select++;
    end
    foreach (mem_order[n]) begin
      int id;
      id = mem_order[n];
      if (uops[id].state == U_WAIT && uop_ready(id) && (uop_shadow(id) & exp_cancel) != '0) begin
        n_sel_killed++;
      end
      if (uops[id].state == U_DS && iq_if.wr_valid != '0) begin
        for (int s = 0; s < 2; s++) begin
          if (uops[id].src_valid[s] && uops[id].src_tag[s] != '0 &&
              ((reg_shadow[uops[id].src_class[s]][uops[id].src_tag[s]] & (exp_close | exp_cancel)) != '0)) begin
            n_ds_slot++;
          end
        end
      end
    end

    // UPDATE: selects
    for (int p = 0; p < 3; p++) begin
      if (got_id[p] >= 0 && got_id[p] == expect_id[p]) begin
        uops[got_id[p]].state = U_ISSUED;
        uops[got_id[p]].sel_cycle = cycle;
        uops[got_id[p]].sel_shadow = uop_shadow(got_id[p]) & ~exp_close;
        uops[got_id[p]].slot = NO_SLOT;
      end
    end

    // Status arriving now, acted on next cycle
    next_close = '0;
    next_cancel = '0;
    next_miss = '0;
    next_bank = '0;
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].kind == K_LOAD && uops[id].state == U_ISSUED &&
          uops[id].sel_cycle + 4 == cycle && uops[id].slot != NO_SLOT && !killed_now(id)) begin
        if (uops[id].status == LD_HIT) begin
          next_close[uops[id].slot] = 1'b1;
        end else begin
          next_cancel[uops[id].slot] = 1'b1;
          if (uops[id].status == LD_MISS) begin
            next_miss[uops[id].tid] += 1'b1;
            if (next_miss[uops[id].tid] > 1) n_status_pair++;
          end else begin
            next_bank[uops[id].tid] += 1'b1;
            if (next_bank[uops[id].tid] > 1) n_status_pair++;
          end
        end
      end
    end

    // Loads acting at S+5
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].kind == K_LOAD && uops[id].state == U_ISSUED &&
          uops[id].sel_cycle + 5 == cycle && uops[id].slot != NO_SLOT) begin
        if (killed_now(id) && uops[id].status != LD_BANK) begin
          n_release_kill++;
        end
        if (uops[id].status == LD_HIT) begin
          uops[id].state = U_DONE;
          uops[id].completions++;
        end else if (uops[id].status == LD_MISS) begin
          uops[id].state = U_MISSED;
          uops[id].fill_cycle = cycle + fill_delay;
          while (fill_used.exists(uops[id].fill_cycle)) begin
            uops[id].fill_cycle++;
          end
          fill_used[uops[id].fill_cycle] = 1'b1;
        end else begin
          uops[id].state = U_WAIT;
        end
      end
    end

    // Cancel: sources, issued micro-ops and loads in their delay line
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].state == U_ISSUED && (uops[id].sel_shadow & exp_cancel) != '0) begin
        if (uops[id].kind == K_ALU || uops[id].kind == K_MUL) begin
          // Killed in RR, or already past and its wakeup was wrong.
          if (uops[id].kind == K_ALU && cycle > uops[id].sel_cycle + 1) begin
            fail($sformatf("ALU op %0d executed with a cancelled operand", id));
          end
          if (uops[id].kind == K_MUL && cycle > uops[id].sel_cycle + 1) begin
            fail($sformatf("multiply %0d executed with a cancelled operand", id));
          end
        end
        if (cycle > uops[id].sel_cycle + 1 && uops[id].kind != K_ALU && uops[id].kind != K_MUL) begin
          fail($sformatf("micro-op %0d cancelled after RR", id));
        end
        uops[id].state = U_WAIT;
      end
      for (int s = 0; s < 2; s++) begin
        if ((uops[id].src_shadow[s] & exp_cancel) != '0) begin
          uops[id].src_ready[s] = 1'b0;
          uops[id].src_shadow[s] = '0;
        end else begin
          uops[id].src_shadow[s] &= ~exp_close;
        end
      end
      uops[id].sel_shadow &= ~exp_close;
    end
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 2**PTAG_W; t++) begin
        if ((reg_shadow[c][t] & exp_cancel) != '0) begin
          reg_ready[c][t] = 1'b0;
          reg_shadow[c][t] = '0;
        end else begin
          reg_shadow[c][t] &= ~exp_close;
        end
      end
    end

    // Wakeups of the cycle
    for (int c = 0; c < NUM_WAKE; c++) begin
      if (cyc_wake[c].valid && (cyc_wake[c].shadow & exp_cancel) == '0) begin
        reg_ready[cyc_wake[c].rclass][cyc_wake[c].tag] = 1'b1;
        reg_shadow[cyc_wake[c].rclass][cyc_wake[c].tag] = cyc_wake[c].shadow & ~exp_close;
        for (int id = 0; id < num_uops; id++) begin
          if (uops[id].state == U_WAIT || uops[id].state == U_ISSUED) begin
            for (int s = 0; s < 2; s++) begin
              if (uops[id].src_valid[s] && uops[id].src_tag[s] == cyc_wake[c].tag &&
                  uops[id].src_class[s] == cyc_wake[c].rclass && uops[id].src_tag[s] != '0) begin
                uops[id].src_ready[s] = 1'b1;
                uops[id].src_shadow[s] = cyc_wake[c].shadow & ~exp_close;
              end
            end
          end
        end
      end
    end

    // Fills
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].state == U_MISSED && uops[id].fill_cycle == cycle) begin
        if (killed_now(id)) begin
          uops[id].state = U_KILLED;
        end else begin
          uops[id].state = U_DONE;
          uops[id].completions++;
        end
      end
    end

    // Stores and integer micro-ops finish once no slot can reach them
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].kind != K_LOAD && uops[id].state == U_ISSUED && uops[id].sel_cycle < cycle &&
          (uops[id].sel_shadow & ~exp_close) == '0 && (uops[id].sel_shadow & exp_cancel) == '0 &&
          (uops[id].kind != K_MUL || cycle >= uops[id].sel_cycle + 2)) begin
        uops[id].state = U_DONE;
        uops[id].completions++;
      end
    end

    // Kill
    for (int id = 0; id < num_uops; id++) begin
      if (killed_now(id) && uops[id].state != U_DONE) begin
        uops[id].state = U_KILLED;
      end
    end
    for (int n = ds_queue.size() - 1; n >= 0; n--) begin
      if (killed_now(ds_queue[n])) begin
        uops[ds_queue[n]].state = U_KILLED;
        ds_queue.delete(n);
      end
    end
    for (int n = mem_order.size() - 1; n >= 0; n--) begin
      if (uops[mem_order[n]].state == U_KILLED || uops[mem_order[n]].state == U_DONE ||
          uops[mem_order[n]].state == U_MISSED) begin
        mem_order.delete(n);
      end
    end

    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].state == U_DS) begin
        uops[id].state = U_WAIT;
      end
    end

    exp_close = next_close;
    exp_cancel = next_cancel;
    exp_miss = next_miss;
    exp_bank = next_bank;
  endtask

  // Loads reaching S+1 to S+3 whose mask hits the cancel are dropped by the
  // scheduler and never get a status; the model marks them back to waiting
  // above, and their slot stays unset.

  // OCCUPANCY
  // Entries the queue holds in this cycle are the model's waiting and issued
  // loads and stores, since a write shows from the cycle after dispatch.
  function automatic void check_counts();
    int occ[NUM_THREADS];
    int port_n[2];
    int total;
    total = 0;
    port_n = '{0, 0};
    for (int t = 0; t < NUM_THREADS; t++) occ[t] = 0;
    for (int id = 0; id < num_uops; id++) begin
      if ((uops[id].kind == K_LOAD || uops[id].kind == K_STORE) &&
          (uops[id].state == U_WAIT || uops[id].state == U_ISSUED)) begin
        occ[uops[id].tid]++;
        if (uops[id].port < 2) port_n[uops[id].port]++;
        total++;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (iq_if.occ[t] !== IQ_COUNT_W'(occ[t])) begin
        fail($sformatf("thread %0d occupancy %0d, model %0d", t, iq_if.occ[t], occ[t]));
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (iq_if.port_occ[p] !== IQ_COUNT_W'(port_n[p])) begin
        fail($sformatf("port %0d occupancy %0d, model %0d", p + 4, iq_if.port_occ[p], port_n[p]));
      end
    end
    if (iq_if.free_count !== IQ_COUNT_W'(MEM_IQ_ENTRIES - total)) begin
      fail($sformatf("free count %0d, model %0d", iq_if.free_count, MEM_IQ_ENTRIES - total));
    end
  endfunction

  // CYCLE LOOP
  task automatic run_cycles(int n);
    repeat (n) begin
      @(posedge clk);
      cycle++;
      #1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        kill_now[t] = kill_pending[t];
        flush_if.kill[t] = kill_pending[t];
        kill_pending[t] = '0;
      end
      drive_cycle_inputs();
      check_counts();
      #1;
      for (int c = 0; c < NUM_WAKE; c++) begin
        cyc_wake[c] = wake_if.wake[c];
      end
      // Cancelled wakeups are dropped by every receiver.
      for (int c = 0; c < NUM_WAKE; c++) begin
        if ((cyc_wake[c].shadow & dut_cancel) != '0) begin
          cyc_wake[c].valid = 1'b0;
        end
      end
      drive_dispatch();
      #1;
      check_and_update();
      if (cycle > MAX_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  endtask

  function automatic logic drained();
    if (ds_queue.size() > 0) begin
      return 1'b0;
    end
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].state != U_DONE && uops[id].state != U_KILLED) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(string what);
    int limit;
    limit = 2000;
    while (!drained() && limit > 0) begin
      run_cycles(1);
      limit--;
    end
    run_cycles(8);
    if (!drained()) begin
      for (int id = 0; id < num_uops; id++) begin
        if (uops[id].state != U_DONE && uops[id].state != U_KILLED) begin
          $display("  stuck micro-op %0d kind %s state %s", id, uops[id].kind.name(),
                   uops[id].state.name());
        end
      end
      fail($sformatf("%s: micro-ops left after drain", what));
    end
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].state == U_DONE && uops[id].completions != 1) begin
        fail($sformatf("%s: micro-op %0d completed %0d times", what, id, uops[id].completions));
      end
    end
    if (iq_if.free_count !== IQ_COUNT_W'(MEM_IQ_ENTRIES)) begin
      fail($sformatf("%s: %0d entries free after drain", what, iq_if.free_count));
    end
    // Start the next scenario from an empty table
    num_uops = 0;
    mem_order.delete();
    ext_wait.delete();
    tag_next = 0;
  endtask

  function automatic void release_new();
    for (int id = 0; id < num_uops; id++) begin
      if (uops[id].state == U_NEW && (uops[id].kind == K_ALU || uops[id].kind == K_MUL)) begin
        uops[id].state = U_WAIT;
        for (int s = 0; s < 2; s++) begin
          uops[id].src_ready[s] = tag_ready(uops[id].src_class[s], uops[id].src_tag[s]);
          uops[id].src_shadow[s] = (uops[id].src_tag[s] == '0) ? '0 :
              reg_shadow[uops[id].src_class[s]][uops[id].src_tag[s]];
        end
      end
    end
  endfunction

  // The kill is a one-cycle pulse in the next cycle run.
  task automatic set_kill(int tid, rob_id_t rob, bit all);
    kill_pending[tid].valid = 1'b1;
    kill_pending[tid].all = all;
    kill_pending[tid].rob = rob;
  endtask

  // DIRECTED SCENARIOS
  // Load, its dependent load, an ALU on the load and a store on the ALU:
  // every one at its earliest cycle, with the status chosen by the caller.
  task automatic chain(string name, ld_status_e status, int late_ds);
    int ld;
    int dep;
    int alu;
    int st;
    int mul;
    int st2;
    int alu2;
    int st3;
    force_status = 1;
    forced_status.delete();
    forced_status.push_back(status);
    for (int n = 0; n < 8; n++) begin
      forced_status.push_back(LD_HIT);
    end
    ld = add_uop(K_LOAD, 0, -1, -1);
    dep = add_uop(K_LOAD, 0, ld, -1);
    alu = add_uop(K_ALU, 0, ld, -1);
    mul = add_uop(K_MUL, 0, ld, -1);
    st = add_uop(K_STORE, 0, alu, -1);
    st2 = add_uop(K_STORE, 0, mul, ld);
    alu2 = add_uop(K_ALU, 0, alu, -1);
    st3 = add_uop(K_STORE, 0, alu2, dep);
    release_new();
    ds_pct = 100;
    if (late_ds > 0) begin
      // Hold back the stores until the given cycle after the load's select.
      ds_queue.delete();
      ds_queue.push_back(ld);
      ds_queue.push_back(dep);
      run_cycles(late_ds);
      ds_queue.push_back(st);
      ds_queue.push_back(st2);
      ds_queue.push_back(st3);
    end
    drain(name);
    force_status = 0;
  endtask

  task automatic read_budget();
    int a;
    int b;
    int s1;
    int s2;
    ds_pct = 0;
    for (int n = 0; n < 6; n++) begin
      a = add_uop(K_LOAD, n % NUM_THREADS, -1, -1);
      b = add_uop(K_LOAD, n % NUM_THREADS, -1, -1);
      s1 = add_uop(K_STORE, n % NUM_THREADS, -1, -1);
    end
    s2 = add_uop(K_STORE, 0, -1, -1, 1);
    ds_pct = 100;
    hit_pct = 100;
    miss_pct = 0;
    drain("read_budget");
  endtask

  // Status for a load killed in the same cycle must be ignored.
  task automatic kill_at_status();
    int ld;
    int keep;
    int dep;
    force_status = 1;
    forced_status.delete();
    forced_status.push_back(LD_MISS);
    forced_status.push_back(LD_HIT);
    keep = add_uop(K_LOAD, 1, -1, -1);
    ld = add_uop(K_LOAD, 1, -1, -1);
    dep = add_uop(K_STORE, 1, ld, -1);
    ds_pct = 100;
    run_cycles(1);  // written
    run_cycles(4);  // selected in the first, status due in the next
    set_kill(1, uops[keep].rob, 0);
    run_cycles(1);
    drain("kill_at_status");
    force_status = 0;
  endtask

  // Two independent loads of one thread issue together on both load ports
  // and get the same status, each with a dependent load that its wakeup
  // woke. Every group must add two to the thread's count.
  task automatic paired_status(string name, ld_status_e status);
    localparam int GROUPS = 8;
    int first;
    int second;
    int dep;
    int pairs_at_start;
    int miss_at_start;
    int bank_at_start;
    int counted;
    pairs_at_start = n_status_pair;
    miss_at_start = n_replay_miss;
    bank_at_start = n_replay_bank;
    force_status = 1;
    hit_pct = 100;
    miss_pct = 0;
    ds_pct = 100;
    for (int g = 0; g < GROUPS; g++) begin
      forced_status.delete();
      forced_status.push_back(status);
      forced_status.push_back(status);
      first = add_uop(K_LOAD, 1, -1, -1);
      second = add_uop(K_LOAD, 1, -1, -1);
      dep = add_uop(K_LOAD, 1, first, -1);
      dep = add_uop(K_LOAD, 1, second, -1);
      drain(name);
    end
    force_status = 0;
    counted = (status == LD_MISS) ? n_replay_miss - miss_at_start : n_replay_bank - bank_at_start;
    if (n_status_pair - pairs_at_start != GROUPS) begin
      fail($sformatf("%s: %0d of %0d groups gave both statuses in one cycle", name,
                     n_status_pair - pairs_at_start, GROUPS));
    end
    if (counted != 2 * GROUPS) begin
      fail($sformatf("%s: %0d counted for %0d statuses", name, counted, 2 * GROUPS));
    end
  endtask

  // A wrong-path load acts on its status in the cycle the kill arrives, so
  // its entry is both released and killed and must leave the counts once.
  // The older load of the same thread and a store of another thread stay,
  // and a younger dependent store goes with the kill.
  task automatic release_kill(string name, ld_status_e status);
    int keep;
    int ld;
    int st;
    int other;
    int events_at_start;
    events_at_start = n_release_kill;
    force_status = 1;
    forced_status.delete();
    forced_status.push_back(LD_HIT);
    forced_status.push_back(status);
    for (int n = 0; n < 8; n++) begin
      forced_status.push_back(LD_HIT);
    end
    keep = add_uop(K_LOAD, NUM_THREADS - 1, -1, -1);
    ld = add_uop(K_LOAD, NUM_THREADS - 1, -1, -1);
    st = add_uop(K_STORE, NUM_THREADS - 1, ld, -1);
    other = add_uop(K_STORE, 0, -1, -1);
    ds_pct = 100;
    hit_pct = 100;
    miss_pct = 0;
    run_cycles(1);  // written
    run_cycles(5);  // selected in the first, status acted on in the next
    if (uops[ld].state != U_ISSUED || uops[ld].sel_cycle + 5 != cycle + 1) begin
      fail($sformatf("%s: load %0d not due to act in the kill cycle", name, ld));
    end
    set_kill(NUM_THREADS - 1, uops[keep].rob, 0);
    run_cycles(1);
    if (n_release_kill == events_at_start) begin
      fail($sformatf("%s: no load was released and killed in one cycle", name));
    end
    drain(name);
    force_status = 0;
  endtask

  task automatic random_traffic(string name, int uops_total, bit with_kill);
    int made;
    made = 0;
    hit_pct = 60;
    miss_pct = 20;
    ds_pct = 70;
    while (made < uops_total) begin
      int batch;
      batch = $urandom_range(30, 10);
      for (int n = 0; n < batch && made < uops_total; n++) begin
        int tid;
        int pick;
        int src0;
        int src1;
        tid = $urandom_range(NUM_THREADS - 1);
        src0 = -1;
        src1 = -1;
        if (num_uops > 0 && $urandom_range(99) < 60) begin
          src0 = num_uops - 1 - $urandom_range((num_uops > 6) ? 5 : num_uops - 1);
          if (uops[src0].tid != tid_t'(tid) || !uops[src0].dst_valid) begin
            src0 = -1;
          end
        end
        if (num_uops > 0 && $urandom_range(99) < 30) begin
          src1 = num_uops - 1 - $urandom_range((num_uops > 6) ? 5 : num_uops - 1);
          if (uops[src1].tid != tid_t'(tid) || !uops[src1].dst_valid) begin
            src1 = -1;
          end
        end
        pick = $urandom_range(99);
        if (pick < 45) begin
          void'(add_uop(K_LOAD, tid, src0, -1));
        end else if (pick < 65) begin
          void'(add_uop(K_STORE, tid, src0, src1, $urandom_range(3) == 0));
        end else if (pick < 90) begin
          void'(add_uop(K_ALU, tid, src0, -1));
        end else begin
          void'(add_uop(K_MUL, tid, src0, -1));
        end
        made++;
      end
      release_new();
      if (with_kill) begin
        run_cycles($urandom_range(12, 3));
        begin
          int victim;
          victim = $urandom_range(num_uops - 1);
          set_kill(int'(uops[victim].tid), uops[victim].rob, $urandom_range(7) == 0);
          run_cycles(1);
        end
      end
      drain(name);
    end
  endtask

  // Micro-ops bound to a port and not yet selected, dispatched or not
  function automatic int pending_on(int port);
    int n;
    n = 0;
    foreach (ds_queue[k]) begin
      if (uops[ds_queue[k]].port == port) n++;
    end
    foreach (mem_order[k]) begin
      if (uops[mem_order[k]].port == port &&
          (uops[mem_order[k]].state == U_DS || uops[mem_order[k]].state == U_WAIT)) n++;
    end
    return n;
  endfunction

  // Two ready loads and a ready store with integer data ask for four reads
  // in every cycle of the stream, so one side must give way each cycle.
  task automatic read_starve();
    int stream_cycles;
    int bound;
    int contended;
    int selects[3];
    int since[int];  // first cycle a micro-op was its port's candidate
    stream_cycles = 300;
    bound = 4;
    contended = 0;
    selects = '{0, 0, 0};
    hit_pct = 100;
    miss_pct = 0;
    ds_pct = 100;
    for (int n = 0; n < stream_cycles; n++) begin
      int expect_id[3];
      int reads;

      // Top up both load ports and the store port
      for (int p = 0; p < 3; p++) begin
        while (pending_on(p) < 2) begin
          int id;
          id = add_uop((p == 2) ? K_STORE : K_LOAD, num_uops % NUM_THREADS, -1, -1);
          uops[id].port = p;
        end
      end

      // Candidates the model will expect in the coming cycle
      for (int p = 0; p < 3; p++) begin
        expect_id[p] = oldest_ready(p);
      end
      if (expect_id[0] >= 0 && expect_id[1] >= 0 && expect_id[2] >= 0) contended++;

      run_cycles(1);

      // Integer reads granted
      reads = 0;
      for (int p = 0; p < 3; p++) begin
        sel_uop_t s;
        s = sel_if.uop[p];
        if (s.valid === 1'b1 && int'(s.func) < num_uops) begin
          reads += int_reads(int'(s.func));
        end
      end
      if (reads > 3) begin
        fail($sformatf("%0d integer reads granted on ports 4 to 6", reads));
      end

      // Waiting time of each candidate
      for (int p = 0; p < 3; p++) begin
        int id;
        id = expect_id[p];
        if (id < 0) continue;
        if (!since.exists(id)) since[id] = cycle;
        if (uops[id].state == U_ISSUED && uops[id].sel_cycle == cycle) begin
          selects[p]++;
          since.delete(id);
        end else if (cycle - since[id] + 1 == bound) begin
          fail($sformatf("%s %0d on port %0d ready since cycle %0d and not selected",
                         uops[id].kind.name(), id, p + 4, since[id]));
        end
      end
    end

    // The stream must have held all three ports
    if (contended < stream_cycles / 2) begin
      fail($sformatf("read_starve: only %0d of %0d cycles had all three ports ready", contended,
                     stream_cycles));
    end
    for (int p = 0; p < 3; p++) begin
      if (selects[p] == 0) begin
        fail($sformatf("read_starve: nothing selected on port %0d", p + 4));
      end
    end
    $display("read_starve: %0d contended cycles, selects %0d/%0d/%0d on ports 4 to 6", contended,
             selects[0], selects[1], selects[2]);
    drain("read_starve");
  endtask

  // MAIN
  string test;

  initial begin
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "all";
    end
    num_uops = 0;
    tag_next = 0;
    hit_pct = 100;
    miss_pct = 0;
    ds_pct = 100;
    fill_delay = 12;
    force_status = 0;
    exp_close = '0;
    exp_cancel = '0;
    exp_miss = '0;
    exp_bank = '0;
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 2**PTAG_W; t++) begin
        reg_ready[c][t] = 1'b0;
        reg_shadow[c][t] = '0;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_next[t] = '0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_now[t] = '0;
      kill_pending[t] = '0;
    end
    flush_if.kill = '0;
    iq_if.wr_valid = '0;
    iq_if.wr_entry = '0;
    wb_if.ld_status = '0;
    drv_int_a = '0;
    drv_int_b = '0;
    drv_fp = '0;
    drv_late = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    if (test == "all" || test == "hit_chain") chain("hit_chain", LD_HIT, 0);
    if (test == "all" || test == "miss_chain") chain("miss_chain", LD_MISS, 0);
    if (test == "all" || test == "bank_chain") chain("bank_chain", LD_BANK, 0);
    // A consumer in DS in the S+5 cycle, for hit and for miss
    if (test == "all" || test == "ds_close") chain("ds_close", LD_HIT, 6);
    if (test == "all" || test == "ds_cancel") chain("ds_cancel", LD_MISS, 6);
    if (test == "all" || test == "read_budget") read_budget();
    if (test == "all" || test == "kill_at_status") kill_at_status();
    if (test == "all" || test == "paired_status") begin
      paired_status("paired_miss", LD_MISS);
      paired_status("paired_bank", LD_BANK);
    end
    if (test == "all" || test == "release_kill") begin
      release_kill("release_kill_hit", LD_HIT);
      release_kill("release_kill_miss", LD_MISS);
    end
    if (test == "all" || test == "random") random_traffic("random", 1500, 0);
    if (test == "all" || test == "random_kill") random_traffic("random_kill", 1500, 1);
    if (test == "all" || test == "read_starve") read_starve();

    $display("events: %0d selects, %0d close cycles, %0d cancel cycles, %0d selects held by a cancel, %0d over-budget cycles, %0d selects held by a killed pick's reads, %0d kills, %0d dispatch reads of a resolving slot, %0d loads released and killed at once, %0d paired replay statuses",
             n_select, n_close, n_cancel, n_sel_killed, n_budget, n_budget_killed, n_kill, n_ds_slot,
             n_release_kill, n_status_pair);
    if (errors == 0) begin
      $display("TEST PASSED mem_sched_%s", test);
    end else begin
      $fatal(1, "TEST FAILED mem_sched_%s with %0d errors", test, errors);
    end
    $finish;
  end

endmodule
