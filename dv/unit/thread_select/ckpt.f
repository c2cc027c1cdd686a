+incdir+../common
tb_thread_select_ckpt.sv
