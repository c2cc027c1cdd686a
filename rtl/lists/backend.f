../kv_prf.sv
../kv_regread.sv
../kv_rob_pkg.sv
../kv_rob_part.sv
../kv_rob_flags.sv
../kv_rob_fault.sv
../kv_rob_payload.sv
../kv_rob_report.sv
../kv_rob_take.sv
../kv_rob_window.sv
../kv_rob.sv
../kv_commit_stage.sv
