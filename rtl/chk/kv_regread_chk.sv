// Assertions bound to kv_regread.
