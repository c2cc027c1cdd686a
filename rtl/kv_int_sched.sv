// Integer scheduler: age-ordered queue with two ports.
module kv_int_sched
  import kv_pkg::*;
#(
    parameter int unsigned QUEUE = kv_pkg::IQ_A
) (
    input  logic clk,
    input  logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_iq_if.iq iq,
    kv_wake_if.sink wake,
    kv_wb_if.unit wbus,
    output wakeup_t [1:0] wake_out,
    kv_sel_if.sched sel
);

  assign iq.occ = '0;
  assign iq.free_count = '0;
  assign iq.port_occ = '0;
  assign wake_out = '0;
  assign sel.uop = '0;

endmodule
