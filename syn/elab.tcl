# Elaboration check

set top dmp_top
set list rtl/dmp.f
set work build/elab

# Another top and file list come from the environment
if {[info exists ::env(DMP_ELAB_TOP)]} {
  set top $::env(DMP_ELAB_TOP)
  set list $::env(DMP_ELAB_LIST)
  set work build/elab/$top
}

yosys read_slang -f $list --top $top
yosys hierarchy -check -top $top

# Find nets the frontend tied to x because nothing drives them
yosys write_rtlil $work/elaborated.il
set rtlil [open $work/elaborated.il]
set module ""
set cell ""
set undriven {}
while {[gets $rtlil line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^\s*cell \$buf } $line]} {
    set cell buf
  } elseif {[regexp {^\s*end$} $line]} {
    set cell ""
  } elseif {$cell eq "buf" && [regexp {^\s*connect \\A \d+'x+$} $line]} {
    set cell xbuf
  } elseif {$cell eq "xbuf" && [regexp {^\s*connect \\Y (.+)$} $line -> net]} {
    lappend undriven "$module $net"
  }
}
close $rtlil
foreach net $undriven {
  puts "elab: undriven net $net"
}
if {[llength $undriven] > 0} {
  error "elab: [llength $undriven] undriven nets"
}

# Check for latches, loops and driver conflicts
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -nolatches

# Report the size
yosys tee -q -o $work/stat.txt stat
set stat [open $work/stat.txt]
set cells ""
while {[gets $stat line] >= 0} {
  if {[regexp {^\s+(\d+)\s+cells$} $line -> count]} {
    set cells $count
  }
}
close $stat
if {$cells eq ""} {
  error "elab: no cell count in $work/stat.txt"
}
puts "elab: $top has $cells cells, no latch, loop, undriven or multiply driven net"
