// Events counted by the performance counters, and their read port.
interface kv_perf_if;
  import kv_pkg::*;

  logic   [    NUM_THREADS-1:0][TAKE_W-1:0] renamed;  // taken by thread select
  stall_e [    NUM_THREADS-1:0]             stall;  // STALL_NONE when nothing was lost
  logic   [NUM_ISSUE_PORTS-1:0]             issued;  // issue port valid
  tid_t   [NUM_ISSUE_PORTS-1:0]             issued_tid;
  logic   [    NUM_THREADS-1:0]             replay_miss;
  logic   [    NUM_THREADS-1:0]             replay_bank;
  logic   [     APB_ADDR_W-1:0]             rd_addr;
  logic   [     APB_DATA_W-1:0]             rd_data;
  logic                                     rd_hit;  // address is a counter
  logic                                     clear;  // clears every counter

  modport ts(output renamed, output stall);
  modport rr(output issued, output issued_tid);
  modport replay(output replay_miss, output replay_bank);
  modport counters(
      input renamed,
      input stall,
      input issued,
      input issued_tid,
      input replay_miss,
      input replay_bank,
      input rd_addr,
      output rd_data,
      output rd_hit,
      input clear
  );
  modport ctrl(output rd_addr, input rd_data, input rd_hit, output clear);

endinterface
