../common/tb_kill_pkg.sv
tb_flush_ctrl.sv
