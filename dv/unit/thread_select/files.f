tb_thread_select.sv
