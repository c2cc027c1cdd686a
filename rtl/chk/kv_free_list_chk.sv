// Assertions bound to kv_free_list.
module kv_free_list_chk
  import kv_pkg::*;
#(
    parameter kv_pkg::rclass_e RCLASS = kv_pkg::RC_INT,
    parameter int unsigned NUM_REGS = kv_pkg::INT_PREGS
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic  [                 TAKE_W-1:0] take_count,
    input tid_t  [                  WIDTH-1:0] held_tid,
    input kill_t [            NUM_THREADS-1:0] kill,
    input logic  [$clog2(PREPICK_DEPTH+1)-1:0] prepick_count,
    input ptag_t [          PREPICK_DEPTH-1:0] prepick_tag,
    input logic  [               NUM_REGS-1:0] avail_q,
    input logic  [               NUM_REGS-1:0] inflight_q,
    input logic  [                  WIDTH-1:0] held_valid,
    input ptag_t [                  WIDTH-1:0] held_tag,
    input logic  [               NUM_REGS-1:0] commit_free,
    input logic  [               NUM_REGS-1:0] commit_done,
    input logic  [               NUM_REGS-1:0] recover,
    input logic  [                  WIDTH-1:0] commit_slot,
    input ptag_t [                  WIDTH-1:0] old_tag,
    input logic  [               PCOUNT_W-1:0] free_count,
    input logic  [               PCOUNT_W-1:0] release_total
);

  // FREE VECTOR
  logic [NUM_REGS-1:0] queued;
  logic                queue_dup;
  logic                queue_range;

  always_comb begin
    queued      = '0;
    queue_dup   = 1'b0;
    queue_range = 1'b1;
    for (int j = 0; j < PREPICK_DEPTH; j++) begin
      if (j < int'(prepick_count)) begin
        if (int'(prepick_tag[j]) >= NUM_REGS) begin
          queue_range = 1'b0;
        end
        for (int p = 0; p < NUM_REGS; p++) begin
          if (prepick_tag[j] == ptag_t'(p)) begin
            queue_dup = queue_dup || queued[p];
            queued[p] = 1'b1;
          end
        end
      end
    end
  end

  logic [NUM_REGS-1:0] free_vec;
  assign free_vec = avail_q | queued;

  // Tags waiting for their owner write are neither free nor in flight.
  logic held_apart;

  always_comb begin
    held_apart = 1'b1;
    for (int i = 0; i < WIDTH; i++) begin
      if (held_valid[i] && (free_vec[held_tag[i]] || inflight_q[held_tag[i]])) begin
        held_apart = 1'b0;
      end
    end
  end

  // RELEASES OF ONE CYCLE
  logic old_tag_dup;

  always_comb begin
    old_tag_dup = 1'b0;
    for (int i = 0; i < WIDTH; i++) begin
      for (int j = i + 1; j < WIDTH; j++) begin
        if (commit_slot[i] && commit_slot[j] && (old_tag[i] == old_tag[j])) begin
          old_tag_dup = 1'b1;
        end
      end
    end
  end

  // The count trails the free vector by the releases of the last cycle.
  logic free_count_match;

  assign free_count_match = int'(free_count) + int'(release_total) == $countones(
      avail_q
  ) + int'(prepick_count);

  // PROPERTIES
  a_free_not_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) (free_vec & inflight_q) == '0)
  else $error("free list %0d: a tag is both free and in flight", RCLASS);

  a_held_apart :
  assert property (@(posedge clk) disable iff (!rst_n) held_apart)
  else $error("free list %0d: a tag awaiting its owner write is free or in flight", RCLASS);

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((commit_free | recover) & free_vec) == '0 && !old_tag_dup)
  else $error("free list %0d: a released tag was already free", RCLASS);

  // Commit releases are counted by slot, which needs them apart from recovery.
  a_release_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_free & recover) == '0)
  else $error("free list %0d: a tag is released by commit and recovery at once", RCLASS);

  // A flush in the cycle of the registered commit acts after that commit.
  a_commit_not_recovered :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_done & recover) == '0)
  else $error("free list %0d: a tag committed this cycle is also recovered", RCLASS);

  a_pop_within_prepick :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(take_count) <= int'(prepick_count) && int'(take_count) <= WIDTH)
  else
    $error("free list %0d: take of %0d over prepick_count %0d", RCLASS, take_count, prepick_count);

  // No tag is taken for a thread killed in the take cycle, so the free list
  // has no return path for one. The owner shows a cycle after the take.
  tmask_t kill_valid_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_valid_q[t] <= kill[t].valid;
    end
  end

  for (genvar i = 0; i < WIDTH; i++) begin : g_pop
    a_pop_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_valid[i] |-> !kill_valid_q[held_tid[i]])
    else $error("free list %0d: tag %0d taken for a thread killed in the take cycle", RCLASS, i);
  end

  a_prepick_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      !queue_dup && queue_range && (avail_q & queued) == '0 &&
      prepick_count <= ($clog2(
      PREPICK_DEPTH + 1
  ))'(PREPICK_DEPTH))
  else $error("free list %0d: pre-pick queue holds a tag twice or out of range", RCLASS);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_match)
  else
    $error(
        "free list %0d: free_count %0d and %0d releases against %0d free",
        RCLASS,
        free_count,
        release_total,
        $countones(
            avail_q
        ) + int'(prepick_count)
    );

endmodule

bind kv_free_list kv_free_list_chk #(
    .RCLASS  (RCLASS),
    .NUM_REGS(NUM_REGS)
) u_free_list_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take_count(take_count),
    .held_tid(held_tid),
    .kill(flush.kill),
    .prepick_count(fl.prepick_count),
    .prepick_tag(fl.prepick_tag),
    .avail_q(avail_q),
    .inflight_q(inflight_q),
    .held_valid(held_valid),
    .held_tag(held_tag_q),
    .commit_free(commit_free),
    .commit_done(commit_done),
    .recover(recover),
    .commit_slot(commit_slot),
    .old_tag(commit.old_tag),
    .free_count(fl.free_count),
    .release_total(release_total)
);
