../kv_thread_select_pkg.sv
../kv_thread_select_limits.sv
../kv_thread_select_fit.sv
../kv_thread_select_rn1.sv
../kv_thread_select_stall.sv
../kv_thread_select.sv
../kv_dispatch_alloc.sv
../kv_dispatch.sv
