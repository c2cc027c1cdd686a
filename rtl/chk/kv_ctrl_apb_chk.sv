// Assertions bound to kv_ctrl_apb.
