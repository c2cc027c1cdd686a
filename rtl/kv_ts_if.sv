// Group from thread select into RN1, driven from flops.
interface kv_ts_if;
  import kv_pkg::*;

  ts_slot_t [WIDTH-1:0] slot;
  rob_id_t [NUM_THREADS-1:0] rob_base;  // id of the thread's first slot
  lq_id_t [NUM_THREADS-1:0] lq_base;  // id of the thread's first load
  sq_id_t [NUM_THREADS-1:0] sq_base;  // id of the thread's first store

  modport ts(output slot, output rob_base, output lq_base, output sq_base);
  modport rn(input slot, input rob_base, input lq_base, input sq_base);

endinterface
