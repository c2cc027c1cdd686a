../kv_prf.sv
../kv_regread.sv
../kv_rob.sv
../kv_commit_stage.sv
