// Assertions bound to kv_checkpoint_store.
module kv_checkpoint_store_chk
  import kv_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic     [     CHECKPOINTS-1:0]                   used_q,
    input tid_t     [     CHECKPOINTS-1:0]                   ckpt_tid_q,
    input logic     [                 1:0]                   rn1_valid_q,
    input ckpt_id_t [                 1:0]                   rn1_id_q,
    input tid_t     [                 1:0]                   rn1_tid_q,
    input logic     [                 1:0]                   alloc_valid,
    input ckpt_id_t [                 1:0]                   alloc_id,
    input ckpt_id_t [NUM_BRANCH_PORTS-1:0]                   free_id,
    input logic     [                 1:0]                   snap_valid,
    input ckpt_id_t [                 1:0]                   snap_id,
    input tid_t     [                 1:0]                   snap_tid,
    input logic     [     NUM_THREADS-1:0]                   ckpt_restore,
    input ckpt_id_t [     NUM_THREADS-1:0]                   restore_id,
    input logic     [    CKPT_COUNT_W-1:0]                   free_count,
    input logic     [     NUM_THREADS-1:0][CKPT_COUNT_W-1:0] used_count,
    input logic     [     NUM_THREADS-1:0][   INT_PREGS-1:0] int_thread_mask,
    input logic     [     NUM_THREADS-1:0][    FP_PREGS-1:0] fp_thread_mask
);

  // REFERENCE COUNTS
  int unsigned used_total;
  int unsigned thread_total [NUM_THREADS];
  logic        counts_match;

  always_comb begin
    used_total   = 0;
    counts_match = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_total[t] = 0;
    end
    for (int c = 0; c < CHECKPOINTS; c++) begin
      if (used_q[c]) begin
        used_total++;
        thread_total[ckpt_tid_q[c]]++;
      end
    end
    if (int'(free_count) != CHECKPOINTS - used_total) begin
      counts_match = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (int'(used_count[t]) != thread_total[t]) begin
        counts_match = 1'b0;
      end
    end
  end

  // MASK OVERLAP
  logic masks_overlap;

  always_comb begin
    masks_overlap = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = t + 1; u < NUM_THREADS; u++) begin
        if (((int_thread_mask[t] & int_thread_mask[u]) != '0) ||
            ((fp_thread_mask[t] & fp_thread_mask[u]) != '0)) begin
          masks_overlap = 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  for (genvar k = 0; k < 2; k++) begin : g_port
    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[k] |-> !used_q[alloc_id[k]])
    else $error("checkpoint %0d allocated while in use", alloc_id[k]);

    a_rn1_free :
    assert property (@(posedge clk) disable iff (!rst_n) rn1_valid_q[k] |-> !used_q[rn1_id_q[k]])
    else $error("checkpoint %0d taken in RN1 while in use", rn1_id_q[k]);

    // The next offers are prepared for takes of the offered ids only.
    a_alloc_offered :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[k] |-> (alloc_id[k] == $past(
        free_id[0]
    )) || (alloc_id[k] == $past(
        free_id[1]
    )))
    else $error("checkpoint %0d allocated without being offered", alloc_id[k]);

    a_snap_used :
    assert property (@(posedge clk) disable iff (!rst_n)
        snap_valid[k] |-> used_q[snap_id[k]] && (ckpt_tid_q[snap_id[k]] == snap_tid[k]))
    else $error("snapshot of checkpoint %0d that its thread does not hold", snap_id[k]);
  end

  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[0] && alloc_valid[1] |-> alloc_id[0] != alloc_id[1])
  else $error("one checkpoint allocated twice in a cycle");

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_restore_used :
    assert property (@(posedge clk) disable iff (!rst_n)
        ckpt_restore[t] |-> used_q[restore_id[t]] && (ckpt_tid_q[restore_id[t]] == tid_t'(t)))
    else $error("thread %0d restores checkpoint %0d that it does not hold", t, restore_id[t]);
  end

  a_restore_ports :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ckpt_restore) <= 2)
  else $error("more than two checkpoint restores in one cycle");

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match)
  else $error("free_count %0d or per-thread counts disagree with the table", free_count);

  a_masks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !masks_overlap)
  else $error("restore masks of two threads overlap");

endmodule

bind kv_checkpoint_store kv_checkpoint_store_chk u_checkpoint_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .used_q(used_q),
    .ckpt_tid_q(ckpt_tid_q),
    .rn1_valid_q(rn1_valid_q),
    .rn1_id_q(rn1_id_q),
    .rn1_tid_q(rn1_tid_q),
    .alloc_valid(ckpt.alloc_valid),
    .alloc_id(ckpt.alloc_id),
    .free_id(ckpt.free_id),
    .snap_valid(ckpt.snap_valid),
    .snap_id(ckpt.snap_id),
    .snap_tid(ckpt.snap_tid),
    .ckpt_restore(ckpt_restore),
    .restore_id(flush.ckpt),
    .free_count(ckpt.free_count),
    .used_count(ckpt.used),
    .int_thread_mask(int_thread_mask),
    .fp_thread_mask(fp_thread_mask)
);
