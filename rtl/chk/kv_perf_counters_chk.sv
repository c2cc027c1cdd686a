// Assertions bound to kv_perf_counters.
module kv_perf_counters_chk
  import kv_pkg::*;
  import kv_ctrl_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic [APB_DATA_W-1:0] read_data_next,
    input logic [63:0] cycles,
    input logic [31:0] issue_used,
    input logic [31:0] horizontal_waste,
    input logic [31:0] vertical_waste,
    input logic [31:0] issue_used_next,
    input logic [31:0] horizontal_waste_next,
    input logic [31:0] vertical_waste_next,
    input logic [NUM_THREADS-1:0][NUM_STALL_CAUSES-1:0] stall_pending
);

  localparam logic [APB_ADDR_W-1:0] THREAD_END = APB_ADDR_W'(12'h200 + 12'h80 * NUM_THREADS);

  // READ PORT
  a_hit_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) counter_hit(paddr) |-> paddr[1:0] == 2'b00);

  a_hit_mapped_thread :
  assert property (@(posedge clk) disable iff (!rst_n) counter_hit(paddr) |-> paddr < THREAD_END);

  a_data_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) prdata != '0 |-> psel && penable && !pwrite);

  // The data leaves a register decoded in the cycle before, and an address
  // off the map, which the register block refuses, reads zero.
  a_prdata_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> prdata == $past(
      read_data_next
  ));

  a_prdata_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> prdata == '0);

  a_no_data_off_map :
  assert property (@(posedge clk) disable iff (!rst_n) !ctrl_reg_hit(
      paddr
  ) && !counter_hit(
      paddr
  ) |-> read_data_next == '0);

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear |=> cycles == '0 && issue_used == '0 && horizontal_waste == '0
              && vertical_waste == '0);

  // STALL EVENTS
  // A thread loses its slots to one cause at most, and the pending event
  // of a clear's cycle is dropped with the counters.
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_stall
    a_stall_one_cause :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stall_pending[t]));
  end

  a_stall_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> stall_pending == '0);

  a_cycles_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      clear
  ) |-> cycles == $past(
      cycles
  ) + 1);

  // Every cycle adds either the nine ports to used and horizontal waste, or
  // one to vertical waste, so the sums stay tied to the cycle count. The
  // slot counts trail by a cycle, so their next values are compared.
  a_slot_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(issue_used_next + horizontal_waste_next)
    == 32'(NUM_ISSUE_PORTS * (cycles[31:0] - vertical_waste_next)));

endmodule

bind kv_perf_counters kv_perf_counters_chk u_kv_perf_counters_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(perf.clear),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .prdata(prdata),
    .read_data_next(read_data_next),
    .cycles({cycles_hi_next, cycles[31:0]}),
    .issue_used(issue_used),
    .horizontal_waste(horizontal_waste),
    .vertical_waste(vertical_waste),
    .issue_used_next(issue_used_next),
    .horizontal_waste_next(horizontal_waste_next),
    .vertical_waste_next(vertical_waste_next),
    .stall_pending(stall_pending_q)
);
