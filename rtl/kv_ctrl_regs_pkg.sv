// Register offsets and fields of the APB register block.
package kv_ctrl_regs_pkg;
  import kv_pkg::*;

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;

  // CONTROL REGISTERS
  localparam apb_addr_t ADDR_ID = 12'h000;
  localparam apb_addr_t ADDR_CONFIG = 12'h004;
  localparam apb_addr_t ADDR_MODE = 12'h008;
  localparam apb_addr_t ADDR_POLICY = 12'h00C;
  localparam apb_addr_t ADDR_STATUS = 12'h010;
  localparam apb_addr_t ADDR_COUNTER_CTRL = 12'h014;
  localparam apb_addr_t ADDR_CAP_INT_REG = 12'h020;
  localparam apb_addr_t ADDR_CAP_FP_REG = 12'h024;
  localparam apb_addr_t ADDR_CAP_IQ_A = 12'h028;
  localparam apb_addr_t ADDR_CAP_IQ_B = 12'h02C;
  localparam apb_addr_t ADDR_CAP_IQ_MEM = 12'h030;
  localparam apb_addr_t ADDR_CAP_IQ_FP = 12'h034;
  localparam apb_addr_t ADDR_CAP_CKPT = 12'h038;

  // ENGINE COUNTERS
  localparam apb_addr_t ADDR_COUNTER_BASE = 12'h100;  // reads from here on wait a cycle
  localparam apb_addr_t ADDR_CYCLES_LO = 12'h100;
  localparam apb_addr_t ADDR_CYCLES_HI = 12'h104;
  localparam apb_addr_t ADDR_ISSUE_USED = 12'h108;
  localparam apb_addr_t ADDR_HORIZONTAL_WASTE = 12'h10C;
  localparam apb_addr_t ADDR_VERTICAL_WASTE = 12'h110;

  // THREAD COUNTER BLOCKS
  localparam apb_addr_t ADDR_THREAD_BASE = 12'h200;
  localparam int unsigned THREAD_STRIDE_W = 7;  // 0x80 bytes a thread
  localparam apb_addr_t OFFSET_RENAMED = 12'h000;
  localparam apb_addr_t OFFSET_ISSUED = 12'h004;
  localparam apb_addr_t OFFSET_COMMITTED = 12'h008;
  localparam apb_addr_t OFFSET_REPLAY_MISS = 12'h00C;
  localparam apb_addr_t OFFSET_REPLAY_BANK = 12'h010;
  localparam apb_addr_t OFFSET_STALL = 12'h020;

  // FIELDS
  localparam apb_data_t ID_VALUE = 32'h4B56_0100;
  localparam int unsigned MODE_W = 2;
  localparam int unsigned POLICY_W = 2;
  localparam int unsigned CAP_REG_W = 10;
  localparam int unsigned CAP_IQ_W = 6;
  localparam int unsigned CAP_CKPT_W = 6;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_MODE_LSB = 1;
  localparam int unsigned STATUS_ACTIVE_LSB = 4;
  localparam int unsigned STATUS_IDLE = 8;
  localparam int unsigned STATUS_ACTIVE_W = 4;

  localparam apb_data_t CONFIG_VALUE = {
    16'(ROB_ENTRIES), 8'(CHECKPOINTS), 4'(WIDTH), 4'(NUM_THREADS)
  };

  // RESET VALUES
  localparam logic [CAP_REG_W-1:0] CAP_INT_REG_RESET = CAP_REG_W'(INT_PREGS - NUM_THREADS * ARCH_REGS);
  localparam logic [CAP_REG_W-1:0] CAP_FP_REG_RESET = CAP_REG_W'(FP_PREGS - NUM_THREADS * ARCH_REGS);
  localparam logic [CAP_IQ_W-1:0] CAP_IQ_INT_RESET = CAP_IQ_W'(INT_IQ_ENTRIES);
  localparam logic [CAP_IQ_W-1:0] CAP_IQ_MEM_RESET = CAP_IQ_W'(MEM_IQ_ENTRIES);
  localparam logic [CAP_IQ_W-1:0] CAP_IQ_FP_RESET = CAP_IQ_W'(FP_IQ_ENTRIES);
  localparam logic [CAP_CKPT_W-1:0] CAP_CKPT_RESET = CAP_CKPT_W'(CHECKPOINTS);

  // WRITABLE REGISTERS
  typedef struct packed {
    mode_e                 mode;         // MODE as last written
    policy_e               policy;
    logic [CAP_REG_W-1:0]  cap_int_reg;
    logic [CAP_REG_W-1:0]  cap_fp_reg;
    logic [CAP_IQ_W-1:0]   cap_iq_a;
    logic [CAP_IQ_W-1:0]   cap_iq_b;
    logic [CAP_IQ_W-1:0]   cap_iq_mem;
    logic [CAP_IQ_W-1:0]   cap_iq_fp;
    logic [CAP_CKPT_W-1:0] cap_ckpt;
  } ctrl_regs_t;

  localparam ctrl_regs_t CTRL_REGS_RESET = '{
      mode: MODE_SMT1,
      policy: POLICY_RR,
      cap_int_reg: CAP_INT_REG_RESET,
      cap_fp_reg: CAP_FP_REG_RESET,
      cap_iq_a: CAP_IQ_INT_RESET,
      cap_iq_b: CAP_IQ_INT_RESET,
      cap_iq_mem: CAP_IQ_MEM_RESET,
      cap_iq_fp: CAP_IQ_FP_RESET,
      cap_ckpt: CAP_CKPT_RESET
  };

  // ADDRESS DECODE
  // The register block decides the errors and the counters answer the
  // reads, so both take the map from here.
  function automatic logic ctrl_reg_hit(input apb_addr_t addr);
    return addr inside {
      ADDR_ID,
      ADDR_CONFIG,
      ADDR_MODE,
      ADDR_POLICY,
      ADDR_STATUS,
      ADDR_COUNTER_CTRL,
      ADDR_CAP_INT_REG,
      ADDR_CAP_FP_REG,
      ADDR_CAP_IQ_A,
      ADDR_CAP_IQ_B,
      ADDR_CAP_IQ_MEM,
      ADDR_CAP_IQ_FP,
      ADDR_CAP_CKPT
    };
  endfunction

  // A read in the counter half of the map takes one wait state, whether or
  // not its address is mapped.
  function automatic logic counter_wait(input logic write, input apb_addr_t addr);
    return !write && addr >= ADDR_COUNTER_BASE;
  endfunction

  function automatic logic counter_hit(input apb_addr_t addr);
    localparam int unsigned BLOCK_W = APB_ADDR_W - THREAD_STRIDE_W;
    localparam int unsigned STALL_INDEX_W = THREAD_STRIDE_W - 2;
    localparam logic [BLOCK_W-1:0] FIRST_BLOCK = ADDR_THREAD_BASE[APB_ADDR_W-1:THREAD_STRIDE_W];
    logic [BLOCK_W-1:0] block;
    logic [THREAD_STRIDE_W-1:0] offset;
    logic [STALL_INDEX_W-1:0] stall_index;
    block = addr[APB_ADDR_W-1:THREAD_STRIDE_W];
    offset = addr[THREAD_STRIDE_W-1:0];
    stall_index = offset[THREAD_STRIDE_W-1:2] - STALL_INDEX_W'(OFFSET_STALL >> 2);
    if (block >= FIRST_BLOCK && (block - FIRST_BLOCK) < BLOCK_W'(NUM_THREADS)) begin
      if (offset inside {
            THREAD_STRIDE_W'(OFFSET_RENAMED),
            THREAD_STRIDE_W'(OFFSET_ISSUED),
            THREAD_STRIDE_W'(OFFSET_COMMITTED),
            THREAD_STRIDE_W'(OFFSET_REPLAY_MISS),
            THREAD_STRIDE_W'(OFFSET_REPLAY_BANK)
          }) begin
        return 1'b1;
      end
      return offset[1:0] == 2'b00 && offset >= THREAD_STRIDE_W'(OFFSET_STALL) &&
          stall_index < STALL_INDEX_W'(NUM_STALL_CAUSES);
    end
    return addr inside {
      ADDR_CYCLES_LO,
      ADDR_CYCLES_HI,
      ADDR_ISSUE_USED,
      ADDR_HORIZONTAL_WASTE,
      ADDR_VERTICAL_WASTE
    };
  endfunction

endpackage
