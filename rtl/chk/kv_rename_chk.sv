// Assertions bound to kv_rename.
