// Bus schedule and shadow masks from the scheduler cluster into register read.
interface kv_bypass_if;
  import kv_pkg::*;

  logic    [WB_LATE_INT-1:0] next_valid;  // bus b carries next_tag[b] in the next cycle
  rclass_e [WB_LATE_INT-1:0] next_class;
  ptag_t   [WB_LATE_INT-1:0] next_tag;
  shadow_t                   close_mask;  // slots whose load hit, this cycle
  shadow_t                   cancel_mask;  // slots whose load missed or conflicted

  modport cluster(
      output next_valid,
      output next_class,
      output next_tag,
      output close_mask,
      output cancel_mask
  );

  modport rr(
      input next_valid,
      input next_class,
      input next_tag,
      input close_mask,
      input cancel_mask
  );

endinterface
