tb_int_sched.sv
