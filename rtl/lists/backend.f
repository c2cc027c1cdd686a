../kv_prf.sv
../kv_regread.sv
../kv_rob_pkg.sv
../kv_rob_fault.sv
../kv_rob_payload.sv
../kv_rob_report.sv
../kv_rob.sv
../kv_commit_stage.sv
