// Valid and owner vectors of the map, and the restore written back into it.
interface kv_map_if;
  import kv_pkg::*;

  logic [INT_PREGS-1:0] int_valid;  // registered map state
  tid_t [INT_PREGS-1:0] int_owner;
  logic [ FP_PREGS-1:0] fp_valid;
  tid_t [ FP_PREGS-1:0] fp_owner;

  logic [INT_PREGS-1:0] int_restore_mask;  // entries written by a restore
  logic [INT_PREGS-1:0] int_restore_value;
  logic [ FP_PREGS-1:0] fp_restore_mask;
  logic [ FP_PREGS-1:0] fp_restore_value;

  modport map(
      output int_valid,
      output int_owner,
      output fp_valid,
      output fp_owner,
      input int_restore_mask,
      input int_restore_value,
      input fp_restore_mask,
      input fp_restore_value
  );

  modport store(
      input int_valid,
      input int_owner,
      input fp_valid,
      input fp_owner,
      output int_restore_mask,
      output int_restore_value,
      output fp_restore_mask,
      output fp_restore_value
  );

endinterface
