kv_pkg.sv
kv_cfg_if.sv
kv_flush_if.sv
kv_wb_if.sv
kv_ts_if.sv
kv_ds_if.sv
kv_fl_if.sv
kv_ckpt_if.sv
kv_map_if.sv
kv_credit_if.sv
kv_iq_if.sv
kv_wake_if.sv
kv_sel_if.sv
kv_commit_if.sv
kv_perf_if.sv
kv_thread_select.sv
kv_rename.sv
kv_checkpoint_store.sv
kv_free_list.sv
kv_dispatch.sv
kv_int_sched.sv
kv_mem_sched.sv
kv_fp_sched.sv
kv_regread.sv
kv_rob.sv
kv_flush_ctrl.sv
kv_ctrl_apb.sv
kv_perf_counters.sv
kv_engine.sv
