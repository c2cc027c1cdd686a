// Performance counters.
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

  // COUNTERS
  logic   [     CYCLES_W-1:0]                       cycles;
  count_t                                           cycles_hi_latched;
  count_t                                           issue_used;
  count_t                                           horizontal_waste;
  count_t                                           vertical_waste;
  count_t [  NUM_THREADS-1:0]                       renamed;
  count_t [  NUM_THREADS-1:0]                       issued;
  count_t [  NUM_THREADS-1:0]                       committed;
  count_t [  NUM_THREADS-1:0]                       replay_miss;
  count_t [  NUM_THREADS-1:0]                       replay_bank;
  count_t [  NUM_THREADS-1:0][NUM_STALL_CAUSES-1:0] stall_cycles;

  // EVENTS OF THE CYCLE
  logic   [ISSUE_COUNT_W-1:0]                       issue_count;
  logic   [  NUM_THREADS-1:0][   ISSUE_COUNT_W-1:0] thread_issue_count;

  always_comb begin
    issue_count = '0;
    thread_issue_count = '0;
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      issue_count = issue_count + ISSUE_COUNT_W'(perf.issued[p]);
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (perf.issued[p] && perf.issued_tid[p] == tid_t'(t)) begin
          thread_issue_count[t] = thread_issue_count[t] + 1'b1;
        end
      end
    end
  end

  // ENGINE COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n || perf.clear) begin
      cycles <= '0;
      cycles_hi_latched <= '0;
      issue_used <= '0;
      horizontal_waste <= '0;
      vertical_waste <= '0;
    end else begin
      cycles <= cycles + 1'b1;
      if (perf.rd_addr == ADDR_CYCLES_LO) begin
        cycles_hi_latched <= cycles[CYCLES_W-1:COUNT_W];
      end
      issue_used <= issue_used + COUNT_W'(issue_count);
      if (issue_count != '0) begin
        horizontal_waste <= horizontal_waste + COUNT_W'(NUM_ISSUE_PORTS - issue_count);
      end else begin
        vertical_waste <= vertical_waste + 1'b1;
      end
    end
  end

  // THREAD COUNTERS
  // Threads that the mode leaves inactive count nothing.
  always_ff @(posedge clk) begin
    if (!rst_n || perf.clear) begin
      renamed <= '0;
      issued <= '0;
      committed <= '0;
      replay_miss <= '0;
      replay_bank <= '0;
      stall_cycles <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (cfg.active[t]) begin
          renamed[t] <= renamed[t] + COUNT_W'(perf.renamed[t]);
          issued[t] <= issued[t] + COUNT_W'(thread_issue_count[t]);
          committed[t] <= committed[t] + COUNT_W'(commit.count[t]);
          replay_miss[t] <= replay_miss[t] + COUNT_W'(perf.replay_miss[t]);
          replay_bank[t] <= replay_bank[t] + COUNT_W'(perf.replay_bank[t]);
          for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
            if (perf.stall[t] == stall_e'(c)) begin
              stall_cycles[t][c] <= stall_cycles[t][c] + 1'b1;
            end
          end
        end
      end
    end
  end

  // READ PORT
  logic [BLOCK_W-1:0] block;
  logic [OFFSET_W-1:0] offset;
  logic [STALL_INDEX_W-1:0] stall_index;
  logic [BLOCK_W-1:0] thread_block;
  tid_t thread;
  logic thread_hit;

  assign block = perf.rd_addr[APB_ADDR_W-1:THREAD_STRIDE_W];
  assign offset = perf.rd_addr[OFFSET_W-1:0];
  assign thread_block = block - FIRST_BLOCK;
  assign thread = tid_t'(thread_block);
  assign thread_hit = (block >= FIRST_BLOCK) && (thread_block < BLOCK_W'(NUM_THREADS));
  assign stall_index = offset[OFFSET_W-1:2] - STALL_INDEX_W'(OFFSET_STALL >> 2);

  always_comb begin
    perf.rd_hit  = 1'b1;
    perf.rd_data = '0;
    if (thread_hit) begin
      unique case (offset)
        OFFSET_W'(OFFSET_RENAMED): perf.rd_data = renamed[thread];
        OFFSET_W'(OFFSET_ISSUED): perf.rd_data = issued[thread];
        OFFSET_W'(OFFSET_COMMITTED): perf.rd_data = committed[thread];
        OFFSET_W'(OFFSET_REPLAY_MISS): perf.rd_data = replay_miss[thread];
        OFFSET_W'(OFFSET_REPLAY_BANK): perf.rd_data = replay_bank[thread];
        default: begin
          if (offset[1:0] == 2'b00 && offset >= OFFSET_W'(OFFSET_STALL)
              && stall_index < STALL_INDEX_W'(NUM_STALL_CAUSES)) begin
            perf.rd_data = stall_cycles[thread][stall_index];
          end else begin
            perf.rd_hit = 1'b0;
          end
        end
      endcase
    end else begin
      unique case (perf.rd_addr)
        ADDR_CYCLES_LO: perf.rd_data = cycles[COUNT_W-1:0];
        ADDR_CYCLES_HI: perf.rd_data = cycles_hi_latched;
        ADDR_ISSUE_USED: perf.rd_data = issue_used;
        ADDR_HORIZONTAL_WASTE: perf.rd_data = horizontal_waste;
        ADDR_VERTICAL_WASTE: perf.rd_data = vertical_waste;
        default: perf.rd_hit = 1'b0;
      endcase
    end
  end

endmodule
