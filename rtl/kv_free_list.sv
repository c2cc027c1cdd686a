// Free list of one register class with pre-picked tags and recovery release.
module kv_free_list
  import kv_pkg::*;
#(
    parameter kv_pkg::rclass_e RCLASS = kv_pkg::RC_INT,
    parameter int unsigned NUM_REGS = kv_pkg::INT_PREGS
) (
    input  logic clk,
    input  logic rst_n,
    kv_flush_if.unit flush,
    kv_fl_if.fl fl,
    kv_commit_if.unit commit
);

  localparam int unsigned BANK_W = $clog2(FREE_BANKS);
  localparam int unsigned BANK_REGS = (NUM_REGS + FREE_BANKS - 1) / FREE_BANKS;
  localparam int unsigned ROW_W = (BANK_REGS > 1) ? $clog2(BANK_REGS) : 1;
  localparam int unsigned QCOUNT_W = $clog2(PREPICK_DEPTH + 1);
  localparam int unsigned QPOS_W = $clog2(PREPICK_DEPTH + FREE_BANKS + 1);
  localparam int unsigned RESET_MAPPED = NUM_THREADS * ARCH_REGS;
  localparam int unsigned RESET_FREE = NUM_REGS - RESET_MAPPED;

  typedef logic [QCOUNT_W-1:0] qcount_t;
  typedef logic [QPOS_W-1:0] qpos_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PCOUNT_W-1:0] pcount_t;

  // REGISTER STATE
  logic    [NUM_REGS-1:0]      avail_q;  // free and not in the pre-pick queue
  logic    [NUM_REGS-1:0]      inflight_q;
  tid_t    [NUM_REGS-1:0]      owner_q;
  rob_id_t [NUM_REGS-1:0]      rob_q;
  ptag_t   [PREPICK_DEPTH-1:0] queue_q;  // oldest first
  qcount_t                     queue_count_q;
  pcount_t                     free_count_q;

  // TAKE FROM THE QUEUE HEAD
  logic    [WIDTH-1:0]         take_valid;
  logic    [WIDTH-1:0]         take_killed;
  logic    [NUM_REGS-1:0]      take_live;
  logic    [NUM_REGS-1:0]      take_return;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      take_valid[i]  = TAKE_W'(i) < fl.pop_count;
      take_killed[i] = is_killed(flush.kill[fl.pop_tid[i]], fl.pop_rob[i]);
    end
  end

  // A tag taken in the restore cycle for a killed micro-op goes straight back
  // to the free vector, because the recovery compare below only sees
  // registers that were in flight at the start of the cycle.
  always_comb begin
    for (int p = 0; p < NUM_REGS; p++) begin
      take_live[p]   = 1'b0;
      take_return[p] = 1'b0;
      for (int i = 0; i < WIDTH; i++) begin
        if (take_valid[i] && (queue_q[i] == ptag_t'(p))) begin
          take_live[p]   = !take_killed[i];
          take_return[p] = take_killed[i];
        end
      end
    end
  end

  // COMMIT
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
  logic [NUM_REGS-1:0] recover;

  always_comb begin
    for (int p = 0; p < NUM_REGS; p++) begin
      recover[p] = inflight_q[p] && is_killed(flush.kill[owner_q[p]], rob_q[p]);
    end
  end

  // BANK PICK
  // Bank b holds tags b, b + FREE_BANKS, b + 2 * FREE_BANKS and so on. Each
  // bank offers its lowest available tag every cycle.
  logic [FREE_BANKS-1:0][BANK_REGS-1:0] bank_avail;
  logic [FREE_BANKS-1:0]                pick_valid;
  row_t [FREE_BANKS-1:0]                pick_row;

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
      pick_valid[b] = |bank_avail[b];
      pick_row[b]   = '0;
      for (int r = BANK_REGS - 1; r >= 0; r--) begin
        if (bank_avail[b][r]) begin
          pick_row[b] = row_t'(r);
        end
      end
    end
  end

  // QUEUE REFILL
  // Picks land behind the entries left after the take, in bank order, and a
  // pick that finds no room stays in the free vector.
  qpos_t                 queue_left;
  qpos_t [FREE_BANKS-1:0] pick_pos;
  logic  [FREE_BANKS-1:0] pick_accept;
  qpos_t                 fill_count;

  always_comb begin
    queue_left = qpos_t'(queue_count_q) - qpos_t'(fl.pop_count);
    fill_count = '0;
    for (int b = 0; b < FREE_BANKS; b++) begin
      pick_pos[b]    = queue_left + fill_count;
      pick_accept[b] = pick_valid[b] && (pick_pos[b] < qpos_t'(PREPICK_DEPTH));
      fill_count     = fill_count + qpos_t'(pick_accept[b]);
    end
  end

  ptag_t   [PREPICK_DEPTH-1:0] queue_next;
  qcount_t                     queue_count_next;

  always_comb begin
    for (int j = 0; j < PREPICK_DEPTH; j++) begin
      queue_next[j] = queue_q[j];
      for (int k = 1; k <= WIDTH; k++) begin
        if ((fl.pop_count == TAKE_W'(k)) && (j + k < PREPICK_DEPTH)) begin
          queue_next[j] = queue_q[j+k];
        end
      end
      for (int b = 0; b < FREE_BANKS; b++) begin
        if (pick_accept[b] && (pick_pos[b] == qpos_t'(j))) begin
          queue_next[j] = ptag_t'({pick_row[b], BANK_W'(b)});
        end
      end
    end
    queue_count_next = qcount_t'(queue_left + fill_count);
  end

  logic [NUM_REGS-1:0] picked;

  always_comb begin
    picked = '0;
    for (int b = 0; b < FREE_BANKS; b++) begin
      for (int r = 0; r < BANK_REGS; r++) begin
        if (r * FREE_BANKS + b < NUM_REGS) begin
          picked[r*FREE_BANKS+b] = pick_accept[b] && (pick_row[b] == row_t'(r));
        end
      end
    end
  end

  // FREE COUNT
  // The count is summed from the registered free vector, so a release shows
  // one cycle late while a take shows at once. The lag only ever hides free
  // registers.
  pcount_t avail_total;

  always_comb begin
    avail_total = '0;
    for (int p = 0; p < NUM_REGS; p++) begin
      avail_total = avail_total + pcount_t'(avail_q[p]);
    end
  end

  // STATE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_REGS; p++) begin
        avail_q[p] <= !reset_mapped(p);
      end
      inflight_q    <= '0;
      queue_q       <= '0;
      queue_count_q <= '0;
      free_count_q  <= pcount_t'(RESET_FREE);
    end else begin
      avail_q       <= (avail_q & ~picked) | commit_free | recover | take_return;
      inflight_q    <= (inflight_q & ~commit_done & ~recover) | take_live;
      queue_q       <= queue_next;
      queue_count_q <= queue_count_next;
      free_count_q  <= avail_total + pcount_t'(queue_count_q) - pcount_t'(fl.pop_count);
    end
  end

  // Owner and allocating id are only read while the in-flight bit is set.
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_REGS; p++) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (take_valid[i] && (queue_q[i] == ptag_t'(p))) begin
          owner_q[p] <= fl.pop_tid[i];
          rob_q[p]   <= fl.pop_rob[i];
        end
      end
    end
  end

  // OUTPUTS
  assign fl.free_count    = free_count_q;
  assign fl.prepick_count = queue_count_q;
  assign fl.prepick_tag   = queue_q;

endmodule
