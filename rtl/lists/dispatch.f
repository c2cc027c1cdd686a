../kv_thread_select.sv
../kv_dispatch.sv
