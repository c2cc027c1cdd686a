`verilator_config

// Latencies of the outside units, read only by the testbench models
lint_off -rule UNUSEDPARAM -file "*rtl/kv_pkg.sv" -match "*LAT_LOAD*"
lint_off -rule UNUSEDPARAM -file "*rtl/kv_pkg.sv" -match "*DIV_MIN_CYCLES*"
lint_off -rule UNUSEDPARAM -file "*rtl/kv_pkg.sv" -match "*DIV_MAX_CYCLES*"
lint_off -rule UNUSEDPARAM -file "*rtl/kv_pkg.sv" -match "*MISS_CYCLES*"

// The violation report's reorder buffer id already selects the thread's queue
lint_off -rule UNUSEDSIGNAL -file "*rtl/kv_wb_if.sv" -match "*order_viol*"

// The mode in force is carried for the bound checkers and testbenches; every
// unit reads the registered partitions instead
lint_off -rule UNUSEDSIGNAL -file "*rtl/kv_cfg_if.sv" -match "*'mode'*"

// The pre-pick count is carried for the bound checkers and testbenches; thread
// select reads the free lists' flopped levels instead
lint_off -rule UNUSEDSIGNAL -file "*rtl/kv_fl_if.sv" -match "*'prepick_count'*"
