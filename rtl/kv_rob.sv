// Reorder buffer: per-thread queues, completion, commit and store release.
module kv_rob
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_ds_if.ds ds_in,
    kv_wb_if.unit wbus,
    input tmask_t irq,
    kv_commit_if.rob commit,
    output commit_t [WIDTH-1:0] cm_report,
    output st_release_t [NUM_STORE_RELEASE-1:0] st_release,
    output logic idle
);

  localparam int unsigned COMPLETIONS = NUM_WB + 1;  // writeback buses and store completion
  localparam int unsigned ST_DONE_SRC = NUM_WB;
  localparam int unsigned SECOND_PORT = WIDTH;  // first payload read port of the second thread
  localparam int unsigned HEAD_PORT = 2 * WIDTH;  // first payload read port of the heads
  localparam int unsigned READ_PORTS = 2 * WIDTH + NUM_THREADS;
  localparam int unsigned STORES_PER_CYCLE = 2;
  localparam int unsigned OUTSTANDING_W = SQ_ID_W + 1;

  typedef logic [ROB_IDX_W-1:0] rob_idx_t;
  typedef logic [ROB_COUNT_W-1:0] rob_count_t;
  typedef logic [TAKE_W-1:0] take_t;
  typedef logic [1:0] store_count_t;

  typedef struct packed {
    logic [XLEN-1:0] pc;
    logic            dst_valid;
    rclass_e         dst_class;
    areg_t           dst_areg;
    ptag_t           dst_tag;
    ptag_t           old_tag;
    logic            is_load;
    logic            is_store;
    lq_id_t          lq_id;
  } payload_t;

  typedef struct packed {
    logic               valid;
    tid_t               tid;
    rob_id_t            rob;
    logic [CAUSE_W-1:0] cause;
    xdata_t             tval;
  } fault_t;

  // PARTITION
  // Pointers are kept relative to the thread's queue (wrap bit and offset),
  // so a repartition only clears them. Queue sizes are powers of two, so the
  // offset mask is every bit below the single bit set in the size.
  rob_idx_t                     part_mask;
  rob_count_t                   part_size;
  rob_idx_t   [NUM_THREADS-1:0] part_base;

  always_comb begin
    part_size = cfg.part.rob_size;
    for (int i = 0; i < ROB_IDX_W; i++) begin
      part_mask[i] = |(part_size >> (i + 1));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      part_base[t] = cfg.part.rob_base[t][ROB_IDX_W-1:0];
    end
  end

  function automatic rob_id_t ptr_add(input rob_id_t ptr, input take_t amount,
                                      input rob_idx_t mask);
    logic [ROB_IDX_W:0] sum;
    logic               carry;
    sum   = {1'b0, ptr[ROB_IDX_W-1:0]} + (ROB_IDX_W + 1)'(amount);
    carry = |(sum & ~{1'b0, mask});
    return {ptr[ROB_IDX_W] ^ carry, sum[ROB_IDX_W-1:0] & mask};
  endfunction

  function automatic rob_count_t ptr_distance(input rob_id_t from, input rob_id_t to,
                                              input rob_count_t size);
    rob_count_t diff;
    diff = {1'b0, to[ROB_IDX_W-1:0]} - {1'b0, from[ROB_IDX_W-1:0]};
    return (from[ROB_IDX_W] != to[ROB_IDX_W]) ? diff + size : diff;
  endfunction

  // QUEUE POINTERS
  rob_id_t    [NUM_THREADS-1:0] head_q;
  rob_id_t    [NUM_THREADS-1:0] tail_q;
  rob_count_t [NUM_THREADS-1:0] occupancy;
  rob_id_t    [NUM_THREADS-1:0] head_id;  // absolute id of each head
  rob_id_t    [NUM_THREADS-1:0] tail_id;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      occupancy[t] = ptr_distance(head_q[t], tail_q[t], part_size);
      head_id[t]   = {head_q[t][ROB_IDX_W], part_base[t] | head_q[t][ROB_IDX_W-1:0]};
      tail_id[t]   = {tail_q[t][ROB_IDX_W], part_base[t] | tail_q[t][ROB_IDX_W-1:0]};
    end
  end

  // COMPLETION STATE
  logic     [ROB_ENTRIES-1:0] done_q;
  logic     [ROB_ENTRIES-1:0] fault_q;
  logic     [ROB_ENTRIES-1:0] mispredict_q;
  logic     [ROB_ENTRIES-1:0] viol_q;
  logic     [ROB_ENTRIES-1:0] store_q;
  logic     [ROB_ENTRIES-1:0] load_q;
  logic     [ROB_ENTRIES-1:0] int_dst_q;
  logic     [ROB_ENTRIES-1:0] fp_dst_q;

  fault_t   [NUM_THREADS-1:0] fault_rec_q;  // oldest known exception per thread
  fault_t   [COMPLETIONS-1:0] fault_event_q;  // exceptional completions of the last cycle
  kill_t    [NUM_THREADS-1:0] kill_q;

  // DISPATCH WRITES
  logic     [      WIDTH-1:0] ds_write;
  logic     [      WIDTH-1:0] ds_done;
  logic     [      WIDTH-1:0] ds_fault;
  logic     [      WIDTH-1:0] ds_store;
  logic     [      WIDTH-1:0] ds_load;
  logic     [      WIDTH-1:0] ds_int_dst;
  logic     [      WIDTH-1:0] ds_fp_dst;
  payload_t [      WIDTH-1:0] ds_payload;
  take_t    [NUM_THREADS-1:0] ds_count;
  fault_t   [NUM_THREADS-1:0] ds_fault_rec;

  always_comb begin
    ds_count = '0;
    ds_fault_rec = '0;
    for (int i = 0; i < WIDTH; i++) begin
      logic plain;
      plain = !ds_in.slot[i].uop.exc_valid;
      ds_write[i] = ds_in.slot[i].valid && !flush.kill[ds_in.slot[i].tid].valid;
      ds_done[i] = ds_in.slot[i].uop.exc_valid || ds_in.slot[i].uop.uclass == UC_NONE;
      ds_fault[i] = ds_in.slot[i].uop.exc_valid;
      ds_store[i] = plain && ds_in.slot[i].uop.uclass == UC_STORE;
      ds_load[i] = plain && ds_in.slot[i].uop.uclass == UC_LOAD;
      ds_int_dst[i] = ds_in.slot[i].uop.dst.valid && ds_in.slot[i].uop.dst.rclass == RC_INT;
      ds_fp_dst[i] = ds_in.slot[i].uop.dst.valid && ds_in.slot[i].uop.dst.rclass == RC_FP;

      ds_payload[i].pc = ds_in.slot[i].uop.pc;
      ds_payload[i].dst_valid = ds_in.slot[i].uop.dst.valid;
      ds_payload[i].dst_class = ds_in.slot[i].uop.dst.rclass;
      ds_payload[i].dst_areg = ds_in.slot[i].uop.dst.areg;
      ds_payload[i].dst_tag = ds_in.slot[i].pdst;
      ds_payload[i].old_tag = ds_in.slot[i].pdst_old;
      ds_payload[i].is_load = ds_load[i];
      ds_payload[i].is_store = ds_store[i];
      ds_payload[i].lq_id = ds_in.slot[i].lq_id;

      if (ds_write[i]) begin
        ds_count[ds_in.slot[i].tid] = ds_count[ds_in.slot[i].tid] + take_t'(1);
      end

      // Slots of a thread come in program order, so its first faulting slot is the oldest.
      if (ds_write[i] && ds_fault[i] && !ds_fault_rec[ds_in.slot[i].tid].valid) begin
        ds_fault_rec[ds_in.slot[i].tid].valid = 1'b1;
        ds_fault_rec[ds_in.slot[i].tid].tid   = ds_in.slot[i].tid;
        ds_fault_rec[ds_in.slot[i].tid].rob   = ds_in.slot[i].rob;
        ds_fault_rec[ds_in.slot[i].tid].cause = ds_in.slot[i].uop.exc_cause;
      end
    end
  end

  // COMPLETIONS
  // A completion with an exception is flopped first and marks its entry done
  // one cycle later, together with the update of the exception record. This
  // keeps the age compare off the late-arriving writeback inputs.
  fault_t [COMPLETIONS-1:0] fault_event_d;
  logic   [ROB_ENTRIES-1:0] done_set;
  logic   [ROB_ENTRIES-1:0] fault_set;
  logic   [ROB_ENTRIES-1:0] mispredict_set;
  logic   [ROB_ENTRIES-1:0] viol_set;

  always_comb begin
    for (int b = 0; b < NUM_WB; b++) begin
      fault_event_d[b].valid = wbus.wb[b].valid && wbus.wb[b].exc_valid;
      fault_event_d[b].tid   = wbus.wb[b].tid;
      fault_event_d[b].rob   = wbus.wb[b].rob;
      fault_event_d[b].cause = wbus.wb[b].exc_cause;
      fault_event_d[b].tval  = wbus.wb[b].exc_tval;
    end
    fault_event_d[ST_DONE_SRC].valid = wbus.st_done.valid && wbus.st_done.exc_valid;
    fault_event_d[ST_DONE_SRC].tid   = wbus.st_done.tid;
    fault_event_d[ST_DONE_SRC].rob   = wbus.st_done.rob;
    fault_event_d[ST_DONE_SRC].cause = wbus.st_done.exc_cause;
    fault_event_d[ST_DONE_SRC].tval  = wbus.st_done.exc_tval;
  end

  always_comb begin
    done_set = '0;
    fault_set = '0;
    mispredict_set = '0;
    viol_set = '0;
    for (int b = 0; b < NUM_WB; b++) begin
      if (wbus.wb[b].valid && !wbus.wb[b].exc_valid) begin
        done_set[wbus.wb[b].rob[ROB_IDX_W-1:0]] = 1'b1;
      end
    end
    if (wbus.st_done.valid && !wbus.st_done.exc_valid) begin
      done_set[wbus.st_done.rob[ROB_IDX_W-1:0]] = 1'b1;
    end
    for (int s = 0; s < COMPLETIONS; s++) begin
      if (fault_event_q[s].valid) begin
        done_set[fault_event_q[s].rob[ROB_IDX_W-1:0]]  = 1'b1;
        fault_set[fault_event_q[s].rob[ROB_IDX_W-1:0]] = 1'b1;
      end
    end
    for (int b = 0; b < NUM_WB; b++) begin
      if ((b == WB_P0 || b == WB_P2) && wbus.wb[b].valid && wbus.wb[b].br_valid
          && wbus.wb[b].br_mispredict) begin
        mispredict_set[wbus.wb[b].rob[ROB_IDX_W-1:0]] = 1'b1;
      end
    end
    if (wbus.order_viol.valid) begin
      viol_set[wbus.order_viol.rob[ROB_IDX_W-1:0]] = 1'b1;
    end
  end

  // The entries named by the event flops are decoded as they are loaded, so
  // the check for a pending exception at a head is a read like the flags.
  // Events of the active threads land in disjoint partitions, and only a
  // live entry completes, so the index and wrap bit name the entry alone.
  logic [ROB_ENTRIES-1:0] pending_d;
  logic [ROB_ENTRIES-1:0] pending_wrap_d;
  logic [ROB_ENTRIES-1:0] pending_q;  // named by an exception in the event flops
  logic [ROB_ENTRIES-1:0] pending_wrap_q;

  always_comb begin
    pending_d = '0;
    pending_wrap_d = '0;
    for (int s = 0; s < COMPLETIONS; s++) begin
      if (fault_event_d[s].valid) begin
        pending_d[fault_event_d[s].rob[ROB_IDX_W-1:0]] = 1'b1;
        pending_wrap_d[fault_event_d[s].rob[ROB_IDX_W-1:0]] = fault_event_d[s].rob[ROB_IDX_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      pending_wrap_q <= '0;
    end else begin
      pending_q <= pending_d;
      pending_wrap_q <= pending_wrap_d;
    end
  end

  // Entries killed in this cycle may still be marked here. They lie past the
  // new tail, and dispatch rewrites every flag before they are used again.
  // The class flags repeat payload fields, so the commit counts need no
  // payload read.
  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_write[i]) begin
        load_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_load[i];
        int_dst_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_int_dst[i];
        fp_dst_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_fp_dst[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= '0;
      fault_q <= '0;
      mispredict_q <= '0;
      viol_q <= '0;
      store_q <= '0;
    end else begin
      done_q <= done_q | done_set;
      fault_q <= fault_q | fault_set;
      mispredict_q <= mispredict_q | mispredict_set;
      viol_q <= viol_q | viol_set;
      for (int i = 0; i < WIDTH; i++) begin
        if (ds_write[i]) begin
          done_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_done[i];
          fault_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_fault[i];
          mispredict_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= 1'b0;
          viol_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= 1'b0;
          store_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_store[i];
        end
      end
    end
  end

  // EXCEPTION RECORD
  // Events of the last cycle are filtered by the kill of their own cycle and
  // by the kill of this one. The oldest survivor of a thread replaces the
  // record when it is older. A dispatch fault is younger than everything
  // already in flight, so it only fills an empty record. Every age compare,
  // including the one against the record, is made on the flopped events
  // before the pick, so the pick drives only the record mux.
  logic   [COMPLETIONS-1:0][COMPLETIONS-1:0] event_older;
  fault_t [NUM_THREADS-1:0]                  fault_rec_d;

  always_comb begin
    for (int s = 0; s < COMPLETIONS; s++) begin
      for (int r = 0; r < COMPLETIONS; r++) begin
        if (r < s) begin
          event_older[s][r] = rob_younger(fault_event_q[r].rob, fault_event_q[s].rob);
        end else begin
          event_older[s][r] = !rob_younger(fault_event_q[s].rob, fault_event_q[r].rob);
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [COMPLETIONS-1:0] mine;
      logic [COMPLETIONS-1:0] beats_rec;  // older than the record
      logic [COMPLETIONS-1:0] take_event;
      logic                   rec_live;
      logic                   found;
      logic                   keep_rec;

      rec_live = fault_rec_q[t].valid && !is_killed(flush.kill[t], fault_rec_q[t].rob);
      for (int s = 0; s < COMPLETIONS; s++) begin
        mine[s] = fault_event_q[s].valid && fault_event_q[s].tid == tid_t'(t) && !is_killed(
            kill_q[t], fault_event_q[s].rob) && !is_killed(flush.kill[t], fault_event_q[s].rob);
        beats_rec[s] = !rec_live || rob_younger(fault_rec_q[t].rob, fault_event_q[s].rob);
      end

      found = |mine;
      for (int s = 0; s < COMPLETIONS; s++) begin
        logic wins;
        wins = mine[s];
        for (int r = 0; r < COMPLETIONS; r++) begin
          if (r != s && mine[r] && !event_older[s][r]) begin
            wins = 1'b0;
          end
        end
        take_event[s] = wins && beats_rec[s];
      end
      keep_rec = rec_live && !(|take_event);

      fault_rec_d[t] = '0;
      for (int s = 0; s < COMPLETIONS; s++) begin
        if (take_event[s]) begin
          fault_rec_d[t] = fault_rec_d[t] | fault_event_q[s];
        end
      end
      if (keep_rec) begin
        fault_rec_d[t] = fault_rec_d[t] | fault_rec_q[t];
      end
      if (!rec_live && !found) begin
        fault_rec_d[t] = fault_rec_d[t] | ds_fault_rec[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_event_q <= '0;
      fault_rec_q <= '0;
      kill_q <= '0;
    end else begin
      fault_event_q <= fault_event_d;
      fault_rec_q <= cfg.repartition ? '0 : fault_rec_d;
      kill_q <= flush.kill;
    end
  end

  // COMMIT WINDOW
  // The ids of the six entries from each head are registers, so the flag
  // reads start at flops. The next window is picked from head + 0 to 11 by
  // the commit count of the cycle.
  localparam int unsigned AHEAD = 2 * WIDTH;

  rob_id_t [NUM_THREADS-1:0][WIDTH-1:0] win_q;
  rob_id_t [NUM_THREADS-1:0][AHEAD-1:0] ahead;  // head + j, absolute
  rob_id_t [NUM_THREADS-1:0][WIDTH-1:0] win_id;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_valid;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_ready;  // prefix through the entry commits
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_store;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_load;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_int;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_fp;
  sq_id_t  [NUM_THREADS-1:0][WIDTH-1:0] win_sq;
  store_count_t [NUM_THREADS-1:0][WIDTH-1:0] stores_before;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < AHEAD; j++) begin
        rob_id_t ptr;
        ptr = ptr_add(head_q[t], take_t'((j > WIDTH) ? WIDTH : j), part_mask);
        ptr = ptr_add(ptr, take_t'((j > WIDTH) ? j - WIDTH : 0), part_mask);
        ahead[t][j] = {ptr[ROB_IDX_W], part_base[t] | ptr[ROB_IDX_W-1:0]};
      end
    end
  end

  // A window entry is valid when neither it nor an earlier one is the tail.
  // Comparing ids from flops keeps the occupancy's subtract and add behind
  // the partition size out of the commit take. The window is stale in the
  // cycle after a repartition, when every thread is empty, so it is held
  // invalid then.
  logic repartition_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repartition_q <= 1'b0;
    end else begin
      repartition_q <= cfg.repartition;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic         prefix_ok;
      logic         before_tail;
      store_count_t stores;
      prefix_ok = 1'b1;
      before_tail = !repartition_q;
      stores = '0;
      for (int k = 0; k < WIDTH; k++) begin
        rob_idx_t idx;
        idx = win_q[t][k][ROB_IDX_W-1:0];
        win_id[t][k] = win_q[t][k];
        before_tail = before_tail && win_q[t][k] != tail_id[t];
        win_valid[t][k] = before_tail;
        win_store[t][k] = store_q[idx];
        win_load[t][k] = load_q[idx];
        win_int[t][k] = int_dst_q[idx];
        win_fp[t][k] = fp_dst_q[idx];
        prefix_ok = prefix_ok && win_valid[t][k] && done_q[idx] && !fault_q[idx] && !viol_q[idx];
        win_ready[t][k] = prefix_ok;
        stores_before[t][k] = stores;
        if (store_q[idx] && stores != store_count_t'(STORES_PER_CYCLE)) begin
          stores = stores + 2'd1;
        end
        prefix_ok = prefix_ok && !mispredict_q[idx];
      end
    end
  end

  // STORE IDS
  // Store ids are kept apart from the payload and read at the window, so a
  // store release waits for the commit take but not for a payload read
  // behind it.
  rob_idx_t [            WIDTH-1:0] sq_waddr;
  sq_id_t   [            WIDTH-1:0] sq_wdata;
  rob_idx_t [NUM_THREADS*WIDTH-1:0] sq_raddr;
  sq_id_t   [NUM_THREADS*WIDTH-1:0] sq_rdata;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      sq_waddr[i] = ds_in.slot[i].rob[ROB_IDX_W-1:0];
      sq_wdata[i] = ds_in.slot[i].sq_id;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < WIDTH; k++) begin
        sq_raddr[t*WIDTH+k] = win_q[t][k][ROB_IDX_W-1:0];
        win_sq[t][k] = sq_rdata[t*WIDTH+k];
      end
    end
  end

  kv_ram_mp #(
      .DEPTH(ROB_ENTRIES),
      .DATA_W(SQ_ID_W),
      .WRITE_PORTS(WIDTH),
      .READ_PORTS(NUM_THREADS * WIDTH)
  ) u_store_id (
      .clk(clk),
      .we(ds_write),
      .waddr(sq_waddr),
      .wdata(sq_wdata),
      .raddr(sq_raddr),
      .rdata(sq_rdata)
  );

  // HEAD EVENTS
  // An exception still in the event flops blocks an interrupt at the head,
  // although it does not mark the entry yet.
  logic [NUM_THREADS-1:0] restore;
  logic [NUM_THREADS-1:0] head_valid;
  logic [NUM_THREADS-1:0] head_pending;
  logic [NUM_THREADS-1:0] head_exc;
  logic [NUM_THREADS-1:0] head_refetch;
  logic [NUM_THREADS-1:0] head_irq;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_idx_t idx;
      idx = win_id[t][0][ROB_IDX_W-1:0];
      // A kill cannot remove an event at a head that is still valid and not
      // restoring, so the pending check skips the kill compares.
      head_pending[t] = pending_q[idx] && pending_wrap_q[idx] == win_id[t][0][ROB_IDX_W];
      restore[t] = flush.kill[t].valid;
      head_valid[t] = win_valid[t][0];
      head_refetch[t] = !restore[t] && head_valid[t] && viol_q[idx];
      head_exc[t] = !restore[t] && head_valid[t] && done_q[idx] && fault_q[idx] && !viol_q[idx];
      head_irq[t] = !restore[t] && head_valid[t] && irq[t] && cfg.active[t]
                    && !head_exc[t] && !head_refetch[t] && !head_pending[t];
    end
  end

  // THREAD PICK
  // The rotation moves past the first thread of each commit cycle.
  tid_t                   rr_q;
  logic [NUM_THREADS-1:0] eligible;
  logic                   first_valid;
  tid_t                   first;
  logic                   second_valid;
  tid_t                   second;

  always_comb begin
    first_valid = 1'b0;
    first = '0;
    second_valid = 1'b0;
    second = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      eligible[t] = win_ready[t][0] && !restore[t] && !head_irq[t];
    end
    for (int offset = 0; offset < NUM_THREADS; offset++) begin
      tid_t t;
      t = rr_q + tid_t'(offset);
      if (eligible[t] && first_valid && !second_valid) begin
        second_valid = 1'b1;
        second = t;
      end
      if (eligible[t] && !first_valid) begin
        first_valid = 1'b1;
        first = t;
      end
    end
  end

  // COMMIT COUNTS
  // A commit stops after the second store of the cycle, counted over both
  // threads. Each thread's take is counted for every number of stores still
  // allowed, beside the pick, and the pick only selects.
  take_t        [NUM_THREADS-1:0][STORES_PER_CYCLE:0] ready_len;
  store_count_t [NUM_THREADS-1:0]                     ready_stores;
  take_t                                              first_take;
  store_count_t                                       first_stores;
  take_t                                              second_len;
  take_t                                              second_take;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ready_stores[t] = '0;
      ready_len[t][0] = '0;
      for (int a = 1; a <= STORES_PER_CYCLE; a++) begin
        ready_len[t][a] = '0;
        for (int k = 0; k < WIDTH; k++) begin
          if (win_ready[t][k] && stores_before[t][k] < store_count_t'(a)) begin
            ready_len[t][a] = ready_len[t][a] + take_t'(1);
          end
        end
      end
      for (int k = 0; k < WIDTH; k++) begin
        if (win_ready[t][k] && stores_before[t][k] < store_count_t'(STORES_PER_CYCLE)
            && win_store[t][k]) begin
          ready_stores[t] = ready_stores[t] + 2'd1;
        end
      end
    end

    first_take   = first_valid ? ready_len[first][STORES_PER_CYCLE] : '0;
    first_stores = first_valid ? ready_stores[first] : '0;
    unique case (first_stores)
      2'd0: second_len = ready_len[second][2];
      2'd1: second_len = ready_len[second][1];
      default: second_len = '0;
    endcase
    second_take = '0;
    if (second_valid) begin
      second_take = (second_len > take_t'(WIDTH) - first_take) ? take_t'(WIDTH) - first_take
                                                               : second_len;
    end
  end

  // Class counts of every prefix of each window, selected by the takes
  take_t        [NUM_THREADS-1:0][WIDTH:0] int_prefix;
  take_t        [NUM_THREADS-1:0][WIDTH:0] fp_prefix;
  take_t        [NUM_THREADS-1:0][WIDTH:0] load_prefix;
  store_count_t [NUM_THREADS-1:0][WIDTH:0] store_prefix;
  take_t        [NUM_THREADS-1:0]          take;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      int_prefix[t][0] = '0;
      fp_prefix[t][0] = '0;
      load_prefix[t][0] = '0;
      store_prefix[t][0] = '0;
      for (int k = 0; k < WIDTH; k++) begin
        int_prefix[t][k+1] = int_prefix[t][k] + take_t'(win_int[t][k]);
        fp_prefix[t][k+1] = fp_prefix[t][k] + take_t'(win_fp[t][k]);
        load_prefix[t][k+1] = load_prefix[t][k] + take_t'(win_load[t][k]);
        store_prefix[t][k+1] = store_prefix[t][k] + store_count_t'(win_store[t][k]);
      end
      take[t] = '0;
      if (first_valid && first == tid_t'(t)) take[t] = first_take;
      if (second_valid && second == tid_t'(t)) take[t] = second_take;
    end
  end

  // SLOTS
  // The second thread's window is padded to a power of two, because an
  // unused slot can compute an offset past its last entry.
  localparam int unsigned WIN_VIEW = 2 ** SLOT_W;

  typedef rob_id_t [WIN_VIEW-1:0] win_view_t;
  typedef logic [WIN_VIEW-1:0] flag_view_t;
  typedef sq_id_t [WIN_VIEW-1:0] sq_view_t;

  win_view_t                          second_win;
  flag_view_t                         second_store;
  sq_view_t                           second_sq;
  logic       [WIDTH-1:0]             slot_valid;
  tid_t       [WIDTH-1:0]             slot_tid;
  rob_id_t    [WIDTH-1:0]             slot_id;
  logic       [WIDTH-1:0]             slot_store;
  sq_id_t     [WIDTH-1:0]             slot_sq;
  logic       [WIDTH-1:0]             slot_second;  // slot holds the second thread
  logic       [WIDTH-1:0][SLOT_W-1:0] slot_offset;  // its place in that window

  assign second_win   = win_view_t'(win_id[second]);
  assign second_store = flag_view_t'(win_store[second]);
  assign second_sq    = sq_view_t'(win_sq[second]);

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      take_t second_k;
      second_k = take_t'(i) - first_take;
      slot_second[i] = take_t'(i) >= first_take;
      slot_offset[i] = second_k[SLOT_W-1:0];
      slot_valid[i] = 1'b0;
      slot_tid[i] = first;
      slot_id[i] = win_id[first][i];
      slot_store[i] = win_store[first][i];
      slot_sq[i] = win_sq[first][i];
      if (take_t'(i) < first_take) begin
        slot_valid[i] = 1'b1;
      end else if (second_k < second_take) begin
        slot_valid[i] = 1'b1;
        slot_tid[i] = second;
        slot_id[i] = second_win[second_k[SLOT_W-1:0]];
        slot_store[i] = second_store[second_k[SLOT_W-1:0]];
        slot_sq[i] = second_sq[second_k[SLOT_W-1:0]];
      end
    end
  end

  // PAYLOAD
  // The whole window of both picked threads is read, so the read address
  // waits only for the thread pick and the commit take selects after the
  // read.
  typedef payload_t [WIN_VIEW-1:0] payload_view_t;

  rob_idx_t      [     WIDTH-1:0] payload_waddr;
  rob_idx_t      [READ_PORTS-1:0] payload_raddr;
  payload_t      [READ_PORTS-1:0] payload_rdata;
  payload_view_t                  second_payload;
  payload_t      [     WIDTH-1:0] slot_payload;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      payload_waddr[i] = ds_in.slot[i].rob[ROB_IDX_W-1:0];
      payload_raddr[i] = win_id[first][i][ROB_IDX_W-1:0];
      payload_raddr[SECOND_PORT+i] = win_id[second][i][ROB_IDX_W-1:0];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      payload_raddr[HEAD_PORT+t] = head_id[t][ROB_IDX_W-1:0];
    end
  end

  assign second_payload = payload_view_t'(payload_rdata[SECOND_PORT+:WIDTH]);

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      slot_payload[i] = slot_second[i] ? second_payload[slot_offset[i]] : payload_rdata[i];
    end
  end

  kv_ram_mp #(
      .DEPTH(ROB_ENTRIES),
      .DATA_W($bits(payload_t)),
      .WRITE_PORTS(WIDTH),
      .READ_PORTS(READ_PORTS)
  ) u_payload (
      .clk(clk),
      .we(ds_write),
      .waddr(payload_waddr),
      .wdata(ds_payload),
      .raddr(payload_raddr),
      .rdata(payload_rdata)
  );

  // COMMIT PORT
  commit_t     [            WIDTH-1:0] cm;
  st_release_t [NUM_STORE_RELEASE-1:0] release_d;
  take_t       [      NUM_THREADS-1:0] commit_count;

  // Fields of an empty slot are driven to zero, because the payload array is not reset.
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      cm[i] = '0;
      commit.old_tag[i] = '0;
      if (slot_valid[i]) begin
        cm[i].valid = 1'b1;
        cm[i].tid = slot_tid[i];
        cm[i].rob = slot_id[i];
        cm[i].pc = slot_payload[i].pc;
        cm[i].dst_valid = slot_payload[i].dst_valid;
        cm[i].dst_class = slot_payload[i].dst_class;
        cm[i].dst_areg = slot_payload[i].dst_areg;
        cm[i].dst_tag = slot_payload[i].dst_tag;
        cm[i].is_load = slot_payload[i].is_load;
        cm[i].is_store = slot_payload[i].is_store;
        cm[i].lq_id = slot_payload[i].lq_id;
        cm[i].sq_id = slot_sq[i];
        commit.old_tag[i] = slot_payload[i].old_tag;
      end
    end
  end

  // Counts, release slots and release fields come from the class flags and
  // the window, so no release waits for the payload read.
  logic [NUM_STORE_RELEASE-1:0][WIDTH-1:0] release_hot;  // slot of each release

  always_comb begin
    int unsigned releases;
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit.count[t] = take[t];
      commit.int_count[t] = '0;
      commit.fp_count[t] = '0;
      commit.load_count[t] = '0;
      commit.store_count[t] = '0;
      for (int n = 1; n <= WIDTH; n++) begin
        if (take[t] == take_t'(n)) begin
          commit.int_count[t] = int_prefix[t][n];
          commit.fp_count[t] = fp_prefix[t][n];
          commit.load_count[t] = load_prefix[t][n];
          commit.store_count[t] = store_prefix[t][n];
        end
      end
    end
    commit_count = take;

    release_hot = '0;
    releases = 0;
    for (int i = 0; i < WIDTH; i++) begin
      if (slot_valid[i] && slot_store[i]) begin
        if (releases < NUM_STORE_RELEASE) begin
          release_hot[releases][i] = 1'b1;
        end
        releases++;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_STORE_RELEASE; j++) begin
      release_d[j] = '0;
      release_d[j].valid = release_hot[j] != '0;
      for (int i = 0; i < WIDTH; i++) begin
        if (release_hot[j][i]) begin
          release_d[j].tid   = release_d[j].tid | cm[i].tid;
          release_d[j].rob   = release_d[j].rob | cm[i].rob;
          release_d[j].sq_id = release_d[j].sq_id | slot_sq[i];
        end
      end
    end
  end

  assign commit.cm  = cm;
  assign cm_report  = cm;
  assign st_release = release_d;

  // HEAD REPORT
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit.head_exc[t] = head_exc[t];
      commit.head_refetch[t] = head_refetch[t];
      commit.head_irq[t] = head_irq[t];
      commit.head_cause[t] = head_exc[t] ? fault_rec_q[t].cause : '0;
      commit.head_tval[t] = head_exc[t] ? fault_rec_q[t].tval : '0;
      commit.head_pc[t] = head_valid[t] ? payload_rdata[HEAD_PORT+t].pc : '0;
    end
  end

  // POINTER UPDATE
  rob_id_t [NUM_THREADS-1:0] head_d;
  rob_id_t [NUM_THREADS-1:0] tail_d;
  rob_id_t [NUM_THREADS-1:0][WIDTH-1:0] win_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_id_t kill_ptr;
      rob_id_t next_head;
      next_head = ahead[t][0];
      win_d[t]  = ahead[t][WIDTH-1:0];
      for (int n = 1; n <= WIDTH; n++) begin
        if (commit_count[t] == take_t'(n)) begin
          next_head = ahead[t][n];
          win_d[t]  = ahead[t][n+:WIDTH];
        end
      end
      kill_ptr  = {flush.kill[t].rob[ROB_IDX_W], flush.kill[t].rob[ROB_IDX_W-1:0] & part_mask};
      head_d[t] = {next_head[ROB_IDX_W], next_head[ROB_IDX_W-1:0] & part_mask};
      if (flush.kill[t].valid && flush.kill[t].all) begin
        tail_d[t] = head_q[t];
      end else if (flush.kill[t].valid) begin
        tail_d[t] = ptr_add(kill_ptr, take_t'(1), part_mask);
      end else begin
        tail_d[t] = ptr_add(tail_q[t], ds_count[t], part_mask);
      end
    end
  end

  // The window is not reloaded at a repartition. The thread is empty then,
  // and the window follows the cleared head from the next cycle on.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.repartition) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  // The window leaves reset at the head of the reset partition.
  localparam part_t RESET_PART = mode_partition(MODE_SMT1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < WIDTH; k++) begin
          win_q[t][k] <= {1'b0, RESET_PART.rob_base[t][ROB_IDX_W-1:0] | ROB_IDX_W'(k)};
        end
      end
    end else begin
      win_q <= win_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (first_valid) begin
      rr_q <= first + tid_t'(1);
    end
  end

  // IDLE
  // Store releases and drains are counted from flops. Idle compares the next
  // value of the count, so it still sees the events of the last cycle.
  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  store_count_t [NUM_THREADS-1:0] drained_q;
  store_count_t                   released_q;
  outstanding_t                   outstanding_q;
  outstanding_t                   outstanding_d;
  store_count_t                   released_d;

  always_comb begin
    released_d = '0;
    for (int j = 0; j < NUM_STORE_RELEASE; j++) begin
      released_d = released_d + store_count_t'(release_d[j].valid);
    end
    outstanding_d = outstanding_q + outstanding_t'(released_q);
    for (int t = 0; t < NUM_THREADS; t++) begin
      outstanding_d = outstanding_d - outstanding_t'(drained_q[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= '0;
      drained_q <= '0;
      outstanding_q <= '0;
    end else begin
      released_q <= released_d;
      drained_q <= wbus.st_drained;
      outstanding_q <= outstanding_d;
    end
  end

  always_comb begin
    idle = outstanding_d == '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (occupancy[t] != '0) begin
        idle = 1'b0;
      end
    end
  end

endmodule
