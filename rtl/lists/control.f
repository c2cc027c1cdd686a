../kv_flush_ctrl.sv
../kv_ctrl_apb.sv
../kv_perf_counters.sv
