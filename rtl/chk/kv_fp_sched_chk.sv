// Assertions bound to kv_fp_sched.
