source [file join [file dirname [info script]] timing_reports.tcl]
write_timing_reports 6_finish
