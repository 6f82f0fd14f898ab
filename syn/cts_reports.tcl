# Post-CTS timing on placement estimates, for the RTL's long paths ahead of routing.
source [file join [file dirname [info script]] timing_reports.tcl]
estimate_parasitics -placement
write_timing_reports 4_cts
