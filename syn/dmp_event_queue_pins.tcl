# Event queue pin sides

# Take supervision records on the east side and face the register block on the west
set record_pins {}
set register_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[string match sup_queue_* [$bterm getName]]} {
    lappend record_pins [$bterm getName]
  } else {
    lappend register_pins [$bterm getName]
  }
}
set_io_pin_constraint -pin_names $record_pins -region right:260-665
set_io_pin_constraint -pin_names $register_pins -region left:260-665
