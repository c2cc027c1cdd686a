`timescale 1ns / 1ps

package tb_fe_pkg;
  import kv_pkg::*;
  import tb_isa_pkg::*;

  // Prediction of every offered micro-op, read back through fe_tag by the branch unit
  bit [63:0] predicted_next[NUM_THREADS][65536];
  longint predicted_seq[NUM_THREADS][65536];

  localparam int unsigned BUFFER_DEPTH = 12;

  // Cause of the faults that the testbench's execution units inject. The handler repairs the
  // fault and returns to the faulting instruction, which runs again.
  localparam logic [5:0] INJECT_CAUSE = 6'd24;

  // PORT VIEW
  // Everything seen at the engine's ports in one cycle.
  typedef struct {
    longint                               cycle;
    logic [NUM_THREADS-1:0][TAKE_W-1:0]   take;
    logic [NUM_THREADS-1:0][TAKE_W-1:0]   count;
    uop_t [NUM_THREADS-1:0][WIDTH-1:0]    uops;
    redirect_t [NUM_THREADS-1:0]          redirect;
    issue_t [NUM_ISSUE_PORTS-1:0]         iss;
    wb_t [NUM_WB-1:0]                     wb;
    ld_status_t [NUM_LOAD_PORTS-1:0]      ld_status;
    st_done_t                             st_done;
    kill_t [NUM_THREADS-1:0]              kill;
    commit_t [WIDTH-1:0]                  cm;
    st_release_t [NUM_STORE_RELEASE-1:0]  st_release;
    trap_t [NUM_THREADS-1:0]              trap;
  } port_view_t;

  typedef struct {
    uop_t   uop;
    longint seq;
    logic   correct;
  } fe_entry_t;

  typedef struct {
    longint      seq;
    logic [63:0] target;
  } resolution_t;

  // FRONT END OF ONE THREAD
  class fe_thread;
    int unsigned tid;
    tb_memory image;
    rv_model oracle;
    int unsigned mispredict_pct;
    int unsigned throttle_pct;
    logic irq_ok;
    logic resume;
    logic [63:0] vector;  // trap handler, folded into a return to the trapped or next pc
    logic hold_valid;  // offer nothing from hold_pc on
    logic [63:0] hold_pc;
    int unsigned offer_limit;  // most micro-ops offered a cycle

    logic running;
    fe_entry_t buffer[$];
    step_t uncommitted[$];
    longint uncommitted_seq[$];
    longint next_seq;
    logic diverged;
    longint diverge_seq;
    logic [63:0] wrong_pc;
    resolution_t last_resolutions[$];

    // Recovery measurement
    logic recovering;
    longint resolve_cycle;
    longint recoveries;
    longint recovery_sum;
    longint recovery_max;
    longint injected;
    longint stale_redirects;

    function new(input int unsigned thread, input tb_memory program_image,
                 input logic [63:0] entry, input int unsigned mispredict,
                 input int unsigned throttle);
      tid = thread;
      image = program_image;
      oracle = new(image, entry);
      mispredict_pct = mispredict;
      throttle_pct = throttle;
      irq_ok = 1'b0;
      resume = 1'b0;
      vector = '0;
      hold_valid = 1'b0;
      hold_pc = '0;
      offer_limit = WIDTH;
      recoveries = 0;
      recovery_sum = 0;
      recovery_max = 0;
      injected = 0;
      stale_redirects = 0;
      reset();
    endfunction

    function void reset();
      oracle.reset();
      running = 1'b1;
      buffer.delete();
      uncommitted.delete();
      uncommitted_seq.delete();
      last_resolutions.delete();
      next_seq = 0;
      diverged = 1'b0;
      recovering = 1'b0;
    endfunction

    // Static prediction on the wrong path
    function logic [63:0] static_next(input uop_t uop);
      op_e op;
      op = op_e'(uop.func[7:0]);
      if (uop.uclass != UC_BR || op == OP_JALR) return uop.pc + 64'd4;
      if (op == OP_JAL || uop.imm[31]) return uop.pc + sext32(uop.imm);
      return uop.pc + 64'd4;
    endfunction

    function void fill();
      fe_entry_t entry;
      step_t s;
      logic [63:0] next;
      logic [63:0] wrong;
      while (buffer.size() < BUFFER_DEPTH) begin
        entry.seq = next_seq;
        if (!diverged) begin
          s = oracle.step();
          uncommitted.push_back(s);
          uncommitted_seq.push_back(entry.seq);
          entry.uop = s.uop;
          entry.correct = 1'b1;
          next = s.next_pc;
          if (s.exc) begin
            // Fetch goes on past a faulting instruction until the trap redirects it
            diverged = 1'b1;
            diverge_seq = entry.seq;
            next = s.pc + 64'd4;
            wrong_pc = next;
          end else if (s.uop.needs_ckpt && (mispredict_at[tid].exists(s.pc) || $urandom_range(99) < mispredict_pct)) begin
            wrong = (s.next_pc == s.pc + 64'd4) ? s.pc + sext32(s.uop.imm) : s.pc + 64'd4;
            if (wrong == s.next_pc) wrong = s.pc + 64'd8;
            next = wrong;
            diverged = 1'b1;
            diverge_seq = entry.seq;
            wrong_pc = wrong;
            injected++;
          end
        end else begin
          entry.uop = decode(wrong_pc, image.fetch(wrong_pc));
          entry.correct = 1'b0;
          next = static_next(entry.uop);
          wrong_pc = next;
        end
        entry.uop.fe_tag = entry.seq[15:0];
        predicted_next[tid][entry.seq[15:0]] = next;
        predicted_seq[tid][entry.seq[15:0]] = entry.seq;
        buffer.push_back(entry);
        next_seq++;
      end
    endfunction

    // Observation of one cycle. Returns the micro-ops taken in it.
    function void observe(input port_view_t view, ref fe_entry_t taken[$]);
      int unsigned n;
      longint acting;
      logic found;
      redirect_t redirect;
      wb_t wb;
      logic head_trap;
      logic [5:0] head_cause;

      taken.delete();
      if (!running) return;

      // Commits
      for (int i = 0; i < WIDTH; i++) begin
        if (view.cm[i].valid && view.cm[i].tid == tid && uncommitted.size() > 0) begin
          void'(uncommitted.pop_front());
          void'(uncommitted_seq.pop_front());
        end
      end

      // Take
      n = view.take[tid];
      if (n > view.count[tid]) begin
        report_error($sformatf("thread %0d: took %0d of %0d offered micro-ops", tid, n, view.count[tid]));
        n = view.count[tid];
      end
      for (int unsigned i = 0; i < n; i++) begin
        if (i + 1 < n && buffer[0].uop.needs_ckpt) begin
          report_error($sformatf("thread %0d: take went past a micro-op with needs_ckpt", tid));
        end
        taken.push_back(buffer.pop_front());
      end
      if (n > 0 && recovering) begin
        recovering = 1'b0;
        recoveries++;
        recovery_sum += view.cycle - resolve_cycle;
        if (view.cycle - resolve_cycle > recovery_max) recovery_max = view.cycle - resolve_cycle;
      end

      // Redirect
      redirect = view.redirect[tid];
      if (redirect.valid) begin
        if (n != 0) report_error($sformatf("thread %0d: micro-ops taken in the redirect cycle", tid));
        buffer.delete();
        if (redirect.cause != RD_MISPREDICT) recovering = 1'b0;
        case (redirect.cause)
          RD_MISPREDICT: begin
            found = 1'b0;
            acting = 0;
            foreach (last_resolutions[i]) begin
              if (last_resolutions[i].target == redirect.pc &&
                  (!found || last_resolutions[i].seq < acting)) begin
                acting = last_resolutions[i].seq;
                found = 1'b1;
              end
            end
            if (!found) begin
              report_error($sformatf("thread %0d: mispredict redirect to %h without a resolution the cycle before",
                     tid, redirect.pc));
            end else if (diverged && acting == diverge_seq) begin
              diverged = 1'b0;
              if (oracle.pc != redirect.pc) begin
                report_error($sformatf("thread %0d: redirect to %h, correct path continues at %h", tid,
                       redirect.pc, oracle.pc));
              end
            end else if (diverged && acting > diverge_seq) begin
              wrong_pc = redirect.pc;
            end else begin
              // A correctly predicted branch can resolve on stale load data before the load is
              // refetched, so the correct path restarts behind it and the refetch will follow.
              while (uncommitted.size() > 0 && uncommitted_seq[$] > acting) begin
                oracle.undo(uncommitted.pop_back());
                void'(uncommitted_seq.pop_back());
              end
              stale_redirects++;
              diverged = (oracle.pc != redirect.pc);
              diverge_seq = acting;
              wrong_pc = redirect.pc;
            end
            recovering = 1'b1;
            resolve_cycle = view.cycle - 1;
          end
          RD_REFETCH, RD_INTERRUPT: begin
            if (redirect.cause == RD_INTERRUPT && !irq_ok) begin
              report_error($sformatf("thread %0d: interrupt redirect without a request", tid));
            end
            while (uncommitted.size() > 0) begin
              oracle.undo(uncommitted.pop_back());
              void'(uncommitted_seq.pop_back());
            end
            diverged = 1'b0;
            if (redirect.cause == RD_REFETCH && oracle.pc != redirect.pc) begin
              report_error($sformatf("thread %0d: refetch at %h, oldest uncommitted instruction is at %h", tid,
                     redirect.pc, oracle.pc));
            end
            // An interrupt's handler returns to the interrupted head at once
            if (redirect.cause == RD_INTERRUPT) begin
              check_vector(redirect.pc);
              if (oracle.pc != view.trap[tid].pc) begin
                report_error($sformatf("thread %0d: interrupt at %h, oldest uncommitted instruction is at %h", tid,
                                       view.trap[tid].pc, oracle.pc));
              end
            end
          end
          default: begin
            check_vector(redirect.pc);
            // An injected fault returns to the faulting head, a resumed trap to the instruction
            // behind it, and neither has been passed by the oracle
            head_trap = resume && uncommitted.size() > 0 && uncommitted[0].exc;
            if (view.trap[tid].valid && view.trap[tid].cause == INJECT_CAUSE) begin
              while (uncommitted.size() > 0) begin
                oracle.undo(uncommitted.pop_back());
                void'(uncommitted_seq.pop_back());
              end
              diverged = 1'b0;
              if (oracle.pc != view.trap[tid].pc) begin
                report_error($sformatf("thread %0d: injected fault at %h, oldest uncommitted instruction is at %h",
                                       tid, view.trap[tid].pc, oracle.pc));
              end
            end else if (head_trap) begin
              head_cause = uncommitted[0].cause;
              while (uncommitted.size() > 0) begin
                oracle.undo(uncommitted.pop_back());
                void'(uncommitted_seq.pop_back());
              end
              if (resumes(head_cause, oracle.xreg[17])) begin
                oracle.pc = oracle.pc + 64'd4;
                diverged = 1'b0;
              end else begin
                running = 1'b0;
              end
            end else begin
              running = 1'b0;
            end
          end
        endcase
      end

      // Resolutions of this cycle act on next cycle's redirect
      last_resolutions.delete();
      for (int b = 0; b < NUM_WB; b++) begin
        wb = view.wb[b];
        if (wb.valid && wb.br_valid && wb.br_mispredict && wb.tid == tid) begin
          if (b != WB_P0 && b != WB_P2) begin
            report_error($sformatf("branch resolution on bus %0d", b));
          end else begin
            // Buses 0 and 2 carry the branch issued on the same port in the same cycle
            last_resolutions.push_back('{seq: predicted_seq[tid][view.iss[b].fe_tag],
                                         target: wb.br_target});
          end
        end
      end
    endfunction

    function void check_vector(input logic [63:0] pc);
      if (pc != vector) begin
        report_error($sformatf("thread %0d: trap redirect to %h, trap_vector is %h", tid, pc, vector));
      end
    endfunction

    // Offer for the coming cycle
    function int unsigned offer(ref uop_t slots[WIDTH]);
      int unsigned count;
      if (!running) return 0;
      fill();
      count = (buffer.size() < WIDTH) ? buffer.size() : WIDTH;
      if (throttle_pct != 0 && $urandom_range(99) < throttle_pct) count = $urandom_range(count);
      if (count > offer_limit) count = offer_limit;
      if (hold_valid) begin
        for (int i = 0; i < int'(count); i++) begin
          if (buffer[i].uop.pc == hold_pc) begin
            count = i;
            break;
          end
        end
      end
      for (int i = 0; i < WIDTH; i++) begin
        slots[i] = (i < count) ? buffer[i].uop : '0;
      end
      return count;
    endfunction
  endclass

endpackage
