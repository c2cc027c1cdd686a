../kv_replay_ctrl.sv
../kv_mem_sched.sv
