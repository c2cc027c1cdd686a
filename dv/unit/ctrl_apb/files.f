tb_ctrl_apb.sv
