// APB register block: mode, policy, caps, status and counter reads.
module kv_ctrl_apb
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic psel,
    input  logic penable,
    input  logic pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,
    kv_cfg_if.ctrl cfg,
    kv_perf_if.ctrl perf
);

  assign prdata = '0;
  assign pready = 1'b1;
  assign pslverr = 1'b0;
  assign cfg.mode = MODE_SMT1;
  assign cfg.active = tmask_t'(1);
  assign cfg.policy = POLICY_RR;
  assign cfg.cap_int_reg = '0;
  assign cfg.cap_fp_reg = '0;
  assign cfg.cap_iq = '0;
  assign cfg.cap_ckpt = '0;
  assign cfg.drain = 1'b0;
  assign cfg.repartition = 1'b0;
  assign perf.rd_addr = '0;
  assign perf.clear = 1'b0;

endmodule
