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
  localparam int unsigned STATE_W = $bits(alloc_state_t);

  typedef logic [CKPT_COUNT_W-1:0] ccount_t;

  // CHECKPOINT TABLE
  logic     [CHECKPOINTS-1:0] used_q;
  tid_t     [CHECKPOINTS-1:0] ckpt_tid_q;
  rob_id_t  [CHECKPOINTS-1:0] ckpt_rob_q;

  // RN1 ALLOCATION
  logic     [            1:0] rn1_valid_q;
  ckpt_id_t [            1:0] rn1_id_q;
  tid_t     [            1:0] rn1_tid_q;
  rob_id_t  [            1:0] rn1_rob_q;  // first index of the group

  // RESTORE REQUESTS
  logic     [NUM_THREADS-1:0] ckpt_restore;
  logic     [NUM_THREADS-1:0] full_restore;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ckpt_restore[t] = flush.kill[t].valid && flush.restore_ckpt[t];
      full_restore[t] = flush.kill[t].valid && !flush.restore_ckpt[t];
    end
  end

  // RN1 TAKE
  // Thread select's reservation is flopped, and the table entry is written
  // and marked used at the end of RN1, so no table register waits for the
  // take. Any kill of the thread in RN1 drops the reservation, because its
  // group is younger than every branch that can resolve by then.
  logic [            1:0] rn1_drop;
  logic [CHECKPOINTS-1:0] rn1_keep;

  // Thread select sends its reservation from flops in RN1
  always_comb begin
    rn1_valid_q = ckpt.alloc_valid;
    rn1_id_q = ckpt.alloc_id;
    rn1_tid_q = ckpt.alloc_tid;
    rn1_rob_q = ckpt.alloc_rob;
  end

  always_comb begin
    rn1_keep = '0;
    for (int k = 0; k < 2; k++) begin
      rn1_drop[k] = rn1_valid_q[k] && flush.kill[rn1_tid_q[k]].valid;
      if (rn1_valid_q[k] && !rn1_drop[k]) begin
        rn1_keep[rn1_id_q[k]] = 1'b1;
      end
    end
  end

  // RELEASES
  // A restore frees its own checkpoint and every checkpoint whose branch lies
  // in the killed range. A full flush frees all of the thread's checkpoints,
  // including those of branches that will never resolve. Every release comes
  // from flopped flush events and the table.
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
      used_q <= (used_q & ~released) | rn1_keep;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (rn1_valid_q[k]) begin
        ckpt_tid_q[rn1_id_q[k]] <= rn1_tid_q[k];
        ckpt_rob_q[rn1_id_q[k]] <= rn1_rob_q[k];
      end
    end
  end

  // OFFERED IDS
  // The lowest and the highest free entry are offered, so the two ids differ
  // whenever two entries are free. The next offers are searched on the table
  // after this cycle's releases for each way the present offers can be taken,
  // and flopped. Thread select only takes offered ids, so in the next cycle
  // the flopped take picks the result, and the offers never wait for the take.
  logic     [     CHECKPOINTS-1:0]      open;
  ckpt_id_t [                 3:0][1:0] offer_option;
  ckpt_id_t [                 3:0][1:0] offer_option_q;
  ckpt_id_t [NUM_BRANCH_PORTS-1:0]      offered_q;
  logic     [                 1:0]      offer_taken;
  ckpt_id_t [NUM_BRANCH_PORTS-1:0]      free_id;

  always_comb begin
    offer_taken = '0;
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < 2; j++) begin
        if (rn1_valid_q[k] && (rn1_id_q[k] == offered_q[j])) begin
          offer_taken[j] = 1'b1;
        end
      end
    end
    free_id = offer_option_q[offer_taken];
  end

  always_comb begin
    open = ~((used_q & ~released) | rn1_keep);
    for (int option = 0; option < 4; option++) begin
      logic [CHECKPOINTS-1:0] left;
      left = open;
      if (option[0]) left[free_id[0]] = 1'b0;
      if (option[1]) left[free_id[1]] = 1'b0;
      offer_option[option] = '0;
      for (int c = CHECKPOINTS - 1; c >= 0; c--) begin
        if (left[c]) begin
          offer_option[option][0] = ckpt_id_t'(c);
        end
      end
      for (int c = 0; c < CHECKPOINTS; c++) begin
        if (left[c]) begin
          offer_option[option][1] = ckpt_id_t'(c);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int option = 0; option < 4; option++) begin
        offer_option_q[option][0] <= '0;
        offer_option_q[option][1] <= ckpt_id_t'(CHECKPOINTS - 1);
      end
    end else begin
      offer_option_q <= offer_option;
    end
  end

  always_ff @(posedge clk) begin
    offered_q <= free_id;
  end

  // COUNTS
  // Free and per-thread counts move by the popcounts of the cycle's releases
  // and allocations. A full flush sets the thread's count to its allocations
  // of the cycle, which thread select keeps at zero.
  ccount_t                   released_count;
  ccount_t [NUM_THREADS-1:0] released_thread;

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
    for (int k = 0; k < 2; k++) begin
      released_count = released_count + ccount_t'(rn1_drop[k]);
      for (int t = 0; t < NUM_THREADS; t++) begin
        released_thread[t] = released_thread[t] +
            ccount_t'(rn1_drop[k] && (rn1_tid_q[k] == tid_t'(t)));
      end
    end
  end

  ccount_t                        free_count_q;
  ccount_t [NUM_THREADS-1:0]      used_count_q;

  // The releases are settled first, from registers, and every sum that the
  // take can pick is ready before it. Thread select's valids arrive last and
  // only drive an AND-OR select. Its thread ids arrive early.
  ccount_t [            2:0]      free_option;  // by the number of reservations
  ccount_t [NUM_THREADS-1:0][3:0] used_option;  // by the two valids
  logic    [            2:0]      free_pick;
  logic    [            3:0]      used_pick;
  ccount_t                        free_count_next;
  ccount_t [NUM_THREADS-1:0]      used_count_next;

  always_comb begin
    for (int count = 0; count < 3; count++) begin
      free_option[count] = free_count_q + released_count - ccount_t'(count);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      ccount_t    base;
      logic [1:0] own;
      base = full_restore[t] ? '0 : used_count_q[t] - released_thread[t];
      for (int k = 0; k < 2; k++) begin
        own[k] = ckpt.alloc_tid[k] == tid_t'(t);
      end
      used_option[t][0] = base;
      used_option[t][1] = base + ccount_t'(own[0]);
      used_option[t][2] = base + ccount_t'(own[1]);
      used_option[t][3] = base + ccount_t'(own[0]) + ccount_t'(own[1]);
    end
  end

  always_comb begin
    for (int valid = 0; valid < 4; valid++) begin
      used_pick[valid] = ckpt.alloc_valid == 2'(valid);
    end
    free_pick[0] = used_pick[0];
    free_pick[1] = used_pick[1] || used_pick[2];
    free_pick[2] = used_pick[3];
    free_count_next = '0;
    for (int count = 0; count < 3; count++) begin
      free_count_next = free_count_next | ({CKPT_COUNT_W{free_pick[count]}} & free_option[count]);
    end
    used_count_next = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int valid = 0; valid < 4; valid++) begin
        used_count_next[t] = used_count_next[t] |
            ({CKPT_COUNT_W{used_pick[valid]}} & used_option[t][valid]);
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

  always_comb begin
    ckpt.free_id = '0;
    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      ckpt.free_id[i] = free_id[i];
    end
  end

  // OFFERS AND REGAIN
  localparam int unsigned OFFER_COUNT_W = $clog2(CKPT_OFFERS + 1);

  assign ckpt.offer_count = (free_count_q > ccount_t'(NUM_BRANCH_PORTS))
      ? OFFER_COUNT_W'(NUM_BRANCH_PORTS) : OFFER_COUNT_W'(free_count_q);
  assign ckpt.regain = '0;
  assign ckpt.free_count = free_count_q;
  assign ckpt.used = used_count_q;

  // ALLOCATION STATE
  // RN1 sends the state of a reservation a cycle after thread select, and it
  // is written one cycle later, from registers. Its branch cannot resolve
  // that early, so no restore reads it before the write.
  logic     [            1:0]              state_we_q;
  ckpt_id_t [            1:0]              state_waddr_q;
  logic     [            1:0][STATE_W-1:0] state_wdata_q;
  ckpt_id_t [NUM_THREADS-1:0]              state_raddr;
  logic     [NUM_THREADS-1:0][STATE_W-1:0] state_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_we_q <= '0;
    end else begin
      state_we_q <= ckpt.alloc_state_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      state_waddr_q[k] <= ckpt.alloc_state_id[k];
      state_wdata_q[k] <= ckpt.alloc_state[k];
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      state_raddr[t] = flush.ckpt[t];
    end
  end

  kv_ram_mp #(
      .DEPTH(CHECKPOINTS),
      .DATA_W(STATE_W),
      .WRITE_PORTS(2),
      .READ_PORTS(NUM_THREADS)
  ) u_state_ram (
      .clk(clk),
      .we(state_we_q),
      .waddr(state_waddr_q),
      .wdata(state_wdata_q),
      .raddr(state_raddr),
      .rdata(state_rdata)
  );

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ckpt.restore_valid[t] = ckpt_restore[t];
      ckpt.restore_state[t] = alloc_state_t'(state_rdata[t]);
    end
  end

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
