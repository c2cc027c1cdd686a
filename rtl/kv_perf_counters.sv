// Performance counters, incremented from the events of the previous cycle.
module kv_perf_counters
  import kv_pkg::*;
  import kv_ctrl_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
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
  // issues, thread select the stall causes, and the commit counts arrive
  // through the commit register, so each is shown in the cycle after its own.
  // They are counted without another register, and what is shown in the
  // cycle after a clear belongs to the clear's cycle and is dropped.
  logic [  NUM_THREADS-1:0][          TAKE_W-1:0] renamed_q;
  logic [  NUM_THREADS-1:0]                       replay_miss_q;
  logic [  NUM_THREADS-1:0]                       replay_bank_q;
  logic                                           clear_q;
  logic                                           issue_shown_q;  // an issue cycle is shown
  logic [ISSUE_COUNT_W-1:0]                       issue_used_inc;
  logic [ISSUE_COUNT_W-1:0]                       horizontal_inc;
  logic                                           vertical_inc;
  logic [  NUM_THREADS-1:0][   ISSUE_COUNT_W-1:0] issued_event;
  logic [  NUM_THREADS-1:0][          TAKE_W-1:0] committed_event;
  logic [  NUM_THREADS-1:0][NUM_STALL_CAUSES-1:0] stall_event;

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
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        stall_event[t][c] = !clear_q && (perf.stall[t] == stall_e'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || perf.clear) begin
      renamed_q     <= '0;
      replay_miss_q <= '0;
      replay_bank_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        renamed_q[t]     <= cfg.active[t] ? perf.renamed[t] : '0;
        replay_miss_q[t] <= cfg.active[t] && perf.replay_miss[t];
        replay_bank_q[t] <= cfg.active[t] && perf.replay_bank[t];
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
  // before its setup phase although the registers trail by one cycle.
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
      renamed_next[t]     = renamed[t] + COUNT_W'(renamed_q[t]);
      issued_next[t]      = issued[t] + COUNT_W'(issued_event[t]);
      committed_next[t]   = committed[t] + COUNT_W'(committed_event[t]);
      replay_miss_next[t] = replay_miss[t] + COUNT_W'(replay_miss_q[t]);
      replay_bank_next[t] = replay_bank[t] + COUNT_W'(replay_bank_q[t]);
      for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
        stall_cycles_next[t][c] = stall_cycles[t][c] + COUNT_W'(stall_event[t][c]);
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
      if (perf.rd_addr == ADDR_CYCLES_LO) begin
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

  // READ PORT
  // Thread and cause are matched by comparison, so no index can pass the
  // end of an array of eleven causes.
  logic   [      BLOCK_W-1:0] block;
  logic   [     OFFSET_W-1:0] offset;
  logic   [STALL_INDEX_W-1:0] stall_index;
  logic   [      BLOCK_W-1:0] thread_block;
  logic                       thread_hit;
  logic                       stall_hit;
  count_t                     thread_renamed;
  count_t                     thread_issued;
  count_t                     thread_committed;
  count_t                     thread_replay_miss;
  count_t                     thread_replay_bank;
  count_t                     thread_stall;

  assign block = perf.rd_addr[APB_ADDR_W-1:THREAD_STRIDE_W];
  assign offset = perf.rd_addr[OFFSET_W-1:0];
  assign thread_block = block - FIRST_BLOCK;
  assign thread_hit = (block >= FIRST_BLOCK) && (thread_block < BLOCK_W'(NUM_THREADS));
  assign stall_index = offset[OFFSET_W-1:2] - STALL_INDEX_W'(OFFSET_STALL >> 2);

  always_comb begin
    thread_renamed     = '0;
    thread_issued      = '0;
    thread_committed   = '0;
    thread_replay_miss = '0;
    thread_replay_bank = '0;
    thread_stall       = '0;
    stall_hit          = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (thread_block == BLOCK_W'(t)) begin
        thread_renamed     = renamed_next[t];
        thread_issued      = issued_next[t];
        thread_committed   = committed_next[t];
        thread_replay_miss = replay_miss_next[t];
        thread_replay_bank = replay_bank_next[t];
        for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
          if (stall_index == STALL_INDEX_W'(c)) begin
            thread_stall = stall_cycles_next[t][c];
          end
        end
      end
    end
    for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
      if (stall_index == STALL_INDEX_W'(c)) begin
        stall_hit = 1'b1;
      end
    end
  end

  always_comb begin
    perf.rd_hit  = 1'b1;
    perf.rd_data = '0;
    if (thread_hit) begin
      unique case (offset)
        OFFSET_W'(OFFSET_RENAMED): perf.rd_data = thread_renamed;
        OFFSET_W'(OFFSET_ISSUED): perf.rd_data = thread_issued;
        OFFSET_W'(OFFSET_COMMITTED): perf.rd_data = thread_committed;
        OFFSET_W'(OFFSET_REPLAY_MISS): perf.rd_data = thread_replay_miss;
        OFFSET_W'(OFFSET_REPLAY_BANK): perf.rd_data = thread_replay_bank;
        default: begin
          if (offset[1:0] == 2'b00 && offset >= OFFSET_W'(OFFSET_STALL) && stall_hit) begin
            perf.rd_data = thread_stall;
          end else begin
            perf.rd_hit = 1'b0;
          end
        end
      endcase
    end else begin
      unique case (perf.rd_addr)
        ADDR_CYCLES_LO: perf.rd_data = cycles[COUNT_W-1:0];
        ADDR_CYCLES_HI: perf.rd_data = cycles_hi_latched;
        ADDR_ISSUE_USED: perf.rd_data = issue_used_next;
        ADDR_HORIZONTAL_WASTE: perf.rd_data = horizontal_waste_next;
        ADDR_VERTICAL_WASTE: perf.rd_data = vertical_waste_next;
        default: perf.rd_hit = 1'b0;
      endcase
    end
  end

endmodule
