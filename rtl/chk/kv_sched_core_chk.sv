// Assertions bound to kv_sched_core, the issue queue of every scheduler.
module kv_sched_core_chk
  import kv_pkg::*;
#(
    parameter int unsigned ENTRIES         = 32,
    parameter bit          MEMORY          = 1'b0,
    parameter bit          SAME_CYCLE_WAKE = 1'b0,
    parameter int unsigned PORTS           = MEMORY ? 3 : 2,
    parameter int unsigned OFFSETS         = 6,
    parameter int unsigned SRCS            = MEMORY ? 2 : NUM_SRCS
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input kill_t     [NUM_THREADS-1:0]                 kill,
    input shadow_t                                     cancel_mask,
    input wakeup_t   [   NUM_WAKE-1:0]                 wake,
    input sel_uop_t  [      PORTS-1:0]                 sel_uop,
    input logic      [NUM_THREADS-1:0][IQ_COUNT_W-1:0] occ,
    input logic      [ IQ_COUNT_W-1:0]                 free_count,
    input logic      [            1:0][IQ_COUNT_W-1:0] port_occ,
    input logic      [      PORTS-1:0][   ENTRIES-1:0] grant,
    input logic      [    ENTRIES-1:0]                 valid_q,
    input logic      [    ENTRIES-1:0]                 issued_q,
    input logic      [    ENTRIES-1:0]                 all_ready,
    input logic      [    ENTRIES-1:0]                 killed,
    input logic      [    ENTRIES-1:0]                 cancel_hit,
    input tid_t      [    ENTRIES-1:0]                 tid_q,
    input logic      [      PORTS-1:0][   ENTRIES-1:0] bound_q,
    input logic      [    ENTRIES-1:0]                 late_q,
    input logic      [    ENTRIES-1:0][   OFFSETS-1:0] offset_q,
    input logic      [      WIDTH-1:0][   ENTRIES-1:0] alloc,
    input logic      [    ENTRIES-1:0]                 taken,
    input logic      [    ENTRIES-1:0]                 written,
    input iq_entry_t [    ENTRIES-1:0]                 write_entry,
    input logic                                        divider_busy_q,
    input wakeup_t   [      PORTS-1:0]                 now_wake,
    input wakeup_t   [      PORTS-1:0]                 line_wake,
    input logic      [NUM_THREADS-1:0][    TAKE_W-1:0] regain
);

  // WRITE-CYCLE WAKEUPS
  // A written source is compared with the buses of its write cycle, and the
  // write port marks a source renamed by an older slot of the group not
  // ready without a compare. That is safe only while no bus of the write
  // cycle names a destination the group itself renames.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_written
    for (genvar c = 0; c < NUM_WAKE; c++) begin : g_wake
      a_no_wake_of_new_dst :
      assert property (@(posedge clk) disable iff (!rst_n)
        (written[i] && write_entry[i].dst_valid && wake[c].valid)
          |-> !((wake[c].rclass == write_entry[i].dst_class)
                && (wake[c].tag == write_entry[i].dst_tag)))
      else $error("queue: wakeup %0d names the new destination of entry %0d", c, i);
    end
  end

  // OCCUPANCY MODEL
  // Recount of the entries held, against the registered counts. Only the
  // first two select ports keep a port count.
  logic [NUM_THREADS-1:0][IQ_COUNT_W-1:0] occ_count;
  logic [            1:0][IQ_COUNT_W-1:0] port_count;
  logic [ IQ_COUNT_W-1:0]                 total_count;

  always_comb begin
    occ_count   = '0;
    port_count  = '0;
    total_count = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid_q[i]) begin
        occ_count[tid_q[i]] = occ_count[tid_q[i]] + 1'b1;
        total_count = total_count + 1'b1;
        for (int p = 0; p < 2; p++) begin
          port_count[p] = port_count[p] + IQ_COUNT_W'(bound_q[p][i]);
        end
      end
    end
  end

  // OCCUPANCY
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count == IQ_COUNT_W'(ENTRIES) - total_count);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_occ :
    assert property (@(posedge clk) disable iff (!rst_n) occ[t] == occ_count[t]);
  end

  for (genvar p = 0; p < 2; p++) begin : g_port_occ
    a_port_occ :
    assert property (@(posedge clk) disable iff (!rst_n) port_occ[p] == port_count[p]);
  end

  // ALLOCATION
  // The age matrix takes the written entries without their slots.
  logic [ENTRIES-1:0] alloc_any;

  always_comb begin
    alloc_any = '0;
    for (int s = 0; s < WIDTH; s++) begin
      alloc_any = alloc_any | alloc[s];
    end
  end

  a_taken_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) taken == alloc_any);

  // WAKEUP FROM FLOPS ONLY
  // A queue built without the same-cycle wakeup would select a one-cycle
  // result and never wake its dependents.
  if (!SAME_CYCLE_WAKE) begin : g_flop_wake
    for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
      a_no_one_cycle_offset :
      assert property (@(posedge clk) disable iff (!rst_n) valid_q[i] |-> !offset_q[i][1+LAT_ALU]);
    end
  end

  // INTEGER AND FP QUEUES
  // The memory queue vetoes grants after select and holds entries for
  // replay, so its select checks stand in kv_mem_sched_chk.
  if (!MEMORY) begin : g_open

    // Result bus model
    // Bit k of a port's row is set when a selected micro-op puts its result
    // on that port's bus k cycles later.
    function automatic logic [OFFSETS-1:0] landing(input uclass_e uclass);
      logic [OFFSETS-1:0] onehot;
      onehot = '0;
      unique case (uclass)
        UC_MUL: onehot[1+LAT_MUL] = 1'b1;
        UC_I2F: onehot[1+LAT_I2F] = 1'b1;
        UC_FP: onehot[1+LAT_FP] = 1'b1;
        UC_DIV, UC_FDIV: onehot = '0;
        default: onehot[1+LAT_ALU] = 1'b1;
      endcase
      return onehot;
    endfunction

    logic [1:0][OFFSETS-1:0] bus_q;
    logic [1:0]              bus_collide;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        bus_collide[p] = sel_uop[p].valid && |(landing(sel_uop[p].uclass) & (bus_q[p] >> 1));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bus_q <= '0;
      end else begin
        for (int p = 0; p < 2; p++) begin
          bus_q[p] <= (bus_q[p] >> 1) | (sel_uop[p].valid ? landing(sel_uop[p].uclass) : '0);
        end
      end
    end

    // Grants
    for (genvar p = 0; p < 2; p++) begin : g_port
      a_one_grant :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[p]));

      a_grant_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          |(grant[p] & ~(valid_q & ~issued_q & all_ready & bound_q[p])) == 1'b0);

      a_grant_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          |(grant[p] & (killed | cancel_hit)) == 1'b0);

      a_sel_not_killed :
      assert property (@(posedge clk) disable iff (!rst_n) sel_uop[p].valid |-> !is_killed(
          kill[sel_uop[p].tid], sel_uop[p].rob
      ));

      a_sel_not_cancelled :
      assert property (@(posedge clk) disable iff (!rst_n)
          sel_uop[p].valid |-> (sel_uop[p].shadow & cancel_mask) == '0);

      a_sel_matches_grant :
      assert property (@(posedge clk) disable iff (!rst_n) sel_uop[p].valid == |grant[p]);

      a_no_bus_collision :
      assert property (@(posedge clk) disable iff (!rst_n) !bus_collide[p]);

      a_one_wakeup_source :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(now_wake[p].valid && line_wake[p].valid));
    end

    a_distinct_grants :
    assert property (@(posedge clk) disable iff (!rst_n) (grant[0] & grant[1]) == '0);

    a_one_divide :
    assert property (@(posedge clk) disable iff (!rst_n)
        |((grant[0] | grant[1]) & late_q) |->
        !divider_busy_q && !(|(grant[0] & late_q) && |(grant[1] & late_q)));

    // The queue drops no wakeup for a cancel, so every producer must.
    for (genvar c = 0; c < NUM_WAKE; c++) begin : g_wake
      a_wake_not_cancelled :
      assert property (@(posedge clk) disable iff (!rst_n)
          wake[c].valid |-> (wake[c].shadow & cancel_mask) == '0);
    end
  end

  // RECOVERY REGAIN
  // The cycle after a kill shows the thread's entries that it cleared, at
  // most WIDTH, and every other cycle shows none.
  // Kept packed, because Verilator rejects $past of an unpacked array
  // element, and in a generate block it takes $past of the first block's
  // variable for every block.
  logic [NUM_THREADS-1:0][31:0] cleared;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      cleared[t] = 0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (killed[i] && tid_q[i] == tid_t'(t)) cleared[t]++;
      end
      if (cleared[t] > WIDTH) cleared[t] = WIDTH;
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_regain
    a_regain :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 int'(regain[t]) == $past(cleared[t]))
    else
      $error("queue: thread %0d regain %0d, %0d entries cleared", t, regain[t], $past(cleared[t]));
  end

endmodule

bind kv_sched_core kv_sched_core_chk #(
    .ENTRIES        (ENTRIES),
    .MEMORY         (MEMORY),
    .SAME_CYCLE_WAKE(SAME_CYCLE_WAKE),
    .PORTS          (PORTS),
    .OFFSETS        (OFFSETS),
    .SRCS           (SRCS)
) u_kv_sched_core_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .kill          (flush.kill),
    .cancel_mask   (wake.cancel_mask),
    .wake          (wake.wake),
    .sel_uop       (sel.uop),
    .occ           (iq.occ),
    .free_count    (iq.free_count),
    .port_occ      (iq.port_occ),
    .grant         (grant),
    .valid_q       (valid_q),
    .issued_q      (issued_q),
    .all_ready     (all_ready),
    .killed        (killed),
    .cancel_hit    (cancel_hit),
    .tid_q         (tid_q),
    .bound_q       (bound_q),
    .late_q        (late_q),
    .offset_q      (offset_q),
    .alloc         (alloc),
    .taken         (taken),
    .written       (written),
    .write_entry   (write_entry),
    .divider_busy_q(divider_busy_q),
    .now_wake      (now_wake),
    .line_wake     (line_wake),
    .regain        (iq.regain)
);
