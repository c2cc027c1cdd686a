module tb_free_list;
  import kv_pkg::*;

  localparam int NUM_CLASSES = 2;
  localparam int MAX_REGS = (INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS;
  localparam int RESET_MAPPED = NUM_THREADS * ARCH_REGS;
  localparam int PART = ROB_ENTRIES / NUM_THREADS;  // thread queue in the widest mode
  localparam int WATCHDOG_CYCLES = 200000;

  localparam int ST_FREE = 0;
  localparam int ST_INFLIGHT = 1;
  localparam int ST_MAPPED = 2;
  localparam int ST_HELD = 3;  // taken last cycle, owner write pending

  typedef struct packed {
    int      taken_cycle;
    rob_id_t rob;
    logic    has_dst;
    logic    cls;
    areg_t   areg;
    ptag_t   new_tag;
    ptag_t   old_tag;
  } uop_rec_t;

  // One micro-op offered to RN1 in a cycle
  typedef struct packed {
    tid_t  tid;
    logic  has_dst;
    logic  cls;
    areg_t areg;
  } pop_req_t;

  `define TB_FREE_LISTS
  `include "tb_rename_path_units.svh"
  `undef TB_FREE_LISTS

  // INTERFACE ACCESS BY CLASS
  logic    [NUM_CLASSES-1:0][NUM_THREADS-1:0][TAKE_W-1:0] grant_d;
  tid_t    [NUM_CLASSES-1:0][WIDTH-1:0]                pop_tid_d;
  rob_id_t [NUM_CLASSES-1:0][WIDTH-1:0]                pop_rob_d;
  tid_t    [NUM_CLASSES-1:0][WIDTH-1:0]                taken_tid_q;
  rob_id_t [NUM_CLASSES-1:0][WIDTH-1:0]                taken_rob_q;
  int                                                  prepick_count_s[NUM_CLASSES];
  ptag_t   [NUM_CLASSES-1:0][PREPICK_DEPTH-1:0]        prepick_tag_s;
  logic    [NUM_CLASSES-1:0][PREPICK_DEPTH:1]          prepick_level_s;
  int                                                  free_count_s[NUM_CLASSES];
  logic    [NUM_CLASSES-1:0][MAX_REGS-1:0]             dut_avail;
  logic    [NUM_CLASSES-1:0][MAX_REGS-1:0]             dut_inflight;

  // Rename sends the owner and id of each taken tag from flops.
  always_ff @(posedge clk) begin
    taken_tid_q <= pop_tid_d;
    taken_rob_q <= pop_rob_d;
  end

  assign u_int_fl_if.grant     = grant_d[0];
  assign u_int_fl_if.taken_tid = taken_tid_q[0];
  assign u_int_fl_if.taken_rob = taken_rob_q[0];
  assign u_fp_fl_if.grant      = grant_d[1];
  assign u_fp_fl_if.taken_tid  = taken_tid_q[1];
  assign u_fp_fl_if.taken_rob  = taken_rob_q[1];

  always_comb begin
    prepick_count_s[0] = int'(u_int_fl_if.prepick_count);
    prepick_count_s[1] = int'(u_fp_fl_if.prepick_count);
    prepick_tag_s[0]   = u_int_fl_if.prepick_tag;
    prepick_tag_s[1]   = u_fp_fl_if.prepick_tag;
    prepick_level_s[0] = u_int_fl_if.prepick_level;
    prepick_level_s[1] = u_fp_fl_if.prepick_level;
    free_count_s[0]    = int'(u_int_fl_if.free_count);
    free_count_s[1]    = int'(u_fp_fl_if.free_count);
    dut_avail          = '0;
    dut_inflight       = '0;
    dut_avail[0][INT_PREGS-1:0]    = u_int_free_list.avail_q;
    dut_avail[1][FP_PREGS-1:0]     = u_fp_free_list.avail_q;
    dut_inflight[0][INT_PREGS-1:0] = u_int_free_list.inflight_q;
    dut_inflight[1][FP_PREGS-1:0]  = u_fp_free_list.inflight_q;
  end

  // MODEL STATE
  int       num_regs[NUM_CLASSES];
  int       tag_state[NUM_CLASSES][MAX_REGS];
  int       model_free[NUM_CLASSES];
  int       released_last[NUM_CLASSES];  // tags that became free in the last cycle
  uop_rec_t uops[NUM_THREADS][$];
  int       spec_map[NUM_THREADS][NUM_CLASSES][ARCH_REGS];
  int       comm_map[NUM_THREADS][NUM_CLASSES][ARCH_REGS];
  rob_id_t  tail_rob[NUM_THREADS];
  int       errors;
  int       pops_total[NUM_CLASSES];
  int       stat_killed_grants;  // grants that a kill of the take cycle dropped
  int       part_base[NUM_THREADS];  // reorder buffer region of each thread
  int       part_size[NUM_THREADS];

  // REGAIN MODEL
  int       killed_now[NUM_THREADS];  // thread was killed in the cycle being driven
  int       killed_last[NUM_THREADS];  // thread was killed in the last cycle
  int       freed_now[NUM_THREADS][NUM_CLASSES];  // tags the kill frees in this cycle
  int       freed_last[NUM_THREADS][NUM_CLASSES];
  int       regain_s[NUM_CLASSES];  // OR over the threads, for the take of the last cycle
  int       taken_last[NUM_CLASSES];  // tags RN1 took in the last cycle
  int       refill_floor[NUM_CLASSES];  // pre-picked tags promised to the next RN1
  int       regain_cycles[NUM_CLASSES];
  int       regain_total[NUM_CLASSES];
  int       regain_cases;

  always_comb begin
    regain_s[0] = int'(u_int_fl_if.regain_option[taken_last[0]]);
    regain_s[1] = int'(u_fp_fl_if.regain_option[taken_last[1]]);
  end

  function automatic rob_id_t rob_base(int t);
    return rob_id_t'(part_base[t]);
  endfunction

  function automatic rob_id_t rob_next(int t, rob_id_t rob);
    rob_id_t next;
    if (int'(rob[ROB_IDX_W-1:0]) == part_base[t] + part_size[t] - 1) begin
      next = rob_base(t);
      next[ROB_IDX_W] = !rob[ROB_IDX_W];
    end else begin
      next = rob + 1'b1;
    end
    return next;
  endfunction

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  task automatic model_reset();
    num_regs[0] = INT_PREGS;
    num_regs[1] = FP_PREGS;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      model_free[c]    = 0;
      released_last[c] = 0;
      taken_last[c]    = 0;
      for (int p = 0; p < MAX_REGS; p++) begin
        if (p >= num_regs[c]) begin
          tag_state[c][p] = ST_MAPPED;
        end else if (p < RESET_MAPPED) begin
          tag_state[c][p] = ST_MAPPED;
        end else begin
          tag_state[c][p] = ST_FREE;
          model_free[c]++;
        end
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      refill_floor[c] = 0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      killed_now[t]  = 0;
      killed_last[t] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        freed_now[t][c]  = 0;
        freed_last[t][c] = 0;
      end
      uops[t].delete();
      tail_rob[t] = rob_base(t);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          spec_map[t][c][a] = t * ARCH_REGS + a;
          comm_map[t][c][a] = t * ARCH_REGS + a;
        end
      end
    end
  endtask

  function automatic void set_state(int c, int p, int from, int to);
    if (tag_state[c][p] != from) begin
      fail($sformatf("model: class %0d tag %0d in state %0d, expected %0d", c, p,
                     tag_state[c][p], from));
    end
    if (from != ST_FREE && to == ST_FREE) begin
      model_free[c]++;
      released_last[c]++;
    end
    if (from == ST_FREE && to != ST_FREE) begin
      model_free[c]--;
    end
    tag_state[c][p] = to;
  endfunction

  // IDLE INPUTS
  task automatic drive_idle();
    grant_d = '0;
    pop_tid_d = '0;
    pop_rob_d = '0;
    u_commit_if.cm = '0;
    u_commit_if.old_tag = '0;
    u_commit_if.count = '0;
    u_commit_if.int_count = '0;
    u_commit_if.fp_count = '0;
    u_commit_if.load_count = '0;
    u_commit_if.store_count = '0;
    u_commit_if.head_exc = '0;
    u_commit_if.head_refetch = '0;
    u_commit_if.head_irq = '0;
    u_commit_if.head_cause = '0;
    u_commit_if.head_tval = '0;
    u_commit_if.head_pc = '0;
    u_flush_if.kill = '0;
    u_flush_if.restore_ckpt = '0;
    u_flush_if.ckpt = '0;
    u_flush_if.ckpt_free = '0;
    u_flush_if.ckpt_free_id = '0;
  endtask

  // Reset is held for several cycles with random values on every input.
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    for (int n = 0; n < 4; n++) begin
      for (int b = 0; b < $bits(grant_d); b++) grant_d[b/(NUM_THREADS*TAKE_W)][(b/TAKE_W)%NUM_THREADS][b%TAKE_W] = 1'($urandom);
      for (int b = 0; b < $bits(pop_tid_d); b++) pop_tid_d[b] = 1'($urandom);
      for (int b = 0; b < $bits(pop_rob_d); b++) pop_rob_d[b] = 1'($urandom);
      for (int b = 0; b < $bits(u_commit_if.cm); b++) u_commit_if.cm[b/$bits(commit_t)][b%$bits(commit_t)] = 1'($urandom);
      for (int b = 0; b < $bits(u_commit_if.old_tag); b++) u_commit_if.old_tag[b/PTAG_W][b%PTAG_W] = 1'($urandom);
      for (int b = 0; b < $bits(u_flush_if.kill); b++) u_flush_if.kill[b/$bits(kill_t)][b%$bits(kill_t)] = 1'($urandom);
      @(negedge clk);
    end
    drive_idle();
    rst_n = 1'b1;
    model_reset();
  endtask

  // OUTPUT CHECK
  // Runs at the falling edge, when the registered outputs show the state
  // after every event of the last cycle.
  task automatic check_outputs();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [MAX_REGS-1:0] queued;
      int recount;
      queued = '0;
      if ($isunknown(prepick_count_s[c]) || $isunknown(free_count_s[c]) ||
          $isunknown(prepick_tag_s[c]) || $isunknown(prepick_level_s[c])) begin
        fail($sformatf("class %0d: unknown value on an output", c));
        continue;
      end
      for (int x = 1; x <= PREPICK_DEPTH; x++) begin
        if (prepick_level_s[c][x] != (prepick_count_s[c] >= x)) begin
          fail($sformatf("class %0d: prepick_level %b with prepick_count %0d", c,
                         prepick_level_s[c], prepick_count_s[c]));
          break;
        end
      end
      if (prepick_count_s[c] > PREPICK_DEPTH || prepick_count_s[c] > model_free[c]) begin
        fail($sformatf("class %0d: prepick_count %0d with %0d free", c, prepick_count_s[c],
                       model_free[c]));
      end
      for (int j = 0; j < prepick_count_s[c] && j < PREPICK_DEPTH; j++) begin
        int tag;
        tag = int'(prepick_tag_s[c][j]);
        if (tag >= num_regs[c]) begin
          fail($sformatf("class %0d: pre-picked tag %0d out of range", c, tag));
        end else begin
          if (tag_state[c][tag] != ST_FREE) begin
            fail($sformatf("class %0d: pre-picked tag %0d is not free", c, tag));
          end
          if (queued[tag]) begin
            fail($sformatf("class %0d: tag %0d pre-picked twice", c, tag));
          end
          queued[tag] = 1'b1;
        end
      end
      recount = 0;
      for (int p = 0; p < num_regs[c]; p++) begin
        recount += (tag_state[c][p] == ST_FREE) ? 1 : 0;
      end
      if (free_count_s[c] != recount - released_last[c]) begin
        fail($sformatf("class %0d: free_count %0d, recount %0d less %0d released last cycle", c,
                       free_count_s[c], recount, released_last[c]));
      end
      if (free_count_s[c] > model_free[c] ||
          free_count_s[c] < model_free[c] - released_last[c]) begin
        fail($sformatf("class %0d: free_count %0d, model %0d with %0d just released", c,
                       free_count_s[c], model_free[c], released_last[c]));
      end
      if (prepick_count_s[c] < refill_floor[c]) begin
        fail($sformatf("class %0d: %0d tags pre-picked, %0d promised by the last regain", c,
                       prepick_count_s[c], refill_floor[c]));
      end
      begin
        int freed_any;
        freed_any = 0;
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (killed_last[t] != 0) freed_any += freed_last[t][c];
        end
        if (regain_s[c] > WIDTH || regain_s[c] > freed_any) begin
          fail($sformatf("class %0d: regain %0d with %0d tags freed for killed threads", c,
                         regain_s[c], freed_any));
        end
        if (regain_s[c] != 0) begin
          regain_cycles[c]++;
          regain_total[c] += regain_s[c];
        end
      end
      for (int p = 0; p < num_regs[c]; p++) begin
        logic dut_free;
        dut_free = dut_avail[c][p] || queued[p];
        if (dut_free != (tag_state[c][p] == ST_FREE) ||
            dut_inflight[c][p] != (tag_state[c][p] == ST_INFLIGHT)) begin
          fail($sformatf("class %0d: tag %0d free %0b in flight %0b, model state %0d", c, p,
                         dut_free, dut_inflight[c][p], tag_state[c][p]));
        end
      end
    end
  endtask

  // ONE CYCLE
  // Events of the cycle are applied to the model in the order commit, kill,
  // take. Commits and kills act on micro-ops taken in earlier cycles.
  int       cm_tid[$];  // thread of each commit slot, in slot order
  int       kill_kind[NUM_THREADS];  // 0 none, 1 mispredict, 2 full flush
  int       kill_index[NUM_THREADS];  // surviving micro-ops for a mispredict
  pop_req_t pops[$];

  task automatic run_cycle();
    kill_t [NUM_THREADS-1:0] kill;
    int pop_slot[NUM_CLASSES];

    check_outputs();
    grant_d = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      released_last[c] = 0;
      pop_slot[c] = 0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      killed_now[t] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        freed_now[t][c] = 0;
      end
    end
    drive_idle();

    // Tags taken last cycle are written into the owner table now.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int p = 0; p < num_regs[c]; p++) begin
        if (tag_state[c][p] == ST_HELD) begin
          tag_state[c][p] = ST_INFLIGHT;
        end
      end
    end

    // Commit
    for (int i = 0; i < cm_tid.size() && i < WIDTH; i++) begin
      uop_rec_t u;
      int t;
      t = cm_tid[i];
      u = uops[t].pop_front();
      u_commit_if.cm[i].valid = 1'b1;
      u_commit_if.cm[i].tid = tid_t'(t);
      u_commit_if.cm[i].rob = u.rob;
      u_commit_if.cm[i].dst_valid = u.has_dst;
      u_commit_if.cm[i].dst_class = rclass_e'(u.cls);
      u_commit_if.cm[i].dst_areg = u.areg;
      if (u.has_dst) begin
        u_commit_if.cm[i].dst_tag = u.new_tag;
        u_commit_if.old_tag[i] = u.old_tag;
        set_state(u.cls, u.new_tag, ST_INFLIGHT, ST_MAPPED);
        set_state(u.cls, u.old_tag, ST_MAPPED, ST_FREE);
        comm_map[t][u.cls][u.areg] = u.new_tag;
      end else begin
        u_commit_if.cm[i].dst_tag = ptag_t'($urandom);
        u_commit_if.old_tag[i] = ptag_t'($urandom);
      end
    end

    // Kill
    kill = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill_kind[t] == 1) begin
        kill[t].valid = 1'b1;
        kill[t].rob = uops[t][kill_index[t]-1].rob;
        while (uops[t].size() > kill_index[t]) begin
          uop_rec_t u;
          u = uops[t].pop_back();
          if (u.has_dst) begin
            set_state(u.cls, u.new_tag, ST_INFLIGHT, ST_FREE);
            spec_map[t][u.cls][u.areg] = u.old_tag;
            freed_now[t][u.cls]++;
          end
        end
      end else if (kill_kind[t] == 2) begin
        kill[t].valid = 1'b1;
        kill[t].all = 1'b1;
        kill[t].rob = rob_id_t'($urandom);
        while (uops[t].size() > 0) begin
          uop_rec_t u;
          u = uops[t].pop_back();
          if (u.has_dst) begin
            set_state(u.cls, u.new_tag, ST_INFLIGHT, ST_FREE);
            freed_now[t][u.cls]++;
          end
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            spec_map[t][c][a] = comm_map[t][c][a];
          end
        end
      end
    end
    u_flush_if.kill = kill;
    for (int t = 0; t < NUM_THREADS; t++) begin
      killed_now[t] = kill[t].valid;
    end

    // Take
    for (int i = 0; i < pops.size(); i++) begin
      uop_rec_t u;
      int t;
      int c;
      t = int'(pops[i].tid);
      c = int'(pops[i].cls);
      u = '0;
      u.taken_cycle = cycle;
      u.rob = tail_rob[t];
      tail_rob[t] = rob_next(t, tail_rob[t]);
      u.has_dst = pops[i].has_dst;
      u.cls = pops[i].cls;
      u.areg = pops[i].areg;
      if (u.has_dst) begin
        if (pop_slot[c] >= prepick_count_s[c]) begin
          fail("testbench: take beyond prepick_count");
        end
        u.new_tag = prepick_tag_s[c][pop_slot[c]];
        pop_tid_d[c][pop_slot[c]] = tid_t'(t);
        pop_rob_d[c][pop_slot[c]] = u.rob;
        grant_d[c][t] = grant_d[c][t] + TAKE_W'(1);
        pop_slot[c]++;
        pops_total[c]++;
        if (kill_kind[t] != 0) begin
          fail("testbench: take for a thread killed in the take cycle");
        end
        u.old_tag = ptag_t'(spec_map[t][c][u.areg]);
        spec_map[t][c][u.areg] = int'(u.new_tag);
        set_state(c, u.new_tag, ST_FREE, ST_HELD);
      end
      if (kill_kind[t] == 0) begin
        uops[t].push_back(u);
      end
    end
    // A thread killed now may hold a grant of the cycle before, which the
    // free lists must drop.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int room;
      room = prepick_count_s[c] - pop_slot[c];
      if (room > WIDTH - pop_slot[c]) room = WIDTH - pop_slot[c];
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (kill_kind[t] != 0 && room > 0 && $urandom_range(1, 0) == 1) begin
          int extra;
          extra = $urandom_range(room, 1);
          grant_d[c][t] = TAKE_W'(extra);
          room -= extra;
          stat_killed_grants++;
        end
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      refill_floor[c] = prepick_count_s[c] - pop_slot[c] + regain_s[c];
      taken_last[c] = pop_slot[c];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      killed_last[t] = killed_now[t];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        freed_last[t][c] = freed_now[t][c];
      end
    end

    // Kills restart the thread behind the surviving micro-ops.
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill_kind[t] != 0) begin
        if (uops[t].size() > 0) begin
          tail_rob[t] = rob_next(t, uops[t][$].rob);
        end
      end
      kill_kind[t] = 0;
    end
    cm_tid.delete();
    pops.delete();
    @(negedge clk);
  endtask

  // REQUEST HELPERS
  function automatic areg_t random_areg(int c);
    areg_t a;
    a = areg_t'($urandom_range(ARCH_REGS - 1, 0));
    if (c == 0 && a == 0) begin
      a = 1;
    end
    return a;
  endfunction

  // Adds a micro-op of thread t with a destination of class c when a
  // pre-picked tag is left for it.
  function automatic bit add_pop(int t, int c, int areg, inout int want[NUM_CLASSES]);
    pop_req_t r;
    if (pops.size() >= WIDTH || want[c] >= prepick_count_s[c]) begin
      return 1'b0;
    end
    r.tid = tid_t'(t);
    r.has_dst = 1'b1;
    r.cls = c[0];
    r.areg = areg_t'(areg);
    pops.push_back(r);
    want[c]++;
    return 1'b1;
  endfunction

  function automatic int outstanding(int t);
    int n;
    n = uops[t].size();
    for (int i = 0; i < pops.size(); i++) begin
      if (int'(pops[i].tid) == t) begin
        n++;
      end
    end
    return n;
  endfunction

  task automatic flush_all();
    for (int k = 0; k < NUM_THREADS; k++) begin
      kill_kind[k] = 2;
    end
    run_cycle();
    for (int n = 0; n < 4; n++) begin
      run_cycle();
    end
  endtask

  // Full flush of every thread, then checks that the free list agrees with
  // the model and hands out exactly the model's free tags. The classes are
  // emptied one at a time because the reorder buffer cannot hold both.
  task automatic drain_check(input string phase);
    int want[NUM_CLASSES];
    int t;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      flush_all();
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (free_count_s[k] != model_free[k]) begin
          fail($sformatf("%s: class %0d free_count %0d after flush, model %0d", phase, k,
                         free_count_s[k], model_free[k]));
        end
        if (prepick_count_s[k] !=
            ((model_free[k] < PREPICK_DEPTH) ? model_free[k] : PREPICK_DEPTH)) begin
          fail($sformatf("%s: class %0d prepick_count %0d after flush with %0d free", phase, k,
                         prepick_count_s[k], model_free[k]));
        end
      end
      t = 0;
      for (int n = 0; n < 2 * MAX_REGS && model_free[c] > 0; n++) begin
        want = '{0, 0};
        for (int s = 0; s < WIDTH; s++) begin
          if (outstanding(t) >= PART) begin
            t = (t + 1) % NUM_THREADS;
          end
          if (outstanding(t) < PART) begin
            void'(add_pop(t, c, random_areg(c), want));
          end
        end
        run_cycle();
      end
      for (int n = 0; n < 3; n++) begin
        run_cycle();
      end
      if (model_free[c] != 0 || free_count_s[c] != 0 || prepick_count_s[c] != 0) begin
        fail($sformatf("%s: class %0d left model %0d free, free_count %0d, prepick_count %0d",
                       phase, c, model_free[c], free_count_s[c], prepick_count_s[c]));
      end
    end
    flush_all();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (free_count_s[c] != num_regs[c] - RESET_MAPPED) begin
        fail($sformatf("%s: class %0d free_count %0d after the last flush", phase, c,
                       free_count_s[c]));
      end
    end
  endtask

  // RATE AFTER RESET
  // Every free tag is above the reset mappings, so all of them sit in the
  // upper rows of the banks.
  task automatic phase_rate();
    int sustain_cycles;
    int latency;
    int fifo_tid[$];
    int fifo_cycle[$];
    bit full_rate;
    int short_cycles;

    reset_dut();
    for (int n = 0; n < 3; n++) begin
      run_cycle();
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int need;
      need = (num_regs[c] - RESET_MAPPED < WIDTH) ? num_regs[c] - RESET_MAPPED : WIDTH;
      if (prepick_count_s[c] < need) begin
        fail($sformatf("class %0d: %0d tags pre-picked three cycles after reset", c,
                       prepick_count_s[c]));
      end
    end

    // Six takes a cycle from one class while commit returns six old tags.
    sustain_cycles = 400;
    void'($value$plusargs("SUSTAIN=%d", sustain_cycles));
    latency = 12;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      full_rate = (num_regs[c] - RESET_MAPPED) >= WIDTH * (latency + 4) + PREPICK_DEPTH;
      short_cycles = 0;
      for (int n = 0; n < sustain_cycles; n++) begin
        int want[NUM_CLASSES];
        int t;
        want = '{0, 0};
        while (fifo_tid.size() > 0 && fifo_cycle[0] + latency <= n && cm_tid.size() < WIDTH) begin
          cm_tid.push_back(fifo_tid.pop_front());
          void'(fifo_cycle.pop_front());
        end
        t = n % NUM_THREADS;
        if (full_rate && prepick_count_s[c] < WIDTH) begin
          short_cycles++;
          fail($sformatf("class %0d: only %0d tags pre-picked in sustained take cycle %0d", c,
                         prepick_count_s[c], n));
        end
        for (int s = 0; s < WIDTH; s++) begin
          if (outstanding(t) < PART && add_pop(t, c, random_areg(c), want)) begin
            fifo_tid.push_back(t);
            fifo_cycle.push_back(n);
          end
        end
        run_cycle();
      end
      while (fifo_tid.size() > 0) begin
        while (fifo_tid.size() > 0 && cm_tid.size() < WIDTH) begin
          cm_tid.push_back(fifo_tid.pop_front());
          void'(fifo_cycle.pop_front());
        end
        run_cycle();
      end
      if (full_rate) begin
        $display("class %0d: six tags taken in each of %0d cycles", c, sustain_cycles);
      end else begin
        $display("class %0d: %0d free registers are too few for six takes a cycle, rate not checked",
                 c, num_regs[c] - RESET_MAPPED);
      end
    end
    drain_check("rate");
  endtask

  // RELEASE INTO TWO BANKS
  // Every free tag is taken, six old tags in two banks are released in one
  // commit cycle, and then six takes a cycle are asked for.
  task automatic phase_two_banks();
    int bank_a;
    int bank_b;
    int old_tags[$];
    int special_tid[$];
    int special_areg[$];
    int released;
    int taken;
    int want[NUM_CLASSES];
    int t;
    int limit;
    bit short_seen;

    reset_dut();
    bank_a = 2;
    bank_b = 3;
    for (int p = 0; p < RESET_MAPPED && old_tags.size() < WIDTH; p++) begin
      if ((p % FREE_BANKS == bank_a || p % FREE_BANKS == bank_b) && (p % ARCH_REGS) != 0) begin
        old_tags.push_back(p);
        special_tid.push_back(p / ARCH_REGS);
        special_areg.push_back(p % ARCH_REGS);
      end
    end
    released = old_tags.size();

    // Take every free integer tag, the released group first.
    t = 0;
    for (int n = 0; n < 4 * INT_PREGS && model_free[0] > 0; n++) begin
      want = '{0, 0};
      while (special_tid.size() > 0 && pops.size() < WIDTH) begin
        if (!add_pop(special_tid[0], 0, special_areg[0], want)) begin
          break;
        end
        void'(special_tid.pop_front());
        void'(special_areg.pop_front());
      end
      for (int s = 0; s < WIDTH && special_tid.size() == 0; s++) begin
        if (outstanding(t) >= PART) begin
          t = (t + 1) % NUM_THREADS;
        end
        if (outstanding(t) < PART) begin
          void'(add_pop(t, 0, random_areg(0), want));
        end
      end
      run_cycle();
    end
    for (int n = 0; n < 3; n++) begin
      run_cycle();
    end
    if (prepick_count_s[0] != 0 || free_count_s[0] != 0) begin
      fail($sformatf("two banks: %0d pre-picked and %0d free after the take",
                     prepick_count_s[0], free_count_s[0]));
    end

    // The released group is the oldest of its threads.
    for (int i = 0; i < released; i++) begin
      int th;
      th = old_tags[i] / ARCH_REGS;
      cm_tid.push_back(th);
    end
    run_cycle();

    taken = 0;
    short_seen = 1'b0;
    limit = 4 + (released + 1) / 2;
    for (int n = 0; n < limit && taken < released; n++) begin
      want = '{0, 0};
      if (free_count_s[0] > prepick_count_s[0] && prepick_count_s[0] < WIDTH) begin
        short_seen = 1'b1;
      end
      for (int s = 0; s < WIDTH; s++) begin
        t = NUM_THREADS - 1 - (s % 2);
        if (outstanding(t) < PART && add_pop(t, 0, random_areg(0), want)) begin
          taken++;
        end
      end
      run_cycle();
    end
    if (taken != released) begin
      fail($sformatf("two banks: %0d of %0d released tags taken after %0d cycles", taken,
                     released, limit));
    end
    $display("two banks: %0d tags released into banks %0d and %0d, all taken within %0d cycles",
             released, bank_a, bank_b, limit);
    if (short_seen) begin
      $display("two banks: free_count ran ahead of prepick_count while the queue refilled");
    end
    drain_check("two banks");
  endtask

  // FULL FLUSH IN THE CYCLE OF A REGISTERED COMMIT
  // Thread 0 holds, in each class, two writers of one name and a third micro-op
  // of another name. The first two commit in the cycle the thread is fully
  // flushed. The second writer's tag stays mapped, the reset tag and the first
  // writer's tag are freed once by the commit, and only the third micro-op's
  // tag is freed by the flush.
  int flush_commit_cases;

  task automatic phase_flush_with_commit();
    int want[NUM_CLASSES];
    uop_rec_t held[$];
    int free_before[NUM_CLASSES];
    reset_dut();
    want = '{0, 0};
    for (int c = 0; c < NUM_CLASSES; c++) begin
      void'(add_pop(0, c, 5, want));
      void'(add_pop(0, c, 5, want));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      void'(add_pop(0, c, 6, want));
    end
    if (pops.size() != 6) begin
      fail("flush with commit: the first cycle after reset took fewer than six tags");
    end
    run_cycle();
    run_cycle();
    held = uops[0];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      free_before[c] = model_free[c];
    end

    // Commits in program order: both writers of name 5 in each class
    for (int i = 0; i < held.size(); i++) begin
      if (held[i].areg == 5) begin
        cm_tid.push_back(0);
      end else begin
        break;
      end
    end
    kill_kind[0] = 2;
    run_cycle();
    run_cycle();

    for (int i = 0; i < held.size(); i++) begin
      int c;
      c = int'(held[i].cls);
      if (held[i].areg == 5 && held[i].old_tag != ptag_t'(5)) begin
        if (tag_state[c][held[i].new_tag] != ST_MAPPED || dut_inflight[c][held[i].new_tag] ||
            dut_avail[c][held[i].new_tag]) begin
          fail($sformatf("flush with commit: class %0d new tag %0d not kept mapped", c,
                         held[i].new_tag));
        end
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (model_free[c] != free_before[c] + 3 || free_count_s[c] != model_free[c]) begin
        fail($sformatf("flush with commit: class %0d free_count %0d, model %0d, before %0d", c,
                       free_count_s[c], model_free[c], free_before[c]));
      end
    end
    flush_commit_cases++;
    drain_check("flush with commit");
  endtask

  // RECOVERY OF A THREAD HOLDING NEARLY EVERY REGISTER
  // Thread 0 takes nearly every free integer register, and thread 1 takes the
  // last pre-picked tags in the cycle of thread 0's mispredict, which frees
  // most of thread 0's tags. Those tags lie in every bank and the queue is
  // empty, so the refill after the recovery adds one of them from each bank
  // and the regain is that bank count, clamped to the width. Thread 0 then
  // takes its regain in the next cycle.
  task automatic phase_regain();
    int want[NUM_CLASSES];
    int free_int;
    int hold;
    int freed;
    int remaining;
    int expected;
    logic [FREE_BANKS-1:0] banks;

    part_base[0] = 0;
    part_size[0] = ROB_ENTRIES - PART;
    part_base[1] = ROB_ENTRIES - PART;
    part_size[1] = PART;
    reset_dut();
    free_int = INT_PREGS - RESET_MAPPED;
    remaining = (free_int / 4 < WIDTH) ? free_int / 4 : WIDTH;
    hold = (part_size[0] < free_int - remaining) ? part_size[0] : free_int - remaining;
    freed = (hold * 4 / 5 < 150) ? hold * 4 / 5 : 150;

    while (uops[0].size() + pops.size() < hold) begin
      want = '{0, 0};
      for (int s = 0; s < WIDTH && uops[0].size() + pops.size() < hold; s++) begin
        if (!add_pop(0, 0, random_areg(0), want)) begin
          break;
        end
      end
      run_cycle();
    end
    for (int n = 0; n < 4; n++) begin
      run_cycle();
    end
    if (prepick_count_s[0] != remaining || model_free[0] != remaining) begin
      fail($sformatf("regain: %0d pre-picked and %0d free before the recovery, expected %0d",
                     prepick_count_s[0], model_free[0], remaining));
    end

    // R+1: the mispredict, and thread 1 takes the last pre-picked tags
    banks = '0;
    for (int i = hold - freed; i < hold; i++) begin
      banks[int'(uops[0][i].new_tag)%FREE_BANKS] = 1'b1;
    end
    kill_kind[0]  = 1;
    kill_index[0] = hold - freed;
    want = '{0, 0};
    for (int s = 0; s < remaining; s++) begin
      void'(add_pop(1, 0, random_areg(0), want));
    end
    run_cycle();

    // R+2: the regain shows, and nothing is left in the queue to take
    // The regain takes the queue's room after the refill of R+1 as at least
    // PREPICK_DEPTH - FREE_BANKS, whatever the banks held
    expected = $countones(banks);
    if (expected > PREPICK_DEPTH - FREE_BANKS) expected = PREPICK_DEPTH - FREE_BANKS;
    if (expected > WIDTH) expected = WIDTH;
    if (regain_s[0] != expected || prepick_count_s[0] != 0) begin
      fail($sformatf("regain: %0d for %0d tags freed in %0d banks with %0d pre-picked, expected %0d",
                     regain_s[0], freed, $countones(banks), prepick_count_s[0], expected));
    end
    $display("regain: %0d tags freed in %0d banks, regain %0d at R+2", freed, $countones(banks),
             regain_s[0]);
    run_cycle();

    // R+3: thread 0 takes what thread select granted against the regain
    want = '{0, 0};
    for (int s = 0; s < expected; s++) begin
      if (!add_pop(0, 0, random_areg(0), want)) begin
        fail($sformatf("regain: only %0d tags pre-picked at R+3 for a regain of %0d",
                       prepick_count_s[0], expected));
        break;
      end
    end
    run_cycle();
    regain_cases++;
    drain_check("regain");
    part_base[0] = 0;
    part_size[0] = PART;
    part_base[1] = PART;
    part_size[1] = PART;
  endtask

  // RANDOM TRAFFIC
  task automatic phase_random();
    int cycles;
    int kills;
    int flushes;
    cycles = 3000;
    void'($value$plusargs("CYCLES=%d", cycles));
    kills = 0;
    flushes = 0;
    reset_dut();
    for (int n = 0; n < cycles; n++) begin
      int want[NUM_CLASSES];
      int pop_pct;
      int commit_pct;
      int first;
      int second;
      int group;
      // Alternate between filling and emptying the pool.
      if ((n / 300) % 2 == 0) begin
        pop_pct = 85;
        commit_pct = 40;
      end else begin
        pop_pct = 40;
        commit_pct = 90;
      end

      // Kills. A mispredicted branch was taken at least two cycles ago,
      // because the group after it in RN1 or RN2 is always killed.
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ($urandom_range(99, 0) < 3) begin
          int settled;
          settled = 0;
          foreach (uops[t][i]) begin
            if (uops[t][i].taken_cycle > cycle - 2) begin
              break;
            end
            settled++;
          end
          if (settled > 0 && $urandom_range(3, 0) != 0) begin
            kill_kind[t] = 1;
            kill_index[t] = $urandom_range(settled, 1);
            kills++;
          end else begin
            kill_kind[t] = 2;
            flushes++;
          end
        end
      end

      // Commits, in program order per thread
      if ($urandom_range(99, 0) < commit_pct) begin
        int left[NUM_THREADS];
        // A micro-op commits at least two cycles after its take, as in the
        // pipeline, so its owner write has been made.
        for (int t = 0; t < NUM_THREADS; t++) begin
          left[t] = 0;
          if (kill_kind[t] == 0) begin
            foreach (uops[t][i]) begin
              if (uops[t][i].taken_cycle > cycle - 2) begin
                break;
              end
              left[t]++;
            end
          end
        end
        for (int s = 0; s < WIDTH; s++) begin
          int t;
          t = $urandom_range(NUM_THREADS - 1, 0);
          if (left[t] > 0) begin
            cm_tid.push_back(t);
            left[t]--;
          end
        end
      end

      // Takes, for up to two threads
      want = '{0, 0};
      if ($urandom_range(99, 0) < pop_pct) begin
        first = $urandom_range(NUM_THREADS - 1, 0);
        second = $urandom_range(NUM_THREADS - 1, 0);
        group = $urandom_range(WIDTH, 1);
        for (int s = 0; s < group; s++) begin
          int t;
          int kind;
          pop_req_t r;
          t = (s < group / 2) ? first : second;
          // Rename takes nothing for a thread killed in the take cycle.
          if (kill_kind[t] != 0) begin
            continue;
          end
          if (outstanding(t) >= PART - WIDTH) begin
            continue;
          end
          kind = $urandom_range(9, 0);
          if (kind == 0) begin
            r.tid = tid_t'(t);
            r.has_dst = 1'b0;
            r.cls = 1'b0;
            r.areg = '0;
            pops.push_back(r);
          end else begin
            void'(add_pop(t, kind % 2, random_areg(kind % 2), want));
          end
        end
      end
      run_cycle();
    end
    $display("random: %0d cycles, %0d mispredicts, %0d full flushes", cycles, kills, flushes);
    drain_check("random");
  endtask

  // MAIN
  initial begin
    errors = 0;
    pops_total = '{0, 0};
    regain_cycles = '{0, 0};
    regain_total = '{0, 0};
    regain_cases = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      part_base[t] = t * PART;
      part_size[t] = PART;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_kind[t] = 0;
      kill_index[t] = 0;
    end
    rst_n = 1'b0;
    drive_idle();
    phase_rate();
    phase_two_banks();
    flush_commit_cases = 0;
    phase_flush_with_commit();
    phase_regain();
    phase_random();
    run_cycle();
    $display("tags taken: %0d integer, %0d FP, %0d cycles", pops_total[0], pops_total[1], cycle);
    $display("grants dropped by a kill of the take cycle: %0d", stat_killed_grants);
    if (stat_killed_grants == 0) begin
      fail("no grant of a killed thread was seen");
    end
    $display("regain: %0d integer and %0d FP nonzero regains, %0d and %0d tags", regain_cycles[0],
             regain_cycles[1], regain_total[0], regain_total[1]);
    if (regain_cases == 0 || regain_cycles[0] == 0) begin
      fail("no regain was seen");
    end
    if (flush_commit_cases == 0) begin
      fail("the flush with commit case did not run");
    end
    if (errors == 0) begin
      $display("TEST PASSED free_list");
    end else begin
      $fatal(1, "free_list: %0d errors", errors);
    end
    $finish;
  end

endmodule
