// Flush and trap controller.
module kv_flush_ctrl
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_wb_if.unit wbus,
    kv_commit_if.unit commit,
    input logic [NUM_THREADS-1:0][XLEN-1:0] trap_vector,
    input tmask_t irq,
    kv_flush_if.ctrl flush,
    output redirect_t [NUM_THREADS-1:0] redirect,
    output trap_t [NUM_THREADS-1:0] trap
);

  // DECISION REGISTERS
  kill_t     [     NUM_THREADS-1:0] kill_q;
  logic      [     NUM_THREADS-1:0] restore_q;
  ckpt_id_t  [     NUM_THREADS-1:0] ckpt_q;
  redirect_t [     NUM_THREADS-1:0] redirect_q;
  trap_t     [     NUM_THREADS-1:0] trap_q;
  logic      [NUM_BRANCH_PORTS-1:0] free_q;
  ckpt_id_t  [NUM_BRANCH_PORTS-1:0] free_id_q;

  // BRANCH RESOLUTIONS
  wb_t       [NUM_BRANCH_PORTS-1:0] resolution;
  logic                             first_younger;  // port 0's branch is younger than port 1's
  logic                             second_younger;

  assign resolution[0]  = wbus.wb[WB_P0];
  assign resolution[1]  = wbus.wb[WB_P2];
  assign first_younger  = rob_younger(resolution[0].rob, resolution[1].rob);
  assign second_younger = rob_younger(resolution[1].rob, resolution[0].rob);

  // THREAD DECODE AND KILL FILTER
  // The kill being broadcast filters this cycle's resolutions, because they
  // may have left the branch unit before it saw the kill. Each resolution is
  // compared with every thread's kill straight from the bus, and the decode
  // of its thread id picks the result, so the id never waits for a compare.
  logic [NUM_THREADS-1:0][NUM_BRANCH_PORTS-1:0] live;  // not in a range killed this cycle
  logic [NUM_THREADS-1:0][NUM_BRANCH_PORTS-1:0] claim;  // mispredict before the kill filter
  logic [NUM_THREADS-1:0][NUM_BRANCH_PORTS-1:0] hit;  // live mispredict
  logic [NUM_THREADS-1:0][NUM_BRANCH_PORTS-1:0] correct;  // live, frees a checkpoint

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
        logic on_thread;
        on_thread = resolution[i].tid == tid_t'(t);
        live[t][i] = resolution[i].valid && resolution[i].br_valid && on_thread && cfg.active[t]
                     && !is_killed(kill_q[t], resolution[i].rob);
        claim[t][i] = resolution[i].valid && resolution[i].br_valid
                      && resolution[i].br_mispredict && on_thread;
        hit[t][i] = live[t][i] && resolution[i].br_mispredict;
        correct[t][i] = live[t][i] && !resolution[i].br_mispredict && resolution[i].ckpt_valid;
      end
    end
  end

  // OLDEST EVENT PER THREAD
  // A thread in its restore cycle has no head event. Its head is the
  // recovery point of that restore, and the reorder buffer reports the
  // head unmasked. The reorder buffer offers an interrupt at the head
  // (head_irq), and it is taken here when the thread's irq is high.
  // The pick between the two branches of a thread ignores the kill filter.
  // A resolution removed by the kill is younger than every one of its thread
  // that survives it, so the age compare alone already passes it over.
  logic [NUM_THREADS-1:0] head_irq;  // interrupt taken
  (* keep = "true" *)
  logic [NUM_THREADS-1:0] head_event;
  (* keep = "true" *)
  logic [NUM_THREADS-1:0] branch_event;
  (* keep = "true" *)
  logic [NUM_THREADS-1:0] pick_second;  // port 1 holds the older claim

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_irq[t] = commit.head_irq[t] && irq[t];
      head_event[t] = cfg.active[t] && !kill_q[t].valid
                      && (commit.head_exc[t] || commit.head_refetch[t] || head_irq[t]);
      branch_event[t] = |hit[t];
      pick_second[t] = claim[t][1] && (!claim[t][0] || first_younger);
    end
  end

  // TAKE COPIES
  // A take selects about 80 bits of the decision, so it is built once for
  // each pc part and once for the kill and checkpoint fields (copy
  // PC_PARTS). Synthesis joins equal nets into one late net of that fanout,
  // so the copies are marked dont_touch, and the three signals above are kept
  // to stop each copy at one gate.
  localparam int unsigned PC_PARTS = 4;
  localparam int unsigned PC_PART_W = XLEN / PC_PARTS;

  (* dont_touch = "true" *)
  logic [NUM_THREADS-1:0][PC_PARTS:0][NUM_BRANCH_PORTS-1:0] take;  // restore from this port

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int copy = 0; copy <= PC_PARTS; copy++) begin
        take[t][copy][0] = !head_event[t] && branch_event[t] && !pick_second[t];
        take[t][copy][1] = !head_event[t] && branch_event[t] && pick_second[t];
      end
    end
  end

  // NEXT BROADCAST
  // The reorder buffer loads its restore register by the same rule to hold
  // the thread's commit in the restore cycle, so a change to the valid of
  // the kill must be made there too.
  kill_t     [NUM_THREADS-1:0] kill_d;
  logic      [NUM_THREADS-1:0] restore_d;
  ckpt_id_t  [NUM_THREADS-1:0] ckpt_d;
  redirect_t [NUM_THREADS-1:0] redirect_d;
  trap_t     [NUM_THREADS-1:0] trap_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [XLEN-1:0] head_target;
      kill_d[t] = '0;
      redirect_d[t] = '0;
      trap_d[t] = '0;

      // Head event
      if (commit.head_refetch[t] && !commit.head_exc[t]) begin
        head_target = commit.head_pc[t];
      end else begin
        head_target = trap_vector[t];
      end
      if (head_event[t]) begin
        if (commit.head_exc[t]) begin
          redirect_d[t].cause = RD_TRAP;
          trap_d[t].valid = 1'b1;
        end else if (commit.head_refetch[t]) begin
          redirect_d[t].cause = RD_REFETCH;
        end else begin
          redirect_d[t].cause = RD_INTERRUPT;
          trap_d[t].valid = 1'b1;
          trap_d[t].is_irq = 1'b1;
        end
        if (trap_d[t].valid) begin
          trap_d[t].cause = commit.head_cause[t];
          trap_d[t].pc = commit.head_pc[t];
          trap_d[t].tval = commit.head_tval[t];
        end
      end

      // Kill, restore and redirect
      kill_d[t].valid = head_event[t] || branch_event[t];
      kill_d[t].all = head_event[t];
      kill_d[t].rob = ({ROB_ID_W{head_event[t]}} & commit.head_rob[t])
                      | ({ROB_ID_W{take[t][PC_PARTS][0]}} & resolution[0].rob)
                      | ({ROB_ID_W{take[t][PC_PARTS][1]}} & resolution[1].rob);
      restore_d[t] = |take[t][PC_PARTS];
      ckpt_d[t] = ({CKPT_W{take[t][PC_PARTS][0]}} & resolution[0].ckpt)
                  | ({CKPT_W{take[t][PC_PARTS][1]}} & resolution[1].ckpt);
      redirect_d[t].valid = head_event[t] || branch_event[t];
      for (int part = 0; part < PC_PARTS; part++) begin
        redirect_d[t].pc[part*PC_PART_W+:PC_PART_W] =
            ({PC_PART_W{head_event[t]}} & head_target[part*PC_PART_W+:PC_PART_W])
            | ({PC_PART_W{take[t][part][0]}} & resolution[0].br_target[part*PC_PART_W+:PC_PART_W])
            | ({PC_PART_W{take[t][part][1]}} & resolution[1].br_target[part*PC_PART_W+:PC_PART_W]);
      end
    end
  end

  // CHECKPOINT FREES
  // A correct resolution in the range of the kill decided this cycle is not
  // freed here, because the restore in the next cycle frees it already. A
  // correct resolution is no mispredict itself, so only a mispredict of the
  // same thread on the other port can kill it.
  logic     [NUM_BRANCH_PORTS-1:0] free_d;
  ckpt_id_t [NUM_BRANCH_PORTS-1:0] free_id_d;

  always_comb begin
    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      logic behind;  // this port's branch is younger than the other's
      behind = (i == 0) ? first_younger : second_younger;
      free_d[i] = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (correct[t][i] && !head_event[t] && !(hit[t][1-i] && behind)) begin
          free_d[i] = 1'b1;
        end
      end
      free_id_d[i] = free_d[i] ? resolution[i].ckpt : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_q <= '0;
      restore_q <= '0;
      ckpt_q <= '0;
      redirect_q <= '0;
      trap_q <= '0;
      free_q <= '0;
      free_id_q <= '0;
    end else begin
      kill_q <= kill_d;
      restore_q <= restore_d;
      ckpt_q <= ckpt_d;
      redirect_q <= redirect_d;
      trap_q <= trap_d;
      free_q <= free_d;
      free_id_q <= free_id_d;
    end
  end

  // RESTORE CYCLE OUTPUTS
  assign flush.kill = kill_q;
  assign flush.restore_ckpt = restore_q;
  assign flush.ckpt = ckpt_q;
  assign flush.ckpt_free = free_q;
  assign flush.ckpt_free_id = free_id_q;
  assign redirect = redirect_q;
  assign trap = trap_q;

endmodule
