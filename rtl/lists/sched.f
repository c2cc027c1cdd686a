../kv_int_sched.sv
../kv_fp_sched.sv
