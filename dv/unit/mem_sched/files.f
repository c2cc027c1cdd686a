../common/tb_sched_pkg.sv
tb_mem_sched.sv
