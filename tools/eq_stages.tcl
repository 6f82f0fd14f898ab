# gatesyn script for the stages of one unit job of make eqcheck.
# Words: output folder, module, clock period (0 for a unit without a clock), source list,
# threads, then the Liberty files with the macro's last. EQ_STAGE_PARAMS in the
# environment sets the instance's parameters (NAME=VALUE, parted by spaces).

lassign $argv out_dir module period list_file threads
set libs [lrange $argv 5 end]

# SOURCE LIST
set includes {}
set sources {}
set list_chan [open $list_file r]
foreach line [split [read $list_chan] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
    lappend includes [string trimright $dir +]
  } else {
    lappend sources $line
  }
}
close $list_chan

# LIBRARIES
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# UNIT
# The unit is built alone, as make synth reads it, for stages that the checker can hold
# against the unit's part of the netlist. The stages only guide the search, so the clock
# alone stands for the constraints.
set read_args [list -top $module -arrays registers]
foreach dir $includes {
  lappend read_args -include $dir
}
if {[info exists ::env(EQ_STAGE_PARAMS)]} {
  foreach param $::env(EQ_STAGE_PARAMS) {
    lappend read_args -parameter $param
  }
}
read_rtl {*}$read_args {*}$sources
set_design_rules -same_polarity
if {$period > 0} {
  create_clock -name clk -period $period [get_ports clk]
}
synthesize -stages [file normalize $out_dir]
