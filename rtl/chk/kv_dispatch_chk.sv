// Assertions bound to kv_dispatch.
