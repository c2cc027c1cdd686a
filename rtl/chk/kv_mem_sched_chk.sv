// Assertions bound to kv_mem_sched.
module kv_mem_sched_chk
  import kv_pkg::*;
#(
    parameter int unsigned ENTRIES = 40,
    parameter int unsigned PORTS   = 3
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic      [    ENTRIES-1:0]                      valid_q,
    input logic      [    ENTRIES-1:0]                      valid_d,
    input logic      [    ENTRIES-1:0]                      issued_q,
    input logic      [    ENTRIES-1:0]                      killed,
    input logic      [    ENTRIES-1:0]                      alloc,
    input shadow_t   [    ENTRIES-1:0]                      entry_shadow,
    input logic      [      PORTS-1:0][        ENTRIES-1:0] pick,
    input logic      [      PORTS-1:0][        ENTRIES-1:0] grant,
    input logic      [      PORTS-1:0]                      sel_ok,
    input logic      [    ENTRIES-1:0][                1:0] int_read,
    input shadow_t                                          close_now,
    input shadow_t                                          cancel_now,
    input logic      [            1:0]                      resolve_valid,
    input logic      [            1:0][$clog2(ENTRIES)-1:0] resolve_entry,
    input logic      [      WIDTH-1:0]                      wr_ok,
    input logic      [      WIDTH-1:0]                      wr_valid,
    input iq_entry_t [      WIDTH-1:0]                      wr_entry,
    input logic      [ IQ_COUNT_W-1:0]                      free_count,
    input logic      [NUM_THREADS-1:0][     IQ_COUNT_W-1:0] occ
);

  // SELECT
  // The budget holds for the picks that pass it, killed ones included.
  logic [PORTS-1:0][ENTRIES-1:0] sel_grant;
  logic [      2:0]              reads;

  always_comb begin
    reads = '0;
    for (int p = 0; p < PORTS; p++) begin
      sel_grant[p] = sel_ok[p] ? grant[p] : '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (sel_ok[p] && pick[p][i]) begin
          reads = reads + 3'(int_read[i][0]) + 3'(int_read[i][1]);
        end
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant[0]
  ) && $onehot0(
      grant[1]
  ) && $onehot0(
      grant[2]
  ));
  a_grant_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant[0] & grant[1]) == '0 && (grant[0] & grant[2]) == '0 && (grant[1] & grant[2]) == '0);
  a_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((sel_grant[0] | sel_grant[1] | sel_grant[2]) & ~(valid_q & ~issued_q & ~killed)) == '0);
  a_read_budget :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= 3'd3);

  // SLOTS
  a_close_cancel_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (close_now & cancel_now) == '0);

  // An entry leaves only by a kill or once no live slot is in its mask.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_free_no_live_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[i] && !valid_d[i] && !killed[i] |-> (entry_shadow[i] & ~close_now) == '0);
    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc[i] |-> !valid_q[i]);
  end

  for (genvar l = 0; l < 2; l++) begin : g_resolve
    a_resolve_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
      resolve_valid[l] && !killed[resolve_entry[l]] |->
        valid_q[resolve_entry[l]] && issued_q[resolve_entry[l]]);
  end

  // WRITES
  for (genvar k = 0; k < WIDTH; k++) begin : g_write
    a_write_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid[k] |-> wr_entry[k].port inside {4'(PORT_LD0), 4'(PORT_LD1), 4'(PORT_ST)});
    a_write_two_sources :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[k] |-> !wr_entry[k].src3_valid);
  end

  a_write_fits :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(alloc) == $countones(wr_ok));

  // OCCUPANCY
  logic [IQ_COUNT_W+1:0] occ_sum;

  always_comb begin
    occ_sum = (IQ_COUNT_W + 2)'(free_count);
    for (int t = 0; t < NUM_THREADS; t++) begin
      occ_sum = occ_sum + (IQ_COUNT_W + 2)'(occ[t]);
    end
  end

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occ_sum == (IQ_COUNT_W + 2)'(ENTRIES));

endmodule

bind kv_mem_sched kv_mem_sched_chk #(
    .ENTRIES(kv_pkg::MEM_IQ_ENTRIES),
    .PORTS  (3)
) u_kv_mem_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_q(u_core.valid_q),
    .valid_d(u_core.valid_next),
    .issued_q(u_core.issued_q),
    .killed(u_core.killed),
    .alloc(u_core.written),
    .entry_shadow(u_core.held_mask),
    .pick(pick),
    .grant(u_core.grant),
    .sel_ok(sel_ok),
    .int_read(int_read),
    .close_now(close_now),
    .cancel_now(cancel_now),
    .resolve_valid(resolve_valid),
    .resolve_entry(resolve_entry),
    .wr_ok(u_core.write_live),
    .wr_valid(iq.wr_valid),
    .wr_entry(iq.wr_entry),
    .free_count(iq.free_count),
    .occ(iq.occ)
);
