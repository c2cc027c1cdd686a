kv_thread_select_chk.sv
kv_thread_select_room_chk.sv
kv_rename_chk.sv
kv_map_cam_chk.sv
kv_checkpoint_store_chk.sv
kv_free_list_chk.sv
kv_dispatch_chk.sv
kv_sched_write_chk.sv
kv_sched_core_chk.sv
kv_mem_sched_chk.sv
kv_replay_ctrl_chk.sv
kv_fp_sched_chk.sv
kv_sched_cluster_chk.sv
kv_regread_chk.sv
kv_rob_chk.sv
kv_flush_ctrl_chk.sv
kv_ctrl_apb_chk.sv
kv_perf_counters_chk.sv
kv_engine_chk.sv
kv_select_chk.sv
kv_regs_chk.sv
