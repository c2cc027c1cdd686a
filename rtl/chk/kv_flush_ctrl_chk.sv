// Assertions bound to kv_flush_ctrl.
