# Static timing of the synthesized netlist

set out build/synth
set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set macros $::env(DMP_MACROS)

# Read the netlist of the flow and both corners
read_db $::env(DMP_ODB)
define_corners slow fast
foreach corner {slow fast} cells {slow_1p08V_125C fast_1p32V_m40C} \
    memories {slow_1p08V_125C fast_1p32V_m55C} {
  read_liberty -corner $corner $libs/sg13g2_stdcell/lib/sg13g2_stdcell_$cells.lib
  foreach macro $macros {
    read_liberty -corner $corner $libs/sg13g2_sram/lib/${macro}_$memories.lib
  }
}
read_sdc syn/constraint.sdc

# Rebuild the buffer trees
# abc buffers a large fanout with chains of up to 65 small buffers, which the
# layout flow removes as well. Without placement there are no wires to
# estimate, so the wire load warning is expected.
remove_buffers
suppress_message EST 27
repair_design -pre_placement

# Sum the cell areas, macros apart
set cells 0
set macro_count 0
set logic_area 0.0
set macro_area 0.0
foreach cell [get_cells *] {
  set area [get_property [get_lib_cells -of_objects $cell] area]
  incr cells
  if {[string match RM_IHPSG13_* [get_property $cell ref_name]]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    set logic_area [expr {$logic_area + $area}]
  }
}
set area_report [open $out/area.rpt w]
puts $area_report [format "cells %d\nmacros %d\nlogic_area %.0f\nmacro_area %.0f" \
  $cells $macro_count $logic_area $macro_area]
close $area_report

# Report the worst paths and the slack of each group
report_checks -path_delay max -corner slow -group_path_count 5 -fields {fanout} > $out/setup_slow.rpt
report_checks -path_delay max -corner fast -group_path_count 5 > $out/setup_fast.rpt
report_checks -path_delay min -corner fast -group_path_count 5 > $out/hold_fast.rpt
report_checks -path_delay min -corner slow -group_path_count 5 > $out/hold_slow.rpt
foreach corner {slow fast} {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -format slack_only > $out/slack_${check}_$corner.rpt
  }
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
