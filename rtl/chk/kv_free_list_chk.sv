// Assertions bound to kv_free_list.
