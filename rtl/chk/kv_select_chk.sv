// Bound check that a micro-op is selected again only after a replay.
module kv_select_chk
  import kv_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input sel_uop_t   [NUM_ISSUE_PORTS-1:0] sel_uop,
    input shadow_t                          close_mask,
    input shadow_t                          cancel_mask,
    input kill_t      [    NUM_THREADS-1:0] kill,
    input commit_t    [          WIDTH-1:0] commit,
    input ld_status_t [ NUM_LOAD_PORTS-1:0] ld_status
);

  localparam int unsigned ROB_IDS = 2 * ROB_ENTRIES;  // index and wrap bit
  localparam int unsigned SLOT_WINDOW = 1;  // a select's slots resolve by the next cycle

  // One record per reorder buffer id of each thread, from its first select
  // until it commits or is killed. The id is then free for a new micro-op.
  typedef struct {
    bit      selected;
    bit      cancelled;     // a slot of the last select was cancelled
    bit      bank;          // the load itself met a bank conflict
    shadow_t live;          // slots of the last select not yet closed or cancelled
    longint  select_cycle;
    int      port;
  } record_t;

  typedef struct {
    int     tid;
    int     rob;
    longint select_cycle;
  } open_t;

  record_t records                                          [NUM_THREADS] [ROB_IDS];
  open_t   open_list                                        [          $];
  longint  cycle;
  longint  selects;
  longint  reselect_bank;
  longint  reselect_chain;
  longint  status_bank;
  longint  status_miss;
  longint  violations;
  int      hit_status_q;  // load statuses of the last cycle
  int      other_status_q;

  initial begin
    cycle = 0;
    selects = 0;
    reselect_bank = 0;
    reselect_chain = 0;
    status_bank = 0;
    status_miss = 0;
    violations = 0;
  end

  function automatic void violation(input string what);
    violations++;
    $error("select check, cycle %0d: %s", cycle, what);
  endfunction

  // PER CYCLE
  // Slot events of this cycle reach earlier selects first, then the load
  // status, then this cycle's selects, and last the kills and commits, which
  // also remove what was selected in their own cycle. A select may carry only
  // slots that close or cancel in its own cycle or the next.
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (records[t, r]) records[t][r] = '{default: '0};
      open_list.delete();
      hit_status_q   = 0;
      other_status_q = 0;
    end else begin
      open_t still_open[$];

      // SLOT EVENTS AGAINST LOAD STATUS
      // The status comes a cycle before the close or cancel it causes, and a
      // load killed or cancelled in between causes neither.
      if ($countones(cancel_mask) > other_status_q) begin
        violation($sformatf(
                  "%0d slots cancelled after %0d miss or bank conflict statuses",
                  $countones(
                      cancel_mask
                  ),
                  other_status_q
                  ));
      end
      if ($countones(close_mask) > hit_status_q) begin
        violation($sformatf(
                  "%0d slots closed after %0d hit statuses", $countones(close_mask), hit_status_q));
      end
      hit_status_q   = 0;
      other_status_q = 0;
      for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
        if (ld_status[p].valid) begin
          if (ld_status[p].status == LD_HIT) begin
            hit_status_q++;
          end else begin
            other_status_q++;
          end
        end
      end

      // SLOT EVENTS
      foreach (open_list[i]) begin
        open_t entry;
        entry = open_list[i];
        if (!records[entry.tid][entry.rob].selected ||
            records[entry.tid][entry.rob].select_cycle != entry.select_cycle) begin
          continue;
        end
        if ((records[entry.tid][entry.rob].live & cancel_mask) != '0) begin
          records[entry.tid][entry.rob].cancelled = 1'b1;
        end
        records[entry.tid][entry.rob].live &= ~(close_mask | cancel_mask);
        if (records[entry.tid][entry.rob].live == '0) begin
          continue;
        end
        if (cycle - entry.select_cycle >= SLOT_WINDOW) begin
          violation($sformatf(
                    "thread %0d rob %0d selected at cycle %0d holds slots %b that never resolved",
                    entry.tid,
                    entry.rob,
                    entry.select_cycle,
                    records[entry.tid][entry.rob].live
                    ));
          records[entry.tid][entry.rob].live = '0;
          continue;
        end
        still_open.push_back(entry);
      end
      open_list = still_open;

      // LOAD STATUS
      for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
        if (ld_status[p].valid && ld_status[p].status == LD_BANK) begin
          status_bank++;
          if (records[ld_status[p].tid][ld_status[p].rob].selected) begin
            records[ld_status[p].tid][ld_status[p].rob].bank = 1'b1;
          end
        end
        if (ld_status[p].valid && ld_status[p].status == LD_MISS) begin
          status_miss++;
        end
      end

      // SELECTS
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        if (sel_uop[p].valid) begin
          int unsigned tid;
          int unsigned rob;
          tid = int'(sel_uop[p].tid);
          rob = int'(sel_uop[p].rob);
          selects++;
          if (records[tid][rob].selected) begin
            if (records[tid][rob].select_cycle == cycle) begin
              violation($sformatf(
                        "thread %0d rob %0d selected on ports %0d and %0d",
                        tid,
                        rob,
                        records[tid][rob].port,
                        p
                        ));
            end else if (records[tid][rob].bank) begin
              reselect_bank++;
            end else if (records[tid][rob].cancelled) begin
              reselect_chain++;
            end else begin
              violation($sformatf(
                        "thread %0d rob %0d reselected on port %0d, %0s",
                        tid,
                        rob,
                        p,
                        $sformatf(
                            "first on port %0d at cycle %0d, no slot cancelled",
                            records[tid][rob].port,
                            records[tid][rob].select_cycle
                        )
                        ));
            end
          end
          records[tid][rob].selected = 1'b1;
          records[tid][rob].bank = 1'b0;
          records[tid][rob].cancelled = (sel_uop[p].shadow & cancel_mask) != '0;
          records[tid][rob].live = sel_uop[p].shadow & ~close_mask & ~cancel_mask;
          records[tid][rob].select_cycle = cycle;
          records[tid][rob].port = p;
          if (records[tid][rob].live != '0) begin
            open_list.push_back('{tid: tid, rob: rob, select_cycle: cycle});
          end
        end
      end

      // KILLS AND COMMITS
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (kill[t].valid) begin
          for (int r = 0; r < ROB_IDS; r++) begin
            if (is_killed(kill[t], rob_id_t'(r))) begin
              records[t][r] = '{default: '0};
            end
          end
        end
      end
      for (int s = 0; s < WIDTH; s++) begin
        if (commit[s].valid) begin
          records[commit[s].tid][commit[s].rob] = '{default: '0};
        end
      end
    end
    cycle++;
  end

  // SUMMARY
  final begin
    $display("select check: %0d selects, %0d violations", selects, violations);
    $display("select check: reselects %0d after a bank conflict, %0d in a cancelled chain",
             reselect_bank, reselect_chain);
    $display("select check: load status %0d miss, %0d bank conflict", status_miss, status_bank);
  end

endmodule

bind kv_engine kv_select_chk u_select_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sel_uop({u_sel_fp_if.uop, u_sel_mem_if.uop, u_sel_b_if.uop, u_sel_a_if.uop}),
    .close_mask(u_bypass_if.close_mask),
    .cancel_mask(u_bypass_if.cancel_mask),
    .kill(u_flush_if.kill),
    .commit(u_commit_if.cm),
    .ld_status(u_wb_if.ld_status)
);
