// Assertions bound to kv_mem_sched.
