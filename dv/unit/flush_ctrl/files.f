tb_flush_ctrl.sv
