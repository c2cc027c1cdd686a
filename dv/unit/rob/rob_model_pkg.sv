package rob_model_pkg;
  import kv_pkg::*;

  localparam int unsigned STORE_LIMIT = 2;

  typedef enum int {
    STOP_NONE,
    STOP_EMPTY,
    STOP_NOT_DONE,
    STOP_FAULT,
    STOP_VIOL,
    STOP_STORE,
    STOP_MISPREDICT,
    STOP_WIDTH
  } stop_e;

  typedef struct {
    rob_id_t            id;
    rn_slot_t           slot;
    bit                 done;
    bit                 fault;
    bit                 mispredict;
    bit                 viol;
    bit                 pending;     // exception reported, not yet marked
    logic [CAUSE_W-1:0] cause;
    xdata_t             tval;
    bit                 sent;        // the testbench has completed it
  } entry_t;

  // Inputs of one cycle, as driven on the unit's ports.
  typedef struct {
    kill_t [NUM_THREADS-1:0]     kill;
    tmask_t                      irq;
    tmask_t                      active;
    logic                        repartition;
    rn_slot_t [WIDTH-1:0]        slot;
    wb_t [NUM_WB-1:0]            wb;
    st_done_t                    st_done;
    order_viol_t                 order_viol;
    logic [NUM_THREADS-1:0][1:0] st_drained;
  } cycle_in_t;

  // Expected outputs of one cycle.
  typedef struct {
    commit_t [WIDTH-1:0]                 cm;
    ptag_t [WIDTH-1:0]                   old_tag;
    logic [NUM_THREADS-1:0][TAKE_W-1:0]  count;
    logic [NUM_THREADS-1:0][TAKE_W-1:0]  int_count;
    logic [NUM_THREADS-1:0][TAKE_W-1:0]  fp_count;
    logic [NUM_THREADS-1:0][TAKE_W-1:0]  load_count;
    logic [NUM_THREADS-1:0][1:0]         store_count;
    logic [NUM_THREADS-1:0]              head_exc;
    logic [NUM_THREADS-1:0]              head_refetch;
    logic [NUM_THREADS-1:0]              head_irq;  // offer with last cycle's request, stops commit
    logic [NUM_THREADS-1:0]              head_open;  // head can take an interrupt
    logic [NUM_THREADS-1:0]              irq_taken;  // by the flush controller
    logic [NUM_THREADS-1:0][CAUSE_W-1:0] head_cause;
    xdata_t [NUM_THREADS-1:0]            head_tval;
    logic [NUM_THREADS-1:0][XLEN-1:0]    head_pc;
    st_release_t [NUM_STORE_RELEASE-1:0] st_release;
    logic                                idle;
  } cycle_out_t;

  class rob_model;
    entry_t q[NUM_THREADS][$];
    rob_id_t tail[NUM_THREADS];
    rob_id_t head[NUM_THREADS];
    int rr;
    int released[NUM_THREADS];  // stores released and not drained
    mode_e mode;
    tmask_t irq_seen;  // request and active mask of the last cycle
    tmask_t restore;  // restore cycle, from the events of the last cycle

    // Events seen, for the tests' coverage checks
    int cov_six;
    int cov_two_threads;
    int cov_stop[8];  // by stop_e, with micro-ops committed ahead
    int cov_store_cross;
    int cov_restore_block;
    int cov_irq_block;
    int cov_head_exc;
    int cov_head_refetch;
    int cov_head_irq;
    int cov_irq_pending;  // interrupt held by an exception in the event flops
    int cov_mispredict_done_behind;

    function new();
      mode = MODE_SMT1;
      reset();
      clear_coverage();
    endfunction

    function void clear_coverage();
      cov_six = 0;
      cov_two_threads = 0;
      foreach (cov_stop[i]) cov_stop[i] = 0;
      cov_store_cross = 0;
      cov_restore_block = 0;
      cov_irq_block = 0;
      cov_head_exc = 0;
      cov_head_refetch = 0;
      cov_head_irq = 0;
      cov_irq_pending = 0;
      cov_mispredict_done_behind = 0;
    endfunction

    // PARTITION
    function int size();
      case (mode)
        MODE_SMT1: return ROB_ENTRIES;
        MODE_SMT2: return ROB_ENTRIES / 2;
        default:   return ROB_ENTRIES / 4;
      endcase
    endfunction

    function int base(int t);
      return t * size();
    endfunction

    function rob_id_t advance(int t, rob_id_t id, int amount);
      int      index;
      logic    wrap;
      rob_id_t result;
      index = int'(id[ROB_IDX_W-1:0]) - base(t) + amount;
      wrap  = id[ROB_IDX_W];
      while (index >= size()) begin
        index -= size();
        wrap = !wrap;
      end
      result[ROB_IDX_W] = wrap;
      result[ROB_IDX_W-1:0] = ROB_IDX_W'(base(t) + index);
      return result;
    endfunction

    function void reset();
      for (int t = 0; t < NUM_THREADS; t++) begin
        q[t].delete();
        released[t] = 0;
      end
      repoint();
      rr = 0;
      irq_seen = '0;
      restore = '0;
    endfunction

    function void repoint();
      for (int t = 0; t < NUM_THREADS; t++) begin
        tail[t] = '0;
        head[t] = '0;
        if (base(t) < ROB_ENTRIES) begin
          tail[t][ROB_IDX_W-1:0] = ROB_IDX_W'(base(t));
          head[t][ROB_IDX_W-1:0] = ROB_IDX_W'(base(t));
        end
      end
    endfunction

    function int free_space(int t);
      return size() - q[t].size();
    endfunction

    function bit empty();
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (q[t].size() != 0 || released[t] != 0) return 0;
      end
      return 1;
    endfunction

    function int find(int t, rob_id_t id);
      for (int k = 0; k < q[t].size(); k++) begin
        if (q[t][k].id == id) return k;
      end
      return -1;
    endfunction

    function bit younger(rob_id_t a, rob_id_t b);
      if (a[ROB_IDX_W] == b[ROB_IDX_W]) return a[ROB_IDX_W-1:0] > b[ROB_IDX_W-1:0];
      return a[ROB_IDX_W-1:0] < b[ROB_IDX_W-1:0];
    endfunction

    function bit killed(kill_t kill, rob_id_t id);
      return kill.valid && (kill.all || younger(id, kill.rob));
    endfunction

    static function bit is_store(rn_slot_t slot);
      return slot.uop.uclass == UC_STORE && !slot.uop.exc_valid;
    endfunction

    static function bit is_load(rn_slot_t slot);
      return slot.uop.uclass == UC_LOAD && !slot.uop.exc_valid;
    endfunction

    // Length of the prefix of thread t that can commit when `prior` stores
    // of the cycle have already committed.
    function int prefix(int t, int prior, output int stores, output stop_e stop);
      int n;
      n = 0;
      stores = 0;
      stop = STOP_WIDTH;
      for (int k = 0; k < WIDTH; k++) begin
        entry_t e;
        if (k >= q[t].size()) begin
          stop = STOP_EMPTY;
          break;
        end
        e = q[t][k];
        if (!e.done) begin
          stop = STOP_NOT_DONE;
          break;
        end
        if (e.fault) begin
          stop = STOP_FAULT;
          break;
        end
        if (e.viol) begin
          stop = STOP_VIOL;
          break;
        end
        if (stores + prior >= STORE_LIMIT) begin
          stop = STOP_STORE;
          break;
        end
        n++;
        if (is_store(e.slot)) stores++;
        if (e.mispredict) begin
          stop = STOP_MISPREDICT;
          break;
        end
      end
      return n;
    endfunction

    // EXPECTED OUTPUTS
    function void evaluate(input cycle_in_t in, output cycle_out_t out);
      bit    eligible[NUM_THREADS];
      int    first;
      int    second;
      int    first_take;
      int    first_stores;
      int    second_take;
      int    second_stores;
      int    slot;
      int    releases;
      stop_e stop;

      out = '{default: '0};

      for (int t = 0; t < NUM_THREADS; t++) begin
        if (q[t].size() != 0) begin
          entry_t h;
          h = q[t][0];
          out.head_refetch[t] = h.viol;
          out.head_exc[t] = h.done && h.fault && !h.viol;
          out.head_open[t] = !out.head_exc[t] && !out.head_refetch[t] && !h.pending;
          out.head_irq[t] = irq_seen[t] && out.head_open[t];
          out.irq_taken[t] = out.head_irq[t] && in.irq[t] && in.active[t];
          if (irq_seen[t] && !out.head_exc[t] && !out.head_refetch[t] && h.pending)
            cov_irq_pending++;
          if (out.head_exc[t]) begin
            out.head_cause[t] = h.cause;
            out.head_tval[t]  = h.tval;
          end
        end
        if (q[t].size() != 0) out.head_pc[t] = q[t][0].slot.uop.pc;
        cov_head_exc += out.head_exc[t];
        cov_head_refetch += out.head_refetch[t];
        cov_head_irq += out.irq_taken[t];
      end

      for (int t = 0; t < NUM_THREADS; t++) begin
        int s;
        eligible[t] = !restore[t] && !out.head_irq[t] && prefix(t, 0, s, stop) > 0;
        if (restore[t] && prefix(t, 0, s, stop) > 0) cov_restore_block++;
        if (out.head_irq[t] && prefix(t, 0, s, stop) > 0) cov_irq_block++;
      end

      first  = -1;
      second = -1;
      for (int offset = 0; offset < NUM_THREADS; offset++) begin
        int t;
        t = (rr + offset) % NUM_THREADS;
        if (eligible[t]) begin
          if (first < 0) first = t;
          else if (second < 0) second = t;
        end
      end

      first_take = 0;
      first_stores = 0;
      second_take = 0;
      second_stores = 0;
      slot = 0;
      if (first >= 0) begin
        first_take = prefix(first, 0, first_stores, stop);
        note_stop(first, first_take, stop);
        for (int k = 0; k < first_take; k++) put(out, slot++, first, q[first][k]);
      end
      if (second >= 0) begin
        second_take = prefix(second, first_stores, second_stores, stop);
        if (second_take > WIDTH - first_take) begin
          second_take = WIDTH - first_take;
        end else begin
          note_stop(second, second_take, stop);
          if (stop == STOP_STORE && first_stores > 0) cov_store_cross++;
        end
        for (int k = 0; k < second_take; k++) put(out, slot++, second, q[second][k]);
      end
      if (slot == WIDTH) cov_six++;
      if (first_take > 0 && second_take > 0) cov_two_threads++;

      releases = 0;
      for (int i = 0; i < WIDTH; i++) begin
        if (out.cm[i].valid && out.cm[i].is_store && releases < NUM_STORE_RELEASE) begin
          out.st_release[releases].valid = 1'b1;
          out.st_release[releases].tid   = out.cm[i].tid;
          out.st_release[releases].rob   = out.cm[i].rob;
          out.st_release[releases].sq_id = out.cm[i].sq_id;
          releases++;
        end
      end

      out.idle = empty();
    endfunction

    function void note_stop(int t, int n, stop_e stop);
      if (n > 0) cov_stop[stop]++;
      if (n > 0 && stop == STOP_MISPREDICT && q[t].size() > n && q[t][n].done) begin
        cov_mispredict_done_behind++;
      end
    endfunction

    function void put(inout cycle_out_t out, input int i, input int t, input entry_t e);
      out.cm[i].valid = 1'b1;
      out.cm[i].tid = tid_t'(t);
      out.cm[i].rob = e.id;
      out.cm[i].pc = e.slot.uop.pc;
      out.cm[i].dst_valid = e.slot.uop.dst.valid;
      out.cm[i].dst_class = e.slot.uop.dst.rclass;
      out.cm[i].dst_areg = e.slot.uop.dst.areg;
      out.cm[i].dst_tag = e.slot.pdst;
      out.cm[i].is_load = is_load(e.slot);
      out.cm[i].is_store = is_store(e.slot);
      out.cm[i].lq_id = e.slot.lq_id;
      out.cm[i].sq_id = e.slot.sq_id;
      out.old_tag[i] = e.slot.pdst_old;
      out.count[t]++;
      if (e.slot.uop.dst.valid && e.slot.uop.dst.rclass == RC_INT) out.int_count[t]++;
      if (e.slot.uop.dst.valid && e.slot.uop.dst.rclass == RC_FP) out.fp_count[t]++;
      if (is_load(e.slot)) out.load_count[t]++;
      if (is_store(e.slot)) out.store_count[t]++;
    endfunction

    // STATE UPDATE AT THE END OF THE CYCLE
    function void update(input cycle_in_t in, input cycle_out_t out);
      irq_seen = in.irq & in.active;

      // The next cycle is a restore cycle when the flush controller's rule
      // kills the thread in it: a head event outside a restore cycle, or a
      // mispredict that this cycle's kill leaves.
      for (int t = 0; t < NUM_THREADS; t++) begin
        bit head_event;
        bit branch_event;
        head_event = !in.kill[t].valid
                     && (out.head_exc[t] || out.head_refetch[t] || (out.head_irq[t] && in.irq[t]));
        branch_event = 0;
        for (int b = 0; b < NUM_WB; b++) begin
          if ((b == WB_P0 || b == WB_P2) && in.wb[b].valid && in.wb[b].br_valid
              && in.wb[b].br_mispredict && in.wb[b].tid == tid_t'(t)
              && !killed(in.kill[t], in.wb[b].rob)) begin
            branch_event = 1;
          end
        end
        restore[t] = in.active[t] && (head_event || branch_event);
      end

      // commits
      for (int i = 0; i < WIDTH; i++) begin
        if (out.cm[i].valid) begin
          int t;
          t = int'(out.cm[i].tid);
          void'(q[t].pop_front());
          head[t] = advance(t, head[t], 1);
          if (out.cm[i].is_store) released[t]++;
        end
      end
      if (out.cm[0].valid) rr = (int'(out.cm[0].tid) + 1) % NUM_THREADS;

      // kills
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (in.kill[t].valid) begin
          while (q[t].size() != 0 && killed(in.kill[t], q[t][$].id)) void'(q[t].pop_back());
          tail[t] = in.kill[t].all ? head[t] : advance(t, in.kill[t].rob, 1);
        end
      end

      // exceptions reported last cycle mark their entries now
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < q[t].size(); k++) begin
          if (q[t][k].pending) begin
            q[t][k].pending = 0;
            q[t][k].done = 1;
            q[t][k].fault = 1;
          end
        end
      end

      // completions of this cycle
      for (int b = 0; b < NUM_WB; b++) begin
        if (in.wb[b].valid) begin
          complete(int'(in.wb[b].tid), in.wb[b].rob, in.wb[b].exc_valid, in.wb[b].exc_cause,
                   in.wb[b].exc_tval,
                   (b == WB_P0 || b == WB_P2) && in.wb[b].br_valid && in.wb[b].br_mispredict);
        end
      end
      if (in.st_done.valid) begin
        complete(int'(in.st_done.tid), in.st_done.rob, in.st_done.exc_valid, in.st_done.exc_cause,
                 in.st_done.exc_tval, 0);
      end
      if (in.order_viol.valid) begin
        int k;
        k = find(int'(in.order_viol.tid), in.order_viol.rob);
        if (k >= 0) q[in.order_viol.tid][k].viol = 1;
      end

      // dispatch
      for (int i = 0; i < WIDTH; i++) begin
        rn_slot_t s;
        s = in.slot[i];
        if (s.valid && !in.kill[s.tid].valid) begin
          entry_t e;
          e = '{default: '0};
          e.id = s.rob;
          e.slot = s;
          e.done = s.uop.exc_valid || s.uop.uclass == UC_NONE;
          e.fault = s.uop.exc_valid;
          e.cause = s.uop.exc_cause;
          // Fetch faults and EBREAK report the PC, the other front-end causes zero.
          if (s.uop.exc_valid && s.uop.exc_cause inside {6'd0, 6'd1, 6'd3, 6'd12}) begin
            e.tval = xdata_t'(s.uop.pc);
          end
          e.sent = e.done;
          q[s.tid].push_back(e);
          tail[s.tid] = advance(int'(s.tid), tail[s.tid], 1);
        end
      end

      // drains
      for (int t = 0; t < NUM_THREADS; t++) begin
        released[t] -= int'(in.st_drained[t]);
      end
    endfunction

    // A completion of an entry killed in this cycle finds nothing, since
    // the kill was applied first.
    function void complete(int t, rob_id_t id, bit exc, logic [CAUSE_W-1:0] cause, xdata_t tval,
                           bit mispredict);
      int k;
      k = find(t, id);
      if (k < 0) return;
      if (mispredict) q[t][k].mispredict = 1;
      if (exc) begin
        q[t][k].pending = 1;
        q[t][k].cause = cause;
        q[t][k].tval = tval;
      end else begin
        q[t][k].done = 1;
      end
    endfunction

  endclass

endpackage
