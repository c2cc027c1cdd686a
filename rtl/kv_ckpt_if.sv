// Checkpoint allocation, snapshot and restore.
interface kv_ckpt_if;
  import kv_pkg::*;

  // Store to thread select, from flops. A grant of TS cycle c shows in
  // free_count and used from c+2, and its id leaves free_id at c+2.
  ckpt_id_t [CKPT_OFFERS-1:0] free_id;  // oldest first
  logic [CKPT_COUNT_W-1:0] free_count;
  logic [NUM_THREADS-1:0][CKPT_COUNT_W-1:0] used;
  logic [$clog2(CKPT_OFFERS+1)-1:0] offer_count;  // valid entries of free_id
  logic [NUM_THREADS-1:0] regain;  // set at R+2 with an id left on offer for the thread

  // Thread select's reservations, from its flops in RN1
  logic [1:0] alloc_valid;
  ckpt_id_t [1:0] alloc_id;
  tid_t [1:0] alloc_tid;
  rob_id_t [1:0] alloc_rob;  // index of the branch

  // RN1 records the allocation state of the groups it holds, for dispatch
  logic [1:0] alloc_state_valid;  // not masked by the kill, which dispatch applies
  ckpt_id_t [1:0] alloc_state_id;
  tid_t [1:0] alloc_state_tid;
  alloc_state_t [1:0] alloc_state;  // thread's allocation state after the group

  // Rename commands the snapshot in RN2, the store copies the map in the next cycle
  logic [1:0] snap_valid;
  ckpt_id_t [1:0] snap_id;
  tid_t [1:0] snap_tid;

  modport store(
      output free_id,
      output free_count,
      output used,
      output offer_count,
      output regain,
      input alloc_valid,
      input alloc_id,
      input alloc_tid,
      input alloc_rob,
      input snap_valid,
      input snap_id,
      input snap_tid
  );

  modport ts(
      input free_id,
      input free_count,
      input used,
      input offer_count,
      input regain,
      output alloc_valid,
      output alloc_id,
      output alloc_tid,
      output alloc_rob,
      output alloc_state_valid,
      output alloc_state_id,
      output alloc_state_tid,
      output alloc_state
  );

  modport rn(output snap_valid, output snap_id, output snap_tid);

  modport ds(
      input alloc_state_valid,
      input alloc_state_id,
      input alloc_state_tid,
      input alloc_state
  );

  // Allocation state leaving the rename cluster for dispatch
  modport state(
      output alloc_state_valid,
      output alloc_state_id,
      output alloc_state_tid,
      output alloc_state
  );

endinterface
