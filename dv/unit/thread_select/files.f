+incdir+../common
tb_thread_select.sv
