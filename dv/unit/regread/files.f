../common/tb_kill_pkg.sv
tb_regread.sv
