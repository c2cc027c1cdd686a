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

  localparam int unsigned OUTSTANDING_W = SQ_ID_W + 1;

  // PARTITION
  rob_part_t decode;
  logic      settle;

  kv_rob_part u_part (
      .clk(clk),
      .rst_n(rst_n),
      .part(cfg.part),
      .repartition(cfg.repartition),
      .decode(decode),
      .settle(settle)
  );

  // WINDOW STATE
  rob_id_t  [NUM_THREADS-1:0]                      head_q;
  rob_id_t  [NUM_THREADS-1:0]                      tail_q;
  rob_id_t  [NUM_THREADS-1:0][AHEAD-1:0]           win_q;
  flags_t   [NUM_THREADS-1:0][WIDTH-1:0]           flag_q;
  gates_t   [NUM_THREADS-1:0]                      gates_q;
  row_t     [NUM_THREADS-1:0][BANKS-1:0]           row_q;
  bank_t    [NUM_THREADS-1:0]                      head_bank;
  logic     [NUM_THREADS-1:0]                      head_exc_q;
  logic     [NUM_THREADS-1:0]                      head_refetch_q;
  logic     [NUM_THREADS-1:0]                      head_irq_q;
  logic     [NUM_THREADS-1:0][ XLEN-1:0]           head_pc_q;

  // ENTRY FLAGS
  logic     [      WIDTH-1:0]                      ds_write;
  take_t    [NUM_THREADS-1:0]                      ds_count;
  flags_t   [NUM_THREADS-1:0][AHEAD-1:0]           flag_next;
  logic     [NUM_THREADS-1:0][  WIDTH:0]           pending_next;
  logic     [NUM_THREADS-1:0][  WIDTH:0][XLEN-1:0] pc_next;
  logic     [ROB_ENTRIES-1:0]                      fault_mark;
  payload_t [NUM_THREADS-1:0][BANKS-1:0]           view;

  kv_rob_flags u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .settle(settle),
      .decode(decode),
      .kill(flush.kill),
      .ds_in(ds_in),
      .wbus(wbus),
      .fault_mark(fault_mark),
      .head_q(head_q),
      .tail_q(tail_q),
      .win_q(win_q),
      .flag_q(flag_q),
      .view(view),
      .ds_write(ds_write),
      .ds_count(ds_count),
      .flag_next(flag_next),
      .pending_next(pending_next),
      .pc_next(pc_next)
  );

  // EXCEPTION RECORD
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

  // PAYLOAD
  sq_id_t [NUM_THREADS-1:0][WIDTH-1:0] win_sq;

  kv_rob_payload u_payload (
      .clk(clk),
      .ds_slot(ds_in.slot),
      .ds_write(ds_write),
      .row(row_q),
      .head_bank(head_bank),
      .view(view),
      .sq_view(win_sq)
  );

  // RESTORE CYCLE
  // A thread commits nothing in its restore cycle. That cycle is taken from
  // a register here, loaded by the same rule with which the flush controller
  // loads its kill, so the kill of the cycle stays off the commit take and
  // the commit outputs.
  logic [NUM_THREADS-1:0] restore_d;
  logic [NUM_THREADS-1:0] restore_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic head_event;
      logic branch_event;
      head_event = !flush.kill[t].valid
                   && (head_exc_q[t] || head_refetch_q[t] || (head_irq_q[t] && irq[t]));
      branch_event = 1'b0;
      for (int b = 0; b < NUM_WB; b++) begin
        if ((b == WB_P0 || b == WB_P2) && wbus.wb[b].valid && wbus.wb[b].br_valid
            && wbus.wb[b].br_mispredict && wbus.wb[b].tid == tid_t'(t)
            && !is_killed(
                flush.kill[t], wbus.wb[b].rob
            )) begin
          branch_event = 1'b1;
        end
      end
      restore_d[t] = cfg.active[t] && (head_event || branch_event);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restore_q <= '0;
    end else begin
      restore_q <= restore_d;
    end
  end

  // COMMIT TAKE
  // Nor does a thread commit while its head can take an interrupt.
  logic    [NUM_THREADS-1:0]                  hold;
  logic    [NUM_THREADS-1:0]                  is_first;
  logic    [NUM_THREADS-1:0]                  is_second;
  prefix_t                                    first_prefix;
  prefix_t                                    second_prefix;
  logic    [        WIDTH:0]                  first_hot;
  prefix_t [NUM_THREADS-1:0]                  first_limit;
  prefix_t [NUM_THREADS-1:0][NUM_THREADS-1:0] second_limit;
  logic    [NUM_THREADS-1:0][        WIDTH:0] take_hot;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      hold[t] = restore_q[t] || head_irq_q[t];
    end
  end

  kv_rob_take u_take (
      .clk(clk),
      .rst_n(rst_n),
      .flag_q(flag_q),
      .gates_q(gates_q),
      .hold(hold),
      .is_first(is_first),
      .is_second(is_second),
      .first_prefix(first_prefix),
      .second_prefix(second_prefix),
      .first_hot(first_hot),
      .first_limit(first_limit),
      .second_limit(second_limit),
      .take_hot(take_hot),
      .count(commit.count),
      .int_count(commit.int_count),
      .fp_count(commit.fp_count),
      .load_count(commit.load_count),
      .store_count(commit.store_count)
  );

  // POINTERS AND WINDOW
  kv_rob_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .settle(settle),
      .part_size(decode.size),
      .part_mask(decode.mask),
      .part_base(decode.base),
      .kill(flush.kill),
      .ds_count(ds_count),
      .take_hot(take_hot),
      .flag_next(flag_next),
      .pending_next(pending_next),
      .pc_next(pc_next),
      .irq(irq),
      .active(cfg.active),
      .head_q(head_q),
      .tail_q(tail_q),
      .win_q(win_q),
      .flag_q(flag_q),
      .gates_q(gates_q),
      .row_q(row_q),
      .head_bank(head_bank),
      .head_exc_q(head_exc_q),
      .head_refetch_q(head_refetch_q),
      .head_irq_q(head_irq_q),
      .head_pc_q(head_pc_q)
  );

  // COMMIT PORT AND STORE RELEASES
  rob_id_t [NUM_THREADS-1:0][WIDTH-1:0] win_id;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] win_store;
  commit_t [      WIDTH-1:0]            cm;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < WIDTH; k++) begin
        win_id[t][k] = win_q[t][k];
        win_store[t][k] = flag_q[t][k].store;
      end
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
      commit.head_irq[t] = head_irq_q[t];
      commit.head_cause[t] = {CAUSE_W{head_exc_q[t]}} & record_cause[t];
      commit.head_tval[t] = {$bits(xdata_t) {head_exc_q[t]}} & record_tval[t];
      commit.head_pc[t] = head_pc_q[t];
      commit.head_rob[t] = win_q[t][0];
    end
  end

  // IDLE
  // Store releases are counted from the output registers and drains from
  // flops. Idle compares the next value of the count, so it still sees the
  // events of the last cycle, and leaves through a register. The lag is
  // safe because a drained engine dispatches nothing, so idle only stays.
  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  rob_count_t   [NUM_THREADS-1:0] occupancy;
  store_count_t [NUM_THREADS-1:0] drained_q;
  store_count_t                   released;
  outstanding_t                   outstanding_q;
  outstanding_t                   outstanding_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_count_t diff;
      diff = {1'b0, tail_q[t][ROB_IDX_W-1:0]} - {1'b0, head_q[t][ROB_IDX_W-1:0]};
      occupancy[t] = (head_q[t][ROB_IDX_W] != tail_q[t][ROB_IDX_W]) ? diff + decode.size : diff;
    end
  end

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
