../kv_age_matrix.sv
../kv_age_pick.sv
../kv_sched_port.sv
../kv_sched_alloc.sv
../kv_sched_count.sv
../kv_sched_core.sv
../kv_int_sched.sv
../kv_fp_sched.sv
../kv_sched_write.sv
../kv_sched_cluster.sv
