package tb_sched_pkg;
  import kv_pkg::*;

  localparam int unsigned TAGS = 1 << PTAG_W;
  localparam int unsigned EXT_TAGS = 24;  // tags below this are woken by the testbench

  // MODEL RECORDS
  typedef struct {
    bit                live;  // held in its queue
    bit                issued;
    int                q;  // queue, where the testbench drives more than one
    int                port;  // 0 or 1 within the queue
    tid_t              tid;
    rob_id_t           rob;
    uclass_e           uclass;
    bit                src_valid[3];
    rclass_e           src_class[3];
    ptag_t             src_tag[3];
    bit                src_ready[3];
    shadow_t           src_mask[3];
    bit                dst_valid;
    rclass_e           dst_class;
    ptag_t             dst_tag;
    logic [FUNC_W-1:0] func;
    logic [IMM_W-1:0]  imm;
    shadow_t           issued_mask;
    longint            seq;
    int                written_at;
    int                selects;
    int                first_sel;
  } muop_t;

  // A wakeup the DUT owes on one port
  typedef struct {
    int      q;
    int      port;
    int      due;
    wakeup_t wake;
    rob_id_t rob;
  } expect_t;

  typedef expect_t expect_queue_t[$];

  typedef struct {
    tid_t    tid;
    rob_id_t rob;
    ptag_t   tag;
    shadow_t mask;
    int      selected;
    int      returns;  // cycle on the late bus, or -1 before it reaches the divider
  } divide_t;

  function automatic bit killed_by(kill_t kill, rob_id_t rob);
    logic [ROB_IDX_W-1:0] a;
    logic [ROB_IDX_W-1:0] b;
    if (!kill.valid) return 0;
    if (kill.all) return 1;
    a = rob[ROB_IDX_W-1:0];
    b = kill.rob[ROB_IDX_W-1:0];
    if (rob[ROB_IDX_W] == kill.rob[ROB_IDX_W]) return a > b;
    return a < b;
  endfunction

  // WAKEUP RULE
  // Shared by the register model and every modelled source.
  function automatic void apply_wake(input bit src_valid, input rclass_e cls, input ptag_t tag,
                                     input wakeup_t wake[NUM_WAKE], input shadow_t cancel,
                                     input shadow_t close, inout bit ready, inout shadow_t mask);
    bit hit;
    shadow_t hit_mask;
    hit = 0;
    hit_mask = '0;
    for (int c = 0; c < NUM_WAKE; c++) begin
      if (src_valid && wake[c].valid && !(|(wake[c].shadow & cancel)) &&
          wake[c].rclass == cls && wake[c].tag == tag) begin
        hit = 1;
        hit_mask |= wake[c].shadow;
      end
    end
    if (hit) begin
      ready = 1;
      mask = hit_mask & ~close;
    end else if (|(mask & cancel)) begin
      ready = 0;
      mask = '0;
    end else begin
      mask = mask & ~close;
    end
  endfunction

  // MICRO-OP RULES
  function automatic bit may_issue(muop_t u, kill_t [NUM_THREADS-1:0] kill, shadow_t cancel);
    if (!u.live || u.issued) return 0;
    for (int s = 0; s < 3; s++) begin
      if (u.src_valid[s] && !u.src_ready[s]) return 0;
      if (|(u.src_mask[s] & cancel)) return 0;
    end
    if (killed_by(kill[u.tid], u.rob)) return 0;
    return 1;
  endfunction

  function automatic shadow_t sources_mask(muop_t u);
    return u.src_mask[0] | u.src_mask[1] | u.src_mask[2];
  endfunction

  // End of cycle for a live micro-op that was not killed. An issued one goes
  // back to waiting on a cancel, and leaves once every slot of its mask closed.
  function automatic void advance_uop(inout muop_t u, input wakeup_t wake[NUM_WAKE],
                                      input shadow_t cancel, input shadow_t close);
    for (int s = 0; s < 3; s++) begin
      apply_wake(u.src_valid[s], u.src_class[s], u.src_tag[s], wake, cancel, close,
                 u.src_ready[s], u.src_mask[s]);
    end
    if (u.issued) begin
      if (|(u.issued_mask & cancel)) begin
        u.issued = 0;
      end else begin
        u.issued_mask &= ~close;
        if (u.issued_mask == '0) u.live = 0;
      end
    end
  endfunction

  // Wakeups still owed after this cycle: cancelled and killed ones are
  // dropped, and closes are taken out of the rest.
  function automatic expect_queue_t pending_wakeups(input expect_t expects[$],
                                                    input int unsigned cycle,
                                                    input kill_t [NUM_THREADS-1:0] kill,
                                                    input shadow_t cancel, input shadow_t close);
    expect_t kept[$];
    foreach (expects[n]) begin
      expect_t e;
      e = expects[n];
      if (e.due <= int'(cycle)) continue;
      if (|(e.wake.shadow & cancel)) continue;
      if (killed_by(kill[e.wake.tid], e.rob)) continue;
      e.wake.shadow &= ~close;
      kept.push_back(e);
    end
    return kept;
  endfunction

  // The divider frees on a kill, a cancel or its return, and takes this
  // cycle's closes otherwise. Returns 1 in the cycle after the select of a
  // divide that stays, when its latency is to be drawn.
  function automatic bit divider_step(inout bit busy, inout divide_t divider,
                                      input int unsigned cycle,
                                      input kill_t [NUM_THREADS-1:0] kill,
                                      input shadow_t cancel, input shadow_t close);
    if (!busy) return 0;
    if (killed_by(kill[divider.tid], divider.rob) || |(divider.mask & cancel)) begin
      busy = 0;
    end else if (divider.returns == int'(cycle)) begin
      busy = 0;
    end else begin
      divider.mask &= ~close;
      return divider.returns < 0 && int'(cycle) == divider.selected + 1;
    end
    return 0;
  endfunction

  // A random kill of one thread, younger than a recent micro-op or of all.
  function automatic void random_kill(input int unsigned per_mille,
                                      inout rob_id_t rob_next[NUM_THREADS],
                                      inout kill_t [NUM_THREADS-1:0] kill);
    int t;
    if ($urandom_range(999, 0) >= per_mille) return;
    t = $urandom_range(NUM_THREADS - 1, 0);
    kill[t].valid = 1'b1;
    if ($urandom_range(9, 0) == 0) begin
      kill[t].all = 1'b1;
      kill[t].rob = rob_next[t];
    end else begin
      kill[t].rob = rob_next[t] - ROB_ID_W'($urandom_range(12, 1));
      rob_next[t] = kill[t].rob + 1'b1;
    end
  endfunction

  // REGISTER MODEL
  // Ready bit and shadow mask of every physical register, with the
  // bookkeeping that decides when a producer's tag can be reused.
  class sched_regs;
    bit      ready [2][TAGS];
    shadow_t mask  [2][TAGS];
    bit      busy  [2][TAGS];  // owned by a producer not yet finished
    int      refs  [2][TAGS];
    bit      dead  [2][TAGS];  // producer has left its queue
    bit      killed[2][TAGS];  // producer was killed, so the tag is never woken

    // Outside registers start ready or not at random.
    function void reset();
      for (int c = 0; c < 2; c++) begin
        for (int t = 0; t < TAGS; t++) begin
          ready[c][t] = (t < EXT_TAGS) ? ($urandom_range(1, 0) == 1) : 1'b1;
          mask[c][t] = '0;
          busy[c][t] = 0;
          refs[c][t] = 0;
          dead[c][t] = 0;
          killed[c][t] = 0;
        end
      end
    endfunction

    function void update(input wakeup_t wake[NUM_WAKE], input shadow_t cancel,
                         input shadow_t close);
      for (int c = 0; c < 2; c++) begin
        for (int t = 0; t < TAGS; t++) begin
          apply_wake(1'b1, rclass_e'(c), ptag_t'(t), wake, cancel, close, ready[c][t],
                     mask[c][t]);
        end
      end
    endfunction

    function int free_tag(rclass_e cls);
      int limit;
      int start;
      limit = (cls == RC_INT) ? INT_PREGS : FP_PREGS;
      start = $urandom_range(limit - 1, EXT_TAGS);
      for (int n = 0; n < limit - EXT_TAGS; n++) begin
        int t;
        t = EXT_TAGS + (start - EXT_TAGS + n) % (limit - EXT_TAGS);
        if (!busy[cls][t]) return t;
      end
      return -1;
    endfunction

    // Dispatch reads the register state after this cycle's wakeups, closes and cancels.
    function void read(input bit valid, input rclass_e cls, input ptag_t tag, output bit src_ready,
                       output shadow_t src_mask);
      if (valid) begin
        src_ready = ready[cls][tag];
        src_mask = src_ready ? mask[cls][tag] : '0;
        refs[cls][tag]++;
      end else begin
        src_ready = 1;
        src_mask = '0;
      end
    endfunction

    function void produce(rclass_e cls, ptag_t tag);
      busy[cls][tag] = 1;
      dead[cls][tag] = 0;
      killed[cls][tag] = 0;
      ready[cls][tag] = 0;
      mask[cls][tag] = '0;
    endfunction

    // A micro-op has left its queue.
    function void leave(muop_t u);
      for (int s = 0; s < 3; s++) begin
        if (u.src_valid[s]) refs[u.src_class[s]][u.src_tag[s]]--;
      end
      if (u.dst_valid) dead[u.dst_class][u.dst_tag] = 1;
    endfunction

    // The producer has left its queue and no source refers to its tag.
    function bit finished(int c, int t);
      return busy[c][t] && dead[c][t] && refs[c][t] == 0 && (ready[c][t] || killed[c][t]);
    endfunction

    // Outside registers nobody reads fall back to not ready at random.
    function void churn();
      for (int c = 0; c < 2; c++) begin
        for (int t = 0; t < EXT_TAGS; t++) begin
          if (ready[c][t] && mask[c][t] == '0 && refs[c][t] == 0 && $urandom_range(19, 0) == 0) begin
            ready[c][t] = 0;
          end
        end
      end
    endfunction
  endclass

  // SHADOW SLOTS
  // Speculative load wakeups of the testbench, each closed or cancelled two
  // cycles after it opened.
  class shadow_slots;
    int opened [SHADOW_SLOTS];  // cycle of the speculative wakeup, or -1
    int free_at[SHADOW_SLOTS];

    function void reset();
      for (int k = 0; k < SHADOW_SLOTS; k++) begin
        opened[k] = -1;
        free_at[k] = 0;
      end
    endfunction

    // Returns the number of slots cancelled.
    function int act(input int unsigned cycle, input int unsigned cancel_pct, inout shadow_t close,
                     inout shadow_t cancel);
      int cancels;
      cancels = 0;
      for (int k = 0; k < SHADOW_SLOTS; k++) begin
        if (opened[k] >= 0 && cycle - opened[k] == 2) begin
          if ($urandom_range(99, 0) < cancel_pct) begin
            cancel[k] = 1'b1;
            cancels++;
          end else close[k] = 1'b1;
          opened[k] = -1;
          free_at[k] = cycle + 1;
        end
      end
      return cancels;
    endfunction

    function int find_free(input int unsigned cycle, input shadow_t close, input shadow_t cancel);
      int slot;
      slot = -1;
      for (int k = 0; k < SHADOW_SLOTS; k++) begin
        if (slot < 0 && opened[k] < 0 && int'(cycle) >= free_at[k] && !close[k] && !cancel[k])
          slot = k;
      end
      return slot;
    endfunction

    // Some of the slots opened before this cycle, as the mask of a dependent result.
    function shadow_t random_mask(input int unsigned cycle);
      shadow_t mask;
      mask = '0;
      for (int k = 0; k < SHADOW_SLOTS; k++) begin
        if (opened[k] >= 0 && opened[k] < int'(cycle) && $urandom_range(3, 0) == 0) mask[k] = 1'b1;
      end
      return mask;
    endfunction
  endclass

endpackage
