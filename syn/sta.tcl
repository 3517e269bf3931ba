# Static timing of the synthesized netlist

set top dmp_top
set out build/synth
set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set macros $::env(DMP_MACROS)

# Read both corners
define_corners slow fast
foreach corner {slow fast} cells {slow_1p08V_125C fast_1p32V_m40C} \
    memories {slow_1p08V_125C fast_1p32V_m55C} {
  read_liberty -corner $corner $libs/sg13g2_stdcell/lib/sg13g2_stdcell_$cells.lib
  foreach macro $macros {
    read_liberty -corner $corner $libs/sg13g2_sram/lib/${macro}_$memories.lib
  }
}
read_verilog $out/$top.v
link_design $top
read_sdc syn/constraint.sdc

# Time data pins only, because the reset tree is not buffered before placement
set sta_recovery_removal_checks_enabled 0
set reset_nets [get_nets -quiet -of_objects [get_pins -quiet */RESET_B]]
set reset_drivers [get_pins -quiet -of_objects $reset_nets -filter "direction == output"]
if {[llength $reset_drivers] > 0} {
  set_false_path -through $reset_drivers
}
puts "sta: [llength $reset_drivers] reset drivers left out"

# Report the worst paths and the slack of each group
report_checks -path_delay max -scenes slow -group_path_count 3 > $out/setup_slow.rpt
report_checks -path_delay min -scenes fast -group_path_count 3 > $out/hold_fast.rpt
foreach corner {slow fast} {
  foreach check {max min} {
    report_checks -path_delay $check -scenes $corner -format slack_only > $out/slack_${check}_$corner.rpt
  }
}
report_check_types -max_slew -max_capacitance -violators > $out/drv.rpt
