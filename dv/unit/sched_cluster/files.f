tb_sched_cluster.sv
