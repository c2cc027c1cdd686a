// Renamed group from RN2 into dispatch and the reorder buffer, driven from flops.
interface kv_ds_if;
  import kv_pkg::*;

  rn_slot_t [WIDTH-1:0] slot;

  modport rn(output slot);
  modport ds(input slot);

endinterface
