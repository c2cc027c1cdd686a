// Assertions bound to kv_engine.
module kv_engine_chk
  import kv_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input kill_t [NUM_THREADS-1:0] kill,

    // FREE LISTS
    input logic  [              INT_PREGS-1:0] int_avail,
    input logic  [$clog2(PREPICK_DEPTH+1)-1:0] int_prepick_count,
    input ptag_t [          PREPICK_DEPTH-1:0] int_prepick_tag,
    input logic  [                 TAKE_W-1:0] int_pop_count,
    input logic  [               FP_PREGS-1:0] fp_avail,
    input logic  [$clog2(PREPICK_DEPTH+1)-1:0] fp_prepick_count,
    input ptag_t [          PREPICK_DEPTH-1:0] fp_prepick_tag,
    input logic  [                 TAKE_W-1:0] fp_pop_count,

    // MAP
    input logic  [INT_PREGS-1:0] int_valid,
    input tid_t  [INT_PREGS-1:0] int_owner,
    input areg_t [INT_PREGS-1:0] int_name,
    input logic  [ FP_PREGS-1:0] fp_valid,
    input tid_t  [ FP_PREGS-1:0] fp_owner,
    input areg_t [ FP_PREGS-1:0] fp_name,

    // UNCOMMITTED DESTINATIONS
    input logic [NUM_THREADS-1:0][PCOUNT_W-1:0] int_inflight,
    input logic [NUM_THREADS-1:0][PCOUNT_W-1:0] fp_inflight
);

  localparam int unsigned COUNT_W = PCOUNT_W + 2;

  typedef logic [COUNT_W-1:0] count_t;

  // FREE VECTORS
  logic [INT_PREGS-1:0] int_free;
  logic [ FP_PREGS-1:0] fp_free;

  always_comb begin
    int_free = int_avail;
    fp_free  = fp_avail;
    for (int j = 0; j < PREPICK_DEPTH; j++) begin
      for (int p = 0; p < INT_PREGS; p++) begin
        if (j < int'(int_prepick_count) && int_prepick_tag[j] == ptag_t'(p)) begin
          int_free[p] = 1'b1;
        end
      end
      for (int p = 0; p < FP_PREGS; p++) begin
        if (j < int'(fp_prepick_count) && fp_prepick_tag[j] == ptag_t'(p)) begin
          fp_free[p] = 1'b1;
        end
      end
    end
  end

  // VALID ENTRIES PER NAME
  logic [NUM_THREADS-1:0][ARCH_REGS-1:0] int_seen;
  logic [NUM_THREADS-1:0][ARCH_REGS-1:0] fp_seen;
  logic                                  int_twice;
  logic                                  fp_twice;

  always_comb begin
    int_seen  = '0;
    fp_seen   = '0;
    int_twice = 1'b0;
    fp_twice  = 1'b0;
    for (int p = 0; p < INT_PREGS; p++) begin
      if (int_valid[p]) begin
        int_twice = int_twice || int_seen[int_owner[p]][int_name[p]];
        int_seen[int_owner[p]][int_name[p]] = 1'b1;
      end
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      if (fp_valid[p]) begin
        fp_twice = fp_twice || fp_seen[fp_owner[p]][fp_name[p]];
        fp_seen[fp_owner[p]][fp_name[p]] = 1'b1;
      end
    end
  end

  // COUNTS
  // Dispatch counts every granted destination until it commits, and tags of
  // the group in RN1 are still in the registered free list, so the RN1 take
  // is subtracted. In a restore cycle dispatch already shows the restored
  // counts while the map and free lists change at the end of the cycle, so
  // the count is not checked then.
  count_t int_free_count;
  count_t fp_free_count;
  count_t int_valid_count;
  count_t fp_valid_count;
  count_t int_held_count;
  count_t fp_held_count;
  logic   restoring;

  always_comb begin
    int_free_count  = '0;
    fp_free_count   = '0;
    int_valid_count = '0;
    fp_valid_count  = '0;
    for (int p = 0; p < INT_PREGS; p++) begin
      int_free_count  = int_free_count + count_t'(int_free[p]);
      int_valid_count = int_valid_count + count_t'(int_valid[p]);
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      fp_free_count  = fp_free_count + count_t'(fp_free[p]);
      fp_valid_count = fp_valid_count + count_t'(fp_valid[p]);
    end
    int_held_count = '0;
    fp_held_count  = '0;
    restoring      = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int_held_count = int_held_count + count_t'(int_inflight[t]);
      fp_held_count  = fp_held_count + count_t'(fp_inflight[t]);
      restoring      = restoring || kill[t].valid;
    end
    int_held_count = int_held_count - count_t'(int_pop_count);
    fp_held_count  = fp_held_count - count_t'(fp_pop_count);
  end

  // PROPERTIES
  a_int_free_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (int_free & int_valid) == '0)
  else $error("engine: an integer register is both free and mapped");

  a_fp_free_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fp_free & fp_valid) == '0)
  else $error("engine: an FP register is both free and mapped");

  a_int_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) int_seen == '1 && !int_twice)
  else $error("engine: an integer architectural register has no or two valid map entries");

  a_fp_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fp_seen == '1 && !fp_twice)
  else $error("engine: an FP architectural register has no or two valid map entries");

  a_int_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      restoring || int_free_count + int_valid_count + int_held_count == count_t'(INT_PREGS))
  else
    $error(
        "engine: integer registers free %0d, mapped %0d, awaiting %0d",
        int_free_count,
        int_valid_count,
        int_held_count
    );

  a_fp_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      restoring || fp_free_count + fp_valid_count + fp_held_count == count_t'(FP_PREGS))
  else
    $error(
        "engine: FP registers free %0d, mapped %0d, awaiting %0d",
        fp_free_count,
        fp_valid_count,
        fp_held_count
    );

endmodule

bind kv_engine kv_engine_chk u_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(u_flush_if.kill),
    .int_avail(u_int_free_list.avail_q),
    .int_prepick_count(u_int_fl_if.prepick_count),
    .int_prepick_tag(u_int_fl_if.prepick_tag),
    .int_pop_count(u_int_fl_if.pop_count),
    .fp_avail(u_fp_free_list.avail_q),
    .fp_prepick_count(u_fp_fl_if.prepick_count),
    .fp_prepick_tag(u_fp_fl_if.prepick_tag),
    .fp_pop_count(u_fp_fl_if.pop_count),
    .int_valid(u_map_if.int_valid),
    .int_owner(u_map_if.int_owner),
    .int_name(u_rename.u_int_cam.entry_name),
    .fp_valid(u_map_if.fp_valid),
    .fp_owner(u_map_if.fp_owner),
    .fp_name(u_rename.u_fp_cam.entry_name),
    .int_inflight(u_credit_if.int_inflight),
    .fp_inflight(u_credit_if.fp_inflight)
);
