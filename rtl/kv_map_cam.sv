// Map CAM of one register class.
module kv_map_cam;
endmodule
