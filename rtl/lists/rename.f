../kv_map_cam.sv
../kv_rename.sv
