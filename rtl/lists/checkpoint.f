../kv_checkpoint_store.sv
../kv_free_list.sv
