// Resource counts between dispatch's allocation counters and thread select.
interface kv_credit_if;
  import kv_pkg::*;

  // Allocation state per thread, every field a register of dispatch. A
  // grant of TS cycle c reaches dispatch in c+1 and shows in every field
  // from c+2. A grant that reaches dispatch in its thread's restore cycle is
  // dropped and never shows. The commits of reorder buffer cycle R show from
  // R+2, a drain reported in X from X+2, and a restore or full flush in R+1
  // from R+2. In the cycle after a repartition the free counts are zero and
  // the tails are not yet at the new bases.
  rob_id_t [NUM_THREADS-1:0]                  rob_tail;
  logic    [NUM_THREADS-1:0][ROB_COUNT_W-1:0] rob_free;
  lq_id_t  [NUM_THREADS-1:0]                  lq_tail;
  logic    [NUM_THREADS-1:0][    LQ_ID_W-1:0] lq_free;
  sq_id_t  [NUM_THREADS-1:0]                  sq_tail;
  logic    [NUM_THREADS-1:0][    SQ_ID_W-1:0] sq_free;
  logic    [NUM_THREADS-1:0][   PCOUNT_W-1:0] int_inflight;
  logic    [NUM_THREADS-1:0][   PCOUNT_W-1:0] fp_inflight;
  logic    [NUM_THREADS-1:0][   PCOUNT_W-1:0] int_alloc;
  logic    [NUM_THREADS-1:0][   PCOUNT_W-1:0] fp_alloc;

  // Registered, nonzero only in R+2 for a thread whose restore or full
  // flush was in R+1: the rise of the free count (the fall of the in-flight
  // count) from R+1 to R+2, at most WIDTH. It holds the entries that the
  // recovery discarded and the count of R+1 held, and the commits of R.
  // Grants still on their way in R+1 are not in it.
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] regain_rob;
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] regain_lq;
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] regain_sq;
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] regain_int;
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] regain_fp;

  // Grants of thread select, registered, in the cycle after TS
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] grant_rob;
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] grant_lq;
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] grant_sq;
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] grant_int;
  logic    [NUM_THREADS-1:0][     TAKE_W-1:0] grant_fp;

  modport ds(
      output rob_tail,
      output rob_free,
      output lq_tail,
      output lq_free,
      output sq_tail,
      output sq_free,
      output int_inflight,
      output fp_inflight,
      output int_alloc,
      output fp_alloc,
      output regain_rob,
      output regain_lq,
      output regain_sq,
      output regain_int,
      output regain_fp,
      input grant_rob,
      input grant_lq,
      input grant_sq,
      input grant_int,
      input grant_fp
  );

  modport ts(
      input rob_tail,
      input rob_free,
      input lq_tail,
      input lq_free,
      input sq_tail,
      input sq_free,
      input int_inflight,
      input fp_inflight,
      input int_alloc,
      input fp_alloc,
      input regain_rob,
      input regain_lq,
      input regain_sq,
      input regain_int,
      input regain_fp,
      output grant_rob,
      output grant_lq,
      output grant_sq,
      output grant_int,
      output grant_fp
  );

endinterface
