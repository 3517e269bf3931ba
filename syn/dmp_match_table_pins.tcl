# Match table pin sides

# Take the scheduler token on the west side and hand the state stage its token on the east
set_io_pin_constraint -direction input -region left:260-725
set_io_pin_constraint -direction output -region right:260-725
