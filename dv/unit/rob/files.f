rob_model_pkg.sv
tb_rob.sv
