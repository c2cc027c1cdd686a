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
