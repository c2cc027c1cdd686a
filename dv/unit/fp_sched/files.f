tb_fp_sched.sv
