# Match table pin sides

# Take the scheduler token on the west side and hand the state stage its token
# on the east. The clock enters on the east side, so that the tree reaches the
# output flops of the state stage token first. The input paths, which have
# most of the period in hand, take the long end of the tree.
set west_pins {}
set east_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {[$bterm getIoType] eq "OUTPUT" || $name eq "clk"} {
    lappend east_pins $name
  } else {
    lappend west_pins $name
  }
}
set_io_pin_constraint -pin_names $west_pins -region left:260-725
set_io_pin_constraint -pin_names $east_pins -region right:260-725
