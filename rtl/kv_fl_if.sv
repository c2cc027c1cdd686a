// Free list of one register class.
interface kv_fl_if;
  import kv_pkg::*;

  logic [PCOUNT_W-1:0] free_count;  // free registers, pre-picked ones included
  logic [$clog2(PREPICK_DEPTH+1)-1:0] prepick_count;
  ptag_t [PREPICK_DEPTH-1:0] prepick_tag;  // oldest first
  logic [TAKE_W-1:0] pop_count;  // tags taken in RN1, from the head
  tid_t [WIDTH-1:0] pop_tid;  // owner of each taken tag
  rob_id_t [WIDTH-1:0] pop_rob;  // allocating micro-op of each taken tag
  logic [NUM_THREADS-1:0][TAKE_W-1:0] regain;  // freed by a recovery, seen at R+2

  modport fl(
      output free_count,
      output prepick_count,
      output prepick_tag,
      output regain,
      input pop_count,
      input pop_tid,
      input pop_rob
  );

  modport ts(input free_count, input prepick_count, input regain);

  modport rn(
      input prepick_tag,
      input prepick_count,
      output pop_count,
      output pop_tid,
      output pop_rob
  );

endinterface
