// APB register block: mode, policy, caps, drain, errors and writes.
module kv_ctrl_apb
  import kv_pkg::*;
  import kv_ctrl_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic pready,
    output logic pslverr,
    kv_cfg_if.ctrl cfg,
    kv_perf_if.ctrl perf
);

  localparam int unsigned DRAIN_CYCLES = 4;  // TS to the reorder buffer's idle flop
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_WAIT,
    DRAIN_SWITCH
  } drain_state_e;

  // REGISTERS
  ctrl_regs_t                       regs;
  mode_e                            mode_in_force;
  part_t                            part;
  tmask_t                           active;
  logic                             counter_clear;
  drain_state_e                     drain_state;
  drain_state_e                     drain_state_next;
  logic         [DRAIN_COUNT_W-1:0] drain_count;
  logic                             drain_q;
  logic                             repartition_q;
  logic         [     PCOUNT_W-1:0] cap_int_reg_q;  // saturated for the consumers
  logic         [     PCOUNT_W-1:0] cap_fp_reg_q;
  logic         [ CKPT_COUNT_W-1:0] cap_ckpt_q;

  // ACCESS DECODE
  logic                             decode;
  logic                             decoded_q;  // the transfer on the bus is decoded
  logic                             wait_q;  // counter read in its wait state
  logic                             complete;
  logic                             reg_writable;
  logic                             write_illegal;
  logic                             error;
  logic                             error_q;
  logic                             write_accept_q;
  logic                             write_ok;

  // A drain is busy in the access cycle exactly when it is waiting in the
  // decode cycle, since only an accepted MODE write starts one.
  logic                             busy_at_access;

  // The decode is loaded in any selected cycle that has none, whatever
  // penable shows. The flag clears in reset, so a setup phase in reset, or
  // an access phase held through it, is decoded again in the first cycle
  // after reset and completes from there.
  // The engine masks pready and pslverr with rst_n at its ports, so the
  // reset does not pass through this unit. A completion in reset loads
  // nothing, because every register that it loads is reset.
  assign decode   = psel && !decoded_q;
  assign pready   = decoded_q && !wait_q;
  assign complete = psel && penable && pready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded_q <= 1'b0;
      wait_q    <= 1'b0;
    end else begin
      decoded_q <= psel && !complete;
      wait_q    <= decode && counter_wait(pwrite, paddr);
    end
  end

  assign busy_at_access = drain_state == DRAIN_WAIT;

  // Write data above the widest field is ignored.
  // verilator lint_off UNUSEDSIGNAL
  logic [APB_DATA_W-1:CAP_REG_W] pwdata_ignored;
  // verilator lint_on UNUSEDSIGNAL
  assign pwdata_ignored = pwdata[APB_DATA_W-1:CAP_REG_W];

  assign reg_writable = paddr inside {
    ADDR_MODE,
    ADDR_POLICY,
    ADDR_COUNTER_CTRL,
    ADDR_CAP_INT_REG,
    ADDR_CAP_FP_REG,
    ADDR_CAP_IQ_A,
    ADDR_CAP_IQ_B,
    ADDR_CAP_IQ_MEM,
    ADDR_CAP_IQ_FP,
    ADDR_CAP_CKPT
  };

  // ERRORS
  always_comb begin
    write_illegal = 1'b0;
    if (paddr == ADDR_MODE) begin
      unique case (pwdata[MODE_W-1:0])
        MODE_SMT1, MODE_SMT2: write_illegal = busy_at_access;
        MODE_SMT4: write_illegal = (NUM_THREADS < 4) || busy_at_access;
        default: write_illegal = 1'b1;
      endcase
    end else if (paddr == ADDR_POLICY) begin
      write_illegal = pwdata[POLICY_W-1:0] == 2'd3;
    end
  end

  // The counters answer the reads and decode the same map.
  assign error = pwrite ? (!reg_writable || write_illegal) : !(ctrl_reg_hit(
      paddr
  ) || counter_hit(
      paddr
  ));

  // RESPONSE REGISTERS
  // Reset rather than loaded by a decode in reset, whose error still sees
  // the drain state from before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q        <= 1'b0;
      write_accept_q <= 1'b0;
    end else if (decode) begin
      error_q        <= error;
      write_accept_q <= pwrite && !error;
    end
  end

  assign pslverr  = pready && error_q;
  assign write_ok = complete && write_accept_q;

  // WRITES
  // A cap wider than its consumer saturates rather than wrapping to a small
  // limit. The saturated copy is written beside the register, so the
  // consumers take it straight from a flop.
  function automatic logic [CAP_REG_W-1:0] cap_out(input logic [CAP_REG_W-1:0] value,
                                                   input int unsigned width);
    if ((value >> width) != '0) begin
      return (CAP_REG_W'(1) << width) - CAP_REG_W'(1);
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs <= CTRL_REGS_RESET;
      counter_clear <= 1'b0;
      cap_int_reg_q <= PCOUNT_W'(cap_out(CAP_INT_REG_RESET, PCOUNT_W));
      cap_fp_reg_q <= PCOUNT_W'(cap_out(CAP_FP_REG_RESET, PCOUNT_W));
      cap_ckpt_q <= CKPT_COUNT_W'(cap_out(CAP_REG_W'(CAP_CKPT_RESET), CKPT_COUNT_W));
    end else begin
      counter_clear <= write_ok && (paddr == ADDR_COUNTER_CTRL) && pwdata[0];
      if (write_ok) begin
        unique case (paddr)
          ADDR_MODE: regs.mode <= mode_e'(pwdata[MODE_W-1:0]);
          ADDR_POLICY: regs.policy <= policy_e'(pwdata[POLICY_W-1:0]);
          ADDR_CAP_INT_REG: begin
            regs.cap_int_reg <= pwdata[CAP_REG_W-1:0];
            cap_int_reg_q <= PCOUNT_W'(cap_out(pwdata[CAP_REG_W-1:0], PCOUNT_W));
          end
          ADDR_CAP_FP_REG: begin
            regs.cap_fp_reg <= pwdata[CAP_REG_W-1:0];
            cap_fp_reg_q <= PCOUNT_W'(cap_out(pwdata[CAP_REG_W-1:0], PCOUNT_W));
          end
          ADDR_CAP_IQ_A: regs.cap_iq_a <= pwdata[CAP_IQ_W-1:0];
          ADDR_CAP_IQ_B: regs.cap_iq_b <= pwdata[CAP_IQ_W-1:0];
          ADDR_CAP_IQ_MEM: regs.cap_iq_mem <= pwdata[CAP_IQ_W-1:0];
          ADDR_CAP_IQ_FP: regs.cap_iq_fp <= pwdata[CAP_IQ_W-1:0];
          ADDR_CAP_CKPT: begin
            regs.cap_ckpt <= pwdata[CAP_CKPT_W-1:0];
            cap_ckpt_q <= CKPT_COUNT_W'(cap_out(CAP_REG_W'(pwdata[CAP_CKPT_W-1:0]), CKPT_COUNT_W));
          end
          default: ;
        endcase
      end
    end
  end

  // MODE DRAIN
  // Thread select stops from W+1, one cycle after the MODE write completes.
  // The group it took in W is in the reorder buffer from W+4 and shows in
  // the idle flop from W+5, the fourth drain cycle after entry, so idle is
  // trusted only from then on. A stage added between thread select and the
  // reorder buffer must raise DRAIN_CYCLES. The drain and repartition
  // outputs are flopped from the next state.
  always_comb begin
    drain_state_next = drain_state;
    unique case (drain_state)
      DRAIN_IDLE: begin
        if (write_ok && paddr == ADDR_MODE) begin
          drain_state_next = DRAIN_WAIT;
        end
      end
      DRAIN_WAIT: begin
        if (drain_count == DRAIN_COUNT_W'(DRAIN_CYCLES) && cfg.idle) begin
          drain_state_next = DRAIN_SWITCH;
        end
      end
      DRAIN_SWITCH: drain_state_next = DRAIN_IDLE;
      default: drain_state_next = DRAIN_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_state <= DRAIN_IDLE;
      drain_count <= '0;
      drain_q <= 1'b0;
      repartition_q <= 1'b0;
      mode_in_force <= MODE_SMT1;
      part <= mode_partition(MODE_SMT1);
      active <= mode_active(MODE_SMT1);
    end else begin
      drain_state <= drain_state_next;
      drain_q <= drain_state_next != DRAIN_IDLE;
      repartition_q <= drain_state_next == DRAIN_SWITCH;
      if (drain_state != DRAIN_WAIT) begin
        drain_count <= '0;
      end else if (drain_count != DRAIN_COUNT_W'(DRAIN_CYCLES)) begin
        drain_count <= drain_count + 1'b1;
      end
      if (drain_state == DRAIN_SWITCH) begin
        mode_in_force <= regs.mode;
        part <= mode_partition(regs.mode);
        active <= mode_active(regs.mode);
      end
    end
  end

  // CONFIGURATION OUT
  assign cfg.mode = mode_in_force;
  assign cfg.part = part;
  assign cfg.active = active;
  assign cfg.policy = regs.policy;
  assign cfg.cap_int_reg = cap_int_reg_q;
  assign cfg.cap_fp_reg = cap_fp_reg_q;
  assign cfg.cap_iq[IQ_A] = regs.cap_iq_a;
  assign cfg.cap_iq[IQ_B] = regs.cap_iq_b;
  assign cfg.cap_iq[IQ_MEM] = regs.cap_iq_mem;
  assign cfg.cap_iq[IQ_FP] = regs.cap_iq_fp;
  assign cfg.cap_ckpt = cap_ckpt_q;
  assign cfg.drain = drain_q;
  assign cfg.repartition = repartition_q;
  assign perf.regs = regs;
  assign perf.clear = counter_clear;

endmodule
