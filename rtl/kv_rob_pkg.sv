// Types and constants shared by the parts of the reorder buffer.
package kv_rob_pkg;
  import kv_pkg::*;

  // BANKS
  // The payload is split by the low index bits. A partition is a multiple of
  // the bank count and starts on a multiple of it, so consecutive entries of
  // one thread fall in different banks.
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = ROB_IDX_W - BANK_W;
  localparam int unsigned BANK_DEPTH = ROB_ENTRIES / BANKS;
  localparam int unsigned GROUP_THREADS = 2;  // threads of a rename group
  localparam int unsigned SECOND_THREAD = 1;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROB_IDX_W-1:0] rob_idx_t;
  typedef logic [ROB_COUNT_W-1:0] rob_count_t;
  typedef logic [TAKE_W-1:0] take_t;

  // COMMIT WINDOW
  // Each thread keeps the ids of the twelve entries from its head and the
  // flags of the first six. The next window starts up to six entries on.
  localparam int unsigned AHEAD = 2 * WIDTH;  // window ids kept
  localparam int unsigned REACH = AHEAD + WIDTH;  // ids the next window can start from
  localparam int unsigned STORES_PER_CYCLE = 2;

  typedef logic [1:0] store_count_t;
  typedef logic [WIDTH-1:0] prefix_t;

  typedef struct packed {
    logic valid;  // before the tail
    logic done;
    logic fault;
    logic viol;
    logic mispredict;
    logic store;
    logic load;
    logic int_dst;
    logic fp_dst;
  } flags_t;

  // Store gates of a window, registered with it
  typedef struct packed {
    prefix_t [STORES_PER_CYCLE:0] gate;    // entries with fewer than a stores ahead
    prefix_t                      first;   // first store of the window
    prefix_t                      second;
  } gates_t;

  // PARTITION DECODE
  typedef struct packed {
    rob_count_t                 size;
    rob_idx_t                   mask;  // offset bits inside a queue
    logic [ROB_IDX_W:0]         back;  // distance from an entry to the one before it
    rob_idx_t [NUM_THREADS-1:0] base;
  } rob_part_t;

  // Queue sizes are powers of two, so the offset mask is every bit below the
  // single bit set in the size. Stepping back one entry is stepping forward
  // by twice the size less one, which keeps the wrap bit right.
  // verilator lint_off UNUSEDSIGNAL
  function automatic rob_part_t rob_decode(input part_t part);
    rob_part_t decode;
    decode.size = part.rob_size;
    for (int i = 0; i < ROB_IDX_W; i++) begin
      decode.mask[i] = |(part.rob_size >> (i + 1));
    end
    decode.back = (ROB_IDX_W + 1)'({part.rob_size, 1'b0} - 1'b1);
    for (int t = 0; t < NUM_THREADS; t++) begin
      decode.base[t] = part.rob_base[t][ROB_IDX_W-1:0];
    end
    return decode;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Entry j lies j places past ptr. The sum can pass the end of the queue
  // twice in the smallest partitions, so the wrap bit flips with the parity
  // of the passes, which is the size bit of the sum.
  function automatic rob_id_t id_ahead(input rob_id_t ptr, input logic [ROB_IDX_W:0] amount,
                                       input rob_idx_t mask, input rob_count_t size,
                                       input rob_idx_t base);
    logic [ROB_IDX_W:0] sum;
    logic               wrap;
    sum  = {1'b0, ptr[ROB_IDX_W-1:0] & mask} + amount;
    wrap = ptr[ROB_IDX_W] ^ (|(sum & size));
    return {wrap, base | (sum[ROB_IDX_W-1:0] & mask)};
  endfunction

  typedef struct packed {
    logic [XLEN-1:0] pc;
    logic            dst_valid;
    rclass_e         dst_class;
    areg_t           dst_areg;
    ptag_t           dst_tag;
    ptag_t           old_tag;
    logic            is_load;
    logic            is_store;
    lq_id_t          lq_id;
  } payload_t;

  // FRONT-END CAUSES
  localparam logic [CAUSE_W-1:0] CAUSE_FETCH_MISALIGNED = 6'd0;
  localparam logic [CAUSE_W-1:0] CAUSE_FETCH_ACCESS = 6'd1;
  localparam logic [CAUSE_W-1:0] CAUSE_BREAKPOINT = 6'd3;
  localparam logic [CAUSE_W-1:0] CAUSE_FETCH_PAGE = 6'd12;

  // A fetch fault and EBREAK report the micro-op's PC, every other front-end
  // exception reports zero.
  function automatic logic cause_reports_pc(input logic [CAUSE_W-1:0] cause);
    return cause == CAUSE_FETCH_MISALIGNED || cause == CAUSE_FETCH_ACCESS
           || cause == CAUSE_BREAKPOINT || cause == CAUSE_FETCH_PAGE;
  endfunction

endpackage
