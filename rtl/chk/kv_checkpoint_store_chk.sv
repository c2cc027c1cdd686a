// Assertions bound to kv_checkpoint_store.
