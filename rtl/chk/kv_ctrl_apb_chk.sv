// Assertions bound to kv_ctrl_apb.
module kv_ctrl_apb_chk
  import kv_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   psel,
    input logic   penable,
    input logic   pwrite,
    input logic   pready,
    input logic   pslverr,
    input logic   error_next,
    input mode_e  mode,
    input tmask_t active,
    input logic   drain,
    input logic   repartition,
    input logic   idle
);

  // APB
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  // The error leaves a register decoded in the cycle before.
  a_pslverr_registered :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr == $past(error_next));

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
    .pready(pready),
    .pslverr(pslverr),
    .error_next(error_next),
    .mode(cfg.mode),
    .active(cfg.active),
    .drain(cfg.drain),
    .repartition(cfg.repartition),
    .idle(cfg.idle)
);
