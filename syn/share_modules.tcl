# merge identical instances into shared modules before synthesis
set instances $::env(OBJECTS_DIR)/instances.rtlil
set shared $::env(OBJECTS_DIR)/shared.rtlil
write_rtlil $instances
puts [exec $::env(PYTHON_EXE) [file join [file dirname [info script]] share_modules.py] \
  $instances $shared]
design -reset
read_rtlil $shared
hierarchy -check -top $::env(DESIGN_NAME)
file delete $instances $shared
