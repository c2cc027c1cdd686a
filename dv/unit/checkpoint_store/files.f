tb_checkpoint_store.sv
