// Checkpoint store: valid-vector snapshots and the committed vector.
module kv_checkpoint_store
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_ckpt_if.store ckpt,
    kv_map_if.store map,
    kv_commit_if.unit commit
);

  localparam int unsigned SNAP_W = INT_PREGS + FP_PREGS;

  typedef logic [CKPT_COUNT_W-1:0] ccount_t;

  localparam int unsigned OFFER_COUNT_W = $clog2(CKPT_OFFERS + 1);
  localparam int unsigned RESET_OFFERS = (CHECKPOINTS < CKPT_OFFERS) ? CHECKPOINTS : CKPT_OFFERS;

  localparam int unsigned CKPT_OFFERS_W = $clog2(CKPT_OFFERS);

  typedef logic [OFFER_COUNT_W-1:0] ocount_t;
  typedef logic [OFFER_COUNT_W+1:0] osum_t;  // sums of offer counts

  // CHECKPOINT TABLE
  logic    [CHECKPOINTS-1:0] used_q;
  tid_t    [CHECKPOINTS-1:0] ckpt_tid_q;
  rob_id_t [CHECKPOINTS-1:0] ckpt_rob_q;  // index of the branch

  // RESTORE REQUESTS
  logic    [NUM_THREADS-1:0] ckpt_restore;
  logic    [NUM_THREADS-1:0] full_restore;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ckpt_restore[t] = flush.kill[t].valid && flush.restore_ckpt[t];
      full_restore[t] = flush.kill[t].valid && !flush.restore_ckpt[t];
    end
  end

  // RN1 TAKE
  // Thread select's reservation arrives from its flops in RN1, and the table
  // entry is written and marked used at the end of that cycle. Any kill of
  // the thread in RN1 drops the reservation, because its group is younger
  // than every branch that can resolve by then.
  logic [            1:0] alloc_keep;
  logic [CHECKPOINTS-1:0] alloc_set;

  always_comb begin
    alloc_set = '0;
    for (int k = 0; k < 2; k++) begin
      alloc_keep[k] = ckpt.alloc_valid[k] && !flush.kill[ckpt.alloc_tid[k]].valid;
      if (alloc_keep[k]) begin
        alloc_set[ckpt.alloc_id[k]] = 1'b1;
      end
    end
  end

  // RELEASES
  // A restore frees its own checkpoint and every checkpoint whose branch lies
  // in the killed range. A full flush frees all of the thread's checkpoints,
  // including those of branches that will never resolve. Every release comes
  // from flopped flush events and the table. The kill compare relies on the
  // table holding the branch's index, which stays in the thread's queue until
  // the branch resolves and is therefore within a lap of any kill point.
  logic [CHECKPOINTS-1:0] release_hit;
  logic [CHECKPOINTS-1:0] released;

  always_comb begin
    for (int c = 0; c < CHECKPOINTS; c++) begin
      release_hit[c] = full_restore[ckpt_tid_q[c]] ||
          is_killed(flush.kill[ckpt_tid_q[c]], ckpt_rob_q[c]) ||
          (ckpt_restore[ckpt_tid_q[c]] && (flush.ckpt[ckpt_tid_q[c]] == ckpt_id_t'(c)));
      for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
        if (flush.ckpt_free[i] && (flush.ckpt_free_id[i] == ckpt_id_t'(c))) begin
          release_hit[c] = 1'b1;
        end
      end
      released[c] = used_q[c] && release_hit[c];
    end
  end

  // ALLOCATION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= (used_q & ~released) | alloc_set;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (ckpt.alloc_valid[k]) begin
        ckpt_tid_q[ckpt.alloc_id[k]] <= ckpt.alloc_tid[k];
        ckpt_rob_q[ckpt.alloc_id[k]] <= ckpt.alloc_rob[k];
      end
    end
  end

  // OFFERED IDS
  // The offers form a short queue, oldest first. An id leaves it only when
  // its reservation arrives from thread select's flops, a cycle after the
  // grant, so thread select skips the ids it granted in the previous cycle.
  // The id of a reservation dropped by a kill stays where it is. The queue
  // refills behind the kept offers, first with the ids that the flush
  // controller names this cycle (a restored checkpoint, a correct
  // resolution), then with free ids of the table. Ids that a kill
  // frees by the compare are offered from the next cycle, which keeps the
  // kill compare out of the refill.
  localparam int unsigned DIRECT = NUM_THREADS + NUM_BRANCH_PORTS;

  ckpt_id_t [CKPT_OFFERS-1:0] offer_q;
  ocount_t                    offer_count_q;
  logic     [CKPT_OFFERS-1:0] offer_kept;
  ocount_t                    kept_count;
  logic     [CHECKPOINTS-1:0] offered;
  logic     [     DIRECT-1:0] direct_valid;
  ckpt_id_t [     DIRECT-1:0] direct_id;
  ckpt_id_t [CKPT_OFFERS-1:0] direct_pick;
  ocount_t                    direct_count;
  ckpt_id_t [CKPT_OFFERS-1:0] offer_next;
  ocount_t                    offer_count_next;

  always_comb begin
    offered = '0;
    kept_count = '0;
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      offer_kept[j] = ocount_t'(j) < offer_count_q;
      if (offer_kept[j]) begin
        offered[offer_q[j]] = 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (alloc_keep[k] && (ckpt.alloc_id[k] == offer_q[j])) begin
          offer_kept[j] = 1'b0;
        end
      end
      kept_count = kept_count + ocount_t'(offer_kept[j]);
    end
  end

  // Named ids, each held until now, so none is offered or spare
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      direct_valid[t] = ckpt_restore[t];
      direct_id[t]    = flush.ckpt[t];
    end
    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      direct_valid[NUM_THREADS+i] = flush.ckpt_free[i] && used_q[flush.ckpt_free_id[i]];
      direct_id[NUM_THREADS+i]    = flush.ckpt_free_id[i];
      for (int d = 0; d < NUM_THREADS + i; d++) begin
        if (direct_valid[d] && (direct_id[d] == flush.ckpt_free_id[i])) begin
          direct_valid[NUM_THREADS+i] = 1'b0;
        end
      end
    end
    direct_pick  = '0;
    direct_count = '0;
    for (int d = 0; d < DIRECT; d++) begin
      if (direct_valid[d] && (direct_count < ocount_t'(CKPT_OFFERS))) begin
        direct_pick[direct_count[CKPT_OFFERS_W-1:0]] = direct_id[d];
        direct_count = direct_count + 1'b1;
      end
    end
  end

  // Table ids are interleaved into banks by their low bits, and each bank
  // offers its two lowest spare ids, so the refill needs no rank over the
  // whole table and still brings two ids a cycle when only one bank has any.
  // Firsts of every bank come before seconds.
  localparam int unsigned CK_BANKS = (CHECKPOINTS < 8) ? CHECKPOINTS : 8;
  localparam int unsigned CK_ROWS = CHECKPOINTS / CK_BANKS;
  localparam int unsigned CANDIDATES = 2 * CK_BANKS;

  logic     [CHECKPOINTS-1:0] spare;
  logic     [ CANDIDATES-1:0] candidate_valid;
  ckpt_id_t [ CANDIDATES-1:0] candidate_id;
  ckpt_id_t [CKPT_OFFERS-1:0] spare_id;
  ocount_t                    spare_count;

  always_comb begin
    spare = ~used_q & ~offered;
    for (int b = 0; b < CK_BANKS; b++) begin
      candidate_valid[b] = 1'b0;
      candidate_valid[CK_BANKS+b] = 1'b0;
      candidate_id[b] = '0;
      candidate_id[CK_BANKS+b] = '0;
      for (int r = CK_ROWS - 1; r >= 0; r--) begin
        if (spare[r*CK_BANKS+b]) begin
          candidate_valid[CK_BANKS+b] = candidate_valid[b];
          candidate_id[CK_BANKS+b] = candidate_id[b];
          candidate_valid[b] = 1'b1;
          candidate_id[b] = ckpt_id_t'(r * CK_BANKS + b);
        end
      end
    end
  end

  always_comb begin
    spare_id = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      logic [$clog2(CANDIDATES+1)-1:0] rank;
      rank = ($clog2(CANDIDATES + 1))'($countones(candidate_valid & CANDIDATES'((64'd1 << i) - 1)));
      for (int j = 0; j < CKPT_OFFERS; j++) begin
        if (candidate_valid[i] && (rank == ($clog2(CANDIDATES + 1))'(j))) begin
          spare_id[j] = candidate_id[i];
        end
      end
    end
    if ($countones(candidate_valid) > CKPT_OFFERS) begin
      spare_count = ocount_t'(CKPT_OFFERS);
    end else begin
      spare_count = ocount_t'($countones(candidate_valid));
    end
  end

  always_comb begin
    ocount_t position;
    osum_t   spare_base;
    osum_t   filled;
    offer_next = '0;
    position   = '0;
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      if (offer_kept[j]) begin
        offer_next[position[CKPT_OFFERS_W-1:0]] = offer_q[j];
        position = position + 1'b1;
      end
    end
    spare_base = osum_t'(kept_count) + osum_t'(direct_count);
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      if (osum_t'(j) >= spare_base) begin
        offer_next[j] = spare_id[CKPT_OFFERS_W'(osum_t'(j)-spare_base)];
      end else if (ocount_t'(j) >= kept_count) begin
        offer_next[j] = direct_pick[CKPT_OFFERS_W'(ocount_t'(j)-kept_count)];
      end
    end
    filled = spare_base + osum_t'(spare_count);
    offer_count_next = (filled > osum_t'(CKPT_OFFERS)) ? ocount_t'(CKPT_OFFERS) : ocount_t'(filled);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < CKPT_OFFERS; j++) begin
        offer_q[j] <= (j < RESET_OFFERS) ? ckpt_id_t'(j) : '0;
      end
      offer_count_q <= ocount_t'(RESET_OFFERS);
    end else begin
      offer_q       <= offer_next;
      offer_count_q <= offer_count_next;
    end
  end

  // COUNTS
  // Free and per-thread counts move by the popcounts of the cycle's releases
  // and of the reservations that arrive from thread select's flops, so a
  // grant of TS cycle c shows in them from c+2. A full flush sets the
  // thread's count to zero, as its reservations of the cycle are dropped.
  ccount_t                   released_count;
  ccount_t [NUM_THREADS-1:0] released_thread;
  ccount_t                   free_count_q;
  ccount_t [NUM_THREADS-1:0] used_count_q;
  ccount_t                   free_count_next;
  ccount_t [NUM_THREADS-1:0] used_count_next;

  always_comb begin
    released_count  = '0;
    released_thread = '0;
    for (int c = 0; c < CHECKPOINTS; c++) begin
      released_count = released_count + ccount_t'(released[c]);
      for (int t = 0; t < NUM_THREADS; t++) begin
        released_thread[t] = released_thread[t] +
            ccount_t'(released[c] && (ckpt_tid_q[c] == tid_t'(t)));
      end
    end
  end

  always_comb begin
    free_count_next = free_count_q + released_count;
    for (int t = 0; t < NUM_THREADS; t++) begin
      used_count_next[t] = full_restore[t] ? '0 : used_count_q[t] - released_thread[t];
    end
    for (int k = 0; k < 2; k++) begin
      free_count_next = free_count_next - ccount_t'(alloc_keep[k]);
      for (int t = 0; t < NUM_THREADS; t++) begin
        used_count_next[t] = used_count_next[t] +
            ccount_t'(alloc_keep[k] && (ckpt.alloc_tid[k] == tid_t'(t)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count_q <= ccount_t'(CHECKPOINTS);
      used_count_q <= '0;
    end else begin
      free_count_q <= free_count_next;
      used_count_q <= used_count_next;
    end
  end

  // RECOVERY REGAIN
  // Thread select's grants of this cycle take at most two of the offers kept
  // now. A restored checkpoint refills the offers at once, so with one
  // restore at least one offer is left for it in the next cycle, and with
  // two at least two, which is all that the two threads of a group can take.
  // The checkpoints of a full flush come to the offers a cycle later, so a
  // flushed thread gets a regain only while the offers kept and the free ids
  // of the table leave two after those grants.
  logic  [NUM_THREADS-1:0] regain;
  logic  [NUM_THREADS-1:0] regain_q;
  logic  [NUM_THREADS-1:0] flush_frees;
  osum_t                   table_offers;
  logic                    table_spare;

  always_comb begin
    table_offers = osum_t'(kept_count) + osum_t'(spare_count);
    if (table_offers > osum_t'(CKPT_OFFERS)) begin
      table_offers = osum_t'(CKPT_OFFERS);
    end
    table_spare = table_offers >=
        ((kept_count > ocount_t'(2)) ? osum_t'(2) : osum_t'(kept_count)) + osum_t'(2);
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_frees[t] = 1'b0;
      for (int c = 0; c < CHECKPOINTS; c++) begin
        if (used_q[c] && (ckpt_tid_q[c] == tid_t'(t))) begin
          flush_frees[t] = 1'b1;
        end
      end
      regain[t] = ckpt_restore[t] || (full_restore[t] && flush_frees[t] && table_spare);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regain_q <= '0;
    end else begin
      regain_q <= regain;
    end
  end

  // OUTPUTS TO THREAD SELECT
  assign ckpt.free_id     = offer_q;
  assign ckpt.offer_count = offer_count_q;
  assign ckpt.regain      = regain_q;
  assign ckpt.free_count  = free_count_q;
  assign ckpt.used        = used_count_q;

  // SNAPSHOT COPY
  // The map vectors a cycle after the RN2 command already hold the group's
  // write. A copy for a thread killed in the copy cycle is dropped.
  logic     [1:0] snap_valid_q;
  ckpt_id_t [1:0] snap_id_q;
  tid_t     [1:0] snap_tid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_valid_q <= '0;
    end else begin
      snap_valid_q <= ckpt.snap_valid;
    end
  end

  always_ff @(posedge clk) begin
    snap_id_q  <= ckpt.snap_id;
    snap_tid_q <= ckpt.snap_tid;
  end

  logic     [1:0]             snap_we;
  ckpt_id_t [1:0]             snap_waddr;
  logic     [1:0][SNAP_W-1:0] snap_wdata;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      snap_we[k]    = snap_valid_q[k] && !flush.kill[snap_tid_q[k]].valid;
      snap_waddr[k] = snap_id_q[k];
      for (int p = 0; p < INT_PREGS; p++) begin
        snap_wdata[k][p] = map.int_valid[p] && (map.int_owner[p] == snap_tid_q[k]);
      end
      for (int p = 0; p < FP_PREGS; p++) begin
        snap_wdata[k][INT_PREGS+p] = map.fp_valid[p] && (map.fp_owner[p] == snap_tid_q[k]);
      end
    end
  end

  // RESTORE READ
  // Read port 0 serves the lowest thread with a checkpoint restore and port 1
  // the highest one. They name the same thread when only one restores.
  tid_t     [1:0]             read_tid;
  ckpt_id_t [1:0]             snap_raddr;
  logic     [1:0][SNAP_W-1:0] snap_rdata;

  always_comb begin
    read_tid = '0;
    for (int t = NUM_THREADS - 1; t >= 0; t--) begin
      if (ckpt_restore[t]) begin
        read_tid[0] = tid_t'(t);
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (ckpt_restore[t]) begin
        read_tid[1] = tid_t'(t);
      end
    end
    for (int k = 0; k < 2; k++) begin
      snap_raddr[k] = flush.ckpt[read_tid[k]];
    end
  end

  kv_ram_mp #(
      .DEPTH(CHECKPOINTS),
      .DATA_W(SNAP_W),
      .WRITE_PORTS(2),
      .READ_PORTS(2)
  ) u_snap_ram (
      .clk(clk),
      .we(snap_we),
      .waddr(snap_waddr),
      .wdata(snap_wdata),
      .raddr(snap_raddr),
      .rdata(snap_rdata)
  );

  // COMMITTED VECTOR
  logic [INT_PREGS-1:0] int_committed_q;
  logic [ FP_PREGS-1:0] fp_committed_q;
  logic [INT_PREGS-1:0] int_commit_set;
  logic [INT_PREGS-1:0] int_commit_clear;
  logic [ FP_PREGS-1:0] fp_commit_set;
  logic [ FP_PREGS-1:0] fp_commit_clear;
  logic [INT_PREGS-1:0] int_committed_next;
  logic [ FP_PREGS-1:0] fp_committed_next;
  logic [    WIDTH-1:0] int_slot;
  logic [    WIDTH-1:0] fp_slot;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      int_slot[i] = commit.cm[i].valid && commit.cm[i].dst_valid &&
          (commit.cm[i].dst_class == RC_INT);
      fp_slot[i] = commit.cm[i].valid && commit.cm[i].dst_valid &&
          (commit.cm[i].dst_class == RC_FP);
    end
  end

  // A tag can be set by one slot and cleared by a younger slot of the same
  // group, and the clear must win. The reverse order cannot happen, because
  // a tag released this cycle is not yet allocated again.
  always_comb begin
    int_commit_set   = '0;
    int_commit_clear = '0;
    fp_commit_set    = '0;
    fp_commit_clear  = '0;
    for (int i = 0; i < WIDTH; i++) begin
      for (int p = 0; p < INT_PREGS; p++) begin
        if (int_slot[i] && (commit.cm[i].dst_tag == ptag_t'(p))) begin
          int_commit_set[p] = 1'b1;
        end
        if (int_slot[i] && (commit.old_tag[i] == ptag_t'(p))) begin
          int_commit_clear[p] = 1'b1;
        end
      end
      for (int p = 0; p < FP_PREGS; p++) begin
        if (fp_slot[i] && (commit.cm[i].dst_tag == ptag_t'(p))) begin
          fp_commit_set[p] = 1'b1;
        end
        if (fp_slot[i] && (commit.old_tag[i] == ptag_t'(p))) begin
          fp_commit_clear[p] = 1'b1;
        end
      end
    end
  end

  assign int_committed_next = (int_committed_q | int_commit_set) & ~int_commit_clear;
  assign fp_committed_next  = (fp_committed_q | fp_commit_set) & ~fp_commit_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < INT_PREGS; p++) begin
        int_committed_q[p] <= reset_mapped(p);
      end
      for (int p = 0; p < FP_PREGS; p++) begin
        fp_committed_q[p] <= reset_mapped(p);
      end
    end else begin
      int_committed_q <= int_committed_next;
      fp_committed_q  <= fp_committed_next;
    end
  end

  // RESTORE DRIVE
  logic [NUM_THREADS-1:0][INT_PREGS-1:0] int_thread_mask;
  logic [NUM_THREADS-1:0][ FP_PREGS-1:0] fp_thread_mask;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int p = 0; p < INT_PREGS; p++) begin
        int_thread_mask[t][p] = flush.kill[t].valid && (map.int_owner[p] == tid_t'(t));
      end
      for (int p = 0; p < FP_PREGS; p++) begin
        fp_thread_mask[t][p] = flush.kill[t].valid && (map.fp_owner[p] == tid_t'(t));
      end
    end
  end

  always_comb begin
    map.int_restore_mask = '0;
    map.fp_restore_mask  = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      map.int_restore_mask = map.int_restore_mask | int_thread_mask[t];
      map.fp_restore_mask  = map.fp_restore_mask | fp_thread_mask[t];
    end
  end

  // A full flush restores the committed vector with the registered commit of
  // its own cycle applied, so the released tag is not restored and the new
  // one is.
  always_comb begin
    for (int p = 0; p < INT_PREGS; p++) begin
      if (!ckpt_restore[map.int_owner[p]]) begin
        map.int_restore_value[p] = int_committed_next[p];
      end else if (map.int_owner[p] == read_tid[0]) begin
        map.int_restore_value[p] = snap_rdata[0][p];
      end else begin
        map.int_restore_value[p] = snap_rdata[1][p];
      end
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      if (!ckpt_restore[map.fp_owner[p]]) begin
        map.fp_restore_value[p] = fp_committed_next[p];
      end else if (map.fp_owner[p] == read_tid[0]) begin
        map.fp_restore_value[p] = snap_rdata[0][INT_PREGS+p];
      end else begin
        map.fp_restore_value[p] = snap_rdata[1][INT_PREGS+p];
      end
    end
  end

endmodule
