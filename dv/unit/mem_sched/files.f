tb_mem_sched.sv
