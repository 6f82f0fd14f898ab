source [file join [file dirname [info script]] timing_reports.tcl]
write_timing_reports 6_finish

# ROUTING CENSUS
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  }
}
set census [open $::env(REPORTS_DIR)/6_finish_nets.rpt w]
puts $census "signal nets $signal_nets"
puts $census "unrouted nets $unrouted_nets"
close $census
