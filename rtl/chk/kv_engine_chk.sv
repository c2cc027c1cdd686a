// Assertions bound to kv_engine.
