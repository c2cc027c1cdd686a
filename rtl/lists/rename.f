../kv_map_cam.sv
../kv_rename.sv
../kv_rename_cluster.sv
