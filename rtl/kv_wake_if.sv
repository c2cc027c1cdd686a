// Tag broadcast on ten channels, and the shadow-slot close and cancel.
interface kv_wake_if;
  import kv_pkg::*;

  wakeup_t [         1:0] wake_int_a;  // ports 0 and 1
  wakeup_t [         1:0] wake_int_b;  // ports 2 and 3
  wakeup_t [         1:0] wake_mem;  // ports 4 and 5, speculative
  wakeup_t [         1:0] wake_fp;  // ports 7 and 8
  wakeup_t [         1:0] wake_late;  // late integer and FP buses
  shadow_t                close_mask;  // slots whose load hit, this cycle
  shadow_t                cancel_mask;  // slots whose load missed or conflicted
  wakeup_t [NUM_WAKE-1:0] wake;  // all channels in writeback bus order

  assign wake = {wake_late, wake_fp, wake_mem, wake_int_b, wake_int_a};

  modport int_a(output wake_int_a, input wake, input close_mask, input cancel_mask);
  modport int_b(output wake_int_b, input wake, input close_mask, input cancel_mask);
  modport mem(output wake_mem, input wake, input close_mask, input cancel_mask);
  modport fp(output wake_fp, input wake, input close_mask, input cancel_mask);
  modport late(output wake_late, input close_mask, input cancel_mask);
  modport replay(output close_mask, output cancel_mask, input wake);
  modport sink(input wake, input close_mask, input cancel_mask);

endinterface
