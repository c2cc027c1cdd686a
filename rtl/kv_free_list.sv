// Free list of one register class with pre-picked tags and recovery release.
module kv_free_list
  import kv_pkg::*;
#(
    parameter kv_pkg::rclass_e RCLASS = kv_pkg::RC_INT,
    parameter int unsigned NUM_REGS = kv_pkg::INT_PREGS
) (
    input logic clk,
    input logic rst_n,
    kv_flush_if.unit flush,
    kv_fl_if.fl fl,
    kv_commit_if.unit commit
);

  localparam int unsigned BANK_W = $clog2(FREE_BANKS);
  localparam int unsigned BANK_REGS = (NUM_REGS + FREE_BANKS - 1) / FREE_BANKS;
  localparam int unsigned ROW_W = (BANK_REGS > 1) ? $clog2(BANK_REGS) : 1;
  localparam int unsigned QCOUNT_W = $clog2(PREPICK_DEPTH + 1);
  localparam int unsigned SPAN = PREPICK_DEPTH + WIDTH;  // queue and picks before the take
  localparam int unsigned SPAN_W = $clog2(SPAN + FREE_BANKS + 1);
  localparam int unsigned RANK_W = $clog2(FREE_BANKS + 1);
  localparam int unsigned GROUP_REGS = 32;  // recovery popcount group
  localparam int unsigned GROUPS = (NUM_REGS + GROUP_REGS - 1) / GROUP_REGS;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_REGS + 1);
  localparam int unsigned RESET_MAPPED = NUM_THREADS * ARCH_REGS;
  localparam int unsigned RESET_FREE = NUM_REGS - RESET_MAPPED;
  localparam int unsigned RESET_QUEUED = (RESET_FREE < PREPICK_DEPTH) ? RESET_FREE : PREPICK_DEPTH;

  typedef logic [QCOUNT_W-1:0] qcount_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PCOUNT_W-1:0] pcount_t;
  typedef logic [GROUP_COUNT_W-1:0] group_count_t;

  // REGISTER STATE
  logic         [     NUM_REGS-1:0] avail_q;  // free and not in the pre-pick queue
  logic         [     NUM_REGS-1:0] inflight_q;
  tid_t         [     NUM_REGS-1:0] owner_q;
  rob_id_t      [     NUM_REGS-1:0] rob_q;
  ptag_t        [PREPICK_DEPTH-1:0] queue_q;  // oldest first
  qcount_t                          queue_count_q;
  pcount_t                          free_count_q;
  group_count_t [       GROUPS-1:0] recover_count_q;  // recovery releases, last cycle
  logic         [        WIDTH-1:0] commit_slot_q;  // commit releases, last cycle
  logic         [       TAKE_W-1:0] return_count_q;  // held tags killed, last cycle

  // TAKE COUNT
  // RN1 takes the tags that thread select granted last cycle, less those of
  // a thread killed now. Grants and kills both come from flops.
  logic         [       TAKE_W-1:0] take_count;

  always_comb begin
    take_count = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!flush.kill[t].valid) begin
        take_count = take_count + fl.grant[t];
      end
    end
  end

  // OWNER REGISTER
  // The tags taken in RN1 wait a cycle for their owner write, which takes
  // owner and id from rename's flops.
  logic    [TAKE_W-1:0] held_count_q;
  ptag_t   [ WIDTH-1:0] held_tag_q;
  tid_t    [ WIDTH-1:0] held_tid;
  rob_id_t [ WIDTH-1:0] held_rob;

  assign held_tid = fl.taken_tid;
  assign held_rob = fl.taken_rob;

  // HELD TAGS
  // Rename takes no tag for a thread killed in the take cycle. A kill of the
  // thread in the next cycle frees the held tags here, because they are not
  // yet in flight and their group in RN2 is younger than any branch that can
  // resolve.
  logic [   WIDTH-1:0] held_valid;
  logic [   WIDTH-1:0] held_killed;
  logic [NUM_REGS-1:0] held_set;
  logic [NUM_REGS-1:0] held_free;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      held_valid[i]  = TAKE_W'(i) < held_count_q;
      held_killed[i] = held_valid[i] && flush.kill[held_tid[i]].valid;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_REGS; p++) begin
      held_set[p]  = 1'b0;
      held_free[p] = 1'b0;
      for (int i = 0; i < WIDTH; i++) begin
        if (held_valid[i] && (held_tag_q[i] == ptag_t'(p))) begin
          held_set[p]  = !held_killed[i];
          held_free[p] = held_killed[i];
        end
      end
    end
  end

  // COMMIT
  // The commit interface here is the registered one, a cycle after the
  // reorder buffer decided it.
  logic [WIDTH-1:0]    commit_slot;
  logic [NUM_REGS-1:0] commit_done;
  logic [NUM_REGS-1:0] commit_free;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      commit_slot[i] = commit.cm[i].valid && commit.cm[i].dst_valid &&
          (commit.cm[i].dst_class == RCLASS);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_REGS; p++) begin
      commit_done[p] = 1'b0;
      commit_free[p] = 1'b0;
      for (int i = 0; i < WIDTH; i++) begin
        if (commit_slot[i] && (commit.cm[i].dst_tag == ptag_t'(p))) begin
          commit_done[p] = 1'b1;
        end
        if (commit_slot[i] && (commit.old_tag[i] == ptag_t'(p))) begin
          commit_free[p] = 1'b1;
        end
      end
    end
  end

  // RECOVERY RELEASE
  // A recovery acts on the state after the registered commit of its cycle. A
  // tag committed now is mapped by the committed vector, so a full flush in
  // the same cycle must not free it.
  logic [NUM_REGS-1:0] recover;

  always_comb begin
    for (int p = 0; p < NUM_REGS; p++) begin
      recover[p] = inflight_q[p] && !commit_done[p] && is_killed(flush.kill[owner_q[p]], rob_q[p]);
    end
  end

  // BANK PICK
  // Bank b holds tags b, b + FREE_BANKS, b + 2 * FREE_BANKS and so on. Each
  // bank offers its lowest available tag every cycle.
  logic [FREE_BANKS-1:0][BANK_REGS-1:0] bank_avail;
  logic [FREE_BANKS-1:0]                pick_valid;
  row_t [FREE_BANKS-1:0]                pick_row;
  logic [FREE_BANKS-1:0][BANK_REGS-1:0] pick_onehot;

  always_comb begin
    for (int b = 0; b < FREE_BANKS; b++) begin
      for (int r = 0; r < BANK_REGS; r++) begin
        if (r * FREE_BANKS + b < NUM_REGS) begin
          bank_avail[b][r] = avail_q[r*FREE_BANKS+b];
        end else begin
          bank_avail[b][r] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < FREE_BANKS; b++) begin
      pick_valid[b]  = |bank_avail[b];
      pick_row[b]    = '0;
      pick_onehot[b] = '0;
      for (int r = BANK_REGS - 1; r >= 0; r--) begin
        if (bank_avail[b][r]) begin
          pick_row[b]    = row_t'(r);
          pick_onehot[b] = '0;
          pick_onehot[b][r] = 1'b1;
        end
      end
    end
  end

  // QUEUE REFILL
  // The picks line up behind the queue in bank order, all from registers.
  // The take of the cycle then only selects among the results prepared for
  // each take count, so it stays a few gates from the queue registers.
  span_t [FREE_BANKS-1:0] pick_pos;
  logic  [    RANK_W-1:0] pick_total;
  ptag_t [      SPAN-1:0] span_tag;

  always_comb begin
    pick_total = '0;
    for (int b = 0; b < FREE_BANKS; b++) begin
      pick_pos[b] = span_t'(queue_count_q) + span_t'(pick_total);
      pick_total  = pick_total + RANK_W'(pick_valid[b]);
    end
  end

  always_comb begin
    span_tag = '0;
    for (int x = 0; x < PREPICK_DEPTH; x++) begin
      if (span_t'(x) < span_t'(queue_count_q)) begin
        span_tag[x] = queue_q[x];
      end
    end
    for (int x = 0; x < SPAN; x++) begin
      for (int b = 0; b < FREE_BANKS; b++) begin
        if (pick_valid[b] && (pick_pos[b] == span_t'(x))) begin
          span_tag[x] = ptag_t'({pick_row[b], BANK_W'(b)});
        end
      end
    end
  end

  // Options for each take count
  logic    [WIDTH:0][   FREE_BANKS-1:0] accept_option;
  qcount_t [WIDTH:0]                    count_option;
  ptag_t   [WIDTH:0][PREPICK_DEPTH-1:0] queue_option;

  always_comb begin
    for (int k = 0; k <= WIDTH; k++) begin
      span_t filled;
      filled = span_t'(queue_count_q) + span_t'(pick_total);
      if (filled > span_t'(PREPICK_DEPTH + k)) begin
        filled = span_t'(PREPICK_DEPTH + k);
      end
      count_option[k] = qcount_t'(filled - span_t'(k));
      for (int b = 0; b < FREE_BANKS; b++) begin
        accept_option[k][b] = pick_valid[b] && (pick_pos[b] < span_t'(PREPICK_DEPTH + k));
      end
      for (int j = 0; j < PREPICK_DEPTH; j++) begin
        queue_option[k][j] = span_tag[j+k];
      end
    end
  end

  logic    [   FREE_BANKS-1:0] pick_accept;
  qcount_t                     queue_count_next;
  ptag_t   [PREPICK_DEPTH-1:0] queue_next;

  always_comb begin
    pick_accept      = '0;
    queue_count_next = queue_count_q;
    queue_next       = queue_q;
    for (int k = 0; k <= WIDTH; k++) begin
      if (take_count == TAKE_W'(k)) begin
        pick_accept      = accept_option[k];
        queue_count_next = count_option[k];
        queue_next       = queue_option[k];
      end
    end
  end

  logic [NUM_REGS-1:0] picked;

  always_comb begin
    picked = '0;
    for (int b = 0; b < FREE_BANKS; b++) begin
      for (int r = 0; r < BANK_REGS; r++) begin
        if (r * FREE_BANKS + b < NUM_REGS) begin
          picked[r*FREE_BANKS+b] = pick_accept[b] && pick_onehot[b][r];
        end
      end
    end
  end

  // FREE COUNT
  // Releases reach the count one cycle after the free vector, and takes at
  // once, so the lag only ever hides free registers. Commit releases are
  // counted by slot rather than over the decoded old tags. The slot count is
  // exact because old tags of one cycle are distinct and never recovered in
  // the same cycle.
  logic         [NUM_REGS-1:0] released;
  group_count_t [  GROUPS-1:0] recover_count;
  logic         [  TAKE_W-1:0] return_count;
  logic         [  TAKE_W-1:0] commit_count;
  pcount_t                     release_total;

  assign released = commit_free | recover | held_free;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      recover_count[g] = '0;
      for (int p = g * GROUP_REGS; p < (g + 1) * GROUP_REGS; p++) begin
        if (p < NUM_REGS) begin
          recover_count[g] = recover_count[g] + group_count_t'(recover[p]);
        end
      end
    end
    return_count = '0;
    commit_count = '0;
    for (int i = 0; i < WIDTH; i++) begin
      return_count = return_count + TAKE_W'(held_killed[i]);
      commit_count = commit_count + TAKE_W'(commit_slot_q[i]);
    end
    release_total = pcount_t'(return_count_q) + pcount_t'(commit_count);
    for (int g = 0; g < GROUPS; g++) begin
      release_total = release_total + pcount_t'(recover_count_q[g]);
    end
  end

  // The take only selects among the counts prepared for each take.
  pcount_t [WIDTH:0] free_option;
  pcount_t           free_count_next;

  always_comb begin
    free_count_next = free_count_q;
    for (int k = 0; k <= WIDTH; k++) begin
      free_option[k] = free_count_q + release_total - pcount_t'(k);
      if (take_count == TAKE_W'(k)) begin
        free_count_next = free_option[k];
      end
    end
  end

  // STATE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_REGS; p++) begin
        avail_q[p] <= (p >= RESET_MAPPED + RESET_QUEUED);
      end
      inflight_q <= '0;
      for (int j = 0; j < PREPICK_DEPTH; j++) begin
        queue_q[j] <= (j < RESET_QUEUED) ? ptag_t'(RESET_MAPPED + j) : '0;
      end
      queue_count_q   <= qcount_t'(RESET_QUEUED);
      free_count_q    <= pcount_t'(RESET_FREE);
      recover_count_q <= '0;
      commit_slot_q   <= '0;
      return_count_q  <= '0;
      held_count_q    <= '0;
    end else begin
      avail_q         <= (avail_q & ~picked) | released;
      inflight_q      <= (inflight_q & ~commit_done & ~recover) | held_set;
      queue_q         <= queue_next;
      queue_count_q   <= queue_count_next;
      free_count_q    <= free_count_next;
      recover_count_q <= recover_count;
      commit_slot_q   <= commit_slot;
      return_count_q  <= return_count;
      held_count_q    <= take_count;
    end
  end

  always_ff @(posedge clk) begin
    held_tag_q <= queue_q[WIDTH-1:0];
  end

  // Owner and allocating id are only read while the in-flight bit is set.
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_REGS; p++) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (held_valid[i] && (held_tag_q[i] == ptag_t'(p))) begin
          owner_q[p] <= held_tid[i];
          rob_q[p]   <= held_rob[i];
        end
      end
    end
  end

  // OUTPUTS
  assign fl.free_count    = free_count_q;
  assign fl.prepick_count = queue_count_q;
  assign fl.prepick_tag   = queue_q;

  // PRE-PICK LEVEL
  // Thread select shifts the pre-pick count as a level by its grants, so
  // its limit waits for no compare.
  logic [PREPICK_DEPTH:1] prepick_level_q;

  always_ff @(posedge clk) begin
    for (int x = 1; x <= PREPICK_DEPTH; x++) begin
      if (!rst_n) begin
        prepick_level_q[x] <= RESET_QUEUED >= x;
      end else begin
        prepick_level_q[x] <= queue_count_next >= qcount_t'(x);
      end
    end
  end

  // RECOVERY REGAIN
  // Each bank that receives a tag freed by this cycle's recovery is not empty
  // at the next refill, and that refill takes one tag from each nonempty
  // bank up to the queue's room. The room after a take of k is bounded below
  // as if every bank had refilled this cycle, which keeps the available
  // vector off this path. In the case that matters, an empty queue behind a
  // pool used up, the bound is still PREPICK_DEPTH - FREE_BANKS + k. A bank
  // freed for two threads counts for the lower one only, and with several
  // recovering threads the room is shared out equally, so the sum of the
  // regains never exceeds what the refill adds. The exact amount shows in
  // the pre-pick count a cycle later.
  localparam int unsigned ROOM_W = QCOUNT_W + 1;

  logic [          NUM_THREADS-1:0][ FREE_BANKS-1:0]             freed_hit;
  logic [          NUM_THREADS-1:0][ FREE_BANKS-1:0]             freed_bank;
  logic [          NUM_THREADS-1:0][     RANK_W-1:0]             freed_banks;
  logic [$clog2(NUM_THREADS+1)-1:0]                              recovering;
  logic [                  WIDTH:0][NUM_THREADS-1:0][TAKE_W-1:0] regain_option;
  logic [                  WIDTH:0][     TAKE_W-1:0]             regain_any;
  logic [                  WIDTH:0][     TAKE_W-1:0]             regain_any_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int b = 0; b < FREE_BANKS; b++) begin
        freed_hit[t][b] = 1'b0;
        for (int r = 0; r < BANK_REGS; r++) begin
          if (r * FREE_BANKS + b < NUM_REGS) begin
            if (recover[r*FREE_BANKS+b] && (owner_q[r*FREE_BANKS+b] == tid_t'(t))) begin
              freed_hit[t][b] = 1'b1;
            end
          end
        end
        for (int i = 0; i < WIDTH; i++) begin
          if (held_killed[i] && (held_tid[i] == tid_t'(t)) &&
              (held_tag_q[i][BANK_W-1:0] == BANK_W'(b))) begin
            freed_hit[t][b] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    recovering = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      recovering = recovering + ($clog2(NUM_THREADS + 1))'(flush.kill[t].valid);
      freed_bank[t] = freed_hit[t];
      for (int u = 0; u < t; u++) begin
        freed_bank[t] = freed_bank[t] & ~freed_hit[u];
      end
      freed_banks[t] = RANK_W'($countones(freed_bank[t]));
    end
  end

  always_comb begin
    for (int k = 0; k <= WIDTH; k++) begin
      logic signed [ROOM_W:0] room_bound;
      qcount_t room;
      qcount_t share;
      room_bound = (ROOM_W + 1)'(PREPICK_DEPTH + k) - (ROOM_W + 1)'(queue_count_q)
          - (ROOM_W + 1)'(FREE_BANKS);
      room = (room_bound < 0) ? '0 : qcount_t'(room_bound);
      if (recovering > ($clog2(NUM_THREADS + 1))'(2)) begin
        share = room >> 2;
      end else if (recovering == ($clog2(NUM_THREADS + 1))'(2)) begin
        share = room >> 1;
      end else begin
        share = room;
      end
      if (share > qcount_t'(WIDTH)) begin
        share = qcount_t'(WIDTH);
      end
      regain_any[k] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        regain_option[k][t] = (qcount_t'(freed_banks[t]) < share) ? TAKE_W'(freed_banks[t]) :
            TAKE_W'(share);
        regain_any[k] |= regain_option[k][t];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regain_any_q <= '0;
    end else begin
      regain_any_q <= regain_any;
    end
  end

  assign fl.prepick_level = prepick_level_q;
  assign fl.regain_option = regain_any_q;

endmodule
