// Assertions bound to kv_ctrl_apb.
module kv_ctrl_apb_chk
  import kv_pkg::*;
  import kv_ctrl_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic pready,
    input logic pslverr,
    input logic decoded,
    input mode_e mode,
    input tmask_t active,
    input logic drain,
    input logic repartition,
    input logic idle
);

  // APB
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  // A counter read waits one cycle, every other transfer none.
  a_register_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable && !counter_wait(
      pwrite, paddr
  ) |=> pready);

  a_counter_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable && counter_wait(
      pwrite, paddr
  ) |=> !pready ##1 pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // Nothing decoded before reset survives it.
  a_decode_cleared_by_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !decoded);

  // MODE DRAIN
  a_repartition_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) repartition |-> drain);

  a_repartition_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) repartition |=> !repartition);

  a_repartition_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) repartition |-> $past(idle));

  a_drain_ends_after_repartition :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      drain
  ) |-> $past(
      repartition
  ));

  a_mode_changes_after_repartition :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      repartition
  ) |-> $stable(
      mode
  ) && $stable(
      active
  ));

  a_active_matches_mode :
  assert property (@(posedge clk) disable iff (!rst_n) active == mode_active(mode));

endmodule

bind kv_ctrl_apb kv_ctrl_apb_chk u_kv_ctrl_apb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pready(pready),
    .pslverr(pslverr),
    .decoded(decoded_q),
    .mode(cfg.mode),
    .active(cfg.active),
    .drain(cfg.drain),
    .repartition(cfg.repartition),
    .idle(cfg.idle)
);
