// Assertions bound to kv_regread.
module kv_regread_chk
  import kv_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input kill_t    [    NUM_THREADS-1:0]                           kill,
    input sel_uop_t [NUM_ISSUE_PORTS-1:0]                           rr_q,
    input wb_t      [         NUM_WB-1:0]                           wb,
    input issue_t   [NUM_ISSUE_PORTS-1:0]                           iss,
    input logic     [NUM_ISSUE_PORTS-1:0]                           rr_live,
    input logic     [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0][NUM_WB-1:0] due_sel,
    input logic     [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0][NUM_WB-1:0] held_sel,
    input logic     [    WB_LATE_INT-1:0]                           next_valid,
    input logic     [    WB_LATE_INT-1:0]                           due_valid,
    input logic     [NUM_ISSUE_PORTS-1:0]                           issued
);

  // SOURCES PER PORT
  for (genvar p = 0; p < NUM_ISSUE_PORTS; p++) begin : g_port
    if (p <= PORT_LD1) begin : g_int
      a_int_sources :
      assert property (@(posedge clk) disable iff (!rst_n)
          rr_q[p].valid |-> (!rr_q[p].src1_valid || rr_q[p].src1_class == RC_INT)
                            && (!rr_q[p].src2_valid || rr_q[p].src2_class == RC_INT)
                            && !rr_q[p].src3_valid)
      else $error("port %0d reads a source it has no read port for", p);
    end
    if (p == PORT_LD0 || p == PORT_LD1) begin : g_load
      a_load_sources :
      assert property (@(posedge clk) disable iff (!rst_n) rr_q[p].valid |-> !rr_q[p].src2_valid)
      else $error("load port %0d reads a second source", p);
    end
    if (p == PORT_ST) begin : g_store
      a_store_sources :
      assert property (@(posedge clk) disable iff (!rst_n)
          rr_q[p].valid |-> (!rr_q[p].src1_valid || rr_q[p].src1_class == RC_INT)
                            && !rr_q[p].src3_valid)
      else $error("store port reads a source it has no read port for");
    end
    if (p >= PORT_FP0) begin : g_fp
      a_fp_sources :
      assert property (@(posedge clk) disable iff (!rst_n)
          rr_q[p].valid |-> (!rr_q[p].src1_valid || rr_q[p].src1_class == RC_FP)
                            && (!rr_q[p].src2_valid || rr_q[p].src2_class == RC_FP)
                            && (!rr_q[p].src3_valid || rr_q[p].src3_class == RC_FP))
      else $error("FP port %0d reads an integer source", p);
    end
  end

  // SHARED READ PORTS
  int unsigned mem_reads;

  always_comb begin
    mem_reads = 0;
    mem_reads += (rr_q[PORT_LD0].valid && rr_q[PORT_LD0].src1_valid) ? 1 : 0;
    mem_reads += (rr_q[PORT_LD1].valid && rr_q[PORT_LD1].src1_valid) ? 1 : 0;
    mem_reads += (rr_q[PORT_ST].valid && rr_q[PORT_ST].src1_valid) ? 1 : 0;
    mem_reads += (rr_q[PORT_ST].valid && rr_q[PORT_ST].src2_valid
                  && rr_q[PORT_ST].src2_class == RC_INT) ? 1 : 0;
  end

  a_mem_reads :
  assert property (@(posedge clk) disable iff (!rst_n) mem_reads <= 3)
  else $error("more than three integer reads on ports 4 to 6");

  a_one_third_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rr_q[PORT_FP0].valid && rr_q[PORT_FP0].src3_valid
        && rr_q[PORT_FP1].valid && rr_q[PORT_FP1].src3_valid))
  else $error("two three-source micro-ops in register read");

  // BYPASS UNIQUENESS
  // Two buses of one class never carry the same tag in one cycle.
  for (genvar i = 0; i < NUM_WB; i++) begin : g_bus
    for (genvar j = i + 1; j < NUM_WB; j++) begin : g_other
      a_unique_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          wb[i].valid && wb[i].dst_valid && wb[j].valid && wb[j].dst_valid
          && wb[i].dst_class == wb[j].dst_class |-> wb[i].dst_tag != wb[j].dst_tag)
      else $error("buses %0d and %0d write one register", i, j);
    end
  end

  // SCHEDULE PIPELINE
  // The schedule of a cycle is the cluster's flopped wakeups of the cycle
  // before, and it is empty in the cycle after reset.
  logic                   reset_seen_q;
  logic [WB_LATE_INT-1:0] next_once_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
      next_once_q  <= '0;
    end else begin
      next_once_q <= next_valid;
    end
  end

  a_schedule_delay :
  assert property (@(posedge clk) (rst_n && reset_seen_q === 1'b1) |-> due_valid == next_once_q)
  else $error("bypass schedule is not the cluster's wakeups of one cycle back");

  // BYPASS SCHEDULE
  // The bus picked from the wakeups two cycles back must be the bus that
  // carries the tag, for every operand of a micro-op that goes on to issue.
  // No such operand names a tag on a late bus of the same cycle.
  logic [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0][NUM_WB-1:0] bus_match;

  always_comb begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      for (int b = 0; b < NUM_WB; b++) begin
        bus_match[p][0][b] = rr_q[p].src1_valid && wb[b].valid && wb[b].dst_valid &&
            wb[b].dst_class == rr_q[p].src1_class && wb[b].dst_tag == rr_q[p].src1_tag;
        bus_match[p][1][b] = rr_q[p].src2_valid && wb[b].valid && wb[b].dst_valid &&
            wb[b].dst_class == rr_q[p].src2_class && wb[b].dst_tag == rr_q[p].src2_tag;
        bus_match[p][2][b] = rr_q[p].src3_valid && wb[b].valid && wb[b].dst_valid &&
            wb[b].dst_class == rr_q[p].src3_class && wb[b].dst_tag == rr_q[p].src3_tag;
      end
    end
  end

  for (genvar p = 0; p < NUM_ISSUE_PORTS; p++) begin : g_schedule
    for (genvar s = 0; s < NUM_SRCS; s++) begin : g_source
      a_bus_scheduled :
      assert property (@(posedge clk) disable iff (!rst_n)
          rr_live[p] |-> bus_match[p][s][WB_LATE_INT-1:0] == due_sel[p][s][WB_LATE_INT-1:0])
      else
        $error(
            "port %0d source %0d: bypass scheduled from buses %b, the tag is on %b",
            p,
            s,
            due_sel[p][s],
            bus_match[p][s]
        );

      a_no_late_bypass :
      assert property (@(posedge clk) disable iff (!rst_n)
          rr_live[p] |-> bus_match[p][s][NUM_WB-1:WB_LATE_INT] == '0)
      else $error("port %0d source %0d reads a late bus of the same cycle", p, s);
    end
  end

  // BYPASS COUNTS
  longint due_count [NUM_WB];
  longint held_count[NUM_WB];

  initial begin
    foreach (due_count[b]) begin
      due_count[b]  = 0;
      held_count[b] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        for (int s = 0; s < NUM_SRCS; s++) begin
          for (int b = 0; b < NUM_WB; b++) begin
            if (rr_live[p] && due_sel[p][s][b]) due_count[b]++;
            if (rr_live[p] && held_sel[p][s][b] && !(|due_sel[p][s])) held_count[b]++;
          end
        end
      end
    end
  end

  final begin
    for (int b = 0; b < NUM_WB; b++) begin
      $display("register read: bus %0d bypassed %0d operands in its cycle, %0d a cycle later", b,
               due_count[b], held_count[b]);
    end
  end

  // ISSUE EVENTS
  // The counters see each port's issue, after the kill mask that the engine
  // applies at the port, one cycle late.
  logic [NUM_ISSUE_PORTS-1:0] iss_valid;

  always_comb begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      iss_valid[p] = iss[p].valid && !is_killed(kill[iss[p].tid], iss[p].rob);
    end
  end

  a_issue_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> issued == $past(iss_valid))
  else $error("issue events %b, issue ports a cycle before %b", issued, $past(iss_valid));

endmodule

bind kv_regread kv_regread_chk u_kv_regread_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(flush.kill),
    .rr_q(rr_q),
    .wb(wbus.wb),
    .iss(iss),
    .rr_live(rr_live),
    .due_sel(due_sel),
    .held_sel(held_sel),
    .next_valid(bypass.next_valid),
    .issued(perf.issued),
    .due_valid({
      wake_due_q[7].valid,
      wake_due_q[6].valid,
      wake_due_q[5].valid,
      wake_due_q[4].valid,
      wake_due_q[3].valid,
      wake_due_q[2].valid,
      wake_due_q[1].valid,
      wake_due_q[0].valid
    })
);
