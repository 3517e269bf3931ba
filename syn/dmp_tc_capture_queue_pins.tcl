# Capture queue pin sides

# Take the receive stamper records on the west side. The corrector records, the
# register block and the clock are on the east side, so the tree reaches the
# level and drop flops, which have 20 percent of the period, first.
set record_bits 104
set ports_per_side 8
set west_pins {}
set east_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  set source -1
  if {[regexp {^source_queue_valid\[([0-9]+)\]$} $name -> bit]} {
    set source $bit
  } elseif {[regexp {^source_queue_record\[([0-9]+)\]$} $name -> bit]} {
    set source [expr {$bit / $record_bits}]
  }
  if {$source >= 0 && $source < $ports_per_side} {
    lappend west_pins $name
  } else {
    lappend east_pins $name
  }
}
set_io_pin_constraint -pin_names $west_pins -region left:455-1042
set_io_pin_constraint -pin_names $east_pins -region right:455-1042
