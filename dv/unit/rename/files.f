tb_rename_pkg.sv
tb_rename.sv
