kv_pkg.sv
kv_ctrl_regs_pkg.sv
kv_ram_mp.sv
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
kv_bypass_if.sv
kv_sel_if.sv
kv_commit_if.sv
kv_perf_if.sv
-F lists/rename.f
-F lists/checkpoint.f
-F lists/dispatch.f
-F lists/sched.f
-F lists/memsched.f
-F lists/backend.f
-F lists/control.f
kv_engine.sv
