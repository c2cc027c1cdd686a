// Group from thread select into RN1, driven from flops.
interface kv_ts_if;
  import kv_pkg::*;

  ts_slot_t [WIDTH-1:0] slot;

  modport ts(output slot);
  modport rn(input slot);

endinterface
