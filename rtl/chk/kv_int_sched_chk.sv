// Assertions bound to kv_int_sched.
