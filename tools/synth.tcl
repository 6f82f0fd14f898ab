# gatesyn script for make synth.
# Words: output folder, constraints, source list, threads, then the Liberty files with
# the macro's last. SYNTH_PARAMS in the environment sets top-level parameters
# (NAME=VALUE, parted by spaces) for a reduced build, and SYNTH_UNITS names the modules
# of the top's instances, which are kept. SYNTH_TOP names another top (lw_top if unset),
# which also names the netlists.

lassign $argv out_dir sdc_file list_file threads
set libs [lrange $argv 4 end]
set top lw_top
if {[info exists ::env(SYNTH_TOP)] && $::env(SYNTH_TOP) ne ""} {
  set top $::env(SYNTH_TOP)
}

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

# DESIGN
# Tags and MESI state are flops by design, over the 4,096-bit memory limit, so arrays are
# read as registers and no memory is inferred.
set read_args [list -top $top -arrays registers]
foreach dir $includes {
  lappend read_args -include $dir
}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach param $::env(SYNTH_PARAMS) {
    lappend read_args -parameter $param
  }
}
read_rtl {*}$read_args {*}$sources

# UNITS
# Each unit is built in place with the ports of its text and nothing crossing its border,
# so that the equivalence check can prove the units one at a time against the RTL.
if {![info exists ::env(SYNTH_UNITS)] || [llength $::env(SYNTH_UNITS)] == 0} {
  puts stderr "error: SYNTH_UNITS names no unit"
  exit 3
}
set_keep_hierarchy -in_place {*}$::env(SYNTH_UNITS)
set_design_rules -same_polarity

# The stages only guide the equivalence checker and leave the netlist as it is.
read_sdc $sdc_file
synthesize -stages [file normalize $out_dir/stages]

# REPORTS
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 3000 > $out_dir/synth_paths.rpt
write_netlist -flat -paths $out_dir/$top.v
write_netlist $out_dir/$top.hier.v
