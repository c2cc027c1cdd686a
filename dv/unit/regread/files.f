tb_regread.sv
