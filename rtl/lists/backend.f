../kv_prf.sv
../kv_regread.sv
../kv_rob.sv
