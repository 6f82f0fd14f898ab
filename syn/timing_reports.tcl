# TIMING BY CORNER
# Writes <stage>_corners.rpt with one line per corner and check, the worst 30 setup
# paths at WC, and every failing hold, recovery and removal path. Data checks are in
# the clock's path group, and recovery and removal in the asynchronous group.
proc write_timing_reports { stage } {
  set prefix $::env(REPORTS_DIR)/$stage

  set summary [open ${prefix}_corners.rpt w]
  foreach corner $::env(CORNERS) {
    foreach {check delay group} {setup max clk hold min clk recovery max asynchronous removal min asynchronous} {
      set worst [find_timing_paths -path_delay $delay -corner $corner -path_group $group]
      if { [llength $worst] == 0 } {
        puts $summary "$corner $check untimed"
        continue
      }
      set failing [find_timing_paths -path_delay $delay -corner $corner -path_group $group \
        -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]
      set total 0.0
      foreach end $failing {
        set total [expr { $total + [sta::format_time [$end slack] 6] }]
      }
      set end [lindex $worst 0]
      puts $summary [format "%s %s role %s wns %.2f tns %.2f failing %d" $corner $check \
        [string map {" " _} [$end check_role]] [sta::format_time [$end slack] 3] $total [llength $failing]]
    }
  }
  close $summary

  report_checks -path_delay max -corner WC -path_group clk -group_path_count 30 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > ${prefix}_setup_wc.rpt

  set failing_file ${prefix}_failing.rpt
  close [open $failing_file w]
  foreach corner $::env(CORNERS) {
    foreach {check delay group} {hold min clk recovery max asynchronous removal min asynchronous} {
      puts_to $failing_file "CORNER $corner [string toupper $check]"
      report_checks -path_delay $delay -corner $corner -path_group $group -slack_max 0 \
        -group_path_count 100 -endpoint_path_count 1 -digits 1 >> $failing_file
    }
  }
}

proc puts_to { file text } {
  set channel [open $file a]
  puts $channel $text
  close $channel
}
