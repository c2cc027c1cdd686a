// Reorder buffer: per-thread queues, completion, commit and store release.
module kv_rob
  import kv_pkg::*;
  import kv_rob_pkg::*;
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

  localparam int unsigned STORES_PER_CYCLE = 2;
  localparam int unsigned OUTSTANDING_W = SQ_ID_W + 1;

  typedef logic [ROB_IDX_W-1:0] rob_idx_t;
  typedef logic [ROB_COUNT_W-1:0] rob_count_t;
  typedef logic [TAKE_W-1:0] take_t;
  typedef logic [1:0] store_count_t;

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

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      occupancy[t] = ptr_distance(head_q[t], tail_q[t], part_size);
    end
  end

  // COMPLETION STATE
  logic  [ROB_ENTRIES-1:0] done_q;
  logic  [ROB_ENTRIES-1:0] fault_q;
  logic  [ROB_ENTRIES-1:0] mispredict_q;
  logic  [ROB_ENTRIES-1:0] viol_q;
  logic  [ROB_ENTRIES-1:0] store_q;
  logic  [ROB_ENTRIES-1:0] load_q;
  logic  [ROB_ENTRIES-1:0] int_dst_q;
  logic  [ROB_ENTRIES-1:0] fp_dst_q;

  // DISPATCH WRITES
  logic  [      WIDTH-1:0] ds_write;
  logic  [      WIDTH-1:0] ds_done;
  logic  [      WIDTH-1:0] ds_fault;
  logic  [      WIDTH-1:0] ds_store;
  logic  [      WIDTH-1:0] ds_load;
  logic  [      WIDTH-1:0] ds_int_dst;
  logic  [      WIDTH-1:0] ds_fp_dst;
  take_t [NUM_THREADS-1:0] ds_count;

  always_comb begin
    ds_count = '0;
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
      if (ds_write[i]) begin
        ds_count[ds_in.slot[i].tid] = ds_count[ds_in.slot[i].tid] + take_t'(1);
      end
    end
  end

  // EXCEPTION RECORD
  logic   [ROB_ENTRIES-1:0]              fault_mark;
  logic   [NUM_THREADS-1:0][CAUSE_W-1:0] record_cause;
  xdata_t [NUM_THREADS-1:0]              record_tval;

  kv_rob_fault u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .repartition(cfg.repartition),
      .kill(flush.kill),
      .ds_slot(ds_in.slot),
      .ds_write(ds_write),
      .wb(wbus.wb),
      .st_done(wbus.st_done),
      .fault_mark(fault_mark),
      .record_cause(record_cause),
      .record_tval(record_tval)
  );

  // COMPLETIONS
  logic [ROB_ENTRIES-1:0] done_set;
  logic [ROB_ENTRIES-1:0] mispredict_set;
  logic [ROB_ENTRIES-1:0] viol_set;

  always_comb begin
    done_set = fault_mark;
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
      fault_q <= fault_q | fault_mark;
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

  // PAYLOAD
  payload_t [NUM_THREADS-1:0][BANKS-1:0] view;
  row_t     [NUM_THREADS-1:0][BANKS-1:0] row_q;  // window row of each bank
  bank_t    [NUM_THREADS-1:0]            head_bank;
  sq_id_t   [NUM_THREADS-1:0][WIDTH-1:0] win_sq;

  kv_rob_payload u_payload (
      .clk(clk),
      .ds_slot(ds_in.slot),
      .ds_write(ds_write),
      .row(row_q),
      .head_bank(head_bank),
      .view(view),
      .sq_view(win_sq)
  );

  // NEXT TAIL
  rob_id_t [NUM_THREADS-1:0] tail_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_id_t kill_ptr;
      kill_ptr = {flush.kill[t].rob[ROB_IDX_W], flush.kill[t].rob[ROB_IDX_W-1:0] & part_mask};
      if (flush.kill[t].valid && flush.kill[t].all) begin
        tail_d[t] = head_q[t];
      end else if (flush.kill[t].valid) begin
        tail_d[t] = ptr_add(kill_ptr, take_t'(1), part_mask);
      end else begin
        tail_d[t] = ptr_add(tail_q[t], ds_count[t], part_mask);
      end
    end
  end

  // COMMIT WINDOW
  // The ids of the twelve entries from each head and the flags of the first
  // six are registers, so the commit take starts at flops. Each cycle the
  // flags of head + 0 to 11 are brought up to date with the completions,
  // marks and dispatch writes of the cycle by compares on the entry ids, and
  // the take picks the next window from them. The flags of the first six
  // repeat the entry flags, and those of the others are read from them.
  localparam int unsigned AHEAD = 2 * WIDTH;  // window ids kept
  localparam int unsigned REACH = AHEAD + WIDTH;  // ids the next window can start from

  typedef struct packed {
    logic valid;  // before the tail
    logic done;
    logic fault;
    logic viol;
    logic mispredict;
    logic store;
    logic load;
    logic int_dst;
    logic fp_dst;
  } flags_t;

  // Entry j lies j places past the head. The sum can pass the end of the
  // queue twice in the smallest partitions, so the wrap bit flips with the
  // parity of the passes, which is the size bit of the sum.
  function automatic rob_id_t id_ahead(input rob_id_t ptr, input logic [ROB_IDX_W:0] amount,
                                       input rob_idx_t mask, input rob_count_t size,
                                       input rob_idx_t base);
    logic [ROB_IDX_W:0] sum;
    logic               wrap;
    sum  = {1'b0, ptr[ROB_IDX_W-1:0] & mask} + amount;
    wrap = ptr[ROB_IDX_W] ^ (|(sum & size));
    return {wrap, base | (sum[ROB_IDX_W-1:0] & mask)};
  endfunction

  rob_id_t [NUM_THREADS-1:0][AHEAD-1:0] win_q;
  flags_t  [NUM_THREADS-1:0][WIDTH-1:0] flag_q;  // flags of head + 0 to 5
  rob_id_t [NUM_THREADS-1:0][REACH-1:0] ahead;  // head + j, absolute
  rob_id_t [NUM_THREADS-1:0][WIDTH-1:0] win_id;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_ready;  // prefix through the entry commits
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_store;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_load;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_int;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_fp;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_bank[t] = win_q[t][0][BANK_W-1:0];
      for (int j = 0; j < REACH; j++) begin
        ahead[t][j] = id_ahead(head_q[t], (ROB_IDX_W + 1)'(j), part_mask, part_size, part_base[t]);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic prefix_ok;
      prefix_ok = 1'b1;
      for (int k = 0; k < WIDTH; k++) begin
        win_id[t][k] = win_q[t][k];
        win_store[t][k] = flag_q[t][k].store;
        win_load[t][k] = flag_q[t][k].load;
        win_int[t][k] = flag_q[t][k].int_dst;
        win_fp[t][k] = flag_q[t][k].fp_dst;
        prefix_ok = prefix_ok && flag_q[t][k].valid && flag_q[t][k].done && !flag_q[t][k].fault
                    && !flag_q[t][k].viol;
        win_ready[t][k] = prefix_ok;
        prefix_ok = prefix_ok && !flag_q[t][k].mispredict;
      end
    end
  end

  // STORE GATES
  // Which entries of a window have fewer than one or two stores ahead of
  // them, and where its first and second stores are, depend on the store
  // flags alone. They are worked out for every next window and registered
  // with it, so no store count lies ahead of the thread pick. The done
  // flags stay out of them, because completions arrive late in the cycle.
  typedef logic [WIDTH-1:0] prefix_t;

  typedef struct packed {
    prefix_t [STORES_PER_CYCLE:0] gate;    // entries with fewer than a stores ahead
    prefix_t                      first;   // first store of the window
    prefix_t                      second;
  } gates_t;

  function automatic gates_t store_gates(input flags_t [WIDTH-1:0] window);
    gates_t       gates;
    store_count_t stores;
    gates  = '0;
    stores = '0;
    for (int k = 0; k < WIDTH; k++) begin
      for (int a = 0; a <= STORES_PER_CYCLE; a++) begin
        gates.gate[a][k] = stores < store_count_t'(a);
      end
      gates.first[k]  = window[k].store && stores == 2'd0;
      gates.second[k] = window[k].store && stores == 2'd1;
      if (window[k].store && stores != store_count_t'(STORES_PER_CYCLE)) begin
        stores = stores + 2'd1;
      end
    end
    return gates;
  endfunction

  gates_t [NUM_THREADS-1:0]                      gates_q;

  // WINDOW FLAGS AFTER THIS CYCLE
  // A dispatch write replaces every flag of its entry, as it does in the
  // entry flags. The entries are named from the head register, because the
  // window ids are stale for a cycle after a repartition or a reset into
  // another mode. An entry stays valid when it is before the tail and not
  // past the kill point, or becomes valid when dispatch writes it. Deciding
  // it so keeps the dispatch count and the tail adder off the take, and
  // nothing is valid in the cycle after a repartition. A mispredicted branch
  // can commit before its kill arrives, so a kill of the entry just before
  // the head empties the thread.
  flags_t [NUM_THREADS-1:0][AHEAD-1:0]           flag_next;
  logic   [NUM_THREADS-1:0][  WIDTH:0]           pending_next;  // exception in the event flops
  logic   [NUM_THREADS-1:0][  WIDTH:0][XLEN-1:0] pc_next;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_id_t tail_id;
      rob_id_t before_head;
      logic    before_tail;
      logic    cut;
      tail_id = {tail_q[t][ROB_IDX_W], part_base[t] | tail_q[t][ROB_IDX_W-1:0]};
      before_head = id_ahead(head_q[t], (ROB_IDX_W + 1)'({part_size, 1'b0} - 1'b1), part_mask,
                             part_size, part_base[t]);
      before_tail = 1'b1;
      cut = flush.kill[t].valid && (flush.kill[t].all || flush.kill[t].rob == before_head);
      for (int j = 0; j < AHEAD; j++) begin
        rob_idx_t            idx;
        flags_t              flags;
        logic                pending;
        logic                written;
        logic     [XLEN-1:0] pc;
        idx = ahead[t][j][ROB_IDX_W-1:0];
        if (j < WIDTH) begin
          flags = flag_q[t][j];
        end else begin
          flags.valid = 1'b0;
          flags.done = done_q[idx];
          flags.fault = fault_q[idx];
          flags.viol = viol_q[idx];
          flags.mispredict = mispredict_q[idx];
          flags.store = store_q[idx];
          flags.load = load_q[idx];
          flags.int_dst = int_dst_q[idx];
          flags.fp_dst = fp_dst_q[idx];
        end
        flags.done = flags.done | fault_mark[idx];
        flags.fault = flags.fault | fault_mark[idx];

        // completions
        pending = 1'b0;
        for (int b = 0; b < NUM_WB; b++) begin
          if (wbus.wb[b].valid && wbus.wb[b].rob[ROB_IDX_W-1:0] == idx) begin
            if (!wbus.wb[b].exc_valid) begin
              flags.done = 1'b1;
            end
            if ((b == WB_P0 || b == WB_P2) && wbus.wb[b].br_valid && wbus.wb[b].br_mispredict) begin
              flags.mispredict = 1'b1;
            end
          end
          if (wbus.wb[b].valid && wbus.wb[b].exc_valid && wbus.wb[b].rob == ahead[t][j]) begin
            pending = 1'b1;
          end
        end
        if (wbus.st_done.valid && wbus.st_done.rob[ROB_IDX_W-1:0] == idx
            && !wbus.st_done.exc_valid) begin
          flags.done = 1'b1;
        end
        if (wbus.st_done.valid && wbus.st_done.exc_valid && wbus.st_done.rob == ahead[t][j]) begin
          pending = 1'b1;
        end
        if (wbus.order_viol.valid && wbus.order_viol.rob[ROB_IDX_W-1:0] == idx) begin
          flags.viol = 1'b1;
        end

        // dispatch writes
        pc = view[t][j%BANKS].pc;
        written = 1'b0;
        for (int i = 0; i < WIDTH; i++) begin
          if (ds_write[i] && ds_in.slot[i].tid == tid_t'(t) && ds_in.slot[i].rob == ahead[t][j]) begin
            written = 1'b1;
          end
          if (ds_write[i] && ds_in.slot[i].rob[ROB_IDX_W-1:0] == idx) begin
            flags.done = ds_done[i];
            flags.fault = ds_fault[i];
            flags.viol = 1'b0;
            flags.mispredict = 1'b0;
            flags.store = ds_store[i];
            flags.load = ds_load[i];
            flags.int_dst = ds_int_dst[i];
            flags.fp_dst = ds_fp_dst[i];
            pc = ds_in.slot[i].uop.pc;
          end
        end

        before_tail = before_tail && ahead[t][j] != tail_id;
        flags.valid = !cfg.repartition && ((before_tail && !cut) || written);
        cut = cut || (flush.kill[t].valid && ahead[t][j] == flush.kill[t].rob);
        flag_next[t][j] = flags;
        if (j <= WIDTH) begin
          pending_next[t][j] = pending;
          pc_next[t][j] = pc;
        end
      end
    end
  end

  // HEAD EVENTS
  // The head events leave from registers, loaded with the events of the
  // next head, so the flush controller reads them straight from flops. An
  // exception still in the event flops blocks an interrupt at the head,
  // although it does not mark the entry yet. The events are not masked by
  // the thread's restore here, and an interrupt is only offered. The flush
  // controller masks them with its own kill register and takes the
  // interrupt with the irq input, so no path runs through this unit and
  // back in one cycle.
  logic [NUM_THREADS-1:0]           restore;
  logic [NUM_THREADS-1:0]           head_exc_q;
  logic [NUM_THREADS-1:0]           head_refetch_q;
  logic [NUM_THREADS-1:0]           head_open_q;  // an interrupt can be taken
  logic [NUM_THREADS-1:0][XLEN-1:0] head_pc_q;
  logic [NUM_THREADS-1:0]           head_irq;  // interrupt accepted
  logic [NUM_THREADS-1:0]           irq_taken;  // masked by the restore, for the pick

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      restore[t]   = flush.kill[t].valid;
      head_irq[t]  = head_open_q[t] && irq[t] && cfg.active[t];
      irq_taken[t] = !restore[t] && head_irq[t];
    end
  end

  // THREAD PICK
  // The rotation moves past the first thread of each commit cycle. The pick
  // is one-hot, so every select behind it is an AND-OR.
  tid_t                   rr_q;
  tid_t [NUM_THREADS-1:0] rank;  // place in the rotation
  logic [NUM_THREADS-1:0] eligible;
  logic [NUM_THREADS-1:0] is_first;
  logic [NUM_THREADS-1:0] is_second;
  logic                   first_valid;
  tid_t                   first;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      eligible[t] = win_ready[t][0] && !restore[t] && !irq_taken[t];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      rank[t] = tid_t'(t) - rr_q;
    end
    first = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic none_ahead;
      logic one_ahead;
      none_ahead = 1'b1;
      one_ahead  = 1'b0;
      for (int j = 0; j < NUM_THREADS; j++) begin
        if (rank[j] < rank[t] && eligible[j]) begin
          one_ahead  = none_ahead;
          none_ahead = 1'b0;
        end
      end
      is_first[t] = eligible[t] && none_ahead;
      is_second[t] = eligible[t] && one_ahead;
      first = first | ({TID_W{is_first[t]}} & tid_t'(t));
    end
    first_valid = |is_first;
  end

  // COMMIT TAKE
  // A commit stops after the second store of the cycle, counted over both
  // threads. The entries a thread may commit form a prefix of its window,
  // kept as a thermometer for each number of stores still allowed. The
  // second thread's limit is worked out for every thread that could be
  // first, beside the pick, and its six slots are a bit-reversed mask of the
  // first thread's prefix, so no take passes through an adder before the
  // pointer muxes.
  prefix_t [NUM_THREADS-1:0][STORES_PER_CYCLE:0] ready_prefix;
  logic    [NUM_THREADS-1:0]                     one_store;  // first store ready
  logic    [NUM_THREADS-1:0]                     two_stores;  // second store ready
  prefix_t [NUM_THREADS-1:0][   NUM_THREADS-1:0] second_limit;  // by first thread
  prefix_t [NUM_THREADS-1:0]                     as_second;  // prefix if picked second
  prefix_t [NUM_THREADS-1:0]                     take_prefix;
  logic    [NUM_THREADS-1:0][           WIDTH:0] take_hot;
  take_t   [NUM_THREADS-1:0]                     take;
  prefix_t                                       first_prefix;
  prefix_t                                       second_prefix;
  logic    [        WIDTH:0]                     first_hot;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a <= STORES_PER_CYCLE; a++) begin
        ready_prefix[t][a] = win_ready[t] & gates_q[t].gate[a];
      end
      one_store[t]  = |(win_ready[t] & gates_q[t].first);
      two_stores[t] = |(win_ready[t] & gates_q[t].second);
    end

    for (int f = 0; f < NUM_THREADS; f++) begin
      prefix_t room;  // slots left after the first thread
      for (int k = 0; k < WIDTH; k++) begin
        room[k] = !ready_prefix[f][STORES_PER_CYCLE][WIDTH-1-k];
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (two_stores[f]) begin
          second_limit[f][t] = '0;
        end else if (one_store[f]) begin
          second_limit[f][t] = ready_prefix[t][1] & room;
        end else begin
          second_limit[f][t] = ready_prefix[t][2] & room;
        end
      end
    end

    first_prefix = '0;
    second_prefix = '0;
    first_hot = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      as_second[t] = '0;
      for (int f = 0; f < NUM_THREADS; f++) begin
        as_second[t] = as_second[t] | ({WIDTH{is_first[f]}} & second_limit[f][t]);
      end
      take_prefix[t] = ({WIDTH{is_first[t]}} & ready_prefix[t][STORES_PER_CYCLE])
                       | ({WIDTH{is_second[t]}} & as_second[t]);

      take[t] = '0;
      for (int n = 0; n <= WIDTH; n++) begin
        take_hot[t][n] = (n == 0 || take_prefix[t][n-1]) && (n == WIDTH || !take_prefix[t][n]);
        take[t] = take[t] | ({TAKE_W{take_hot[t][n]}} & take_t'(n));
      end

      first_prefix  = first_prefix | ({WIDTH{is_first[t]}} & take_prefix[t]);
      second_prefix = second_prefix | ({WIDTH{is_second[t]}} & take_prefix[t]);
      first_hot     = first_hot | ({(WIDTH + 1) {is_first[t]}} & take_hot[t]);
    end
  end

  // Class counts of every prefix of each window, selected by the takes
  take_t        [NUM_THREADS-1:0][WIDTH:0] int_prefix;
  take_t        [NUM_THREADS-1:0][WIDTH:0] fp_prefix;
  take_t        [NUM_THREADS-1:0][WIDTH:0] load_prefix;
  store_count_t [NUM_THREADS-1:0][WIDTH:0] store_prefix;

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
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit.count[t] = take[t];
      commit.int_count[t] = '0;
      commit.fp_count[t] = '0;
      commit.load_count[t] = '0;
      commit.store_count[t] = '0;
      for (int n = 1; n <= WIDTH; n++) begin
        commit.int_count[t] = commit.int_count[t] | ({TAKE_W{take_hot[t][n]}} & int_prefix[t][n]);
        commit.fp_count[t] = commit.fp_count[t] | ({TAKE_W{take_hot[t][n]}} & fp_prefix[t][n]);
        commit.load_count[t] = commit.load_count[t] | ({TAKE_W{take_hot[t][n]}} & load_prefix[t][n]);
        commit.store_count[t] = commit.store_count[t] | ({2{take_hot[t][n]}} & store_prefix[t][n]);
      end
    end
  end

  // COMMIT PORT AND STORE RELEASES
  commit_t [WIDTH-1:0] cm;
  prefix_t [NUM_THREADS-1:0] first_limit;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      first_limit[t] = ready_prefix[t][STORES_PER_CYCLE];
    end
  end

  kv_rob_report u_report (
      .clk(clk),
      .rst_n(rst_n),
      .is_first(is_first),
      .is_second(is_second),
      .first_prefix(first_prefix),
      .first_hot(first_hot),
      .second_prefix(second_prefix),
      .first_limit(first_limit),
      .second_limit(second_limit),
      .win_id(win_id),
      .win_store(win_store),
      .win_sq(win_sq),
      .view(view),
      .cm(cm),
      .old_tag(commit.old_tag),
      .cm_report(cm_report),
      .st_release(st_release)
  );

  assign commit.cm = cm;

  // HEAD REPORT
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit.head_exc[t] = head_exc_q[t];
      commit.head_refetch[t] = head_refetch_q[t];
      commit.head_irq[t] = head_open_q[t];
      commit.head_cause[t] = {CAUSE_W{head_exc_q[t]}} & record_cause[t];
      commit.head_tval[t] = {$bits(xdata_t) {head_exc_q[t]}} & record_tval[t];
      commit.head_pc[t] = head_pc_q[t];
      commit.head_rob[t] = win_q[t][0];
    end
  end

  // POINTER UPDATE
  rob_id_t [NUM_THREADS-1:0]            head_d;
  rob_id_t [NUM_THREADS-1:0][AHEAD-1:0] win_d;
  flags_t  [NUM_THREADS-1:0][WIDTH-1:0] flag_d;
  row_t    [NUM_THREADS-1:0][BANKS-1:0] row_d;
  logic    [NUM_THREADS-1:0]            head_pending_d;
  logic    [NUM_THREADS-1:0][ XLEN-1:0] head_pc_d;
  gates_t  [NUM_THREADS-1:0]            gates_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_id_t next_head;
      row_t    row_mask;
      row_t    base_row;
      next_head = '0;
      win_d[t] = '0;
      flag_d[t] = '0;
      row_d[t] = '0;
      head_pending_d[t] = 1'b0;
      head_pc_d[t] = '0;
      gates_d[t] = '0;
      row_mask = part_mask[ROB_IDX_W-1:BANK_W];
      base_row = part_base[t][ROB_IDX_W-1:BANK_W];
      for (int n = 0; n <= WIDTH; n++) begin
        row_t  row;
        row_t  next_row;
        bank_t bank;
        row = ahead[t][n][ROB_IDX_W-1:BANK_W];
        bank = ahead[t][n][BANK_W-1:0];
        next_row = base_row | ((row + row_t'(1)) & row_mask);
        if (take_hot[t][n]) begin
          next_head = next_head | ahead[t][n];
          win_d[t] = win_d[t] | ahead[t][n+:AHEAD];
          flag_d[t] = flag_d[t] | flag_next[t][n+:WIDTH];
          head_pending_d[t] = head_pending_d[t] | pending_next[t][n];
          head_pc_d[t] = head_pc_d[t] | pc_next[t][n];
          gates_d[t] = gates_d[t] | store_gates(flag_next[t][n+:WIDTH]);
          for (int b = 0; b < BANKS; b++) begin
            row_d[t][b] = row_d[t][b] | ((bank_t'(b) >= bank) ? row : next_row);
          end
        end
      end
      head_d[t] = {next_head[ROB_IDX_W], next_head[ROB_IDX_W-1:0] & part_mask};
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
        for (int k = 0; k < AHEAD; k++) begin
          win_q[t][k] <= {1'b0, RESET_PART.rob_base[t][ROB_IDX_W-1:0] | ROB_IDX_W'(k)};
        end
        for (int b = 0; b < BANKS; b++) begin
          row_q[t][b] <= RESET_PART.rob_base[t][ROB_IDX_W-1:BANK_W];
        end
      end
      flag_q  <= '0;
      gates_q <= '0;
    end else begin
      win_q   <= win_d;
      flag_q  <= flag_d;
      gates_q <= gates_d;
      row_q   <= row_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_exc_q <= '0;
      head_refetch_q <= '0;
      head_open_q <= '0;
      head_pc_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic exc;
        logic refetch;
        exc = flag_d[t][0].valid && flag_d[t][0].done && flag_d[t][0].fault && !flag_d[t][0].viol;
        refetch = flag_d[t][0].valid && flag_d[t][0].viol;
        head_exc_q[t] <= exc;
        head_refetch_q[t] <= refetch;
        head_open_q[t] <= flag_d[t][0].valid && !exc && !refetch && !head_pending_d[t];
        head_pc_q[t] <= flag_d[t][0].valid ? head_pc_d[t] : '0;
      end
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
  // Store releases are counted from the output registers and drains from
  // flops. Idle compares the next value of the count, so it still sees the
  // events of the last cycle, and leaves through a register. The lag is
  // safe because a drained engine dispatches nothing, so idle only stays.
  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  store_count_t [NUM_THREADS-1:0] drained_q;
  store_count_t                   released;
  outstanding_t                   outstanding_q;
  outstanding_t                   outstanding_d;

  always_comb begin
    released = '0;
    for (int j = 0; j < NUM_STORE_RELEASE; j++) begin
      released = released + store_count_t'(st_release[j].valid);
    end
    outstanding_d = outstanding_q + outstanding_t'(released);
    for (int t = 0; t < NUM_THREADS; t++) begin
      outstanding_d = outstanding_d - outstanding_t'(drained_q[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_q <= '0;
      outstanding_q <= '0;
    end else begin
      drained_q <= wbus.st_drained;
      outstanding_q <= outstanding_d;
    end
  end

  logic idle_d;
  logic idle_q;

  always_comb begin
    idle_d = outstanding_d == '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (occupancy[t] != '0) begin
        idle_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= idle_d;
    end
  end

  assign idle = idle_q;

endmodule
