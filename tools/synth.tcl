# gatesyn script for make synth.
# Words: output folder, constraints, source list, threads, then the Liberty files with
# the macro's last. SYNTH_PARAMS in the environment sets top-level parameters
# (NAME=VALUE, parted by spaces) for a reduced build.

lassign $argv out_dir sdc_file list_file threads
set libs [lrange $argv 4 end]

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
set read_args [list -top lw_top -arrays registers]
foreach dir $includes {
  lappend read_args -include $dir
}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach param $::env(SYNTH_PARAMS) {
    lappend read_args -parameter $param
  }
}
read_rtl {*}$read_args {*}$sources

# Units stay modules so that cells can be counted by unit. Logic is still optimised
# across their borders.
set_keep_hierarchy -all -across
set_design_rules -same_polarity

read_sdc $sdc_file
synthesize

# REPORTS
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 3000 > $out_dir/synth_paths.rpt
write_netlist -flat -paths $out_dir/lw_top.v
