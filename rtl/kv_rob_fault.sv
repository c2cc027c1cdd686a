// Oldest exception of each thread in the reorder buffer.
module kv_rob_fault
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    repartition,
    input  kill_t    [NUM_THREADS-1:0]              kill,
    input  rn_slot_t [      WIDTH-1:0]              ds_slot,
    input  logic     [      WIDTH-1:0]              ds_write,
    input  wb_t      [     NUM_WB-1:0]              wb,
    input  st_done_t                                st_done,
    output logic     [ROB_ENTRIES-1:0]              fault_mark,    // done with an exception
    output logic     [NUM_THREADS-1:0][CAUSE_W-1:0] record_cause,
    output xdata_t   [NUM_THREADS-1:0]              record_tval
);

  localparam int unsigned COMPLETIONS = NUM_WB + 1;  // writeback buses and store completion
  localparam int unsigned ST_DONE_SRC = NUM_WB;

  typedef struct packed {
    logic               valid;
    tid_t               tid;
    rob_id_t            rob;
    logic [CAUSE_W-1:0] cause;
    xdata_t             tval;
  } fault_t;

  fault_t [NUM_THREADS-1:0] record_q;
  fault_t [COMPLETIONS-1:0] event_q;  // exceptional completions of the last cycle
  kill_t  [NUM_THREADS-1:0] kill_q;

  // DISPATCH FAULTS
  // Slots of a thread come in program order, so its first faulting slot is
  // the oldest.
  fault_t [NUM_THREADS-1:0] ds_record;

  always_comb begin
    ds_record = '0;
    for (int i = 0; i < WIDTH; i++) begin
      tid_t t;
      t = ds_slot[i].tid;
      if (ds_write[i] && ds_slot[i].uop.exc_valid && !ds_record[t].valid) begin
        ds_record[t].valid = 1'b1;
        ds_record[t].tid = t;
        ds_record[t].rob = ds_slot[i].rob;
        ds_record[t].cause = ds_slot[i].uop.exc_cause;
        ds_record[t].tval = cause_reports_pc(ds_slot[i].uop.exc_cause) ?
            xdata_t'(ds_slot[i].uop.pc) : '0;
      end
    end
  end

  // COMPLETION EVENTS
  // A completion with an exception is flopped first and marks its entry done
  // one cycle later, together with the update of the record. This keeps the
  // age compare off the late-arriving writeback inputs.
  fault_t [COMPLETIONS-1:0] event_d;

  always_comb begin
    for (int b = 0; b < NUM_WB; b++) begin
      event_d[b].valid = wb[b].valid && wb[b].exc_valid;
      event_d[b].tid   = wb[b].tid;
      event_d[b].rob   = wb[b].rob;
      event_d[b].cause = wb[b].exc_cause;
      event_d[b].tval  = wb[b].exc_tval;
    end
    event_d[ST_DONE_SRC].valid = st_done.valid && st_done.exc_valid;
    event_d[ST_DONE_SRC].tid   = st_done.tid;
    event_d[ST_DONE_SRC].rob   = st_done.rob;
    event_d[ST_DONE_SRC].cause = st_done.exc_cause;
    event_d[ST_DONE_SRC].tval  = st_done.exc_tval;
  end

  always_comb begin
    fault_mark = '0;
    for (int s = 0; s < COMPLETIONS; s++) begin
      if (event_q[s].valid) begin
        fault_mark[event_q[s].rob[ROB_IDX_W-1:0]] = 1'b1;
      end
    end
  end

  // RECORD UPDATE
  // Events of the last cycle are filtered by the kill of their own cycle and
  // by the kill of this one. The oldest survivor of a thread replaces the
  // record when it is older. A dispatch fault is younger than everything
  // already in flight, so it only fills an empty record. Every age compare,
  // including the one against the record, is made on the flopped events
  // before the pick, so the pick drives only the record mux.
  logic   [COMPLETIONS-1:0][COMPLETIONS-1:0] event_older;
  fault_t [NUM_THREADS-1:0]                  record_d;

  always_comb begin
    for (int s = 0; s < COMPLETIONS; s++) begin
      for (int r = 0; r < COMPLETIONS; r++) begin
        if (r < s) begin
          event_older[s][r] = rob_younger(event_q[r].rob, event_q[s].rob);
        end else begin
          event_older[s][r] = !rob_younger(event_q[s].rob, event_q[r].rob);
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [COMPLETIONS-1:0] mine;
      logic [COMPLETIONS-1:0] beats_record;
      logic [COMPLETIONS-1:0] take_event;
      logic                   record_live;
      logic                   found;
      logic                   keep_record;

      record_live = record_q[t].valid && !is_killed(kill[t], record_q[t].rob);
      for (int s = 0; s < COMPLETIONS; s++) begin
        mine[s] = event_q[s].valid && event_q[s].tid == tid_t'(t) &&
            !is_killed(kill_q[t], event_q[s].rob) && !is_killed(kill[t], event_q[s].rob);
        beats_record[s] = !record_live || rob_younger(record_q[t].rob, event_q[s].rob);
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
        take_event[s] = wins && beats_record[s];
      end
      keep_record = record_live && !(|take_event);

      record_d[t] = '0;
      for (int s = 0; s < COMPLETIONS; s++) begin
        if (take_event[s]) begin
          record_d[t] = record_d[t] | event_q[s];
        end
      end
      if (keep_record) begin
        record_d[t] = record_d[t] | record_q[t];
      end
      if (!record_live && !found) begin
        record_d[t] = record_d[t] | ds_record[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q  <= '0;
      record_q <= '0;
      kill_q   <= '0;
    end else begin
      event_q  <= event_d;
      record_q <= repartition ? '0 : record_d;
      kill_q   <= kill;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      record_cause[t] = record_q[t].cause;
      record_tval[t]  = record_q[t].tval;
    end
  end

endmodule
