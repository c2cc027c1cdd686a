../kv_mem_sched.sv
