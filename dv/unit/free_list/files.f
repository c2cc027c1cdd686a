+incdir+../common
tb_free_list.sv
