+incdir+../common
tb_checkpoint_store.sv
