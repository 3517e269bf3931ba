# HSR/PRP engine pin sides

# Take the taps, the clock, the reset and APB on the west side, next to the
# parsers and the register block, and give the verdicts out on the east
set west_pins {}
set east_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {[string match verdict_* $name]} {
    lappend east_pins $name
  } else {
    lappend west_pins $name
  }
}
set_io_pin_constraint -pin_names $west_pins -region left:440-1090
set_io_pin_constraint -pin_names $east_pins -region right:440-1090
