// Free list of one register class.
interface kv_fl_if;
  import kv_pkg::*;

  // A take of RN1 in cycle c+1, for a grant of TS cycle c, shows in
  // free_count and prepick_count from c+2. Both are registers.
  logic [PCOUNT_W-1:0] free_count;  // free registers, pre-picked ones included
  logic [$clog2(PREPICK_DEPTH+1)-1:0] prepick_count;
  ptag_t [PREPICK_DEPTH-1:0] prepick_tag;  // oldest first
  // Registered tags of each thread's group in RN1, from the head. RN1
  // takes them unless a kill of the thread drops the group.
  logic [NUM_THREADS-1:0][TAKE_W-1:0] grant;
  // Registered owner and allocating micro-op of each tag taken in the
  // cycle before, in take order.
  tid_t [WIDTH-1:0] taken_tid;
  rob_id_t [WIDTH-1:0] taken_rob;
  // Registered. Bit x is set when prepick_count is at least x.
  logic [PREPICK_DEPTH:1] prepick_level;
  // Registered, nonzero only at R+2: for each take k of R+1, a lower bound
  // on the tags freed by the recoveries of R+1 that the refill of R+2 adds
  // to the pre-pick queue, ORed over the recovering threads.
  logic [WIDTH:0][TAKE_W-1:0] regain_option;

  modport fl(
      output free_count,
      output prepick_count,
      output prepick_tag,
      output prepick_level,
      output regain_option,
      input grant,
      input taken_tid,
      input taken_rob
  );

  modport ts(
      input free_count,
      input prepick_count,
      input prepick_level,
      input regain_option,
      output grant
  );

  modport rn(input prepick_tag, input prepick_count, output taken_tid, output taken_rob);

endinterface
