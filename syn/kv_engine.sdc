# Core clock, 360 MHz
set clock_period 2778
create_clock -name core_clk -period $clock_period [get_ports clk]

# The outside units' flops hang on the same clock tree as the engine's, so
# port delays are given on a virtual clock of the same period, which
# synthesis times from the clock's edge at the registers. The unit layouts
# take these delays through syn/kv_unit.sdc.
create_clock -name core_clk_io -period $clock_period
set_clock_uncertainty 100 [get_clocks {core_clk core_clk_io}]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set result_inputs [get_ports {wb*}]

# Inputs from the outside units' flops, the front end's offer included
set_input_delay -clock core_clk_io -max 500 $data_inputs
set_input_delay -clock core_clk_io -min 50 $data_inputs
set_input_delay -clock core_clk_io -max 500 [get_ports rst_n]
set_input_delay -clock core_clk_io -min 50 [get_ports rst_n]

# Writeback buses carry results computed in the same cycle from the issue
# flops, so they arrive late and only the bypass mux and the register file
# write are left behind them.
set_input_delay -clock core_clk_io -max 1700 $result_inputs
set_input_delay -clock core_clk_io -min 50 $result_inputs

set_output_delay -clock core_clk_io -max 700 [all_outputs]
set_output_delay -clock core_clk_io -min -50 [all_outputs]

set_load 2 [all_outputs]

# The library's own slew limit, set on the design so that synthesis builds
# buffer trees for wide nets. Without it a register or decode with 25 to 40
# loads was left on one small cell, which cost up to 500 ps on the paths
# behind it, and the kill of the flush controller settled too late for the
# budget between units.
set_max_transition 320 [current_design]
