// Recovery broadcast from the flush controller, valid in the restore cycle.
interface kv_flush_if;
  import kv_pkg::*;

  kill_t    [     NUM_THREADS-1:0] kill;  // per thread, R+1
  logic     [     NUM_THREADS-1:0] restore_ckpt;  // kill restores from checkpoint
  ckpt_id_t [     NUM_THREADS-1:0] ckpt;  // checkpoint of the mispredicted branch
  logic     [NUM_BRANCH_PORTS-1:0] ckpt_free;  // correct resolution frees a checkpoint
  ckpt_id_t [NUM_BRANCH_PORTS-1:0] ckpt_free_id;

  modport ctrl(
      output kill,
      output restore_ckpt,
      output ckpt,
      output ckpt_free,
      output ckpt_free_id
  );

  modport unit(input kill, input restore_ckpt, input ckpt, input ckpt_free, input ckpt_free_id);

endinterface
