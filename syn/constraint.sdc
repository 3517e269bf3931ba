# Durant-MAP timing constraints

set clock_port clk
# The layout flow takes the abc delay target from a line "set clk_period"
set clk_period 12.5
set reset_port rst_n

create_clock -name core_clk -period $clk_period [get_ports $clock_port]
set_clock_uncertainty -setup 0.25 [get_clocks core_clk]

# Port delays
# Ports of the top face the switch, whose logic beyond the port is given 30
# percent of the period. In a unit layout every other port faces another unit,
# and the period is shared between the two ends of such a boundary, so the two
# shares of any path between units add up to one period. A boundary driven
# straight from a flop gives the driving unit 20 percent for clock-to-output
# and wire, and the receiving unit the other 80 percent. Every other boundary
# is split in half. A feedthrough such as the slot mux of the scheduler can
# only be met under the first kind of boundary. The minimum delays model a
# flop on the far side with 0.3 ns clock-to-output, behind its unit's clock
# tree where that is known, and a hold time that its own clock-to-output
# covers. tod_ns is driven by the counter of the switch's 1588
# clock in the same clock domain, so its real delay is well under this budget.
# It is held to the common budget all the same, so the arithmetic on it needs
# no port register and no one-cycle compensation. The parser still registers
# it beside the taps, to keep a frame's timestamp in step with its tlast beat.
set switch_ports {
  tod_ns tap_tvalid tap_tdata tap_tkeep tap_tlast tap_tuser
  verdict_valid verdict_action verdict_reason verdict_hit verdict_sub_id verdict_timestamp
  verdict_head_valid verdict_head_forward verdict_head_reason
  verdict_end_valid verdict_end_dest verdict_end_edit verdict_end_reason verdict_end_seq
  verdict_end_lsdu_size
  rx_tvalid rx_tdata rx_tkeep rx_tlast rx_tuser rx_offset stamp_valid stamp
  tx_in_tvalid tx_in_tdata tx_in_tkeep tx_in_tlast tx_in_tuser tx_in_sideband tx_in_tready
  tx_out_tvalid tx_out_tdata tx_out_tkeep tx_out_tlast tx_out_tuser tx_out_tready tx_out_offset
  ready psel penable pwrite paddr pwdata pstrb pprot prdata pready pslverr irq
}
# Boundaries driven straight from a flop, named on both ends
set flop_ports {
  init_units_active init_units_index init_parser_ready init_sched_ready init_regs_ready
  init_sup_ready
  parser_sched_valid_p2 parser_sched_desc_p2 parser_regs_overrun
  regs_sched_cmd_valid regs_sched_cmd regs_verdict_action
  sched_table_token_s0 sched_table_init_active_s0 sched_table_init_index_s0
  table_rmw_token_s3
  sup_queue_valid sup_queue_record
  verdict_regs_reason_count verdict_regs_port_count
  queue_regs_level queue_regs_drop queue_regs_drop_count
}
# Earliest clock insertion delay at the fast corner of each unit whose layout
# has reported it after clock tree synthesis, rounded down to 0.1 ns, with the
# unit ports the unit drives
set driver_latency {
  0.4 {sup_rmw_flag_s6 sup_queue_valid sup_queue_record}
  0.6 {queue_regs_head_valid queue_regs_head queue_regs_level queue_regs_drop
       queue_regs_drop_count}
}
set clock_to_output 0.3
set switch_budget [expr {0.3 * $clk_period}]
set flop_budget [expr {0.2 * $clk_period}]
set unit_budget [expr {0.5 * $clk_period}]

# Give the far end of a port its share, which is the driver for an input
proc port_budget {port direction} {
  global switch_ports flop_ports switch_budget flop_budget unit_budget clk_period
  regsub {\[[0-9]+\]$} [get_full_name $port] {} base
  if {[lsearch -exact $switch_ports $base] >= 0} {
    return $switch_budget
  }
  if {[lsearch -exact $flop_ports $base] >= 0} {
    if {$direction eq "input"} {
      return $flop_budget
    }
    return [expr {$clk_period - $flop_budget}]
  }
  return $unit_budget
}

# Start a unit input no earlier than its driving flop can launch. That flop
# waits for the clock through its own unit's tree, which a unit layout does
# not see, so the earliest insertion delay of the driving unit is added where
# it is known. The companion blocks reuse some of these port names for other
# drivers, so their units keep the bare clock-to-output, as a top port does.
proc min_input_delay {port} {
  global driver_latency clock_to_output
  if {[info exists ::env(DESIGN_NAME)] && [regexp {^dmp_(hsr|tc)_} $::env(DESIGN_NAME)]} {
    return $clock_to_output
  }
  regsub {\[[0-9]+\]$} [get_full_name $port] {} base
  foreach {latency ports} $driver_latency {
    if {[lsearch -exact $ports $base] >= 0} {
      return [expr {$clock_to_output + $latency}]
    }
  }
  return $clock_to_output
}

set data_inputs [delete_from_list [all_inputs] [get_ports [list $clock_port $reset_port]]]
foreach port $data_inputs {
  set_input_delay -clock core_clk -max [port_budget $port input] $port
  set_input_delay -clock core_clk -min [min_input_delay $port] $port
}
if {[llength $data_inputs] > 0} {
  set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
  group_path -name input -from $data_inputs
}
foreach port [all_outputs] {
  set_output_delay -clock core_clk -max [port_budget $port output] $port
  set_output_delay -clock core_clk -min 0.0 $port
}
set_load 0.02 [all_outputs]

# Reset
# At a top, rst_n asserts asynchronously and is released through
# dmp_reset_sync, so no path from the port is timed. In a unit, rst_n is the
# synchronizer's flop output, so it takes the flop budget and the unit's own
# recovery and removal checks time its release.
set top_designs {dmp_top dmp_hsr_top dmp_tc_top}
if {![info exists ::env(DESIGN_NAME)] || [lsearch -exact $top_designs $::env(DESIGN_NAME)] >= 0} {
  set_false_path -from [get_ports $reset_port]
} else {
  set reset_input [get_ports $reset_port]
  set_input_delay -clock core_clk -max $flop_budget $reset_input
  set_input_delay -clock core_clk -min $clock_to_output $reset_input
  set_driving_cell -lib_cell sg13g2_buf_4 -pin X $reset_input
}

# Path groups
group_path -name output -to [all_outputs]
set sram_macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
if {[llength $sram_macros] > 0} {
  group_path -name sram_read -from $sram_macros
}
