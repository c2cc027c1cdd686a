tb_free_list.sv
