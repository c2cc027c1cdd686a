// Run-time configuration from the register block.
interface kv_cfg_if;
  import kv_pkg::*;

  mode_e mode;
  part_t part;  // registered, changes only while drained
  tmask_t active;
  policy_e policy;
  logic [PCOUNT_W-1:0] cap_int_reg;
  logic [PCOUNT_W-1:0] cap_fp_reg;
  logic [NUM_IQS-1:0][IQ_COUNT_W-1:0] cap_iq;
  logic [CKPT_COUNT_W-1:0] cap_ckpt;
  logic drain;  // thread select takes nothing
  logic repartition;  // one cycle, mode changes after it
  logic idle;  // every ROB queue empty, every released store drained

  modport ctrl(
      output mode,
      output part,
      output active,
      output policy,
      output cap_int_reg,
      output cap_fp_reg,
      output cap_iq,
      output cap_ckpt,
      output drain,
      output repartition,
      input idle
  );

  modport unit(
      input mode,
      input part,
      input active,
      input policy,
      input cap_int_reg,
      input cap_fp_reg,
      input cap_iq,
      input cap_ckpt,
      input drain,
      input repartition
  );

  modport counters(input mode, input active, input drain, input repartition, input idle);

  modport idle_src(output idle);

endinterface
