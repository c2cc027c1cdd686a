// Events counted by the performance counters, and the register values they read back.
interface kv_perf_if;
  import kv_pkg::*;
  import kv_ctrl_regs_pkg::*;

  logic [NUM_THREADS-1:0][TAKE_W-1:0] renamed;  // taken by thread select
  stall_source_t stall_source;  // candidates of the same takes
  logic [NUM_ISSUE_PORTS-1:0] issued;  // issue port valid, a cycle late
  tid_t [NUM_ISSUE_PORTS-1:0] issued_tid;
  logic [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] replay_miss;  // up to two a cycle
  logic [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] replay_bank;
  ctrl_regs_t regs;  // as last written
  logic clear;  // clears every counter

  modport ts(output renamed, output stall_source);
  modport rr(output issued, output issued_tid);
  modport replay(output replay_miss, output replay_bank);
  modport counters(
      input renamed,
      input stall_source,
      input issued,
      input issued_tid,
      input replay_miss,
      input replay_bank,
      input regs,
      input clear
  );
  modport ctrl(output regs, output clear);

endinterface
