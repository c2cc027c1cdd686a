// Sizes, formats and helpers shared by every Kellyville-SMT unit.
package kv_pkg;

  // CONFIGURATION
  // The build picks one configuration with a define in its file list.
`ifdef KV_CFG_FORMAL
  localparam int unsigned NUM_THREADS = 2;
  localparam int unsigned ARCH_REGS = 8;
  localparam int unsigned INT_PREGS = 24;
  localparam int unsigned FP_PREGS = 24;
  localparam int unsigned ROB_ENTRIES = 16;
  localparam int unsigned CHECKPOINTS = 4;
  localparam int unsigned INT_IQ_ENTRIES = 8;
  localparam int unsigned MEM_IQ_ENTRIES = 8;
  localparam int unsigned FP_IQ_ENTRIES = 8;
  localparam int unsigned LQ_IDS = 8;
  localparam int unsigned SQ_IDS = 8;
`elsif KV_CFG_PNR
  localparam int unsigned NUM_THREADS = 2;
  localparam int unsigned ARCH_REGS = 32;
  localparam int unsigned INT_PREGS = 160;
  localparam int unsigned FP_PREGS = 128;
  localparam int unsigned ROB_ENTRIES = 128;
  localparam int unsigned CHECKPOINTS = 16;
  localparam int unsigned INT_IQ_ENTRIES = 16;
  localparam int unsigned MEM_IQ_ENTRIES = 20;
  localparam int unsigned FP_IQ_ENTRIES = 16;
  localparam int unsigned LQ_IDS = 32;
  localparam int unsigned SQ_IDS = 24;
`else
  localparam int unsigned NUM_THREADS = 4;
  localparam int unsigned ARCH_REGS = 32;
  localparam int unsigned INT_PREGS = 320;
  localparam int unsigned FP_PREGS = 256;
  localparam int unsigned ROB_ENTRIES = 256;
  localparam int unsigned CHECKPOINTS = 32;
  localparam int unsigned INT_IQ_ENTRIES = 32;
  localparam int unsigned MEM_IQ_ENTRIES = 40;
  localparam int unsigned FP_IQ_ENTRIES = 32;
  localparam int unsigned LQ_IDS = 64;
  localparam int unsigned SQ_IDS = 48;
`endif

  // FIXED WIDTHS
  localparam int unsigned WIDTH = 6;  // rename, dispatch and commit slots
  localparam int unsigned NUM_SRCS = 3;
  localparam int unsigned NUM_ISSUE_PORTS = 9;
  localparam int unsigned NUM_WB = 10;  // ports 0-5, 7, 8, late integer, late FP
  localparam int unsigned NUM_WAKE = 10;  // one wakeup channel per writeback bus
  localparam int unsigned NUM_LOAD_PORTS = 2;
  localparam int unsigned NUM_BRANCH_PORTS = 2;
  localparam int unsigned NUM_STORE_RELEASE = 2;
  localparam int unsigned SHADOW_SLOTS = 6;
  localparam int unsigned PREPICK_DEPTH = 12;
  localparam int unsigned FREE_BANKS = 8;
  localparam int unsigned REG_RESERVE = 6;  // per active thread, each class
  localparam int unsigned CKPT_RESERVE = 1;
  localparam int unsigned CKPT_OFFERS = 2 * NUM_BRANCH_PORTS;  // ids offered to thread select
  localparam int unsigned IQ_RESERVE = 2;
  localparam int unsigned NUM_IQS = 4;
  localparam int unsigned XLEN = 64;
  localparam int unsigned FE_TAG_W = 16;
  localparam int unsigned FUNC_W = 16;
  localparam int unsigned IMM_W = 32;
  localparam int unsigned CAUSE_W = 6;
  localparam int unsigned NUM_STALL_CAUSES = 11;

  // DERIVED WIDTHS
  localparam int unsigned TID_W = (NUM_THREADS > 1) ? $clog2(NUM_THREADS) : 1;
  localparam int unsigned AREG_W = $clog2(ARCH_REGS);
  localparam int unsigned PTAG_W = $clog2((INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS);
  localparam int unsigned PCOUNT_W = PTAG_W + 1;
  localparam int unsigned ROB_IDX_W = $clog2(ROB_ENTRIES);
  localparam int unsigned ROB_ID_W = ROB_IDX_W + 1;  // index and wrap bit
  localparam int unsigned ROB_COUNT_W = ROB_IDX_W + 1;
  localparam int unsigned LQ_IDX_W = $clog2(LQ_IDS);
  localparam int unsigned LQ_ID_W = LQ_IDX_W + 1;
  localparam int unsigned SQ_IDX_W = $clog2(SQ_IDS);
  localparam int unsigned SQ_ID_W = SQ_IDX_W + 1;
  localparam int unsigned CKPT_W = $clog2(CHECKPOINTS);
  localparam int unsigned CKPT_COUNT_W = CKPT_W + 1;
  localparam int unsigned SLOT_W = $clog2(WIDTH);
  localparam int unsigned TAKE_W = $clog2(WIDTH + 1);  // 0 to 6
  localparam int unsigned IQ_COUNT_W = 6;  // holds 0 to 40
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // ISSUE PORTS AND WRITEBACK BUSES
  localparam int unsigned PORT_ALU0 = 0;
  localparam int unsigned PORT_MUL = 1;
  localparam int unsigned PORT_ALU2 = 2;
  localparam int unsigned PORT_DIV = 3;
  localparam int unsigned PORT_LD0 = 4;
  localparam int unsigned PORT_LD1 = 5;
  localparam int unsigned PORT_ST = 6;
  localparam int unsigned PORT_FP0 = 7;
  localparam int unsigned PORT_FP1 = 8;

  localparam int unsigned WB_P0 = 0;
  localparam int unsigned WB_P1 = 1;
  localparam int unsigned WB_P2 = 2;
  localparam int unsigned WB_P3 = 3;
  localparam int unsigned WB_LD0 = 4;
  localparam int unsigned WB_LD1 = 5;
  localparam int unsigned WB_FP0 = 6;
  localparam int unsigned WB_FP1 = 7;
  localparam int unsigned WB_LATE_INT = 8;
  localparam int unsigned WB_LATE_FP = 9;

  // Issue queues
  localparam int unsigned IQ_A = 0;
  localparam int unsigned IQ_B = 1;
  localparam int unsigned IQ_MEM = 2;
  localparam int unsigned IQ_FP = 3;

  // Fixed result latencies, counted from select to the last cycle before the
  // result is on its bus. A micro-op selected at S drives its port at S+2 and
  // its result is on the bus in cycle S+1+latency.
  localparam int unsigned LAT_ALU = 1;
  localparam int unsigned LAT_MUL = 3;
  localparam int unsigned LAT_I2F = 4;
  localparam int unsigned LAT_FP = 4;
  localparam int unsigned LAT_LOAD = 4;
  localparam int unsigned DIV_MIN_CYCLES = 12;
  localparam int unsigned DIV_MAX_CYCLES = 40;
  localparam int unsigned MISS_CYCLES = 24;

  // ENUMS
  typedef enum logic [1:0] {
    MODE_SMT1 = 2'd0,
    MODE_SMT2 = 2'd1,
    MODE_SMT4 = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    POLICY_RR          = 2'd0,
    POLICY_ICOUNT      = 2'd1,
    POLICY_ICOUNT_GATE = 2'd2
  } policy_e;

  typedef enum logic [0:0] {
    RC_INT = 1'b0,
    RC_FP  = 1'b1
  } rclass_e;

  typedef enum logic [3:0] {
    UC_ALU   = 4'd0,  // ports 0 to 3
    UC_BR    = 4'd1,  // ports 0 and 2
    UC_MUL   = 4'd2,  // port 1
    UC_DIV   = 4'd3,  // port 3, late integer bus
    UC_I2F   = 4'd4,  // port 1, integer to FP moves and conversions
    UC_LOAD  = 4'd5,  // ports 4 and 5
    UC_STORE = 4'd6,  // port 6
    UC_FP    = 4'd7,  // ports 7 and 8
    UC_FDIV  = 4'd8,  // ports 7 and 8, late FP bus
    UC_NONE  = 4'd9   // no execution, done at dispatch
  } uclass_e;

  typedef enum logic [1:0] {
    LD_HIT  = 2'd0,
    LD_MISS = 2'd1,
    LD_BANK = 2'd2
  } ld_status_e;

  typedef enum logic [1:0] {
    RD_MISPREDICT = 2'd0,
    RD_TRAP       = 2'd1,
    RD_REFETCH    = 2'd2,
    RD_INTERRUPT  = 2'd3
  } redirect_e;

  // Stall causes, in counting priority order
  typedef enum logic [3:0] {
    STALL_RECOVERY = 4'd0,
    STALL_DRAIN    = 4'd1,
    STALL_ROB      = 4'd2,
    STALL_LQ       = 4'd3,
    STALL_SQ       = 4'd4,
    STALL_IQ       = 4'd5,
    STALL_INT_REG  = 4'd6,
    STALL_FP_REG   = 4'd7,
    STALL_CKPT     = 4'd8,
    STALL_GATED    = 4'd9,
    STALL_ARB      = 4'd10,
    STALL_NONE     = 4'd15
  } stall_e;

  // Stall cause candidates, flopped in thread select beside the takes
  typedef struct packed {
    stall_e [NUM_THREADS-1:0][WIDTH:1] solo;  // thread alone or first, by its take
    stall_e [WIDTH:0][WIDTH:1] paired;  // second thread, by the first take and its own
    stall_e [NUM_THREADS-1:0] early;  // decided without the take
    logic [NUM_THREADS-1:0][TAKE_W-1:0] max_take;
    logic [TAKE_W-1:0] first_take;
    logic [NUM_THREADS-1:0] second;
    logic [NUM_THREADS-1:0] gated;
  } stall_source_t;

  // Cause of a thread's lost slots from its candidates and its take. The
  // second thread of a group reads the row of the first thread's take.
  function automatic stall_e stall_pick(input stall_source_t source, input int unsigned thread,
                                        input logic [TAKE_W-1:0] take);
    stall_e lack;
    lack = STALL_NONE;
    for (int n = 1; n <= WIDTH; n++) begin
      if (take == TAKE_W'(n - 1)) begin
        if (!source.second[thread]) lack = source.solo[thread][n];
        for (int k = 0; k <= WIDTH; k++) begin
          if (source.second[thread] && (source.first_take == TAKE_W'(k))) begin
            lack = source.paired[k][n];
          end
        end
      end
    end

    if (source.early[thread] != STALL_ARB) return source.early[thread];
    if (take >= source.max_take[thread]) return STALL_NONE;
    if (lack != STALL_NONE) return lack;
    if (source.gated[thread]) return STALL_GATED;
    return STALL_ARB;
  endfunction

  // BASIC TYPES
  typedef logic [TID_W-1:0] tid_t;
  typedef logic [AREG_W-1:0] areg_t;
  typedef logic [PTAG_W-1:0] ptag_t;
  typedef logic [ROB_ID_W-1:0] rob_id_t;
  typedef logic [LQ_ID_W-1:0] lq_id_t;
  typedef logic [SQ_ID_W-1:0] sq_id_t;
  typedef logic [CKPT_W-1:0] ckpt_id_t;
  typedef logic [SHADOW_SLOTS-1:0] shadow_t;
  typedef logic [XLEN-1:0] xdata_t;
  typedef logic [NUM_THREADS-1:0] tmask_t;

  // MICRO-OP FROM THE FRONT END
  typedef struct packed {
    logic    valid;
    rclass_e rclass;
    areg_t   areg;
  } areg_ref_t;

  typedef struct packed {
    logic [XLEN-1:0]     pc;
    logic [FE_TAG_W-1:0] fe_tag;
    uclass_e             uclass;
    logic [FUNC_W-1:0]   func;
    logic [IMM_W-1:0]    imm;
    areg_ref_t           src1;
    areg_ref_t           src2;
    areg_ref_t           src3;
    areg_ref_t           dst;
    logic                needs_ckpt;
    logic                exc_valid;
    logic [CAUSE_W-1:0]  exc_cause;
  } uop_t;

  // ISSUE PORT
  typedef struct packed {
    logic                valid;
    tid_t                tid;
    rob_id_t             rob;
    uclass_e             uclass;
    logic [FUNC_W-1:0]   func;
    logic [IMM_W-1:0]    imm;
    logic [XLEN-1:0]     pc;          // ports 0 to 3, zero elsewhere
    logic [FE_TAG_W-1:0] fe_tag;      // ports 0 to 3, zero elsewhere
    logic                dst_valid;
    rclass_e             dst_class;
    ptag_t               dst_tag;
    logic                ckpt_valid;
    ckpt_id_t            ckpt;
    lq_id_t              lq_id;
    sq_id_t              sq_id;
    xdata_t              opnd_a;
    xdata_t              opnd_b;
    xdata_t              opnd_c;
  } issue_t;

  // WRITEBACK BUS
  typedef struct packed {
    logic               valid;
    tid_t               tid;
    rob_id_t            rob;
    logic               dst_valid;
    rclass_e            dst_class;
    ptag_t              dst_tag;
    xdata_t             data;
    logic               exc_valid;
    logic [CAUSE_W-1:0] exc_cause;
    xdata_t             exc_tval;
    logic               br_valid;       // ports 0 and 2 only
    logic               br_mispredict;
    logic [XLEN-1:0]    br_target;
    logic               ckpt_valid;
    ckpt_id_t           ckpt;
  } wb_t;

  typedef struct packed {
    logic       valid;
    tid_t       tid;
    rob_id_t    rob;
    ld_status_e status;
  } ld_status_t;

  localparam int unsigned LOAD_COUNT_W = $clog2(NUM_LOAD_PORTS + 1);  // per thread and cycle

  typedef struct packed {
    logic               valid;
    tid_t               tid;
    rob_id_t            rob;
    logic               exc_valid;
    logic [CAUSE_W-1:0] exc_cause;
    xdata_t             exc_tval;
  } st_done_t;

  typedef struct packed {
    logic    valid;
    tid_t    tid;
    rob_id_t rob;
  } order_viol_t;

  // COMMIT, STORE RELEASE AND TRAP
  typedef struct packed {
    logic            valid;
    tid_t            tid;
    rob_id_t         rob;
    logic [XLEN-1:0] pc;
    logic            dst_valid;
    rclass_e         dst_class;
    areg_t           dst_areg;
    ptag_t           dst_tag;
    logic            is_load;
    logic            is_store;
    lq_id_t          lq_id;
    sq_id_t          sq_id;
  } commit_t;

  typedef struct packed {
    logic    valid;
    tid_t    tid;
    rob_id_t rob;
    sq_id_t  sq_id;
  } st_release_t;

  typedef struct packed {
    logic               valid;
    logic               is_irq;
    logic [CAUSE_W-1:0] cause;
    logic [XLEN-1:0]    pc;
    xdata_t             tval;
  } trap_t;

  typedef struct packed {
    logic            valid;
    redirect_e       cause;
    logic [XLEN-1:0] pc;
  } redirect_t;

  typedef struct packed {
    logic    valid;
    logic    all;  // whole thread, else everything younger than rob
    rob_id_t rob;
  } kill_t;

  // INTERNAL GROUP FORMATS
  // Allocation state of a thread after a group, stored with its checkpoint.
  typedef struct packed {
    rob_id_t             rob_tail;
    lq_id_t              lq_tail;
    sq_id_t              sq_tail;
    logic [PCOUNT_W-1:0] int_alloc;
    logic [PCOUNT_W-1:0] fp_alloc;
  } alloc_state_t;

  // One slot of a group leaving thread select for RN1. Its ids are formed
  // in RN1 from the thread's bases and these counts of earlier slots.
  typedef struct packed {
    logic              valid;
    tid_t              tid;
    uop_t              uop;
    logic [SLOT_W-1:0] index;       // slots of the thread ahead of this one
    logic [TAKE_W-1:0] loads;       // load ids taken by those slots
    logic [TAKE_W-1:0] stores;      // store ids taken by those slots
    logic [1:0]        iq;          // IQ_A, IQ_B, IQ_MEM, IQ_FP
    logic              ckpt_valid;  // group ends here and owns a checkpoint
    ckpt_id_t          ckpt;
    logic              last;        // last slot of its thread in the group
  } ts_slot_t;

  // One slot of a group leaving rename for dispatch.
  typedef struct packed {
    logic       valid;
    tid_t       tid;
    uop_t       uop;
    rob_id_t    rob;
    lq_id_t     lq_id;
    sq_id_t     sq_id;
    logic [1:0] iq;
    logic       ckpt_valid;
    ckpt_id_t   ckpt;
    ptag_t      psrc1;
    ptag_t      psrc2;
    ptag_t      psrc3;
    ptag_t      pdst;
    ptag_t      pdst_old;
  } rn_slot_t;

  // Issue queue entry as written by dispatch.
  typedef struct packed {
    tid_t                tid;
    rob_id_t             rob;
    uclass_e             uclass;
    logic [FUNC_W-1:0]   func;
    logic [IMM_W-1:0]    imm;
    logic [XLEN-1:0]     pc;
    logic [FE_TAG_W-1:0] fe_tag;
    logic [3:0]          port;         // bound issue port
    logic                src1_valid;
    rclass_e             src1_class;
    ptag_t               src1_tag;
    logic                src1_ready;
    shadow_t             src1_shadow;
    logic                src2_valid;
    rclass_e             src2_class;
    ptag_t               src2_tag;
    logic                src2_ready;
    shadow_t             src2_shadow;
    logic                src3_valid;
    rclass_e             src3_class;
    ptag_t               src3_tag;
    logic                src3_ready;
    shadow_t             src3_shadow;
    logic                dst_valid;
    rclass_e             dst_class;
    ptag_t               dst_tag;
    logic                ckpt_valid;
    ckpt_id_t            ckpt;
    lq_id_t              lq_id;
    sq_id_t              sq_id;
  } iq_entry_t;

  // Micro-op leaving select for register read.
  typedef struct packed {
    logic                valid;
    tid_t                tid;
    rob_id_t             rob;
    uclass_e             uclass;
    logic [FUNC_W-1:0]   func;
    logic [IMM_W-1:0]    imm;
    logic [XLEN-1:0]     pc;
    logic [FE_TAG_W-1:0] fe_tag;
    logic                src1_valid;
    rclass_e             src1_class;
    ptag_t               src1_tag;
    logic                src2_valid;
    rclass_e             src2_class;
    ptag_t               src2_tag;
    logic                src3_valid;
    rclass_e             src3_class;
    ptag_t               src3_tag;
    shadow_t             shadow;      // OR of the sources' masks
    logic                dst_valid;
    rclass_e             dst_class;
    ptag_t               dst_tag;
    logic                ckpt_valid;
    ckpt_id_t            ckpt;
    lq_id_t              lq_id;
    sq_id_t              sq_id;
  } sel_uop_t;

  // Tag broadcast.
  typedef struct packed {
    logic    valid;
    rclass_e rclass;
    ptag_t   tag;
    shadow_t shadow;
    tid_t    tid;
  } wakeup_t;

  // HELPERS
  // True when ROB id a is younger than b, both of one thread's partition.
  function automatic logic rob_younger(input rob_id_t a, input rob_id_t b);
    logic [ROB_IDX_W-1:0] a_idx;
    logic [ROB_IDX_W-1:0] b_idx;
    a_idx = a[ROB_IDX_W-1:0];
    b_idx = b[ROB_IDX_W-1:0];
    if (a[ROB_IDX_W] == b[ROB_IDX_W]) begin
      return a_idx > b_idx;
    end
    return a_idx < b_idx;
  endfunction

  // True when a micro-op of thread tid at rob is removed by this cycle's kill.
  function automatic logic is_killed(input kill_t kill, input rob_id_t rob);
    return kill.valid && (kill.all || rob_younger(rob, kill.rob));
  endfunction

  // Threads active in a mode.
  function automatic tmask_t mode_active(input mode_e mode);
    tmask_t mask;
    mask = '0;
    unique case (mode)
      MODE_SMT1: mask[0] = 1'b1;
      MODE_SMT2: mask[(NUM_THREADS>1)?1 : 0] = 1'b1;
      default:   mask = '1;
    endcase
    mask[0] = 1'b1;
    return mask;
  endfunction

  // Partition shift of the reorder buffer and id spaces: queue size is
  // total >> mode_shift(mode).
  function automatic int unsigned mode_shift(input mode_e mode);
    unique case (mode)
      MODE_SMT1: return 0;
      MODE_SMT2: return 1;
      default:   return 2;
    endcase
  endfunction

  // PARTITIONS
  // Reorder buffer, load id and store id queues of each thread. Thread t owns
  // indices base to end - 1. Threads that a mode leaves inactive get thread
  // 0's range, so no index taken from them can pass the end of an array.
  typedef struct packed {
    logic [ROB_COUNT_W-1:0]                  rob_size;
    logic [NUM_THREADS-1:0][ROB_COUNT_W-1:0] rob_base;
    logic [NUM_THREADS-1:0][ROB_COUNT_W-1:0] rob_end;
    logic [LQ_ID_W-1:0]                      lq_size;
    logic [NUM_THREADS-1:0][LQ_ID_W-1:0]     lq_base;
    logic [NUM_THREADS-1:0][LQ_ID_W-1:0]     lq_end;
    logic [SQ_ID_W-1:0]                      sq_size;
    logic [NUM_THREADS-1:0][SQ_ID_W-1:0]     sq_base;
    logic [NUM_THREADS-1:0][SQ_ID_W-1:0]     sq_end;
  } part_t;

  function automatic part_t mode_partition(input mode_e mode);
    part_t  part;
    tmask_t active;
    active = mode_active(mode);
    part.rob_size = ROB_COUNT_W'(ROB_ENTRIES >> mode_shift(mode));
    part.lq_size = LQ_ID_W'(LQ_IDS >> mode_shift(mode));
    part.sq_size = SQ_ID_W'(SQ_IDS >> mode_shift(mode));
    for (int t = 0; t < NUM_THREADS; t++) begin
      int unsigned slot;
      slot = active[t] ? t : 0;
      part.rob_base[t] = ROB_COUNT_W'((ROB_ENTRIES >> mode_shift(mode)) * slot);
      part.rob_end[t] = ROB_COUNT_W'((ROB_ENTRIES >> mode_shift(mode)) * (slot + 1));
      part.lq_base[t] = LQ_ID_W'((LQ_IDS >> mode_shift(mode)) * slot);
      part.lq_end[t] = LQ_ID_W'((LQ_IDS >> mode_shift(mode)) * (slot + 1));
      part.sq_base[t] = SQ_ID_W'((SQ_IDS >> mode_shift(mode)) * slot);
      part.sq_end[t] = SQ_ID_W'((SQ_IDS >> mode_shift(mode)) * (slot + 1));
    end
    return part;
  endfunction

  // ID ARITHMETIC
  // Advances a reorder buffer, load or store id of a thread by count inside
  // the thread's queue, which ends at limit, flipping the wrap bit past the
  // end. Queue sizes need not be powers of two (48 store ids).
  localparam int unsigned ID_CALC_W = 16;

  typedef logic [ID_CALC_W-1:0] id_calc_t;

  function automatic id_calc_t id_advance(input id_calc_t id, input int unsigned idx_w,
                                          input id_calc_t size, input id_calc_t limit,
                                          input id_calc_t count);
    id_calc_t index;
    logic     wrap;
    index = (id & ((id_calc_t'(1) << idx_w) - 1)) + count;
    wrap  = id[idx_w];
    if (index >= limit) begin
      index -= size;
      wrap = !wrap;
    end
    return index | (id_calc_t'(wrap) << idx_w);
  endfunction

  // Ids of a thread advanced in its own queue of the partition. Each reads
  // the fields of one queue only.
  // verilator lint_off UNUSEDSIGNAL
  function automatic rob_id_t rob_advance(input rob_id_t id, input part_t part, input tid_t thread,
                                          input logic [TAKE_W-1:0] count);
    return rob_id_t'(id_advance(
        id_calc_t'(id),
        ROB_IDX_W,
        id_calc_t'(part.rob_size),
        id_calc_t'(part.rob_end[thread]),
        id_calc_t'(count)
    ));
  endfunction

  function automatic lq_id_t lq_advance(input lq_id_t id, input part_t part, input tid_t thread,
                                        input logic [TAKE_W-1:0] count);
    return lq_id_t'(id_advance(
        id_calc_t'(id),
        LQ_IDX_W,
        id_calc_t'(part.lq_size),
        id_calc_t'(part.lq_end[thread]),
        id_calc_t'(count)
    ));
  endfunction

  function automatic sq_id_t sq_advance(input sq_id_t id, input part_t part, input tid_t thread,
                                        input logic [TAKE_W-1:0] count);
    return sq_id_t'(id_advance(
        id_calc_t'(id),
        SQ_IDX_W,
        id_calc_t'(part.sq_size),
        id_calc_t'(part.sq_end[thread]),
        id_calc_t'(count)
    ));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Thread for a physical register at reset, and whether it is mapped then.
  function automatic logic reset_mapped(input int unsigned preg);
    return preg < NUM_THREADS * ARCH_REGS;
  endfunction

endpackage
