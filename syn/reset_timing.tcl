# The reset net is buffered from clock tree synthesis on, so recovery and removal are
# timed like data from here. The constraints read TIME_RESET_PINS, and the exception
# they set before placement is taken back because the stage reads the SDC written by
# the floorplan.
set ::env(TIME_RESET_PINS) 1
unset_path_exceptions -to [all_registers -async_pins]
