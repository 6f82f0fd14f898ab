# laypnr script that times the synthesized netlist at one corner for make synth.
# laypnr takes no words after its script, so the inputs come from the environment.
# Clocks are ideal and wires carry pin load only, as nothing is placed yet.

set netlist  $::env(TIMING_NETLIST)
set sdc_file $::env(TIMING_SDC)
set corner   $::env(TIMING_CORNER)
set out_dir  $::env(TIMING_DIR)
set libs     $::env(TIMING_LIBS)

foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design lw_top
read_sdc $sdc_file

report_worst_slack -max -digits 1 > $out_dir/$corner.wns.rpt
report_tns -max -digits 1 > $out_dir/$corner.tns.rpt
report_worst_slack -min -digits 1 > $out_dir/$corner.hold.rpt
report_tns -min -digits 1 >> $out_dir/$corner.hold.rpt
report_checks -path_delay max -group_path_count 10 -format end -digits 1 > $out_dir/$corner.setup_ends.rpt
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1 > $out_dir/$corner.setup_paths.rpt
report_checks -path_delay min -group_path_count 10 -format end -digits 1 > $out_dir/$corner.hold_ends.rpt

# The synchronized reset drives every flop through one net that has no buffers until
# layout, so its paths are timed with the load of some 59,000 pins. The same reports are
# written again without paths from the synchronizer, to show the paths that layout
# cannot mend by buffering that net.
set_false_path -from [get_cells u_rst_sync*]
report_worst_slack -max -digits 1 > $out_dir/$corner.noreset.wns.rpt
report_tns -max -digits 1 > $out_dir/$corner.noreset.tns.rpt
report_worst_slack -min -digits 1 > $out_dir/$corner.noreset.hold.rpt
report_tns -min -digits 1 >> $out_dir/$corner.noreset.hold.rpt
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1 > $out_dir/$corner.noreset.setup_paths.rpt

# S1 input paths: the issue ports' base and offset into the DTLB and tag row read.
set s1_ports [get_ports {iss_ld_base* iss_ld_offset* st_iss_base* st_iss_offset*}]
report_checks -path_delay max -from $s1_ports -group_path_count 10 -fields {fanout} -digits 1 > $out_dir/$corner.noreset.s1_paths.rpt

# Paths from an input port to an output port, every distinct path to each output, for the
# list of such paths in the summary.
report_checks -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] -group_path_count 100000 \
  -endpoint_path_count 1000 -unique_paths_to_endpoint -format summary -digits 1 > $out_dir/$corner.in_out.rpt
