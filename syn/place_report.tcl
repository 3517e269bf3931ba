# Placement timing summary

source $::env(SCRIPTS_DIR)/load.tcl
if {[info exists ::env(DMP_PLACE_STAGE)] && $::env(DMP_PLACE_STAGE) eq "place_repair_timing"} {
  load_design 3_6_place_repair_timing.odb 3_place.sdc
} else {
  load_design 3_3_place_gp.odb 2_floorplan.sdc
}

# Time with wires estimated from the global placement
estimate_parasitics -placement

set failures 0

# Report the worst slack of each path group at each corner
foreach corner {slow fast} {
  puts "place: setup slack at the $corner corner"
  report_checks -path_delay max -scenes $corner -format slack_only
}
set worst [sta::worst_slack -max]
puts [format "place: worst setup slack over both corners %.3f ns" $worst]
if {$worst < 0} {
  incr failures
}

# Name the unit instance of a cell by the first level of its flattened name
# A generate block can hold several units, such as the stamper and the
# corrector of one port, so a cell inside one is named by its instance too.
proc unit_of {name} {
  set name [string map {"\\" ""} $name]
  set levels [split $name "."]
  if {[llength $levels] == 1} {
    return "(top)"
  }
  if {[string match "g_*" [lindex $levels 0]] && [llength $levels] > 2} {
    return [join [lrange $levels 0 1] "."]
  }
  return [lindex $levels 0]
}

# Sort the flops and SRAM macros by unit
array set unit_cells {}
set clocked [concat [all_registers -cells] \
  [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]]
foreach cell $clocked {
  lappend unit_cells([unit_of [get_full_name $cell]]) $cell
}
set units [lsort [array names unit_cells]]
puts "place: [llength $clocked] flops and macros in [llength $units] units"
foreach unit $units {
  puts [format "place: unit %-28s %7d flops and macros" $unit [llength $unit_cells($unit)]]
}

# Find the worst path from each unit to every other unit at each corner
array set pair_slack {}
array set pair_path {}
foreach from_unit $units {
  set to_cells {}
  foreach unit $units {
    if {$unit ne $from_unit} {
      set to_cells [concat $to_cells $unit_cells($unit)]
    }
  }
  foreach corner {slow fast} {
    set path_ends [find_timing_paths -path_delay max -scenes $corner \
      -from $unit_cells($from_unit) -to $to_cells \
      -group_path_count 1000000 -endpoint_path_count 1]
    foreach path_end $path_ends {
      set start [get_full_name [get_property $path_end startpoint]]
      set end [get_full_name [get_property $path_end endpoint]]
      set to_unit [unit_of [file dirname $end]]
      set key "$from_unit $to_unit $corner"
      set slack [get_property $path_end slack]
      if {![info exists pair_slack($key)] || $slack < $pair_slack($key)} {
        set pair_slack($key) $slack
        set pair_path($key) "$start -> $end"
      }
    }
  }
}

# List every unit pair by its worst slack, the slow corner first
puts "place: paths between units, worst setup slack in ns"
puts [format "place: %-24s %-24s %8s %8s  %s" from to slow fast "worst path at the slow corner"]
set rows {}
foreach key [array names pair_slack "* slow"] {
  lassign $key from_unit to_unit
  set fast_key "$from_unit $to_unit fast"
  set fast [expr {[info exists pair_slack($fast_key)] ? $pair_slack($fast_key) : "none"}]
  lappend rows [list $from_unit $to_unit $pair_slack($key) $fast $pair_path($key)]
}
set negative 0
foreach row [lsort -real -index 2 $rows] {
  lassign $row from_unit to_unit slow fast path
  puts [format "place: %-24s %-24s %8.3f %8s  %s" $from_unit $to_unit $slow \
    [expr {$fast eq "none" ? $fast : [format %.3f $fast]}] $path]
  if {$slow < 0 || ($fast ne "none" && $fast < 0)} {
    incr negative
  }
}
puts "place: [llength $rows] unit pairs, $negative with negative setup slack"

if {$failures > 0} {
  puts "place: FAILED, negative setup slack"
  exit 1
}
puts "place: no negative setup slack"
