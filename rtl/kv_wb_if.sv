// Results and events returned by the execution units and the LSU.
interface kv_wb_if;
  import kv_pkg::*;

  wb_t         [        NUM_WB-1:0]      wb;
  ld_status_t  [NUM_LOAD_PORTS-1:0]      ld_status;
  st_done_t                              st_done;
  order_viol_t                           order_viol;
  logic        [   NUM_THREADS-1:0][1:0] st_drained;  // stores drained this cycle
  tmask_t                                miss_pending;

  modport src(
      output wb,
      output ld_status,
      output st_done,
      output order_viol,
      output st_drained,
      output miss_pending
  );

  modport unit(
      input wb,
      input ld_status,
      input st_done,
      input order_viol,
      input st_drained,
      input miss_pending
  );

endinterface
