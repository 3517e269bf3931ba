# Durant-MAP timing constraints

set clock_port clk
# The layout flow takes the abc delay target from a line "set clk_period"
set clk_period 12.5
set reset_port rst_n

create_clock -name core_clk -period $clk_period [get_ports $clock_port]
set_clock_uncertainty -setup 0.25 [get_clocks core_clk]

# Port delays
# The switch logic on the far side of every port is given 30 percent of the
# period. The minimum delays model a flop there with 0.3 ns clock-to-output
# and a hold time that its own clock-to-output covers. tod_ns is driven by the
# counter of the switch's 1588 clock in the same clock domain, so its real delay
# is well under this budget. It is held to the common budget all the same, so
# the arithmetic on it needs no port register and no one-cycle compensation.
set data_inputs [delete_from_list [all_inputs] [get_ports [list $clock_port $reset_port]]]
if {[llength $data_inputs] > 0} {
  set_input_delay -clock core_clk -max [expr {0.3 * $clk_period}] $data_inputs
  set_input_delay -clock core_clk -min 0.3 $data_inputs
  set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
  group_path -name input -from $data_inputs
}
set_output_delay -clock core_clk -max [expr {0.3 * $clk_period}] [all_outputs]
set_output_delay -clock core_clk -min 0.0 [all_outputs]
set_load 0.02 [all_outputs]

# Reset
# rst_n asserts asynchronously and is released through dmp_reset_sync, so no
# path from the port is timed. The release from the synchronizer is timed by
# the recovery and removal checks once the reset tree is buffered.
set_false_path -from [get_ports $reset_port]

# Path groups
group_path -name output -to [all_outputs]
set sram_macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
if {[llength $sram_macros] > 0} {
  group_path -name sram_read -from $sram_macros
}
