// Free list of one register class.
interface kv_fl_if;
  import kv_pkg::*;

  // A pop of RN1 in cycle c+1, for a grant of TS cycle c, shows in
  // free_count and prepick_count from c+2. Both are registers.
  logic [PCOUNT_W-1:0] free_count;  // free registers, pre-picked ones included
  logic [$clog2(PREPICK_DEPTH+1)-1:0] prepick_count;
  ptag_t [PREPICK_DEPTH-1:0] prepick_tag;  // oldest first
  logic [TAKE_W-1:0] pop_count;  // tags taken in RN1, from the head
  tid_t [WIDTH-1:0] pop_tid;  // owner of each taken tag
  rob_id_t [WIDTH-1:0] pop_rob;  // allocating micro-op of each taken tag
  // Registered, nonzero only at R+2: tags freed for the thread by its
  // recovery of R+1 that the refill of R+2 adds to the pre-pick queue.
  logic [NUM_THREADS-1:0][TAKE_W-1:0] regain;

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
