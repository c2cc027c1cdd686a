../common/tb_sched_pkg.sv
../common/tb_sched_idle.sv
tb_fp_sched.sv
