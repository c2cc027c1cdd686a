tb_rename_cluster.sv
