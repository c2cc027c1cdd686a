// Assertions bound to kv_rob.
