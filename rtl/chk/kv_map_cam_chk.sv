// Assertions bound to kv_map_cam.
