tb_dispatch.sv
