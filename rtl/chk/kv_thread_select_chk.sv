// Assertions bound to kv_thread_select.
