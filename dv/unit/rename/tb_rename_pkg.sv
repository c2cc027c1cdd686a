// Transaction-level model of the rename map, its checkpoints and its free pool.
package tb_rename_pkg;
  import kv_pkg::*;

  localparam int NUM_CLASSES = 2;
  localparam int INT_CLASS = int'(RC_INT);
  localparam int FP_CLASS = int'(RC_FP);
  localparam int MAX_PREGS = (INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS;
  localparam int ROB_SIZE = ROB_ENTRIES / NUM_THREADS;  // one queue per thread
  localparam int LQ_SIZE = LQ_IDS / NUM_THREADS;
  localparam int SQ_SIZE = SQ_IDS / NUM_THREADS;
  localparam int NO_OWNER = -1;

  function automatic int class_regs(int cls);
    return (cls == int'(RC_INT)) ? INT_PREGS : FP_PREGS;
  endfunction

  // Micro-op between its RN1 cycle and commit
  typedef struct {
    int      seq;
    rob_id_t rob;
    bit      has_dst;
    int      dst_class;
    int      dst_areg;
    int      new_tag;
    int      old_tag;
    bit      holds_ckpt;
    int      ckpt;
    bit      resolved;
    int      ready_cycle;  // first cycle it may resolve or commit
  } inflight_t;

  // Map write of one slot in RN2
  typedef struct {
    int tid;
    int cls;
    int areg;
    int new_tag;
    int old_tag;
  } map_write_t;

  class rename_model;

    // SPECULATIVE AND COMMITTED MAPS
    int spec_map[NUM_CLASSES][NUM_THREADS][ARCH_REGS];
    int committed_map[NUM_CLASSES][NUM_THREADS][ARCH_REGS];

    // CHECKPOINTS
    int ckpt_map[CHECKPOINTS][NUM_CLASSES][ARCH_REGS];
    int ckpt_tid[CHECKPOINTS];
    bit ckpt_live[CHECKPOINTS];
    int ckpt_free[$];

    // FREE POOL
    int pool[NUM_CLASSES][$];
    int take_count[NUM_CLASSES];  // tags taken in the current cycle
    int freed[NUM_CLASSES][$];  // tags returned in the current cycle

    // IN-FLIGHT MICRO-OPS
    inflight_t rob_q[NUM_THREADS][$];
    int next_seq[NUM_THREADS];
    int committed_seq[NUM_THREADS];

    // MAP AS REGISTERED IN THE DESIGN
    bit map_valid[NUM_CLASSES][MAX_PREGS];
    int map_owner[NUM_CLASSES][MAX_PREGS];
    int map_name[NUM_CLASSES][MAX_PREGS];
    map_write_t rn2_writes[$];  // group now in RN2
    map_write_t rn1_writes[$];  // group now in RN1
    bit restore_mask[NUM_CLASSES][MAX_PREGS];
    bit restore_value[NUM_CLASSES][MAX_PREGS];
    int killed_threads[$];

    // STATISTICS
    int stat_restore_beaten;  // restore bit under an allocation of another thread

    function new();
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pool[c].delete();
        freed[c].delete();
        take_count[c] = 0;
        for (int p = 0; p < MAX_PREGS; p++) begin
          map_valid[c][p] = 1'b0;
          map_owner[c][p] = NO_OWNER;
          map_name[c][p] = 0;
          restore_mask[c][p] = 1'b0;
          restore_value[c][p] = 1'b0;
        end
        for (int t = 0; t < NUM_THREADS; t++) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            spec_map[c][t][a] = t * ARCH_REGS + a;
            committed_map[c][t][a] = t * ARCH_REGS + a;
            map_valid[c][t*ARCH_REGS+a] = 1'b1;
            map_owner[c][t*ARCH_REGS+a] = t;
            map_name[c][t*ARCH_REGS+a] = a;
          end
        end
        for (int p = NUM_THREADS * ARCH_REGS; p < class_regs(c); p++) begin
          pool[c].push_back(p);
        end
      end
      ckpt_free.delete();
      for (int k = 0; k < CHECKPOINTS; k++) begin
        ckpt_live[k] = 1'b0;
        ckpt_tid[k]  = 0;
        ckpt_free.push_back(k);
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        rob_q[t].delete();
        next_seq[t] = 0;
        committed_seq[t] = 0;
      end
      rn2_writes.delete();
      rn1_writes.delete();
      killed_threads.delete();
    endfunction

    // IDS
    function rob_id_t rob_of(int tid, int seq);
      int index;
      int wrap;
      index = tid * ROB_SIZE + (seq % ROB_SIZE);
      wrap  = (seq / ROB_SIZE) % 2;
      return rob_id_t'((wrap << ROB_IDX_W) | index);
    endfunction

    function int prepick_count(int cls);
      return (pool[cls].size() < PREPICK_DEPTH) ? pool[cls].size() : PREPICK_DEPTH;
    endfunction

    function int rob_room(int tid);
      return ROB_SIZE - rob_q[tid].size();
    endfunction

    // RECOVERY
    // Restore masks are taken from the registered owners before the kill
    // changes anything, as the checkpoint store would drive them.
    function void kill(int tid, bit all, int branch_seq);
      int source[NUM_CLASSES][ARCH_REGS];
      int branch_ckpt;
      inflight_t keep_q[$];

      branch_ckpt = -1;
      for (int n = 0; n < rob_q[tid].size(); n++) begin
        if (!all && rob_q[tid][n].seq == branch_seq) begin
          branch_ckpt = rob_q[tid][n].ckpt;
        end
      end
      if (!all && branch_ckpt < 0) begin
        $fatal(1, "model: no checkpoint for thread %0d branch %0d", tid, branch_seq);
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          source[c][a] = all ? committed_map[c][tid][a] : ckpt_map[branch_ckpt][c][a];
        end
        for (int p = 0; p < class_regs(c); p++) begin
          if (map_owner[c][p] == tid) begin
            restore_mask[c][p]  = 1'b1;
            restore_value[c][p] = 1'b0;
            for (int a = 0; a < ARCH_REGS; a++) begin
              if (source[c][a] == p) begin
                restore_value[c][p] = 1'b1;
              end
            end
          end
        end
        for (int a = 0; a < ARCH_REGS; a++) begin
          spec_map[c][tid][a] = source[c][a];
        end
      end

      for (int n = 0; n < rob_q[tid].size(); n++) begin
        if (all || rob_q[tid][n].seq > branch_seq) begin
          if (rob_q[tid][n].has_dst) begin
            freed[rob_q[tid][n].dst_class].push_back(rob_q[tid][n].new_tag);
          end
          // A resolved branch no longer owns its checkpoint id.
          if (rob_q[tid][n].holds_ckpt && !rob_q[tid][n].resolved) begin
            release_ckpt(rob_q[tid][n].ckpt);
          end
        end else begin
          if (rob_q[tid][n].seq == branch_seq) begin
            rob_q[tid][n].resolved = 1'b1;
            release_ckpt(rob_q[tid][n].ckpt);
          end
          keep_q.push_back(rob_q[tid][n]);
        end
      end
      rob_q[tid] = keep_q;
      next_seq[tid] = all ? committed_seq[tid] : branch_seq + 1;

      for (int w = rn2_writes.size() - 1; w >= 0; w--) begin
        if (rn2_writes[w].tid == tid) begin
          rn2_writes.delete(w);
        end
      end
      killed_threads.push_back(tid);
    endfunction

    function void release_ckpt(int k);
      if (ckpt_live[k]) begin
        ckpt_live[k] = 1'b0;
        ckpt_free.push_back(k);
      end
    endfunction

    // RN1
    // Renames one surviving slot against the speculative map and returns the
    // expected tags. Tags come from the head of the pool in slot order.
    function void rename_slot(input ts_slot_t slot, input rob_id_t rob, input lq_id_t lq_id,
                              input sq_id_t sq_id, input int cycle, output rn_slot_t result);
      int tid;
      uop_t uop;
      inflight_t entry;
      areg_ref_t refs[NUM_SRCS];
      ptag_t tags[NUM_SRCS];
      bit no_regs;

      tid = int'(slot.tid);
      uop = slot.uop;
      no_regs = uop.exc_valid || (uop.uclass == UC_NONE);
      refs[0] = uop.src1;
      refs[1] = uop.src2;
      refs[2] = uop.src3;
      for (int s = 0; s < NUM_SRCS; s++) begin
        int cls;
        int areg;
        cls = int'(refs[s].rclass);
        areg = int'(refs[s].areg);
        refs[s].valid = refs[s].valid && !no_regs && !(cls == INT_CLASS && areg == 0);
        tags[s] = refs[s].valid ? ptag_t'(spec_map[cls][tid][areg]) : '0;
      end
      uop.src1 = refs[0];
      uop.src2 = refs[1];
      uop.src3 = refs[2];
      uop.dst.valid = uop.dst.valid && !no_regs && !(uop.dst.rclass == RC_INT && uop.dst.areg == 0);

      entry.seq = next_seq[tid];
      entry.rob = rob;
      entry.has_dst = uop.dst.valid;
      entry.dst_class = int'(uop.dst.rclass);
      entry.dst_areg = int'(uop.dst.areg);
      entry.new_tag = 0;
      entry.old_tag = 0;
      entry.holds_ckpt = slot.ckpt_valid;
      entry.ckpt = int'(slot.ckpt);
      entry.resolved = !slot.ckpt_valid;
      entry.ready_cycle = cycle + 3;
      next_seq[tid]++;

      result = '0;
      result.valid = 1'b1;
      result.tid = slot.tid;
      result.uop = uop;
      result.rob = rob;
      result.lq_id = lq_id;
      result.sq_id = sq_id;
      result.iq = slot.iq;
      result.ckpt_valid = slot.ckpt_valid;
      result.ckpt = slot.ckpt;
      result.psrc1 = tags[0];
      result.psrc2 = tags[1];
      result.psrc3 = tags[2];

      if (entry.has_dst) begin
        map_write_t write;
        int c;
        c = entry.dst_class;
        if (take_count[c] >= prepick_count(c)) begin
          $fatal(1, "model: class %0d has no pre-picked tag left", c);
        end
        entry.new_tag = pool[c][take_count[c]];
        take_count[c]++;
        entry.old_tag = spec_map[c][tid][entry.dst_areg];
        spec_map[c][tid][entry.dst_areg] = entry.new_tag;
        result.pdst = ptag_t'(entry.new_tag);
        result.pdst_old = ptag_t'(entry.old_tag);
        write.tid = tid;
        write.cls = c;
        write.areg = entry.dst_areg;
        write.new_tag = entry.new_tag;
        write.old_tag = entry.old_tag;
        rn1_writes.push_back(write);
      end

      if (slot.ckpt_valid) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            ckpt_map[entry.ckpt][c][a] = spec_map[c][tid][a];
          end
        end
        ckpt_tid[entry.ckpt]  = tid;
        ckpt_live[entry.ckpt] = 1'b1;
      end

      rob_q[tid].push_back(entry);
    endfunction

    // Reserves a free checkpoint, as thread select does in TS.
    function int take_ckpt();
      if (ckpt_free.size() == 0) begin
        return -1;
      end
      return ckpt_free.pop_front();
    endfunction

    // CORRECT RESOLUTION
    function void resolve(int tid, int n);
      rob_q[tid][n].resolved = 1'b1;
      release_ckpt(rob_q[tid][n].ckpt);
    endfunction

    // COMMIT
    function int commit(int tid, int limit, int cycle);
      int done;
      done = 0;
      while (done < limit && rob_q[tid].size() > 0
             && rob_q[tid][0].ready_cycle <= cycle && rob_q[tid][0].resolved) begin
        inflight_t head;
        head = rob_q[tid].pop_front();
        if (head.has_dst) begin
          committed_map[head.dst_class][tid][head.dst_areg] = head.new_tag;
          freed[head.dst_class].push_back(head.old_tag);
        end
        committed_seq[tid] = head.seq + 1;
        done++;
      end
      return done;
    endfunction

    // END OF CYCLE
    // The registered map takes the restore first, then the RN2 sets, then
    // the RN2 clears.
    function void clock_edge(bit shuffle);
      bit in_kill[NUM_THREADS];
      for (int t = 0; t < NUM_THREADS; t++) begin
        in_kill[t] = 1'b0;
      end
      foreach (killed_threads[k]) begin
        in_kill[killed_threads[k]] = 1'b1;
      end

      foreach (rn2_writes[w]) begin
        if (restore_mask[rn2_writes[w].cls][rn2_writes[w].new_tag]) begin
          stat_restore_beaten++;
        end
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int p = 0; p < class_regs(c); p++) begin
          if (restore_mask[c][p]) begin
            map_valid[c][p] = restore_value[c][p];
          end
          restore_mask[c][p]  = 1'b0;
          restore_value[c][p] = 1'b0;
        end
      end
      foreach (rn2_writes[w]) begin
        map_valid[rn2_writes[w].cls][rn2_writes[w].new_tag] = 1'b1;
        map_owner[rn2_writes[w].cls][rn2_writes[w].new_tag] = rn2_writes[w].tid;
        map_name[rn2_writes[w].cls][rn2_writes[w].new_tag]  = rn2_writes[w].areg;
      end
      foreach (rn2_writes[w]) begin
        map_valid[rn2_writes[w].cls][rn2_writes[w].old_tag] = 1'b0;
      end
      rn2_writes = rn1_writes;
      rn1_writes.delete();
      killed_threads.delete();

      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int n = 0; n < take_count[c]; n++) begin
          void'(pool[c].pop_front());
        end
        take_count[c] = 0;
        for (int n = 0; n < freed[c].size(); n++) begin
          pool[c].push_back(freed[c][n]);
        end
        freed[c].delete();
        if (shuffle) begin
          for (int n = pool[c].size() - 1; n > 0; n--) begin
            int m;
            int held;
            m = $urandom_range(n, 0);
            held = pool[c][n];
            pool[c][n] = pool[c][m];
            pool[c][m] = held;
          end
        end
      end
    endfunction

    // PARTITION
    // Every register is exactly one of free, mapped or awaiting release.
    function int check_partition();
      int errors;
      int state  [MAX_PREGS];
      errors = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int p = 0; p < class_regs(c); p++) begin
          state[p] = 0;
        end
        for (int n = 0; n < pool[c].size(); n++) begin
          state[pool[c][n]] += 1;
        end
        for (int n = 0; n < freed[c].size(); n++) begin
          state[freed[c][n]] += 1;
        end
        for (int t = 0; t < NUM_THREADS; t++) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            state[spec_map[c][t][a]] += 1;
          end
          for (int n = 0; n < rob_q[t].size(); n++) begin
            if (rob_q[t][n].has_dst && rob_q[t][n].dst_class == c) begin
              state[rob_q[t][n].old_tag] += 1;
            end
          end
        end
        for (int p = 0; p < class_regs(c); p++) begin
          if (state[p] != 1) begin
            $error("class %0d register %0d is in %0d of free, mapped and awaiting release", c, p,
                   state[p]);
            errors++;
          end
        end
      end
      return errors;
    endfunction

  endclass

endpackage
