// Scheduler cluster: the four issue queues, their write port and the wakeup buses.
module kv_sched_cluster
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_ds_if.ds ds_in,
    kv_wb_if.unit wbus,
    kv_iq_if.counts iq_a,
    kv_iq_if.counts iq_b,
    kv_iq_if.counts iq_mem,
    kv_iq_if.counts iq_fp,
    kv_bypass_if.cluster bypass,
    kv_sel_if.sched sel_a,
    kv_sel_if.sched sel_b,
    kv_sel_if.sched sel_mem,
    kv_sel_if.sched sel_fp,
    kv_perf_if.replay perf
);

  // INTERNAL INTERFACES
  // The write port and each queue sit on the two sides of one queue
  // interface, and the queues share one wakeup interface. Only the counts,
  // the bus schedule and the shadow masks leave the cluster.
  kv_iq_if u_iq_a_if ();
  kv_iq_if u_iq_b_if ();
  kv_iq_if u_iq_mem_if ();
  kv_iq_if u_iq_fp_if ();
  kv_wake_if u_wake_if ();

  // QUEUE WRITE PORT
  kv_sched_write u_write (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (flush),
      .ds_in (ds_in),
      .wake  (u_wake_if.sink),
      .iq_a  (u_iq_a_if.ds),
      .iq_b  (u_iq_b_if.ds),
      .iq_mem(u_iq_mem_if.ds),
      .iq_fp (u_iq_fp_if.ds)
  );

  // QUEUES
  wakeup_t [1:0] wake_int_a;
  wakeup_t [1:0] wake_int_b;
  wakeup_t [1:0] wake_mem;
  wakeup_t [1:0] wake_fp;
  wakeup_t [1:0] wake_late;
  shadow_t       close_mask;
  shadow_t       cancel_mask;

  kv_int_sched #(
      .QUEUE(IQ_A)
  ) u_int_sched_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .flush   (flush),
      .iq      (u_iq_a_if.iq),
      .wake    (u_wake_if.sink),
      .wbus    (wbus),
      .wake_out(wake_int_a),
      .sel     (sel_a)
  );

  kv_int_sched #(
      .QUEUE(IQ_B)
  ) u_int_sched_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .flush   (flush),
      .iq      (u_iq_b_if.iq),
      .wake    (u_wake_if.sink),
      .wbus    (wbus),
      .wake_out(wake_int_b),
      .sel     (sel_b)
  );

  kv_mem_sched u_mem_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .flush      (flush),
      .iq         (u_iq_mem_if.iq),
      .wake       (u_wake_if.sink),
      .wbus       (wbus),
      .wake_out   (wake_mem),
      .close_mask (close_mask),
      .cancel_mask(cancel_mask),
      .sel        (sel_mem),
      .perf       (perf)
  );

  kv_fp_sched u_fp_sched (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .flush   (flush),
      .iq      (u_iq_fp_if.iq),
      .wake    (u_wake_if.sink),
      .wbus    (wbus),
      .wake_out(wake_fp),
      .sel     (sel_fp)
  );

  // LATE WAKEUPS
  // A late result wakes its dependents a cycle after its bus, from flops of
  // the bus taken here, so the kill filter and the tag compare sit in one
  // unit. The earliest dependent reaches register read two cycles after
  // that, when the file holds the result.
  localparam int unsigned LATE_BUS[2] = '{WB_LATE_INT, WB_LATE_FP};

  logic    [1:0] late_valid_q;
  rclass_e [1:0] late_class_q;
  ptag_t   [1:0] late_tag_q;
  tid_t    [1:0] late_tid_q;
  rob_id_t [1:0] late_rob_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n) begin
        late_valid_q[c] <= 1'b0;
      end else begin
        late_valid_q[c] <= wbus.wb[LATE_BUS[c]].valid && wbus.wb[LATE_BUS[c]].dst_valid
                           && !is_killed(flush.kill[wbus.wb[LATE_BUS[c]].tid],
                                         wbus.wb[LATE_BUS[c]].rob);
      end
      late_class_q[c] <= wbus.wb[LATE_BUS[c]].dst_class;
      late_tag_q[c]   <= wbus.wb[LATE_BUS[c]].dst_tag;
      late_tid_q[c]   <= wbus.wb[LATE_BUS[c]].tid;
      late_rob_q[c]   <= wbus.wb[LATE_BUS[c]].rob;
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      wake_late[c].valid = late_valid_q[c] && !is_killed(flush.kill[late_tid_q[c]], late_rob_q[c]);
      wake_late[c].rclass = late_class_q[c];
      wake_late[c].tag = late_tag_q[c];
      wake_late[c].shadow = '0;
      wake_late[c].tid = late_tid_q[c];
    end
  end

  // WAKEUP BUSES
  assign u_wake_if.wake_int_a  = wake_int_a;
  assign u_wake_if.wake_int_b  = wake_int_b;
  assign u_wake_if.wake_mem    = wake_mem;
  assign u_wake_if.wake_fp     = wake_fp;
  assign u_wake_if.wake_late   = wake_late;
  assign u_wake_if.close_mask  = close_mask;
  assign u_wake_if.cancel_mask = cancel_mask;

  // BUS SCHEDULE
  // A wakeup names the tag that its bus carries two cycles later. Register
  // read picks its bypass from the wakeups of two cycles back, and the first
  // of those two registers is kept here, after the kill and cancel of the
  // wakeup cycle, so the kill crosses into register read only from a flop.
  logic    [WB_LATE_INT-1:0] next_valid_q;
  rclass_e [WB_LATE_INT-1:0] next_class_q;
  ptag_t   [WB_LATE_INT-1:0] next_tag_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < WB_LATE_INT; b++) begin
      if (!rst_n) begin
        next_valid_q[b] <= 1'b0;
      end else begin
        next_valid_q[b] <= u_wake_if.wake[b].valid;
      end
      next_class_q[b] <= u_wake_if.wake[b].rclass;
      next_tag_q[b]   <= u_wake_if.wake[b].tag;
    end
  end

  assign bypass.next_valid  = next_valid_q;
  assign bypass.next_class  = next_class_q;
  assign bypass.next_tag    = next_tag_q;
  assign bypass.close_mask  = close_mask;
  assign bypass.cancel_mask = cancel_mask;

  // COUNTS
  assign iq_a.occ           = u_iq_a_if.occ;
  assign iq_a.free_count    = u_iq_a_if.free_count;
  assign iq_a.regain        = u_iq_a_if.regain;
  assign iq_b.occ           = u_iq_b_if.occ;
  assign iq_b.free_count    = u_iq_b_if.free_count;
  assign iq_b.regain        = u_iq_b_if.regain;
  assign iq_mem.occ         = u_iq_mem_if.occ;
  assign iq_mem.free_count  = u_iq_mem_if.free_count;
  assign iq_mem.regain      = u_iq_mem_if.regain;
  assign iq_fp.occ          = u_iq_fp_if.occ;
  assign iq_fp.free_count   = u_iq_fp_if.free_count;
  assign iq_fp.regain       = u_iq_fp_if.regain;

endmodule
