# TIMING BY CORNER
# Writes <stage>_corners.rpt with one line per corner and check, the worst 30 setup
# paths at WC, every failing hold, recovery and removal path, the insertion delay of clk
# and the arrival of clk at the port delays' reference pin at each corner. Data checks,
# at flops and at outputs, are in the clk group, and recovery and removal in the
# asynchronous group.
proc write_timing_reports { stage } {
  set data_groups {clk}
  set prefix $::env(REPORTS_DIR)/$stage

  set summary [open ${prefix}_corners.rpt w]
  foreach corner $::env(CORNERS) {
    foreach {check delay groups} [list setup max $data_groups hold min $data_groups \
                                    recovery max asynchronous removal min asynchronous] {
      set ends [find_timing_paths -path_delay $delay -corner $corner -path_group $groups \
        -group_path_count 1 -endpoint_path_count 1]
      if { [llength $ends] == 0 } {
        puts $summary "$corner $check untimed"
        continue
      }
      set worst [lindex $ends 0]
      foreach end $ends {
        if { [$end slack] < [$worst slack] } {
          set worst $end
        }
      }
      set failing [find_timing_paths -path_delay $delay -corner $corner -path_group $groups \
        -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]
      set total 0.0
      foreach end $failing {
        set total [expr { $total + [sta::format_time [$end slack] 6] }]
      }
      puts $summary [format "%s %s role %s wns %.2f tns %.2f failing %d" $corner $check \
        [string map {" " _} [$worst check_role]] [sta::format_time [$worst slack] 3] $total [llength $failing]]
    }
  }
  close $summary

  report_checks -path_delay max -corner WC -path_group $data_groups -group_path_count 30 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > ${prefix}_setup_wc.rpt

  set failing_file ${prefix}_failing.rpt
  close [open $failing_file w]
  foreach corner $::env(CORNERS) {
    foreach {check delay groups} [list hold min $data_groups recovery max asynchronous \
                                    removal min asynchronous] {
      puts_to $failing_file "CORNER $corner [string toupper $check]"
      report_checks -path_delay $delay -corner $corner -path_group $groups -slack_max 0 \
        -group_path_count 100 -endpoint_path_count 1 -digits 1 >> $failing_file
    }
  }

  # CLOCK INSERTION DELAY
  set latency_file ${prefix}_clock_latency.rpt
  close [open $latency_file w]
  foreach corner $::env(CORNERS) {
    puts_to $latency_file "CORNER $corner"
    report_clock_latency -clock clk -corner $corner -digits 1 >> $latency_file
  }

  # REFERENCE PIN
  # The pin is read from the constraints as the flow first wrote them. Whether the stage's
  # own constraints still name it is checked from the final copy by the layout report.
  set reference_file ${prefix}_reference_pin.rpt
  close [open $reference_file w]
  foreach pin [reference_pins $::env(RESULTS_DIR)/1_synth.sdc] {
    foreach corner $::env(CORNERS) {
      puts_to $reference_file "CORNER $corner PIN $pin"
      sta::redirect_file_append_begin $reference_file
      report_arrival -scene $corner -digits 1 [get_pins $pin]
      sta::redirect_file_end
    }
  }
}

proc reference_pins { sdc_file } {
  set channel [open $sdc_file r]
  set text [read $channel]
  close $channel
  set pins {}
  foreach {match pin} [regexp -all -inline -- {-reference_pin \[get_pins \{([^\}]+)\}\]} $text] {
    if { $pin ni $pins } {
      lappend pins $pin
    }
  }
  return $pins
}

proc puts_to { file text } {
  set channel [open $file a]
  puts $channel $text
  close $channel
}
