+incdir+.
../unit/common/tb_kill_pkg.sv
tb_isa_pkg.sv
tb_fe_pkg.sv
tb_units_pkg.sv
tb_check_pkg.sv
tb_perf_pkg.sv
tb_probe_pkg.sv
tb.sv
