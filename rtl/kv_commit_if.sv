// Commit results and head events from the reorder buffer.
interface kv_commit_if;
  import kv_pkg::*;

  commit_t [      WIDTH-1:0]              cm;  // committed this cycle
  ptag_t   [      WIDTH-1:0]              old_tag;  // released mapping, valid with cm.dst_valid
  logic    [NUM_THREADS-1:0][ TAKE_W-1:0] count;  // micro-ops committed per thread
  logic    [NUM_THREADS-1:0][ TAKE_W-1:0] int_count;  // with an integer destination
  logic    [NUM_THREADS-1:0][ TAKE_W-1:0] fp_count;  // with an FP destination
  logic    [NUM_THREADS-1:0][ TAKE_W-1:0] load_count;
  logic    [NUM_THREADS-1:0][        1:0] store_count;

  // Head events, one per thread; the flush controller acts in the next cycle
  logic    [NUM_THREADS-1:0]              head_exc;
  logic    [NUM_THREADS-1:0]              head_refetch;  // memory-order violation
  logic    [NUM_THREADS-1:0]              head_irq;  // open head, irq set a cycle before
  logic    [NUM_THREADS-1:0][CAUSE_W-1:0] head_cause;
  xdata_t  [NUM_THREADS-1:0]              head_tval;
  logic    [NUM_THREADS-1:0][   XLEN-1:0] head_pc;
  rob_id_t [NUM_THREADS-1:0]              head_rob;  // recovery point of a head event

  modport rob(
      output cm,
      output old_tag,
      output count,
      output int_count,
      output fp_count,
      output load_count,
      output store_count,
      output head_exc,
      output head_refetch,
      output head_irq,
      output head_cause,
      output head_tval,
      output head_pc,
      output head_rob
  );

  // The commit register drives the results alone, a cycle later
  modport stage(
      output cm,
      output old_tag,
      output count,
      output int_count,
      output fp_count,
      output load_count,
      output store_count
  );

  modport unit(
      input cm,
      input old_tag,
      input count,
      input int_count,
      input fp_count,
      input load_count,
      input store_count,
      input head_exc,
      input head_refetch,
      input head_irq,
      input head_cause,
      input head_tval,
      input head_pc,
      input head_rob
  );

endinterface
