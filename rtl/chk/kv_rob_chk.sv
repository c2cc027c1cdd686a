// Assertions bound to kv_rob.
module kv_rob_chk
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input logic                                                      clk,
    input logic                                                      rst_n,
    input kill_t       [      NUM_THREADS-1:0]                       kill,
    input logic                                                      repartition,
    input part_t                                                     part,
    input rob_part_t                                                 decode,
    input logic                                                      settle,
    input tmask_t                                                    irq,
    input tmask_t                                                    active,
    input rn_slot_t    [            WIDTH-1:0]                       ds_slot,
    input logic        [            WIDTH-1:0]                       ds_write,
    input wb_t         [           NUM_WB-1:0]                       wb,
    input st_done_t                                                  st_done,
    input order_viol_t                                               order_viol,
    input commit_t     [            WIDTH-1:0]                       cm,
    input st_release_t [NUM_STORE_RELEASE-1:0]                       st_release,
    input commit_t     [            WIDTH-1:0]                       cm_report,
    input st_release_t [NUM_STORE_RELEASE-1:0]                       st_release_out,
    input logic        [      NUM_THREADS-1:0]                       head_exc,
    input logic        [      NUM_THREADS-1:0]                       head_refetch,
    input logic        [      NUM_THREADS-1:0]                       head_irq,
    input logic        [      NUM_THREADS-1:0]                       restore,
    input rob_id_t     [      NUM_THREADS-1:0]                       head_q,
    input rob_id_t     [      NUM_THREADS-1:0]                       tail_q,
    input logic        [      NUM_THREADS-1:0][ROB_COUNT_W-1:0]      occupancy,
    input rob_id_t     [      NUM_THREADS-1:0][      WIDTH-1:0]      win_q,
    input row_t        [      NUM_THREADS-1:0][      BANKS-1:0]      row_q,
    input logic        [      ROB_ENTRIES-1:0]                       done_q,
    input logic        [      ROB_ENTRIES-1:0]                       fault_q,
    input logic        [      ROB_ENTRIES-1:0]                       viol_q,
    input logic        [      ROB_ENTRIES-1:0]                       mispredict_q,
    input logic        [      ROB_ENTRIES-1:0]                       store_q,
    input logic        [      NUM_THREADS-1:0][      WIDTH-1:0][8:0] flag_q,
    input logic        [      NUM_THREADS-1:0][       XLEN-1:0]      head_pc,
    input payload_t    [      NUM_THREADS-1:0][      BANKS-1:0]      view
);

  logic    [  ROB_IDX_W-1:0]                part_mask;
  logic    [ROB_COUNT_W-1:0]                part_size;
  logic    [NUM_THREADS-1:0][ROB_IDX_W-1:0] part_base;
  rob_id_t [NUM_THREADS-1:0]                head_id;

  assign part_mask = decode.mask;
  assign part_size = decode.size;
  assign part_base = decode.base;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_id[t] = {head_q[t][ROB_IDX_W], part_base[t] | head_q[t][ROB_IDX_W-1:0]};
    end
  end

  // PARTITION DECODE
  // The partition registers change only at the end of a repartition cycle,
  // and the decode registers follow them a cycle later. The queues are held
  // empty until the window ids are built from the new decode, so dispatch
  // writes nothing then.
  a_part_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      part
  ) |-> $past(
      repartition
  ))
  else $error("the partition changed outside a repartition");

  a_part_decode :
  assert property (@(posedge clk) disable iff (!rst_n) !settle |-> decode == rob_decode(part))
  else $error("the partition decode registers differ from the partition");

  a_settle_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) settle |-> ds_write == '0)
  else $error("dispatch writes while the partition settles");

  // ENTRY LIVENESS
  // Every signal is an argument, so the assertions see sampled values.
  function automatic logic live(
      input rob_id_t rob, input rob_id_t head, input logic [ROB_COUNT_W-1:0] count,
      input logic [ROB_IDX_W-1:0] mask, input logic [ROB_COUNT_W-1:0] size,
      input logic [ROB_IDX_W-1:0] base);
    logic [ROB_COUNT_W-1:0] diff;
    logic [ROB_COUNT_W-1:0] distance;
    diff = {1'b0, rob[ROB_IDX_W-1:0] & mask} - {1'b0, head[ROB_IDX_W-1:0] & mask};
    distance = (rob[ROB_IDX_W] != head[ROB_IDX_W]) ? diff + size : diff;
    return ((rob[ROB_IDX_W-1:0] & ~mask) == base) && distance < count;
  endfunction

  // COMPLETIONS
  for (genvar b = 0; b < NUM_WB; b++) begin : g_wb
    a_wb_live :
    assert property (@(posedge clk) disable iff (!rst_n) wb[b].valid && !is_killed(
        kill[wb[b].tid], wb[b].rob
    ) |-> live(
        wb[b].rob,
        head_id[wb[b].tid],
        occupancy[wb[b].tid],
        part_mask,
        part_size,
        part_base[wb[b].tid]
    ))
    else $error("writeback on bus %0d to an entry that is not in flight", b);
  end

  a_st_done_live :
  assert property (@(posedge clk) disable iff (!rst_n) st_done.valid && !is_killed(
      kill[st_done.tid], st_done.rob
  ) |-> live(
      st_done.rob,
      head_id[st_done.tid],
      occupancy[st_done.tid],
      part_mask,
      part_size,
      part_base[st_done.tid]
  ))
  else $error("store completion to an entry that is not in flight");

  a_viol_live :
  assert property (@(posedge clk) disable iff (!rst_n) order_viol.valid && !is_killed(
      kill[order_viol.tid], order_viol.rob
  ) |-> live(
      order_viol.rob,
      head_id[order_viol.tid],
      occupancy[order_viol.tid],
      part_mask,
      part_size,
      part_base[order_viol.tid]
  ))
  else $error("order violation for an entry that is not in flight");

  // DISPATCH
  // A thread's slots must land exactly at its tail, in order, and fit.
  for (genvar i = 0; i < WIDTH; i++) begin : g_ds
    logic    [ROB_COUNT_W-1:0] ahead;
    logic    [    ROB_IDX_W:0] sum;
    rob_id_t                   expected;

    always_comb begin
      ahead = '0;
      for (int j = 0; j < i; j++) begin
        if (ds_write[j] && ds_slot[j].tid == ds_slot[i].tid) begin
          ahead = ahead + 1'b1;
        end
      end
      sum = {1'b0, tail_q[ds_slot[i].tid][ROB_IDX_W-1:0]} + ahead[ROB_IDX_W:0];
      expected[ROB_IDX_W] = tail_q[ds_slot[i].tid][ROB_IDX_W] ^ (|(sum & ~{1'b0, part_mask}));
      expected[ROB_IDX_W-1:0] = part_base[ds_slot[i].tid] | (sum[ROB_IDX_W-1:0] & part_mask);
    end

    a_ds_at_tail :
    assert property (@(posedge clk) disable iff (!rst_n) ds_write[i] |-> ds_slot[i].rob == expected)
    else $error("dispatch slot %0d is not at its thread's tail", i);

    a_ds_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        ds_write[i] |-> occupancy[ds_slot[i].tid] + ahead < part_size)
    else $error("dispatch slot %0d overflows its thread's queue", i);
  end

  // PAYLOAD WRITE PORTS
  // Each bank has one write port for the first thread of the group and one
  // for the second, so neither may take two slots of one cycle.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_write
    for (genvar p = 0; p < GROUP_THREADS; p++) begin : g_port
      logic [WIDTH-1:0] writers;

      always_comb begin
        for (int i = 0; i < WIDTH; i++) begin
          writers[i] = ds_write[i] && ds_slot[i].rob[BANK_W-1:0] == bank_t'(b)
                       && (ds_slot[i].tid != ds_slot[0].tid) == (p == SECOND_THREAD);
        end
      end

      a_bank_write_once :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(writers))
      else $error("bank %0d takes two writes on port %0d", b, p);
    end
  end

  // COMMIT
  logic    [NUM_THREADS-1:0] last_valid_q;
  rob_id_t [NUM_THREADS-1:0] last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || repartition) begin
      last_valid_q <= '0;
      last_q <= '0;
    end else begin
      for (int i = 0; i < WIDTH; i++) begin
        if (cm[i].valid) begin
          last_valid_q[cm[i].tid] <= 1'b1;
          last_q[cm[i].tid] <= cm[i].rob;
        end
      end
    end
  end

  for (genvar i = 0; i < WIDTH; i++) begin : g_cm
    a_cm_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        cm[i].valid |-> done_q[cm[i].rob[ROB_IDX_W-1:0]] && !fault_q[cm[i].rob[ROB_IDX_W-1:0]]
                        && !viol_q[cm[i].rob[ROB_IDX_W-1:0]]
                        && live(
        cm[i].rob,
        head_id[cm[i].tid],
        occupancy[cm[i].tid],
        part_mask,
        part_size,
        part_base[cm[i].tid]
    ))
    else $error("slot %0d commits an entry that is not done", i);

    a_cm_restore :
    assert property (@(posedge clk) disable iff (!rst_n)
        cm[i].valid |-> !restore[cm[i].tid] && !head_irq[cm[i].tid])
    else $error("slot %0d commits in a restore or interrupt cycle", i);

    a_cm_not_killed :
    assert property (@(posedge clk) disable iff (!rst_n) cm[i].valid |-> !is_killed(
        kill[cm[i].tid], cm[i].rob
    ))
    else $error("slot %0d commits an entry that the kill of the cycle removes", i);

    if (i > 0) begin : g_order
      a_cm_packed :
      assert property (@(posedge clk) disable iff (!rst_n) cm[i].valid |-> cm[i-1].valid)
      else $error("commit slots are not packed");

      a_cm_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          cm[i].valid && cm[i].tid == cm[i-1].tid |-> rob_younger(
          cm[i].rob, cm[i-1].rob
      ))
      else $error("slot %0d commits out of order", i);
    end

    a_cm_after_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        cm[i].valid && last_valid_q[cm[i].tid] |-> rob_younger(
        cm[i].rob, last_q[cm[i].tid]
    ))
    else $error("slot %0d commits an entry older than the last commit", i);
  end

  // Commit starts at the head of each thread.
  for (genvar i = 0; i < WIDTH; i++) begin : g_cm_head
    if (i == 0) begin : g_first
      a_cm_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          cm[i].valid |-> cm[i].rob == head_id[cm[i].tid])
      else $error("commit does not start at the head");
    end else begin : g_next
      a_cm_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          cm[i].valid && cm[i].tid != cm[i-1].tid |-> cm[i].rob == head_id[cm[i].tid])
      else $error("second thread's commit does not start at its head");
    end
  end

  // COMMIT WINDOW
  // The window registers hold the ids of the six entries from each head. In
  // the cycles after a repartition they may still hold the old window, and
  // every thread must be empty then.
  rob_id_t [NUM_THREADS-1:0][WIDTH-1:0] win_expected;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < WIDTH; k++) begin
        logic [ROB_IDX_W:0] sum;
        sum = {1'b0, head_id[t][ROB_IDX_W-1:0] & part_mask} + (ROB_IDX_W + 1)'(k);
        win_expected[t][k][ROB_IDX_W] = head_id[t][ROB_IDX_W] ^ (|(sum & ~{1'b0, part_mask}));
        win_expected[t][k][ROB_IDX_W-1:0] = part_base[t] | (sum[ROB_IDX_W-1:0] & part_mask);
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_win
    for (genvar k = 0; k < WIDTH; k++) begin : g_slot
      a_win_head :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          settle
      ) |-> win_q[t][k] == win_expected[t][k])
      else $error("window slot %0d of thread %0d is not at head + %0d", k, t, k);
    end

    a_win_stale_empty :
    assert property (@(posedge clk) disable iff (!rst_n) $past(settle) |-> occupancy[t] == '0)
    else $error("thread %0d is not empty in the cycle after a repartition", t);
  end

  // STORE RELEASE
  int unsigned stores;

  always_comb begin
    stores = 0;
    for (int i = 0; i < WIDTH; i++) begin
      stores += (cm[i].valid && cm[i].is_store) ? 1 : 0;
    end
  end

  a_two_stores :
  assert property (@(posedge clk) disable iff (!rst_n) stores <= NUM_STORE_RELEASE)
  else $error("more than two stores commit in one cycle");

  a_release_packed :
  assert property (@(posedge clk) disable iff (!rst_n) st_release[1].valid |-> st_release[0].valid)
  else $error("store releases are not packed");

  a_release_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(st_release[0].valid) + int'(st_release[1].valid) == stores)
  else $error("store releases do not match the committed stores");

  // BANKED WINDOW READ
  // Every entry of a commit window lies in its own bank, and the row each
  // bank reads for the thread is the row of that entry, so a bank is read at
  // most once per thread and cycle.
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_bank_read
    for (genvar k = 0; k < WIDTH; k++) begin : g_entry
      a_window_row :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          settle
      ) |-> row_q[t][win_q[t][k][BANK_W-1:0]] == win_q[t][k][ROB_IDX_W-1:BANK_W])
      else $error("bank of window slot %0d of thread %0d reads another row", k, t);

      for (genvar j = 0; j < k; j++) begin : g_other
        a_window_banks :
        assert property (@(posedge clk) disable iff (!rst_n)
            win_q[t][k][BANK_W-1:0] != win_q[t][j][BANK_W-1:0])
        else $error("window slots %0d and %0d of thread %0d share a bank", j, k, t);
      end
    end
  end

  // REGISTERED OUTPUTS
  // The commit report and the store releases leave one cycle after the
  // commit, straight from flops.
  a_cm_report_late :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> cm_report == $past(cm))
  else $error("commit report is not the commit of the last cycle");

  a_release_late :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> st_release_out == $past(
      st_release
  ))
  else $error("store release is not the release of the last cycle");

  // HEAD EVENTS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_head
    a_head_single :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {head_exc[t], head_refetch[t], head_irq[t]}
    ))
    else $error("more than one head event for thread %0d", t);
  end

  // WINDOW FLAGS
  // The window flag registers repeat the entry flags of the live window
  // entries, and are valid exactly up to the tail.
  localparam int unsigned FLAG_VALID = 8;
  localparam int unsigned FLAG_DONE = 7;
  localparam int unsigned FLAG_FAULT = 6;
  localparam int unsigned FLAG_VIOL = 5;
  localparam int unsigned FLAG_MISPREDICT = 4;
  localparam int unsigned FLAG_STORE = 3;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_flags
    for (genvar k = 0; k < WIDTH; k++) begin : g_slot
      logic [ROB_IDX_W-1:0] idx;

      assign idx = win_q[t][k][ROB_IDX_W-1:0];

      a_flag_valid :
      assert property (@(posedge clk) disable iff (!rst_n) flag_q[t][k][FLAG_VALID] == (!$past(
          settle
      ) && occupancy[t] > k))
      else $error("window flag %0d of thread %0d has the wrong valid bit", k, t);

      a_flag_copy :
      assert property (@(posedge clk) disable iff (!rst_n) flag_q[t][k][FLAG_VALID] |->
          flag_q[t][k][FLAG_DONE] == done_q[idx] && flag_q[t][k][FLAG_FAULT] == fault_q[idx]
          && flag_q[t][k][FLAG_VIOL] == viol_q[idx]
          && flag_q[t][k][FLAG_MISPREDICT] == mispredict_q[idx]
          && flag_q[t][k][FLAG_STORE] == store_q[idx])
      else $error("window flag %0d of thread %0d differs from its entry", k, t);
    end
  end

  // HEAD EVENT REGISTERS
  // The registered head events equal the events formed from this cycle's
  // head flags. An exception reported in the last cycle holds off an
  // interrupt at its entry. The interrupt offer carries the request and the
  // active mask of the last cycle.
  localparam int unsigned COMPLETIONS = NUM_WB + 1;

  logic    [COMPLETIONS-1:0] exc_valid_q;
  rob_id_t [COMPLETIONS-1:0] exc_rob_q;
  logic                      settle_q;
  tmask_t                    irq_q;

  always_ff @(posedge clk) begin
    settle_q <= settle;
    irq_q <= irq & active;
    for (int b = 0; b < NUM_WB; b++) begin
      exc_valid_q[b] <= wb[b].valid && wb[b].exc_valid;
      exc_rob_q[b]   <= wb[b].rob;
    end
    exc_valid_q[NUM_WB] <= st_done.valid && st_done.exc_valid;
    exc_rob_q[NUM_WB]   <= st_done.rob;
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_head_regs
    logic                 valid;
    logic [ROB_IDX_W-1:0] idx;
    logic                 exc;
    logic                 refetch;
    logic                 pending;

    always_comb begin
      valid = !settle_q && occupancy[t] != '0;
      idx = head_id[t][ROB_IDX_W-1:0];
      exc = valid && done_q[idx] && fault_q[idx] && !viol_q[idx];
      refetch = valid && viol_q[idx];
      pending = 1'b0;
      for (int s = 0; s < COMPLETIONS; s++) begin
        if (exc_valid_q[s] && exc_rob_q[s] == head_id[t]) pending = 1'b1;
      end
    end

    a_head_exc_reg :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> head_exc[t] == exc)
    else $error("registered exception event of thread %0d is wrong", t);

    a_head_refetch_reg :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> head_refetch[t] == refetch)
    else $error("registered refetch event of thread %0d is wrong", t);

    a_head_irq_reg :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> head_irq[t] == (valid && !exc && !refetch && !pending && irq_q[t]))
    else $error("registered interrupt offer of thread %0d is wrong", t);

    a_head_pc_reg :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> head_pc[t] == (valid ? view[t][0].pc : '0))
    else $error("registered head PC of thread %0d is wrong", t);
  end

endmodule

bind kv_rob kv_rob_chk u_kv_rob_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(flush.kill),
    .repartition(cfg.repartition),
    .part(cfg.part),
    .decode(decode),
    .settle(settle),
    .irq(irq),
    .active(cfg.active),
    .ds_slot(ds_in.slot),
    .ds_write(ds_write),
    .wb(wbus.wb),
    .st_done(wbus.st_done),
    .order_viol(wbus.order_viol),
    .cm(cm),
    .st_release(u_report.release_now),
    .cm_report(cm_report),
    .st_release_out(st_release),
    .head_exc(head_exc_q),
    .head_refetch(head_refetch_q),
    .head_irq(head_irq_q),
    .restore(restore_q),
    .head_q(head_q),
    .tail_q(tail_q),
    .occupancy(occupancy),
    .win_q(win_id),
    .row_q(row_q),
    .done_q(u_flags.done_q),
    .fault_q(u_flags.fault_q),
    .viol_q(u_flags.viol_q),
    .mispredict_q(u_flags.mispredict_q),
    .store_q(u_flags.store_q),
    .flag_q(flag_q),
    .head_pc(head_pc_q),
    .view(view)
);
