// Proof harness for the rename map, the two free lists and the checkpoint store.
module kv_formal_rename
  import kv_pkg::*;
#(
    parameter int unsigned GROUP_SLOTS = kv_pkg::WIDTH  // largest group thread select sends
) (
    input logic clk,

    // THREAD SELECT CHOICES
    input logic         [TAKE_W-1:0] group_count,    // slots in the group
    input logic         [TAKE_W-1:0] group_split,    // slots of the first thread
    input tid_t                      group_first,
    input tid_t                      group_second,
    input logic         [ WIDTH-1:0] group_no_regs,
    input areg_ref_t    [ WIDTH-1:0] group_dst,
    input logic         [       1:0] group_branch,   // part ends at a branch

    // COMMIT CHOICES
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] retire_count,
    input tid_t                               retire_first,

    // RECOVERY CHOICES
    input logic     [     NUM_THREADS-1:0] flush_valid,
    input logic     [     NUM_THREADS-1:0] flush_all,
    input ckpt_id_t [     NUM_THREADS-1:0] flush_ckpt,
    input logic     [NUM_BRANCH_PORTS-1:0] resolve_valid,
    input ckpt_id_t [NUM_BRANCH_PORTS-1:0] resolve_ckpt,

    // QUEUE POSITION AT RESET
    input logic [NUM_THREADS-1:0][$clog2(ROB_ENTRIES / NUM_THREADS):0] start_position
);

  localparam int unsigned QUEUE = ROB_ENTRIES / NUM_THREADS;  // reorder buffer queue per thread
  localparam int unsigned QUEUE_W = $clog2(QUEUE);
  localparam int unsigned SEQ_W = QUEUE_W + 1;
  localparam int unsigned ENTRIES = QUEUE + WIDTH;  // uncommitted micro-ops from DS on
  localparam int unsigned QCOUNT_W = $clog2(PREPICK_DEPTH + 1);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [INT_PREGS-1:0] pvec_t;

  // Thread t's ids are its queue position plus the wrap bit, as in two-thread mode.
  function automatic rob_id_t rob_of(input tid_t tid, input seq_t seq);
    rob_id_t rob;
    rob = '0;
    rob[ROB_IDX_W] = seq[QUEUE_W];
    rob[ROB_IDX_W-1:0] = ROB_IDX_W'(tid * QUEUE + int'(seq[QUEUE_W-1:0]));
    return rob;
  endfunction

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // UNITS
  kv_cfg_if u_cfg_if ();
  kv_flush_if u_flush_if ();
  kv_ts_if u_ts_if ();
  kv_ds_if u_ds_if ();
  kv_fl_if u_int_fl_if ();
  kv_fl_if u_fp_fl_if ();
  kv_ckpt_if u_ckpt_if ();
  kv_map_if u_map_if ();
  kv_commit_if u_commit_if ();
  kv_commit_if u_release_if ();

  kv_rename u_rename (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .ts_in(u_ts_if.rn),
      .int_fl(u_int_fl_if.rn),
      .fp_fl(u_fp_fl_if.rn),
      .ckpt(u_ckpt_if.rn),
      .map(u_map_if.map),
      .ds_out(u_ds_if.rn)
  );

  kv_checkpoint_store u_checkpoint_store (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .ckpt(u_ckpt_if.store),
      .map(u_map_if.store),
      .commit(u_release_if.unit)
  );

  kv_free_list #(
      .RCLASS  (RC_INT),
      .NUM_REGS(INT_PREGS)
  ) u_int_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .flush(u_flush_if.unit),
      .fl(u_int_fl_if.fl),
      .commit(u_release_if.unit)
  );

  kv_free_list #(
      .RCLASS  (RC_FP),
      .NUM_REGS(FP_PREGS)
  ) u_fp_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .flush(u_flush_if.unit),
      .fl(u_fp_fl_if.fl),
      .commit(u_release_if.unit)
  );

  kv_commit_stage u_commit_stage (
      .clk(clk),
      .rst_n(rst_n),
      .commit(u_commit_if.unit),
      .release_out(u_release_if.stage)
  );

  assign u_cfg_if.mode = MODE_SMT2;
  assign u_cfg_if.part = mode_partition(MODE_SMT2);
  assign u_cfg_if.active = '1;
  assign u_cfg_if.policy = POLICY_RR;
  assign u_cfg_if.cap_int_reg = PCOUNT_W'(INT_PREGS);
  assign u_cfg_if.cap_fp_reg = PCOUNT_W'(FP_PREGS);
  assign u_cfg_if.cap_iq = '0;
  assign u_cfg_if.cap_ckpt = CKPT_COUNT_W'(CHECKPOINTS);
  assign u_cfg_if.drain = 1'b0;
  assign u_cfg_if.repartition = 1'b0;
  assign u_cfg_if.idle = 1'b0;

  // IN-ORDER MODEL
  // Per thread, head is the oldest uncommitted micro-op, dispatched is the
  // first one not yet through DS, and tail is the next id thread select gives.
  // Released trails head by the commit register: micro-ops from released up
  // to head have committed, and their releases reach the units this cycle.
  seq_t    [NUM_THREADS-1:0]            released_q;
  seq_t    [NUM_THREADS-1:0]            head_q;
  seq_t    [NUM_THREADS-1:0]            dispatched_q;
  seq_t    [NUM_THREADS-1:0]            tail_q;
  logic    [NUM_THREADS-1:0][QUEUE-1:0] entry_dst_q;
  rclass_e [NUM_THREADS-1:0][QUEUE-1:0] entry_class_q;
  areg_t   [NUM_THREADS-1:0][QUEUE-1:0] entry_areg_q;
  ptag_t   [NUM_THREADS-1:0][QUEUE-1:0] entry_new_q;
  ptag_t   [NUM_THREADS-1:0][QUEUE-1:0] entry_old_q;

  logic    [CHECKPOINTS-1:0]            ckpt_live_q;
  tid_t    [CHECKPOINTS-1:0]            ckpt_tid_q;
  seq_t    [CHECKPOINTS-1:0]            ckpt_seq_q;

  seq_t    [NUM_THREADS-1:0]            in_flight;
  seq_t    [NUM_THREADS-1:0]            in_rob;
  seq_t    [NUM_THREADS-1:0]            in_release;  // from released to dispatched

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      in_flight[t] = tail_q[t] - head_q[t];
      in_rob[t] = dispatched_q[t] - head_q[t];
      in_release[t] = dispatched_q[t] - released_q[t];
    end
  end

  // A checkpoint's branch has been through DS, so it can resolve.
  logic [CHECKPOINTS-1:0] ckpt_resolvable;

  always_comb begin
    for (int c = 0; c < CHECKPOINTS; c++) begin
      ckpt_resolvable[c] = ckpt_live_q[c] &&
          ((ckpt_seq_q[c] - head_q[ckpt_tid_q[c]]) < in_rob[ckpt_tid_q[c]]);
    end
  end

  // RECOVERY
  logic [NUM_THREADS-1:0] kill_valid;
  seq_t [NUM_THREADS-1:0] kill_seq;  // mispredicted branch

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_valid[t] = rst_n && flush_valid[t];
      kill_seq[t] = ckpt_seq_q[flush_ckpt[t]];
      u_flush_if.kill[t].valid = kill_valid[t];
      u_flush_if.kill[t].all = flush_all[t];
      u_flush_if.kill[t].rob = flush_all[t] ? rob_of(tid_t'(t), head_q[t]) :
          rob_of(tid_t'(t), kill_seq[t]);
      u_flush_if.restore_ckpt[t] = !flush_all[t];
      u_flush_if.ckpt[t] = flush_ckpt[t];
    end
    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      u_flush_if.ckpt_free[i] = rst_n && resolve_valid[i];
      u_flush_if.ckpt_free_id[i] = resolve_ckpt[i];
    end
  end

  // A mispredict restores the live checkpoint of a dispatched branch of its
  // own thread. A correct resolution frees the live checkpoint of a
  // dispatched branch.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill_valid[t] && !flush_all[t]) begin
        assume (ckpt_resolvable[flush_ckpt[t]] && (ckpt_tid_q[flush_ckpt[t]] == tid_t'(t)));
      end
    end
    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      if (rst_n && resolve_valid[i]) begin
        assume (ckpt_resolvable[resolve_ckpt[i]]);
      end
    end
    if (rst_n && (resolve_valid == '1)) begin
      assume (resolve_ckpt[0] != resolve_ckpt[1]);
    end
  end

  // THREAD SELECT
  // The group chosen here is flopped onto the RN1 interface, as thread
  // select does.
  ts_slot_t [WIDTH-1:0] group;
  logic [WIDTH-1:0] group_part;  // slot belongs to the second thread
  logic [WIDTH-1:0] group_int;
  logic [WIDTH-1:0] group_fp;
  logic [TAKE_W-1:0] group_int_count;
  logic [TAKE_W-1:0] group_fp_count;
  logic [1:0][TAKE_W-1:0] part_count;
  tid_t [1:0] part_tid;
  logic [1:0] part_ckpt;
  logic [TAKE_W-1:0] granted_int_q;  // grants now in RN1, not yet taken
  logic [TAKE_W-1:0] granted_fp_q;

  // Checkpoint ids are granted from the store's offers, skipping the ids
  // granted in the last cycle, whose reservations reach the store only now.
  logic     [          1:0] alloc_valid_q;
  ckpt_id_t [          1:0] alloc_id_q;
  tid_t     [          1:0] alloc_tid_q;
  rob_id_t  [          1:0] alloc_rob_q;
  logic     [CKPT_OFFERS-1:0] offer_open;
  logic     [          1:0] open_found;
  ckpt_id_t [          1:0] open_id;
  ckpt_id_t [          1:0] part_ckpt_id;

  always_comb begin
    open_found = '0;
    open_id = '0;
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      offer_open[j] = ($clog2(CKPT_OFFERS + 1))'(j) < u_ckpt_if.offer_count;
      for (int k = 0; k < 2; k++) begin
        if (alloc_valid_q[k] && (alloc_id_q[k] == u_ckpt_if.free_id[j])) begin
          offer_open[j] = 1'b0;
        end
      end
    end
    for (int j = CKPT_OFFERS - 1; j >= 0; j--) begin
      if (offer_open[j]) begin
        open_found[1] = open_found[0];
        open_id[1] = open_id[0];
        open_found[0] = 1'b1;
        open_id[0] = u_ckpt_if.free_id[j];
      end
    end
    part_ckpt_id[0] = open_id[0];
    part_ckpt_id[1] = part_ckpt[0] ? open_id[1] : open_id[0];
  end

  always_comb begin
    part_tid[0]   = group_first;
    part_tid[1]   = group_second;
    part_count[0] = (group_split < group_count) ? group_split : group_count;
    part_count[1] = group_count - part_count[0];
    for (int k = 0; k < 2; k++) begin
      part_ckpt[k] = group_branch[k] && (part_count[k] != '0);
    end
    group_int_count = '0;
    group_fp_count  = '0;
    for (int i = 0; i < WIDTH; i++) begin
      group[i] = '0;
      group_part[i] = TAKE_W'(i) >= part_count[0];
      group[i].valid = rst_n && (TAKE_W'(i) < group_count);
      group[i].tid = part_tid[group_part[i]];
      group[i].index = group_part[i] ? SLOT_W'(i - int'(part_count[0])) : SLOT_W'(i);
      group[i].uop.uclass = group_no_regs[i] ? UC_NONE : UC_ALU;
      group[i].uop.dst = group_dst[i];
      group[i].last = group_part[i] ? (TAKE_W'(i) == group_count - 1'b1) :
          (TAKE_W'(i) == part_count[0] - 1'b1);
      if (group[i].last && part_ckpt[group_part[i]]) begin
        group[i].uop.uclass = UC_BR;
        group[i].uop.needs_ckpt = 1'b1;
        group[i].ckpt_valid = 1'b1;
        group[i].ckpt = part_ckpt_id[group_part[i]];
      end
      group_int[i] = group[i].valid && !group_no_regs[i] && group_dst[i].valid &&
          (group_dst[i].rclass == RC_INT) && (group_dst[i].areg != '0);
      group_fp[i] = group[i].valid && !group_no_regs[i] && group_dst[i].valid &&
          (group_dst[i].rclass == RC_FP);
      group_int_count = group_int_count + TAKE_W'(group_int[i]);
      group_fp_count = group_fp_count + TAKE_W'(group_fp[i]);
    end
  end

  // Grant limits: two distinct threads, none in its restore cycle, room in
  // the thread's queue, pre-picked tags not promised to the group in RN1,
  // and a free checkpoint for each branch.
  //
  // The pre-pick queues are loaded during reset, so the group of the first
  // cycle after reset may already take registers, as in the engine. The
  // quiet-start tasks hold that group to micro-ops without registers, which
  // moves register traffic a cycle later and lets their bounded depth reach
  // the state after a releasing restore.
`ifdef KV_FORMAL_QUIET_FIRST
  logic after_reset_q;

  always_ff @(posedge clk) begin
    after_reset_q <= !rst_n;
  end

  always_comb begin
    if (rst_n && after_reset_q) begin
      assume (group_int_count == '0 && group_fp_count == '0);
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      assume (group_count <= TAKE_W'(GROUP_SLOTS));
      assume (group_split <= group_count);
      if (part_count[0] != '0 && part_count[1] != '0) begin
        assume (group_first != group_second);
      end
      for (int k = 0; k < 2; k++) begin
        if (part_count[k] != '0) begin
          assume (!kill_valid[part_tid[k]]);
          assume (int'(part_count[k]) + int'(in_flight[part_tid[k]]) <= QUEUE);
        end
      end
      assume (int'(group_int_count) + int'(granted_int_q) <= int'(u_int_fl_if.prepick_count));
      assume (int'(group_fp_count) + int'(granted_fp_q) <= int'(u_fp_fl_if.prepick_count));
      if (part_ckpt[0]) begin
        assume (group_no_regs[part_count[0]-1'b1] == 1'b0);
        assume (open_found[part_ckpt[1] ? 1 : 0]);
      end
      if (part_ckpt[1]) begin
        assume (group_no_regs[group_count-1'b1] == 1'b0);
        assume (open_found[0]);
      end
    end
  end

  // Reservations and their allocation state reach the store from flops of
  // the grant, in RN1.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_q <= '0;
      alloc_id_q <= '0;
      alloc_tid_q <= '0;
      alloc_rob_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        alloc_valid_q[k] <= part_ckpt[k];
        alloc_id_q[k] <= part_ckpt_id[k];
        alloc_tid_q[k] <= part_tid[k];
        alloc_rob_q[k] <= rob_of(part_tid[k], tail_q[part_tid[k]] + seq_t'(part_count[k]) - 1'b1);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      u_ckpt_if.alloc_valid[k] = alloc_valid_q[k];
      u_ckpt_if.alloc_id[k] = alloc_id_q[k];
      u_ckpt_if.alloc_tid[k] = alloc_tid_q[k];
      u_ckpt_if.alloc_rob[k] = alloc_rob_q[k];
    end
  end

  // Only the fields that rename reads are flopped, and the rest are tied off.
  logic      [WIDTH-1:0] ts_valid_q;
  tid_t      [WIDTH-1:0] ts_tid_q;
  logic      [WIDTH-1:0][SLOT_W-1:0] ts_index_q;
  rob_id_t   [NUM_THREADS-1:0] rob_base_q;
  logic      [NUM_THREADS-1:0][TAKE_W-1:0] int_grant_q;
  logic      [NUM_THREADS-1:0][TAKE_W-1:0] fp_grant_q;
  logic      [NUM_THREADS-1:0][TAKE_W-1:0] group_int_grant;
  logic      [NUM_THREADS-1:0][TAKE_W-1:0] group_fp_grant;
  uclass_e   [WIDTH-1:0] ts_uclass_q;
  areg_ref_t [WIDTH-1:0] ts_dst_q;
  logic      [WIDTH-1:0] ts_ckpt_valid_q;
  ckpt_id_t  [WIDTH-1:0] ts_ckpt_q;
  logic      [WIDTH-1:0] ts_last_q;

  // Tags of each thread's part of the group, sent to the free lists
  always_comb begin
    group_int_grant = '0;
    group_fp_grant  = '0;
    for (int i = 0; i < WIDTH; i++) begin
      group_int_grant[group[i].tid] = group_int_grant[group[i].tid] + TAKE_W'(group_int[i]);
      group_fp_grant[group[i].tid]  = group_fp_grant[group[i].tid] + TAKE_W'(group_fp[i]);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      ts_valid_q[i] <= group[i].valid;
      ts_tid_q[i] <= group[i].tid;
      ts_index_q[i] <= group[i].index;
      ts_uclass_q[i] <= group[i].uop.uclass;
      ts_dst_q[i] <= group[i].uop.dst;
      ts_ckpt_valid_q[i] <= group[i].ckpt_valid;
      ts_ckpt_q[i] <= group[i].ckpt;
      ts_last_q[i] <= group[i].last;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_base_q[t] <= rob_of(tid_t'(t), tail_q[t]);
    end
    if (!rst_n) begin
      ts_valid_q <= '0;
      granted_int_q <= '0;
      granted_fp_q <= '0;
      int_grant_q <= '0;
      fp_grant_q <= '0;
    end else begin
      granted_int_q <= group_int_count;
      granted_fp_q  <= group_fp_count;
      int_grant_q <= group_int_grant;
      fp_grant_q  <= group_fp_grant;
    end
  end

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      u_ts_if.slot[i] = '0;
      u_ts_if.slot[i].valid = ts_valid_q[i];
      u_ts_if.slot[i].tid = ts_tid_q[i];
      u_ts_if.slot[i].index = ts_index_q[i];
      u_ts_if.slot[i].uop.uclass = ts_uclass_q[i];
      u_ts_if.slot[i].uop.dst = ts_dst_q[i];
      u_ts_if.slot[i].uop.needs_ckpt = ts_ckpt_valid_q[i];
      u_ts_if.slot[i].ckpt_valid = ts_ckpt_valid_q[i];
      u_ts_if.slot[i].ckpt = ts_ckpt_q[i];
      u_ts_if.slot[i].last = ts_last_q[i];
    end
  end

  assign u_ts_if.rob_base = rob_base_q;
  assign u_ts_if.lq_base = '0;
  assign u_ts_if.sq_base = '0;
  assign u_int_fl_if.grant = int_grant_q;
  assign u_fp_fl_if.grant = fp_grant_q;

  // COMMIT
  // Each thread retires its oldest dispatched micro-ops, never in its
  // restore cycle and never past a branch whose checkpoint is still held.
  logic [CHECKPOINTS-1:0] ckpt_freed;
  logic [NUM_THREADS-1:0] retire_blocked;

  always_comb begin
    for (int c = 0; c < CHECKPOINTS; c++) begin
      ckpt_freed[c] = 1'b0;
      for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
        if (u_flush_if.ckpt_free[i] && (resolve_ckpt[i] == ckpt_id_t'(c))) begin
          ckpt_freed[c] = 1'b1;
        end
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      retire_blocked[t] = 1'b0;
      for (int c = 0; c < CHECKPOINTS; c++) begin
        if (ckpt_live_q[c] && !ckpt_freed[c] && (ckpt_tid_q[c] == tid_t'(t)) &&
            ((ckpt_seq_q[c] - head_q[t]) < seq_t'(retire_count[t]))) begin
          retire_blocked[t] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (int'(retire_count[0]) + int'(retire_count[1]) <= WIDTH);
      for (int t = 0; t < NUM_THREADS; t++) begin
        assume (seq_t'(retire_count[t]) <= in_rob[t]);
        assume (!retire_blocked[t]);
        if (kill_valid[t]) begin
          assume (retire_count[t] == '0);
        end
      end
    end else begin
      assume (retire_count == '0);
    end
  end

  tid_t [WIDTH-1:0] retire_tid;
  seq_t [WIDTH-1:0] retire_seq;
  logic [WIDTH-1:0] retire_valid;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      if (TAKE_W'(i) < retire_count[retire_first]) begin
        retire_tid[i] = retire_first;
        retire_seq[i] = head_q[retire_first] + seq_t'(i);
      end else begin
        retire_tid[i] = ~retire_first;
        retire_seq[i] = head_q[~retire_first] + seq_t'(i - int'(retire_count[retire_first]));
      end
      retire_valid[i] = TAKE_W'(i) < retire_count[0] + retire_count[1];
    end
  end

  always_comb begin
    u_commit_if.cm = '0;
    u_commit_if.old_tag = '0;
    u_commit_if.count = retire_count;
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
    for (int i = 0; i < WIDTH; i++) begin
      u_commit_if.cm[i].valid = retire_valid[i];
      u_commit_if.cm[i].tid = retire_tid[i];
      u_commit_if.cm[i].rob = rob_of(retire_tid[i], retire_seq[i]);
      u_commit_if.cm[i].dst_valid = entry_dst_q[retire_tid[i]][retire_seq[i][QUEUE_W-1:0]];
      u_commit_if.cm[i].dst_class = entry_class_q[retire_tid[i]][retire_seq[i][QUEUE_W-1:0]];
      u_commit_if.cm[i].dst_areg = entry_areg_q[retire_tid[i]][retire_seq[i][QUEUE_W-1:0]];
      u_commit_if.cm[i].dst_tag = entry_new_q[retire_tid[i]][retire_seq[i][QUEUE_W-1:0]];
      u_commit_if.old_tag[i] = entry_old_q[retire_tid[i]][retire_seq[i][QUEUE_W-1:0]];
    end
  end

  // DS INTAKE
  logic [WIDTH-1:0] ds_take;
  seq_t [WIDTH-1:0] ds_seq;  // expected position of each slot
  seq_t [NUM_THREADS-1:0] ds_count;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ds_count[t] = '0;
    end
    for (int i = 0; i < WIDTH; i++) begin
      ds_seq[i]  = dispatched_q[u_ds_if.slot[i].tid] + ds_count[u_ds_if.slot[i].tid];
      ds_take[i] = u_ds_if.slot[i].valid && !kill_valid[u_ds_if.slot[i].tid];
      if (u_ds_if.slot[i].valid) begin
        ds_count[u_ds_if.slot[i].tid] = ds_count[u_ds_if.slot[i].tid] + 1'b1;
      end
    end
  end

  // MODEL UPDATE
  // The units order ids only relative to their own thread's kill id, so a
  // free start position relabels the ids without losing a trace, and lets a
  // short run cross the wrap of the queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= start_position;
      head_q <= start_position;
      dispatched_q <= start_position;
      tail_q <= start_position;
      ckpt_live_q <= '0;
    end else begin
      released_q <= head_q;
      for (int t = 0; t < NUM_THREADS; t++) begin
        head_q[t] <= head_q[t] + seq_t'(retire_count[t]);
        if (kill_valid[t]) begin
          dispatched_q[t] <= flush_all[t] ? head_q[t] : kill_seq[t] + 1'b1;
          tail_q[t] <= flush_all[t] ? head_q[t] : kill_seq[t] + 1'b1;
        end else begin
          dispatched_q[t] <= dispatched_q[t] + ds_count[t];
          tail_q[t] <= tail_q[t] +
              ((part_tid[0] == tid_t'(t)) ? seq_t'(part_count[0]) : '0) +
              ((part_tid[1] == tid_t'(t)) ? seq_t'(part_count[1]) : '0);
        end
      end

      for (int c = 0; c < CHECKPOINTS; c++) begin
        if (ckpt_freed[c]) begin
          ckpt_live_q[c] <= 1'b0;
        end
        if (kill_valid[ckpt_tid_q[c]] && (flush_all[ckpt_tid_q[c]] ||
            ((ckpt_seq_q[c] - head_q[ckpt_tid_q[c]]) >=
             (kill_seq[ckpt_tid_q[c]] - head_q[ckpt_tid_q[c]])))) begin
          ckpt_live_q[c] <= 1'b0;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (part_ckpt[k]) begin
          ckpt_live_q[part_ckpt_id[k]] <= 1'b1;
          ckpt_tid_q[part_ckpt_id[k]]  <= part_tid[k];
          ckpt_seq_q[part_ckpt_id[k]]  <= tail_q[part_tid[k]] + seq_t'(part_count[k]) - 1'b1;
        end
      end
    end

    for (int i = 0; i < WIDTH; i++) begin
      if (ds_take[i]) begin
        entry_dst_q[u_ds_if.slot[i].tid][ds_seq[i][QUEUE_W-1:0]] <= u_ds_if.slot[i].uop.dst.valid;
        entry_class_q[u_ds_if.slot[i].tid][ds_seq[i][QUEUE_W-1:0]] <=
            u_ds_if.slot[i].uop.dst.rclass;
        entry_areg_q[u_ds_if.slot[i].tid][ds_seq[i][QUEUE_W-1:0]] <= u_ds_if.slot[i].uop.dst.areg;
        entry_new_q[u_ds_if.slot[i].tid][ds_seq[i][QUEUE_W-1:0]] <= u_ds_if.slot[i].pdst;
        entry_old_q[u_ds_if.slot[i].tid][ds_seq[i][QUEUE_W-1:0]] <= u_ds_if.slot[i].pdst_old;
      end
    end
  end

  // REGISTER CLASSES
  // Unreleased micro-ops from DS on, each thread oldest first: the model's
  // entries from the released position, then the thread's slots on the DS
  // interface. A micro-op in the commit register is still held.
  logic    [NUM_THREADS-1:0][ENTRIES-1:0] held_valid;
  rclass_e [NUM_THREADS-1:0][ENTRIES-1:0] held_class;
  areg_t   [NUM_THREADS-1:0][ENTRIES-1:0] held_areg;
  ptag_t   [NUM_THREADS-1:0][ENTRIES-1:0] held_new;
  ptag_t   [NUM_THREADS-1:0][ENTRIES-1:0] held_old;

  always_comb begin
    seq_t position;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < QUEUE; k++) begin
        position = released_q[t] + seq_t'(k);
        held_valid[t][k] = (seq_t'(k) < in_release[t]) && entry_dst_q[t][position[QUEUE_W-1:0]];
        held_class[t][k] = entry_class_q[t][position[QUEUE_W-1:0]];
        held_areg[t][k] = entry_areg_q[t][position[QUEUE_W-1:0]];
        held_new[t][k] = entry_new_q[t][position[QUEUE_W-1:0]];
        held_old[t][k] = entry_old_q[t][position[QUEUE_W-1:0]];
      end
      for (int i = 0; i < WIDTH; i++) begin
        held_valid[t][QUEUE+i] = u_ds_if.slot[i].valid && (u_ds_if.slot[i].tid == tid_t'(t)) &&
            u_ds_if.slot[i].uop.dst.valid;
        held_class[t][QUEUE+i] = u_ds_if.slot[i].uop.dst.rclass;
        held_areg[t][QUEUE+i] = u_ds_if.slot[i].uop.dst.areg;
        held_new[t][QUEUE+i] = u_ds_if.slot[i].pdst;
        held_old[t][QUEUE+i] = u_ds_if.slot[i].pdst_old;
      end
    end
  end

  // Awaiting release: the old tag of an uncommitted micro-op, or the new tag
  // of one that a younger uncommitted micro-op of its thread has superseded.
  pvec_t [1:0] awaiting;
  logic  [1:0] awaiting_twice;

  always_comb begin
    logic superseded;
    pvec_t [1:0] released;
    awaiting = '0;
    awaiting_twice = '0;
    released = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (held_valid[t][e]) begin
          awaiting_twice[held_class[t][e]] = awaiting_twice[held_class[t][e]] ||
              released[held_class[t][e]][held_old[t][e]];
          released[held_class[t][e]][held_old[t][e]] = 1'b1;
          awaiting[held_class[t][e]][held_old[t][e]] = 1'b1;
          superseded = 1'b0;
          for (int y = e + 1; y < ENTRIES; y++) begin
            if (held_valid[t][y] && (held_class[t][y] == held_class[t][e]) &&
                (held_areg[t][y] == held_areg[t][e])) begin
              superseded = 1'b1;
            end
          end
          if (superseded) begin
            awaiting[held_class[t][e]][held_new[t][e]] = 1'b1;
          end
        end
      end
    end
  end

  // Free: in the free vector or the pre-pick queue.
  pvec_t [1:0] free;

  always_comb begin
    free[RC_INT] = pvec_t'(u_int_free_list.avail_q);
    free[RC_FP]  = pvec_t'(u_fp_free_list.avail_q);
    for (int j = 0; j < PREPICK_DEPTH; j++) begin
      if (QCOUNT_W'(j) < u_int_fl_if.prepick_count) begin
        free[RC_INT][u_int_fl_if.prepick_tag[j]] = 1'b1;
      end
      if (QCOUNT_W'(j) < u_fp_fl_if.prepick_count) begin
        free[RC_FP][u_fp_fl_if.prepick_tag[j]] = 1'b1;
      end
    end
  end

  // Mapped: valid in the map, or taken in RN1 last cycle and written by RN2
  // at the end of this one.
  pvec_t [1:0] renaming_q;
  pvec_t [1:0] mapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      renaming_q <= '0;
    end else begin
      renaming_q <= '0;
      for (int j = 0; j < WIDTH; j++) begin
        if (TAKE_W'(j) < u_int_free_list.take_count) begin
          renaming_q[RC_INT][u_int_fl_if.prepick_tag[j]] <= 1'b1;
        end
        if (TAKE_W'(j) < u_fp_free_list.take_count) begin
          renaming_q[RC_FP][u_fp_fl_if.prepick_tag[j]] <= 1'b1;
        end
      end
    end
  end

  assign mapped[RC_INT] = pvec_t'(u_map_if.int_valid) | renaming_q[RC_INT];
  assign mapped[RC_FP]  = pvec_t'(u_map_if.fp_valid) | renaming_q[RC_FP];

  // One valid entry per thread and architectural register
  logic [1:0] name_missing;
  logic [1:0] name_twice;

  always_comb begin
    logic [1:0][NUM_THREADS-1:0][ARCH_REGS-1:0] seen;
    seen = '0;
    name_twice = '0;
    for (int p = 0; p < INT_PREGS; p++) begin
      if (u_map_if.int_valid[p]) begin
        name_twice[RC_INT] = name_twice[RC_INT] ||
            seen[RC_INT][u_map_if.int_owner[p]][u_rename.u_int_cam.entry_name[p]];
        seen[RC_INT][u_map_if.int_owner[p]][u_rename.u_int_cam.entry_name[p]] = 1'b1;
      end
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      if (u_map_if.fp_valid[p]) begin
        name_twice[RC_FP] = name_twice[RC_FP] ||
            seen[RC_FP][u_map_if.fp_owner[p]][u_rename.u_fp_cam.entry_name[p]];
        seen[RC_FP][u_map_if.fp_owner[p]][u_rename.u_fp_cam.entry_name[p]] = 1'b1;
      end
    end
    name_missing[RC_INT] = seen[RC_INT] != '1;
    name_missing[RC_FP]  = seen[RC_FP] != '1;
  end

  // HARNESS CHECKS
  logic ds_order;

  always_comb begin
    ds_order = 1'b1;
    for (int i = 0; i < WIDTH; i++) begin
      if (u_ds_if.slot[i].valid && (u_ds_if.slot[i].rob != rob_of(
              u_ds_if.slot[i].tid, ds_seq[i]
          ))) begin
        ds_order = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_ds_order : assert (ds_order);
      a_int_pop_in_queue : assert (u_int_free_list.take_count <= u_int_fl_if.prepick_count);
      a_fp_pop_in_queue : assert (u_fp_free_list.take_count <= u_fp_fl_if.prepick_count);
    end
  end

  // REACHABILITY
  // More tags taken than are free at reset means released tags came back.
  logic [PCOUNT_W:0] int_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_taken_q <= '0;
    end else if (int_taken_q < (PCOUNT_W + 1)'(INT_PREGS)) begin
      int_taken_q <= int_taken_q + (PCOUNT_W + 1)'(u_int_free_list.take_count);
    end
  end

  // Thread 0 is fully flushed while its registered commit releases a register.
  logic staged_dst;

  always_comb begin
    staged_dst = 1'b0;
    for (int i = 0; i < WIDTH; i++) begin
      if (u_release_if.cm[i].valid && (u_release_if.cm[i].tid == '0) &&
          u_release_if.cm[i].dst_valid) begin
        staged_dst = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_six_slots : cover (group_count == TAKE_W'(WIDTH) && part_count[1] != '0);
      c_two_checkpoints : cover (part_ckpt == 2'b11);
      c_mispredict : cover (kill_valid[0] && !flush_all[0]);
      c_full_flush : cover (kill_valid[1] && flush_all[1]);
      c_commit_dst : cover (u_commit_if.cm[0].valid && u_commit_if.cm[0].dst_valid);
      c_tag_reuse : cover (int'(int_taken_q) > INT_PREGS - NUM_THREADS * ARCH_REGS);
      c_flush_meets_commit : cover (kill_valid[0] && flush_all[0] && staged_dst);
    end
  end

  // Events on ids that straddle the wrap of a thread's queue
  function automatic logic straddles(input seq_t first, input seq_t count);
    return int'(first[QUEUE_W-1:0]) + int'(count) > QUEUE;
  endfunction

  // Each event must also release a register past DS.
  logic [NUM_THREADS-1:0] commit_dst;
  logic [NUM_THREADS-1:0] restore_dst;
  logic [NUM_THREADS-1:0] flush_dst;
  logic [NUM_THREADS-1:0] wrap_commit;
  logic [NUM_THREADS-1:0] wrap_restore;
  logic [NUM_THREADS-1:0] wrap_flush;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit_dst[t]  = 1'b0;
      restore_dst[t] = 1'b0;
      flush_dst[t]   = 1'b0;
      for (int i = 0; i < WIDTH; i++) begin
        if (u_commit_if.cm[i].valid && (u_commit_if.cm[i].tid == tid_t'(t)) &&
            u_commit_if.cm[i].dst_valid) begin
          commit_dst[t] = 1'b1;
        end
      end
      for (int k = 0; k < QUEUE; k++) begin
        if (held_valid[t][k]) begin
          flush_dst[t] = 1'b1;
          if (seq_t'(k) > kill_seq[t] - head_q[t]) begin
            restore_dst[t] = 1'b1;
          end
        end
      end
      wrap_commit[t] = rst_n && commit_dst[t] && straddles(head_q[t], seq_t'(retire_count[t]));
      wrap_restore[t] = kill_valid[t] && !flush_all[t] && restore_dst[t] &&
          straddles(kill_seq[t], tail_q[t] - kill_seq[t]);
      wrap_flush[t] = kill_valid[t] && flush_all[t] && flush_dst[t] &&
          straddles(head_q[t], in_rob[t]);
    end
  end

  // One thread commits across its wrap, then restores, then flushes micro-ops past DS.
  logic [NUM_THREADS-1:0] wrap_committed_q;
  logic [NUM_THREADS-1:0] wrap_restored_q;
  logic [NUM_THREADS-1:0] restore_now;
  logic [NUM_THREADS-1:0] flush_dispatched;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      restore_now[t] = kill_valid[t] && !flush_all[t];
      flush_dispatched[t] = kill_valid[t] && flush_all[t] && (in_rob[t] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrap_committed_q <= '0;
      wrap_restored_q <= '0;
    end else begin
      wrap_committed_q <= wrap_committed_q | wrap_commit;
      wrap_restored_q <= wrap_restored_q | (restore_now & wrap_committed_q);
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_wrap
    always_comb begin
      c_wrap_commit : cover (wrap_commit[t]);
      c_wrap_restore : cover (wrap_restore[t]);
      c_wrap_flush : cover (wrap_flush[t]);
      c_wrap_sequence : cover (wrap_restored_q[t] && flush_dispatched[t]);
    end
  end

  // REGISTER INVARIANTS
  for (genvar r = 0; r < 2; r++) begin : g_class
    always_comb begin
      if (rst_n) begin
        a_free_mapped : assert ((free[r] & mapped[r]) == '0);
        a_free_awaiting : assert ((free[r] & awaiting[r]) == '0);
        a_mapped_awaiting : assert ((mapped[r] & awaiting[r]) == '0);
        a_classified : assert ((free[r] | mapped[r] | awaiting[r]) == '1);
        a_awaiting_once : assert (!awaiting_twice[r]);
        a_name_mapped : assert (!name_missing[r]);
        a_name_once : assert (!name_twice[r]);
      end
    end
  end

  // STRENGTHENING INVARIANTS
  // The proof by induction starts from any state that satisfies every
  // assertion, so the assertions below tie each register of the units to the
  // in-order model. They are checked in the same tasks as the register invariants.
  localparam int unsigned SNAP_FP_BASE = INT_PREGS;

  pvec_t   [1:0]                map_valid;
  tid_t    [1:0][INT_PREGS-1:0] map_owner;
  areg_t   [1:0][INT_PREGS-1:0] map_name;
  pvec_t   [1:0]                committed;
  pvec_t   [1:0]                fl_avail;
  pvec_t   [1:0]                fl_inflight;
  tid_t    [1:0][INT_PREGS-1:0] fl_owner;
  rob_id_t [1:0][INT_PREGS-1:0] fl_rob;

  always_comb begin
    map_valid[RC_INT]   = pvec_t'(u_map_if.int_valid);
    map_valid[RC_FP]    = pvec_t'(u_map_if.fp_valid);
    committed[RC_INT]   = pvec_t'(u_checkpoint_store.int_committed_q);
    committed[RC_FP]    = pvec_t'(u_checkpoint_store.fp_committed_q);
    fl_avail[RC_INT]    = pvec_t'(u_int_free_list.avail_q);
    fl_avail[RC_FP]     = pvec_t'(u_fp_free_list.avail_q);
    fl_inflight[RC_INT] = pvec_t'(u_int_free_list.inflight_q);
    fl_inflight[RC_FP]  = pvec_t'(u_fp_free_list.inflight_q);
    for (int p = 0; p < INT_PREGS; p++) begin
      map_owner[RC_INT][p] = u_map_if.int_owner[p];
      map_owner[RC_FP][p]  = u_map_if.fp_owner[p];
      map_name[RC_INT][p]  = u_rename.u_int_cam.entry_name[p];
      map_name[RC_FP][p]   = u_rename.u_fp_cam.entry_name[p];
      fl_owner[RC_INT][p]  = u_int_free_list.owner_q[p];
      fl_owner[RC_FP][p]   = u_fp_free_list.owner_q[p];
      fl_rob[RC_INT][p]    = u_int_free_list.rob_q[p];
      fl_rob[RC_FP][p]     = u_fp_free_list.rob_q[p];
    end
  end

  // RELEASE BEFORE RECOVERY
  // Tags of the micro-ops in the commit register, from the model, against the
  // recovery release of the same cycle. A register of the committed vector is
  // never free, even when a full flush meets the registered commit.
  pvec_t [1:0] staged_tags;
  pvec_t [1:0] recovering;

  always_comb begin
    seq_t position;
    staged_tags = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < QUEUE; k++) begin
        position = released_q[t] + seq_t'(k);
        if ((seq_t'(k) < head_q[t] - released_q[t]) && entry_dst_q[t][position[QUEUE_W-1:0]]) begin
          staged_tags[entry_class_q[t][position[QUEUE_W-1:0]]]
              [entry_new_q[t][position[QUEUE_W-1:0]]] = 1'b1;
          staged_tags[entry_class_q[t][position[QUEUE_W-1:0]]]
              [entry_old_q[t][position[QUEUE_W-1:0]]] = 1'b1;
        end
      end
    end
    recovering[RC_INT] = pvec_t'(u_int_free_list.recover);
    recovering[RC_FP]  = pvec_t'(u_fp_free_list.recover);
  end

  for (genvar r = 0; r < 2; r++) begin : g_release
    always_comb begin
      if (rst_n) begin
        a_release_apart : assert ((staged_tags[r] & recovering[r]) == '0);
        a_release_kept : assert ((committed[r] & free[r]) == '0);
      end
    end
  end

  // Current and committed tag of each name
  ptag_t [1:0][NUM_THREADS-1:0][ARCH_REGS-1:0] map_tag;
  ptag_t [1:0][NUM_THREADS-1:0][ARCH_REGS-1:0] committed_tag;
  logic  [1:0]                                 committed_missing;
  logic  [1:0]                                 committed_twice;

  always_comb begin
    logic [1:0][NUM_THREADS-1:0][ARCH_REGS-1:0] seen;
    map_tag = '0;
    committed_tag = '0;
    committed_twice = '0;
    seen = '0;
    for (int r = 0; r < 2; r++) begin
      for (int p = 0; p < INT_PREGS; p++) begin
        if (map_valid[r][p]) begin
          map_tag[r][map_owner[r][p]][map_name[r][p]] =
              map_tag[r][map_owner[r][p]][map_name[r][p]] | ptag_t'(p);
        end
        if (committed[r][p]) begin
          committed_tag[r][map_owner[r][p]][map_name[r][p]] =
              committed_tag[r][map_owner[r][p]][map_name[r][p]] | ptag_t'(p);
          committed_twice[r] = committed_twice[r] || seen[r][map_owner[r][p]][map_name[r][p]];
          seen[r][map_owner[r][p]][map_name[r][p]] = 1'b1;
        end
      end
      committed_missing[r] = seen[r] != '1;
    end
  end

  // Uncommitted writers from DS on
  seq_t  [NUM_THREADS-1:0][ENTRIES-1:0]                held_seq;
  ptag_t [NUM_THREADS-1:0][ENTRIES-1:0]                held_pred;  // expected old tag
  logic  [NUM_THREADS-1:0][ENTRIES-1:0]                held_newest;
  logic  [1:0][NUM_THREADS-1:0][ARCH_REGS-1:0]         has_writer;
  pvec_t [1:0]                                         held_new_set;
  pvec_t [1:0]                                         newest_set;

  always_comb begin
    has_writer = '0;
    held_new_set = '0;
    newest_set = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < QUEUE; k++) begin
        held_seq[t][k] = released_q[t] + seq_t'(k);
      end
      for (int i = 0; i < WIDTH; i++) begin
        held_seq[t][QUEUE+i] = ds_seq[i];
      end
      for (int e = 0; e < ENTRIES; e++) begin
        held_pred[t][e] = committed_tag[held_class[t][e]][t][held_areg[t][e]];
        for (int y = 0; y < e; y++) begin
          if (held_valid[t][y] && (held_class[t][y] == held_class[t][e]) &&
              (held_areg[t][y] == held_areg[t][e])) begin
            held_pred[t][e] = held_new[t][y];
          end
        end
        held_newest[t][e] = held_valid[t][e];
        for (int y = e + 1; y < ENTRIES; y++) begin
          if (held_valid[t][y] && (held_class[t][y] == held_class[t][e]) &&
              (held_areg[t][y] == held_areg[t][e])) begin
            held_newest[t][e] = 1'b0;
          end
        end
        if (held_valid[t][e]) begin
          has_writer[held_class[t][e]][t][held_areg[t][e]] = 1'b1;
          held_new_set[held_class[t][e]][held_new[t][e]] = 1'b1;
        end
        if (held_newest[t][e]) begin
          newest_set[held_class[t][e]][held_new[t][e]] = 1'b1;
        end
      end
    end
  end

  // The map holds the newest uncommitted writer of each name, else the
  // committed one.
  pvec_t [1:0] expected_valid;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int p = 0; p < INT_PREGS; p++) begin
        expected_valid[r][p] = newest_set[r][p] ||
            (committed[r][p] && !has_writer[r][map_owner[r][p]][map_name[r][p]]);
      end
    end
  end

  logic held_ok;

  always_comb begin
    held_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (held_valid[t][e]) begin
          if ((int'(held_new[t][e]) >= INT_PREGS) ||
              (held_old[t][e] != held_pred[t][e]) ||
              (map_owner[held_class[t][e]][held_new[t][e]] != tid_t'(t)) ||
              (map_name[held_class[t][e]][held_new[t][e]] != held_areg[t][e]) ||
              (fl_owner[held_class[t][e]][held_new[t][e]] != tid_t'(t)) ||
              (fl_rob[held_class[t][e]][held_new[t][e]] != rob_of(tid_t'(t), held_seq[t][e]))) begin
            held_ok = 1'b0;
          end
        end
      end
    end
  end

  // RN2, RN1 and DS slots against the model
  seq_t [NUM_THREADS-1:0] rn2_count;
  seq_t [NUM_THREADS-1:0] rn1_count;
  seq_t [WIDTH-1:0]       rn2_seq;
  seq_t [WIDTH-1:0]       rn1_seq;
  logic [WIDTH-1:0]       rn2_writes;
  rclass_e [WIDTH-1:0]    rn2_class;
  pvec_t [1:0]            rn2_new_set;
  logic                   rn2_new_twice;
  logic                   rn2_stale_alloc;
  logic                   rn2_busy;
  logic                   rn2_alloc_wrong;

  always_comb begin
    rn2_count = '0;
    rn1_count = '0;
    rn2_new_set = '0;
    rn2_new_twice = 1'b0;
    rn2_stale_alloc = 1'b0;
    rn2_busy = 1'b0;
    rn2_alloc_wrong = 1'b0;
    for (int i = 0; i < WIDTH; i++) begin
      rn2_class[i] = u_rename.rn2_slot[i].uop.dst.rclass;
      rn2_writes[i] = u_rename.rn2_slot[i].valid && u_rename.rn2_alloc[i];
      rn2_seq[i] = dispatched_q[u_rename.rn2_slot[i].tid] + ds_count[u_rename.rn2_slot[i].tid] +
          rn2_count[u_rename.rn2_slot[i].tid];
      if (u_rename.rn2_slot[i].valid) begin
        rn2_busy = 1'b1;
        rn2_count[u_rename.rn2_slot[i].tid] = rn2_count[u_rename.rn2_slot[i].tid] + 1'b1;
      end
      if (rn2_writes[i]) begin
        rn2_new_twice = rn2_new_twice || rn2_new_set[rn2_class[i]][u_rename.rn2_new_tag[i]];
        rn2_new_set[rn2_class[i]][u_rename.rn2_new_tag[i]] = 1'b1;
      end
      if (u_rename.rn2_alloc[i] && !u_rename.rn2_slot[i].valid) begin
        rn2_stale_alloc = 1'b1;
      end
      if (u_rename.rn2_slot[i].valid &&
          (u_rename.rn2_alloc[i] != u_rename.rn2_slot[i].uop.dst.valid)) begin
        rn2_alloc_wrong = 1'b1;
      end
    end
    for (int i = 0; i < WIDTH; i++) begin
      rn1_seq[i] = dispatched_q[ts_tid_q[i]] + ds_count[ts_tid_q[i]] + rn2_count[ts_tid_q[i]] +
          rn1_count[ts_tid_q[i]];
      if (ts_valid_q[i]) begin
        rn1_count[ts_tid_q[i]] = rn1_count[ts_tid_q[i]] + 1'b1;
      end
    end
  end

  // Old tag an RN2 slot must send: an older writer in its group, else the map.
  logic rn2_ok;

  always_comb begin
    ptag_t expected_old;
    rn2_ok = 1'b1;
    for (int j = 0; j < WIDTH; j++) begin
      expected_old = map_tag[rn2_class[j]][u_rename.rn2_slot[j].tid]
          [u_rename.rn2_slot[j].uop.dst.areg];
      for (int i = 0; i < j; i++) begin
        if (rn2_writes[i] && (u_rename.rn2_slot[i].tid == u_rename.rn2_slot[j].tid) &&
            (rn2_class[i] == rn2_class[j]) &&
            (u_rename.rn2_slot[i].uop.dst.areg == u_rename.rn2_slot[j].uop.dst.areg)) begin
          expected_old = u_rename.rn2_new_tag[i];
        end
      end
      if (u_rename.rn2_slot[j].valid &&
          (u_rename.rn2_slot[j].rob != rob_of(u_rename.rn2_slot[j].tid, rn2_seq[j]))) begin
        rn2_ok = 1'b0;
      end
      if (rn2_writes[j]) begin
        if ((int'(u_rename.rn2_new_tag[j]) >= INT_PREGS) ||
            (u_rename.rn2_out[j].pdst_old != expected_old) ||
            map_valid[rn2_class[j]][u_rename.rn2_new_tag[j]] ||
            (fl_owner[rn2_class[j]][u_rename.rn2_new_tag[j]] != u_rename.rn2_slot[j].tid) ||
            (fl_rob[rn2_class[j]][u_rename.rn2_new_tag[j]] != u_rename.rn2_slot[j].rob)) begin
          rn2_ok = 1'b0;
        end
      end
    end
  end

  logic [NUM_THREADS-1:0] stages_ok;
  logic                   rn1_ok;
  logic [NUM_THREADS-1:0][TAKE_W-1:0] rn1_int_count;
  logic [NUM_THREADS-1:0][TAKE_W-1:0] rn1_fp_count;
  logic [TAKE_W-1:0]      rn1_int_total;
  logic [TAKE_W-1:0]      rn1_fp_total;

  always_comb begin
    rn1_ok = 1'b1;
    rn1_int_total = '0;
    rn1_fp_total = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (ts_valid_q[i] && (u_rename.rn1_rob[i] != rob_of(ts_tid_q[i], rn1_seq[i]))) begin
        rn1_ok = 1'b0;
      end
      if (ts_valid_q[i] && (ts_uclass_q[i] != UC_NONE) && ts_dst_q[i].valid) begin
        if ((ts_dst_q[i].rclass == RC_INT) && (ts_dst_q[i].areg != '0)) begin
          rn1_int_total = rn1_int_total + 1'b1;
        end
        if (ts_dst_q[i].rclass == RC_FP) begin
          rn1_fp_total = rn1_fp_total + 1'b1;
        end
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      stages_ok[t] = (in_rob[t] <= in_flight[t]) && (in_flight[t] <= seq_t'(QUEUE)) &&
          (int'(seq_t'(tail_q[t] - dispatched_q[t])) == int'(ds_count[t]) + int'(rn2_count[t]) + int'(rn1_count[t]));
    end
  end

  // Checkpoints: each slot that carries a checkpoint names the live entry of
  // its own branch, and the snapshot of a branch past DS is the map of its
  // thread as it stood just after the branch.
  logic ckpt_slots_ok;
  logic ckpt_model_ok;
  logic ckpt_store_ok;
  logic store_used;  // table entry, or the reservation RN1 holds for it
  tid_t store_tid;
  rob_id_t store_rob;
  logic snap_pending_ok;
  logic snap_ok;

  function automatic logic names_ckpt(input logic valid, input logic ckpt_valid,
                                      input ckpt_id_t ckpt, input tid_t tid, input seq_t seq,
                                      input int c, input logic live, input tid_t live_tid,
                                      input seq_t live_seq);
    return !valid || ((ckpt_valid && (ckpt == ckpt_id_t'(c))) ==
        (live && (live_tid == tid) && (live_seq == seq)));
  endfunction

  always_comb begin
    ckpt_slots_ok = 1'b1;
    for (int c = 0; c < CHECKPOINTS; c++) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (!names_ckpt(u_ds_if.slot[i].valid, u_ds_if.slot[i].ckpt_valid, u_ds_if.slot[i].ckpt,
                        u_ds_if.slot[i].tid, ds_seq[i], c, ckpt_live_q[c], ckpt_tid_q[c],
                        ckpt_seq_q[c]) ||
            !names_ckpt(u_rename.rn2_slot[i].valid, u_rename.rn2_slot[i].ckpt_valid,
                        u_rename.rn2_slot[i].ckpt, u_rename.rn2_slot[i].tid, rn2_seq[i], c,
                        ckpt_live_q[c], ckpt_tid_q[c], ckpt_seq_q[c]) ||
            !names_ckpt(ts_valid_q[i], ts_ckpt_valid_q[i], ts_ckpt_q[i], ts_tid_q[i], rn1_seq[i],
                        c, ckpt_live_q[c], ckpt_tid_q[c], ckpt_seq_q[c])) begin
          ckpt_slots_ok = 1'b0;
        end
      end
    end
  end

  // A checkpoint closes its thread's part of a group, so no younger slot of
  // the thread follows it in the same stage.
  logic ckpt_last_ok;

  always_comb begin
    ckpt_last_ok = 1'b1;
    for (int i = 0; i < WIDTH; i++) begin
      for (int j = i + 1; j < WIDTH; j++) begin
        if ((u_ds_if.slot[i].valid && u_ds_if.slot[i].ckpt_valid && u_ds_if.slot[j].valid &&
             (u_ds_if.slot[j].tid == u_ds_if.slot[i].tid)) ||
            (u_rename.rn2_slot[i].valid && u_rename.rn2_slot[i].ckpt_valid &&
             u_rename.rn2_slot[j].valid &&
             (u_rename.rn2_slot[j].tid == u_rename.rn2_slot[i].tid)) ||
            (ts_valid_q[i] && ts_ckpt_valid_q[i] && ts_valid_q[j] &&
             (ts_tid_q[j] == ts_tid_q[i]))) begin
          ckpt_last_ok = 1'b0;
        end
      end
    end
  end

  logic [CKPT_COUNT_W-1:0] ckpt_idle;

  always_comb begin
    ckpt_model_ok = 1'b1;
    ckpt_store_ok = 1'b1;
    ckpt_idle = '0;
    for (int c = 0; c < CHECKPOINTS; c++) begin
      ckpt_idle = ckpt_idle + CKPT_COUNT_W'(!ckpt_live_q[c]);
      if (ckpt_live_q[c] && ((ckpt_seq_q[c] - head_q[ckpt_tid_q[c]]) >= in_flight[ckpt_tid_q[c]])) begin
        ckpt_model_ok = 1'b0;
      end
      for (int d = c + 1; d < CHECKPOINTS; d++) begin
        if (ckpt_live_q[c] && ckpt_live_q[d] && (ckpt_tid_q[c] == ckpt_tid_q[d]) &&
            (ckpt_seq_q[c] == ckpt_seq_q[d])) begin
          ckpt_model_ok = 1'b0;
        end
      end
      store_used = u_checkpoint_store.used_q[c];
      store_tid  = u_checkpoint_store.ckpt_tid_q[c];
      store_rob  = u_checkpoint_store.ckpt_rob_q[c];
      for (int k = 0; k < 2; k++) begin
        if (alloc_valid_q[k] && (alloc_id_q[k] == ckpt_id_t'(c))) begin
          store_used = 1'b1;
          store_tid  = alloc_tid_q[k];
          store_rob  = alloc_rob_q[k];
        end
      end
      if ((store_used != ckpt_live_q[c]) ||
          (ckpt_live_q[c] && ((store_tid != ckpt_tid_q[c]) ||
          (store_rob != rob_of(ckpt_tid_q[c], ckpt_seq_q[c]))))) begin
        ckpt_store_ok = 1'b0;
      end
    end
    // The store counts a reservation when it arrives, a cycle after the grant
    // that the model counts. It offers only ids that it does not hold, and
    // the arriving ones are among the offers.
    if (int'(u_ckpt_if.free_count) != int'(ckpt_idle) + int'(alloc_valid_q[0]) +
        int'(alloc_valid_q[1])) begin
      ckpt_store_ok = 1'b0;
    end
    if (int'(u_ckpt_if.offer_count) > ((int'(u_ckpt_if.free_count) < CKPT_OFFERS) ?
        int'(u_ckpt_if.free_count) : CKPT_OFFERS)) begin
      ckpt_store_ok = 1'b0;
    end
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      if (($clog2(CKPT_OFFERS + 1))'(j) < u_ckpt_if.offer_count) begin
        if (u_checkpoint_store.used_q[u_ckpt_if.free_id[j]]) begin
          ckpt_store_ok = 1'b0;
        end
        for (int i = j + 1; i < CKPT_OFFERS; i++) begin
          if ((($clog2(CKPT_OFFERS + 1))'(i) < u_ckpt_if.offer_count) &&
              (u_ckpt_if.free_id[i] == u_ckpt_if.free_id[j])) begin
            ckpt_store_ok = 1'b0;
          end
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      logic offered;
      offered = 1'b0;
      for (int j = 0; j < CKPT_OFFERS; j++) begin
        if ((($clog2(CKPT_OFFERS + 1))'(j) < u_ckpt_if.offer_count) &&
            (u_ckpt_if.free_id[j] == alloc_id_q[k])) begin
          offered = 1'b1;
        end
      end
      if (alloc_valid_q[k] && (!offered || u_checkpoint_store.used_q[alloc_id_q[k]])) begin
        ckpt_store_ok = 1'b0;
      end
    end
    if ((alloc_valid_q == 2'b11) && (alloc_id_q[0] == alloc_id_q[1])) begin
      ckpt_store_ok = 1'b0;
    end
  end

  // Snapshot copy in flight: DS slots with a checkpoint, lowest slot first.
  always_comb begin
    logic [1:0] expected_valid_q;
    ckpt_id_t [1:0] expected_id;
    tid_t [1:0] expected_tid;
    expected_valid_q = '0;
    expected_id = '0;
    expected_tid = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (u_ds_if.slot[i].valid && u_ds_if.slot[i].ckpt_valid) begin
        if (!expected_valid_q[0]) begin
          expected_valid_q[0] = 1'b1;
          expected_id[0] = u_ds_if.slot[i].ckpt;
          expected_tid[0] = u_ds_if.slot[i].tid;
        end else begin
          expected_valid_q[1] = 1'b1;
          expected_id[1] = u_ds_if.slot[i].ckpt;
          expected_tid[1] = u_ds_if.slot[i].tid;
        end
      end
    end
    snap_pending_ok = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if ((u_checkpoint_store.snap_valid_q[k] != expected_valid_q[k]) ||
          (expected_valid_q[k] && ((u_checkpoint_store.snap_id_q[k] != expected_id[k]) ||
          (u_checkpoint_store.snap_tid_q[k] != expected_tid[k])))) begin
        snap_pending_ok = 1'b0;
      end
    end
  end

  always_comb begin
    seq_t position;
    logic [QUEUE-1:0] older;
    logic [QUEUE-1:0] latest;
    logic [1:0][ARCH_REGS-1:0] written;
    logic [1:0][INT_PREGS-1:0] expected;
    logic [INT_PREGS+FP_PREGS-1:0] stored;
    snap_ok = 1'b1;
    for (int c = 0; c < CHECKPOINTS; c++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        position = ckpt_seq_q[c] - released_q[t];
        if (ckpt_live_q[c] && (ckpt_tid_q[c] == tid_t'(t)) && (position < in_release[t])) begin
          written = '0;
          for (int k = 0; k < QUEUE; k++) begin
            older[k] = held_valid[t][k] && (seq_t'(k) <= position);
            if (older[k]) begin
              written[held_class[t][k]][held_areg[t][k]] = 1'b1;
            end
          end
          for (int k = 0; k < QUEUE; k++) begin
            latest[k] = older[k];
            for (int y = k + 1; y < QUEUE; y++) begin
              if (older[y] && (held_class[t][y] == held_class[t][k]) &&
                  (held_areg[t][y] == held_areg[t][k])) begin
                latest[k] = 1'b0;
              end
            end
          end
          for (int r = 0; r < 2; r++) begin
            for (int p = 0; p < INT_PREGS; p++) begin
              expected[r][p] = committed[r][p] && !written[r][map_name[r][p]];
              for (int k = 0; k < QUEUE; k++) begin
                if (latest[k] && (held_class[t][k] == rclass_e'(r)) &&
                    (held_new[t][k] == ptag_t'(p))) begin
                  expected[r][p] = 1'b1;
                end
              end
              expected[r][p] = expected[r][p] && (map_owner[r][p] == tid_t'(t));
            end
          end
          stored = u_checkpoint_store.u_snap_ram.mem[c];
          if ((stored[INT_PREGS-1:0] != expected[RC_INT]) ||
              (stored[SNAP_FP_BASE+:FP_PREGS] != expected[RC_FP])) begin
            snap_ok = 1'b0;
          end
        end
      end
    end
  end

  // Free lists: the owner register holds exactly the tags of the RN2 slots,
  // in slot order, with their thread and id.
  logic [1:0] owner_reg_ok;

  always_comb begin
    logic [1:0][TAKE_W-1:0] rank;
    rank = '0;
    owner_reg_ok = '1;
    for (int i = 0; i < WIDTH; i++) begin
      if (rn2_writes[i]) begin
        if (rn2_class[i] == RC_INT) begin
          if ((rank[RC_INT] >= u_int_free_list.held_count_q) ||
              (u_int_free_list.held_tag_q[rank[RC_INT]] != u_rename.rn2_new_tag[i]) ||
              (u_int_free_list.held_tid[rank[RC_INT]] != u_rename.rn2_slot[i].tid) ||
              (u_int_free_list.held_rob[rank[RC_INT]] !=
               rob_of(u_rename.rn2_slot[i].tid, rn2_seq[i]))) begin
            owner_reg_ok[RC_INT] = 1'b0;
          end
          rank[RC_INT] = rank[RC_INT] + 1'b1;
        end else begin
          if ((rank[RC_FP] >= u_fp_free_list.held_count_q) ||
              (u_fp_free_list.held_tag_q[rank[RC_FP]] != u_rename.rn2_new_tag[i]) ||
              (u_fp_free_list.held_tid[rank[RC_FP]] != u_rename.rn2_slot[i].tid) ||
              (u_fp_free_list.held_rob[rank[RC_FP]] !=
               rob_of(u_rename.rn2_slot[i].tid, rn2_seq[i]))) begin
            owner_reg_ok[RC_FP] = 1'b0;
          end
          rank[RC_FP] = rank[RC_FP] + 1'b1;
        end
      end
    end
    if (rank[RC_INT] != u_int_free_list.held_count_q) begin
      owner_reg_ok[RC_INT] = 1'b0;
    end
    if (rank[RC_FP] != u_fp_free_list.held_count_q) begin
      owner_reg_ok[RC_FP] = 1'b0;
    end
  end

  // Free lists: pre-picked tags are distinct registers outside the free vector.
  logic [1:0] queue_ok;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      queue_ok[r] = 1'b1;
    end
    if (u_int_fl_if.prepick_count > QCOUNT_W'(PREPICK_DEPTH)) begin
      queue_ok[RC_INT] = 1'b0;
    end
    if (u_fp_fl_if.prepick_count > QCOUNT_W'(PREPICK_DEPTH)) begin
      queue_ok[RC_FP] = 1'b0;
    end
    for (int j = 0; j < PREPICK_DEPTH; j++) begin
      if (QCOUNT_W'(j) < u_int_fl_if.prepick_count) begin
        if ((int'(u_int_fl_if.prepick_tag[j]) >= INT_PREGS) ||
            fl_avail[RC_INT][u_int_fl_if.prepick_tag[j]]) begin
          queue_ok[RC_INT] = 1'b0;
        end
        for (int k = j + 1; k < PREPICK_DEPTH; k++) begin
          if ((QCOUNT_W'(k) < u_int_fl_if.prepick_count) &&
              (u_int_fl_if.prepick_tag[k] == u_int_fl_if.prepick_tag[j])) begin
            queue_ok[RC_INT] = 1'b0;
          end
        end
      end
      if (QCOUNT_W'(j) < u_fp_fl_if.prepick_count) begin
        if ((int'(u_fp_fl_if.prepick_tag[j]) >= FP_PREGS) ||
            fl_avail[RC_FP][u_fp_fl_if.prepick_tag[j]]) begin
          queue_ok[RC_FP] = 1'b0;
        end
        for (int k = j + 1; k < PREPICK_DEPTH; k++) begin
          if ((QCOUNT_W'(k) < u_fp_fl_if.prepick_count) &&
              (u_fp_fl_if.prepick_tag[k] == u_fp_fl_if.prepick_tag[j])) begin
            queue_ok[RC_FP] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_held : assert (held_ok);
      a_rn2 : assert (rn2_ok && !rn2_new_twice && !rn2_alloc_wrong && !(rn2_stale_alloc && rn2_busy));
      a_rn1 : assert (rn1_ok && (granted_int_q == rn1_int_total) && (granted_fp_q == rn1_fp_total));
      a_stages : assert (stages_ok == '1);
      a_renaming : assert (renaming_q == rn2_new_set);
      a_ckpt_slots : assert (ckpt_slots_ok && ckpt_last_ok);
      a_ckpt_model : assert (ckpt_model_ok);
      a_ckpt_store : assert (ckpt_store_ok);
      a_snap_pending : assert (snap_pending_ok);
      a_snapshot : assert (snap_ok);
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_strengthen
    always_comb begin
      if (rst_n) begin
        a_map_exact : assert (map_valid[r] == expected_valid[r]);
        a_committed_once : assert (!committed_missing[r] && !committed_twice[r]);
        a_inflight : assert (fl_inflight[r] == held_new_set[r]);
        a_owner_reg : assert (owner_reg_ok[r]);
        a_queue : assert (queue_ok[r]);
      end
    end
  end

  // SPLIT PROOF
  // A split task proves only some assertions, so every assertion is also
  // assumed to have held one cycle earlier. Each split task is then an
  // induction step over the whole set, and the split is sound once every
  // task passes.
  logic       all_ok;
  logic [1:0] class_ok;
  logic       all_ok_q;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      class_ok[r] = ((free[r] & mapped[r]) == '0) && ((free[r] & awaiting[r]) == '0) &&
          ((mapped[r] & awaiting[r]) == '0) && ((free[r] | mapped[r] | awaiting[r]) == '1) &&
          !awaiting_twice[r] && !name_missing[r] && !name_twice[r] &&
          (map_valid[r] == expected_valid[r]) && !committed_missing[r] && !committed_twice[r] &&
          (fl_inflight[r] == held_new_set[r]) && owner_reg_ok[r] && queue_ok[r];
    end
    all_ok = !rst_n || ((class_ok == '1) && ds_order &&
        (u_int_free_list.take_count <= u_int_fl_if.prepick_count) &&
        (u_fp_free_list.take_count <= u_fp_fl_if.prepick_count) && held_ok &&
        rn2_ok && !rn2_new_twice && !rn2_alloc_wrong && !(rn2_stale_alloc && rn2_busy) &&
        rn1_ok && (granted_int_q == rn1_int_total) && (granted_fp_q == rn1_fp_total) &&
        (stages_ok == '1) && (renaming_q == rn2_new_set) && ckpt_slots_ok && ckpt_last_ok &&
        ckpt_model_ok && ckpt_store_ok && snap_pending_ok && snap_ok);
  end

  always_ff @(posedge clk) begin
    all_ok_q <= all_ok;
  end

`ifdef KV_FORMAL_SPLIT
  always_comb begin
    assume (all_ok_q);
  end
`endif

endmodule
