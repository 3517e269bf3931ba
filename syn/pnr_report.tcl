# Layout sign-off summary

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time with the parasitics extracted from the routed layout
set spef_file $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef_file]} {
  puts "pnr: no extracted parasitics in 6_final.spef"
  exit 1
}
read_spef $spef_file

set failures 0

# Check that every signal net has wires
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr: $unrouted unrouted nets"
if {$unrouted > 0} {
  incr failures
}

# Read the router violation count
set route_log [open $::env(LOG_DIR)/5_2_route.json]
set route_metrics [read $route_log]
close $route_log
if {![regexp {"detailedroute__route__drc_errors": *([0-9]+)} $route_metrics -> violations]} {
  puts "pnr: no router violation count in 5_2_route.json"
  incr failures
} else {
  puts "pnr: $violations router DRC violations"
  if {$violations > 0} {
    incr failures
  }
}

# Report the worst slack of each path group at each corner
foreach corner {slow fast} {
  foreach check {max min} {
    puts "pnr: [expr {$check eq "max" ? "setup" : "hold"}] slack at the $corner corner"
    report_checks -path_delay $check -scenes $corner -format slack_only
  }
}

# Report the spread of the clock insertion delay at each corner
foreach corner {slow fast} {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -digits 3
  set latency_text [sta::redirect_string_end]
  set earliest 1e9
  set latest -1e9
  foreach {line low high} [regexp -all -inline {\n *([0-9.]+) +([0-9.]+) latency} $latency_text] {
    set earliest [expr {min($earliest, $low)}]
    set latest [expr {max($latest, $high)}]
  }
  puts [format "pnr: clock insertion delay at the %s corner %.2f to %.2f ns" \
    $corner $earliest $latest]
}
foreach check {max min} {
  set worst [sta::worst_slack -$check]
  puts [format "pnr: worst %s slack over both corners %.3f ns" \
    [expr {$check eq "max" ? "setup" : "hold"}] $worst]
  if {$worst < 0} {
    incr failures
  }
}

if {$failures > 0} {
  puts "pnr: FAILED"
  exit 1
}
puts "pnr: every net routed, no negative slack"
