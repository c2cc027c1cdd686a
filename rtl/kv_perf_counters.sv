// Performance counters, and the read port of the APB register map.
module kv_perf_counters
  import kv_pkg::*;
  import kv_ctrl_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    output logic [APB_DATA_W-1:0] prdata,
    kv_cfg_if.counters cfg,
    kv_commit_if.unit commit,
    kv_perf_if.counters perf
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned CYCLES_W = 64;
  localparam int unsigned ISSUE_COUNT_W = $clog2(NUM_ISSUE_PORTS + 1);
  localparam int unsigned BLOCK_W = APB_ADDR_W - THREAD_STRIDE_W;
  localparam int unsigned OFFSET_W = THREAD_STRIDE_W;
  localparam int unsigned STALL_INDEX_W = OFFSET_W - 2;
  localparam logic [BLOCK_W-1:0] FIRST_BLOCK = ADDR_THREAD_BASE[APB_ADDR_W-1:THREAD_STRIDE_W];

  typedef logic [COUNT_W-1:0] count_t;

  // EVENT REGISTERS
  // Events of thread t are kept only while t is active. A clear drops the
  // events of its own cycle as well as the held ones. Register read flops the
  // issues, thread select the takes and stall candidates, and the commit
  // counts arrive through the commit register, so each is shown in the cycle
  // after its own. What is shown in the cycle after a clear belongs to the
  // clear's cycle and is dropped.
  logic   [  NUM_THREADS-1:0][    LOAD_COUNT_W-1:0] replay_miss_q;
  logic   [  NUM_THREADS-1:0][    LOAD_COUNT_W-1:0] replay_bank_q;
  logic                                             clear_q;
  logic                                             issue_shown_q;  // an issue cycle is shown
  logic   [ISSUE_COUNT_W-1:0]                       issue_used_inc;
  logic   [ISSUE_COUNT_W-1:0]                       horizontal_inc;
  logic                                             vertical_inc;
  logic   [  NUM_THREADS-1:0][   ISSUE_COUNT_W-1:0] issued_event;
  logic   [  NUM_THREADS-1:0][          TAKE_W-1:0] committed_event;
  logic   [  NUM_THREADS-1:0][          TAKE_W-1:0] renamed_event;
  stall_e [  NUM_THREADS-1:0]                       stall_shown;
  logic   [  NUM_THREADS-1:0][NUM_STALL_CAUSES-1:0] stall_pending_q;

  always_comb begin
    issue_used_inc = '0;
    issued_event   = '0;
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      issue_used_inc = issue_used_inc + ISSUE_COUNT_W'(perf.issued[p]);
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (cfg.active[t] && perf.issued[p] && (perf.issued_tid[p] == tid_t'(t))) begin
          issued_event[t] = issued_event[t] + 1'b1;
        end
      end
    end
    if (clear_q || !issue_shown_q) begin
      issue_used_inc = '0;
      issued_event   = '0;
    end
    horizontal_inc = (issue_used_inc != '0) ? ISSUE_COUNT_W'(NUM_ISSUE_PORTS) - issue_used_inc : '0;
    vertical_inc = issue_shown_q && !clear_q && (issue_used_inc == '0);

    for (int t = 0; t < NUM_THREADS; t++) begin
      committed_event[t] = (!clear_q && cfg.active[t]) ? commit.count[t] : '0;
      renamed_event[t]   = (!clear_q && cfg.active[t]) ? perf.renamed[t] : '0;
      stall_shown[t]     = clear_q ? STALL_NONE : stall_pick(perf.stall_source, t, perf.renamed[t]);
    end
  end

  // The stall cause is picked here from the candidates, and the pick is too
  // deep to add behind it in the same cycle. It waits one cycle in a pending
  // flop per cause, and a read adds both the pending and the shown event.
  always_ff @(posedge clk) begin
    if (!rst_n || perf.clear) begin
      stall_pending_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
          stall_pending_q[t][c] <= (stall_shown[t] == stall_e'(c));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || perf.clear) begin
      replay_miss_q <= '0;
      replay_bank_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        replay_miss_q[t] <= cfg.active[t] ? perf.replay_miss[t] : '0;
        replay_bank_q[t] <= cfg.active[t] ? perf.replay_bank[t] : '0;
      end
    end
  end

  // The issue flops show their reset value in the first cycle after reset.
  // That is no cycle of the engine, so it counts as no vertical waste.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_q       <= 1'b0;
      issue_shown_q <= 1'b0;
    end else begin
      clear_q       <= perf.clear;
      issue_shown_q <= 1'b1;
    end
  end

  // READ PHASES
  // The same decode flag as the register block's, which drives pready. A
  // counter read is decoded in its setup phase and sampled in its wait
  // state, so no path runs from paddr through the counter mux.
  logic decode;
  logic decoded_q;
  logic wait_q;  // counter read in its wait state
  logic complete;

  assign decode   = psel && !decoded_q;
  assign complete = psel && penable && decoded_q && !wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded_q <= 1'b0;
      wait_q    <= 1'b0;
    end else begin
      decoded_q <= psel && !complete;
      wait_q    <= decode && counter_wait(pwrite, paddr);
    end
  end

  // COUNTER SELECT
  // Registered in the setup phase as one-hot selects. An address off the
  // counter map selects nothing and reads zero.
  localparam int unsigned ENGINE_CYCLES_LO = 0;
  localparam int unsigned ENGINE_CYCLES_HI = 1;
  localparam int unsigned ENGINE_ISSUE_USED = 2;
  localparam int unsigned ENGINE_HORIZONTAL = 3;
  localparam int unsigned ENGINE_VERTICAL = 4;
  localparam int unsigned NUM_ENGINE_COUNTERS = 5;
  localparam int unsigned FIELD_RENAMED = 0;
  localparam int unsigned FIELD_ISSUED = 1;
  localparam int unsigned FIELD_COMMITTED = 2;
  localparam int unsigned FIELD_REPLAY_MISS = 3;
  localparam int unsigned FIELD_REPLAY_BANK = 4;
  localparam int unsigned FIELD_STALL = 5;
  localparam int unsigned NUM_FIELDS = 6;

  logic [            BLOCK_W-1:0] block;
  logic [           OFFSET_W-1:0] offset;
  logic [      STALL_INDEX_W-1:0] stall_index;
  logic [            BLOCK_W-1:0] thread_block;
  logic                           hit;
  logic [        NUM_THREADS-1:0] thread_select;
  logic [         NUM_FIELDS-1:0] field_select;
  logic [   NUM_STALL_CAUSES-1:0] cause_select;
  logic [NUM_ENGINE_COUNTERS-1:0] engine_select;

  assign block = paddr[APB_ADDR_W-1:THREAD_STRIDE_W];
  assign offset = paddr[OFFSET_W-1:0];
  assign thread_block = block - FIRST_BLOCK;
  assign stall_index = offset[OFFSET_W-1:2] - STALL_INDEX_W'(OFFSET_STALL >> 2);
  assign hit = counter_hit(paddr);

  always_comb begin
    thread_select = '0;
    field_select  = '0;
    cause_select  = '0;
    engine_select = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_select[t] = hit && (block >= FIRST_BLOCK) && (thread_block == BLOCK_W'(t));
    end
    unique case (offset)
      OFFSET_W'(OFFSET_RENAMED): field_select[FIELD_RENAMED] = 1'b1;
      OFFSET_W'(OFFSET_ISSUED): field_select[FIELD_ISSUED] = 1'b1;
      OFFSET_W'(OFFSET_COMMITTED): field_select[FIELD_COMMITTED] = 1'b1;
      OFFSET_W'(OFFSET_REPLAY_MISS): field_select[FIELD_REPLAY_MISS] = 1'b1;
      OFFSET_W'(OFFSET_REPLAY_BANK): field_select[FIELD_REPLAY_BANK] = 1'b1;
      default: field_select[FIELD_STALL] = 1'b1;
    endcase
    for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
      cause_select[c] = stall_index == STALL_INDEX_W'(c);
    end
    if (hit) begin
      unique case (paddr)
        ADDR_CYCLES_LO: engine_select[ENGINE_CYCLES_LO] = 1'b1;
        ADDR_CYCLES_HI: engine_select[ENGINE_CYCLES_HI] = 1'b1;
        ADDR_ISSUE_USED: engine_select[ENGINE_ISSUE_USED] = 1'b1;
        ADDR_HORIZONTAL_WASTE: engine_select[ENGINE_HORIZONTAL] = 1'b1;
        ADDR_VERTICAL_WASTE: engine_select[ENGINE_VERTICAL] = 1'b1;
        default: ;
      endcase
    end
  end

  logic   [        NUM_THREADS-1:0] read_thread_q;
  logic   [         NUM_FIELDS-1:0] read_field_q;
  logic   [   NUM_STALL_CAUSES-1:0] read_cause_q;
  stall_e                           read_stall_cause_q;
  logic   [NUM_ENGINE_COUNTERS-1:0] read_engine_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_thread_q      <= '0;
      read_field_q       <= '0;
      read_cause_q       <= '0;
      read_stall_cause_q <= STALL_NONE;
      read_engine_q      <= '0;
    end else if (decode) begin
      read_thread_q      <= thread_select;
      read_field_q       <= field_select;
      read_cause_q       <= cause_select;
      read_stall_cause_q <= stall_e'(stall_index);
      read_engine_q      <= engine_select;
    end
  end

  // COUNTERS
  logic   [   CYCLES_W-1:0]                       cycles;
  count_t                                         cycles_hi_latched;
  count_t                                         issue_used;
  count_t                                         horizontal_waste;
  count_t                                         vertical_waste;
  count_t [NUM_THREADS-1:0]                       renamed;
  count_t [NUM_THREADS-1:0]                       issued;
  count_t [NUM_THREADS-1:0]                       committed;
  count_t [NUM_THREADS-1:0]                       replay_miss;
  count_t [NUM_THREADS-1:0]                       replay_bank;
  count_t [NUM_THREADS-1:0][NUM_STALL_CAUSES-1:0] stall_cycles;

  // The upper half of the cycle count takes the carry of the lower half a
  // cycle late, to keep a 64-bit carry chain out of the cycle. Reads and the
  // CYCLES_HI latch use the corrected upper half.
  logic                                           cycles_carry_q;
  count_t                                         cycles_hi_next;

  assign cycles_hi_next = cycles[CYCLES_W-1:COUNT_W] + COUNT_W'(cycles_carry_q);

  // NEXT VALUES
  // The read port shows these, so a read sees every event up to the cycle
  // before its wait state although the registers trail by one cycle.
  count_t                                         issue_used_next;
  count_t                                         horizontal_waste_next;
  count_t                                         vertical_waste_next;
  count_t [NUM_THREADS-1:0]                       renamed_next;
  count_t [NUM_THREADS-1:0]                       issued_next;
  count_t [NUM_THREADS-1:0]                       committed_next;
  count_t [NUM_THREADS-1:0]                       replay_miss_next;
  count_t [NUM_THREADS-1:0]                       replay_bank_next;
  count_t [NUM_THREADS-1:0][NUM_STALL_CAUSES-1:0] stall_cycles_next;

  always_comb begin
    issue_used_next       = issue_used + COUNT_W'(issue_used_inc);
    horizontal_waste_next = horizontal_waste + COUNT_W'(horizontal_inc);
    vertical_waste_next   = vertical_waste + COUNT_W'(vertical_inc);
    for (int t = 0; t < NUM_THREADS; t++) begin
      renamed_next[t]     = renamed[t] + COUNT_W'(renamed_event[t]);
      issued_next[t]      = issued[t] + COUNT_W'(issued_event[t]);
      committed_next[t]   = committed[t] + COUNT_W'(committed_event[t]);
      replay_miss_next[t] = replay_miss[t] + COUNT_W'(replay_miss_q[t]);
      replay_bank_next[t] = replay_bank[t] + COUNT_W'(replay_bank_q[t]);
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        stall_cycles_next[t][c] = stall_cycles[t][c] + COUNT_W'(stall_pending_q[t][c]);
      end
    end
  end

  // UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n || perf.clear) begin
      cycles            <= '0;
      cycles_carry_q    <= 1'b0;
      cycles_hi_latched <= '0;
      issue_used        <= '0;
      horizontal_waste  <= '0;
      vertical_waste    <= '0;
      renamed           <= '0;
      issued            <= '0;
      committed         <= '0;
      replay_miss       <= '0;
      replay_bank       <= '0;
      stall_cycles      <= '0;
    end else begin
      cycles[COUNT_W-1:0] <= cycles[COUNT_W-1:0] + 1'b1;
      cycles[CYCLES_W-1:COUNT_W] <= cycles_hi_next;
      cycles_carry_q <= &cycles[COUNT_W-1:0];
      if (wait_q && read_engine_q[ENGINE_CYCLES_LO]) begin
        cycles_hi_latched <= cycles_hi_next;
      end
      issue_used       <= issue_used_next;
      horizontal_waste <= horizontal_waste_next;
      vertical_waste   <= vertical_waste_next;
      renamed          <= renamed_next;
      issued           <= issued_next;
      committed        <= committed_next;
      replay_miss      <= replay_miss_next;
      replay_bank      <= replay_bank_next;
      stall_cycles     <= stall_cycles_next;
    end
  end

  // COUNTER READ
  // And-or muxes over the one-hot selects. The shown stall cause comes late
  // from the pick, so it only selects the stepped stall count in front of
  // the read data register.
  count_t thread_renamed;
  count_t thread_issued;
  count_t thread_committed;
  count_t thread_replay_miss;
  count_t thread_replay_bank;
  count_t stall_count;
  count_t thread_stall;
  count_t stall_count_one;
  count_t stall_count_two;
  count_t stall_stepped;  // with the shown event
  logic   stall_pending;
  logic   stall_now;
  count_t counter_early;  // without the shown stall event
  count_t counter_rdata;

  always_comb begin
    thread_renamed     = '0;
    thread_issued      = '0;
    thread_committed   = '0;
    thread_replay_miss = '0;
    thread_replay_bank = '0;
    stall_count        = '0;
    stall_pending      = 1'b0;
    stall_now          = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_renamed |= read_thread_q[t] ? renamed_next[t] : '0;
      thread_issued |= read_thread_q[t] ? issued_next[t] : '0;
      thread_committed |= read_thread_q[t] ? committed_next[t] : '0;
      thread_replay_miss |= read_thread_q[t] ? replay_miss_next[t] : '0;
      thread_replay_bank |= read_thread_q[t] ? replay_bank_next[t] : '0;
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        stall_count |= (read_thread_q[t] && read_cause_q[c]) ? stall_cycles[t][c] : '0;
        stall_pending |= read_thread_q[t] && read_cause_q[c] && stall_pending_q[t][c];
      end
      stall_now |= read_thread_q[t] && read_field_q[FIELD_STALL]
                   && (stall_shown[t] == read_stall_cause_q);
    end

    stall_count_one = stall_count + COUNT_W'(1);
    stall_count_two = stall_count + COUNT_W'(2);
    thread_stall    = stall_pending ? stall_count_one : stall_count;
    stall_stepped   = stall_pending ? stall_count_two : stall_count_one;

    counter_early   = '0;
    counter_early |= read_field_q[FIELD_RENAMED] ? thread_renamed : '0;
    counter_early |= read_field_q[FIELD_ISSUED] ? thread_issued : '0;
    counter_early |= read_field_q[FIELD_COMMITTED] ? thread_committed : '0;
    counter_early |= read_field_q[FIELD_REPLAY_MISS] ? thread_replay_miss : '0;
    counter_early |= read_field_q[FIELD_REPLAY_BANK] ? thread_replay_bank : '0;
    counter_early |= read_field_q[FIELD_STALL] ? thread_stall : '0;
    counter_early |= read_engine_q[ENGINE_CYCLES_LO] ? cycles[COUNT_W-1:0] : '0;
    counter_early |= read_engine_q[ENGINE_CYCLES_HI] ? cycles_hi_latched : '0;
    counter_early |= read_engine_q[ENGINE_ISSUE_USED] ? issue_used_next : '0;
    counter_early |= read_engine_q[ENGINE_HORIZONTAL] ? horizontal_waste_next : '0;
    counter_early |= read_engine_q[ENGINE_VERTICAL] ? vertical_waste_next : '0;

    // A matching stall cause implies a stall offset of a thread block.
    counter_rdata = stall_now ? stall_stepped : counter_early;
  end

  // REGISTER READ
  // The register block writes nothing in a cycle that decodes, so its
  // registers already hold the values of the access cycle, and a drain that
  // switches now is over by the access cycle, so STATUS shows the written
  // mode then. STATUS.idle is sampled in the decode cycle.
  ctrl_regs_t                  regs;
  logic                        busy_at_access;
  mode_e                       mode_at_access;
  logic       [APB_DATA_W-1:0] reg_rdata;

  assign regs = perf.regs;
  assign busy_at_access = cfg.drain && !cfg.repartition;
  assign mode_at_access = cfg.repartition ? regs.mode : cfg.mode;

  always_comb begin
    reg_rdata = '0;
    unique case (paddr)
      ADDR_ID: reg_rdata = ID_VALUE;
      ADDR_CONFIG: reg_rdata = CONFIG_VALUE;
      ADDR_MODE: reg_rdata = APB_DATA_W'(regs.mode);
      ADDR_POLICY: reg_rdata = APB_DATA_W'(regs.policy);
      ADDR_STATUS: begin
        reg_rdata[STATUS_BUSY] = busy_at_access;
        reg_rdata[STATUS_MODE_LSB+:MODE_W] = mode_at_access;
        reg_rdata[STATUS_ACTIVE_LSB+:STATUS_ACTIVE_W] =
            STATUS_ACTIVE_W'(mode_active(mode_at_access));
        reg_rdata[STATUS_IDLE] = cfg.idle;
      end
      ADDR_CAP_INT_REG: reg_rdata = APB_DATA_W'(regs.cap_int_reg);
      ADDR_CAP_FP_REG: reg_rdata = APB_DATA_W'(regs.cap_fp_reg);
      ADDR_CAP_IQ_A: reg_rdata = APB_DATA_W'(regs.cap_iq_a);
      ADDR_CAP_IQ_B: reg_rdata = APB_DATA_W'(regs.cap_iq_b);
      ADDR_CAP_IQ_MEM: reg_rdata = APB_DATA_W'(regs.cap_iq_mem);
      ADDR_CAP_IQ_FP: reg_rdata = APB_DATA_W'(regs.cap_iq_fp);
      ADDR_CAP_CKPT: reg_rdata = APB_DATA_W'(regs.cap_ckpt);
      default: reg_rdata = '0;
    endcase
  end

  // READ DATA REGISTER
  // A register read loads in its decode cycle and a counter read in its
  // wait state. Otherwise the register holds zero, which is also what a
  // refused read returns.
  logic [APB_DATA_W-1:0] read_data_next;
  logic [APB_DATA_W-1:0] read_data_q;

  always_comb begin
    read_data_next = '0;
    if (wait_q) begin
      read_data_next = counter_rdata;
    end else if (decode && !pwrite && ctrl_reg_hit(paddr)) begin
      read_data_next = reg_rdata;
    end
  end

  // A register read decoded in reset would see the registers from before it,
  // so the data register is reset and the read is decoded again after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else begin
      read_data_q <= read_data_next;
    end
  end

  assign prdata = read_data_q;

endmodule
