// Assertions bound to kv_rob.
module kv_rob_chk
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input kill_t       [      NUM_THREADS-1:0]                  kill,
    input logic                                                 repartition,
    input rn_slot_t    [            WIDTH-1:0]                  ds_slot,
    input logic        [            WIDTH-1:0]                  ds_write,
    input wb_t         [           NUM_WB-1:0]                  wb,
    input st_done_t                                             st_done,
    input order_viol_t                                          order_viol,
    input commit_t     [            WIDTH-1:0]                  cm,
    input st_release_t [NUM_STORE_RELEASE-1:0]                  st_release,
    input commit_t     [            WIDTH-1:0]                  cm_report,
    input st_release_t [NUM_STORE_RELEASE-1:0]                  st_release_out,
    input logic        [      NUM_THREADS-1:0]                  head_exc,
    input logic        [      NUM_THREADS-1:0]                  head_refetch,
    input logic        [      NUM_THREADS-1:0]                  head_irq,
    input logic        [        ROB_IDX_W-1:0]                  part_mask,
    input logic        [      ROB_COUNT_W-1:0]                  part_size,
    input logic        [      NUM_THREADS-1:0][  ROB_IDX_W-1:0] part_base,
    input rob_id_t     [      NUM_THREADS-1:0]                  head_id,
    input rob_id_t     [      NUM_THREADS-1:0]                  tail_q,
    input logic        [      NUM_THREADS-1:0][ROB_COUNT_W-1:0] occupancy,
    input rob_id_t     [      NUM_THREADS-1:0][      WIDTH-1:0] win_q,
    input row_t        [      NUM_THREADS-1:0][      BANKS-1:0] row_q,
    input logic        [      ROB_ENTRIES-1:0]                  done_q,
    input logic        [      ROB_ENTRIES-1:0]                  fault_q,
    input logic        [      ROB_ENTRIES-1:0]                  viol_q
);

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
        cm[i].valid |-> !kill[cm[i].tid].valid && !head_irq[cm[i].tid])
    else $error("slot %0d commits in a restore or interrupt cycle", i);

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
  // the cycle after a repartition they still hold the old window, and every
  // thread must be empty then.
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
          repartition
      ) |-> win_q[t][k] == win_expected[t][k])
      else $error("window slot %0d of thread %0d is not at head + %0d", k, t, k);
    end

    a_win_stale_empty :
    assert property (@(posedge clk) disable iff (!rst_n) $past(repartition) |-> occupancy[t] == '0)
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
          repartition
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

endmodule

bind kv_rob kv_rob_chk u_kv_rob_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(flush.kill),
    .repartition(cfg.repartition),
    .ds_slot(ds_in.slot),
    .ds_write(ds_write),
    .wb(wbus.wb),
    .st_done(wbus.st_done),
    .order_viol(wbus.order_viol),
    .cm(cm),
    .st_release(u_report.release_now),
    .cm_report(cm_report),
    .st_release_out(st_release),
    .head_exc(head_exc),
    .head_refetch(head_refetch),
    .head_irq(head_irq),
    .part_mask(part_mask),
    .part_size(part_size),
    .part_base(part_base),
    .head_id(head_id),
    .tail_q(tail_q),
    .occupancy(occupancy),
    .win_q(win_q),
    .row_q(row_q),
    .done_q(done_q),
    .fault_q(fault_q),
    .viol_q(viol_q)
);
