// Assertions bound to kv_perf_counters.
