# CLOCK
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT REFERENCE
# The pin, its lookup and the offsets are those of lw_top.sdc, on the same reset
# synchronizer, which synthesis keeps as a unit here too.
set port_reference [get_pins -quiet {u_rst_sync.sync_q\[0\]$_DFF_PN0_/CLK}]
if {[llength $port_reference] == 0} {
  set port_reference [get_pins {u_rst_sync/sync_q\[0\]$_DFF_PN0_/CLK}]
}
set port_offset_late 82.8
set port_offset_early 20.0

# PORTS
set inputs [get_ports {rst_n in_valid in_data*}]
set outputs [get_ports {in_ready out_sum*}]
set_input_delay -max [expr {500 + $port_offset_late}] -clock clk -reference_pin $port_reference $inputs
set_input_delay -min [expr {40 - $port_offset_early}] -clock clk -reference_pin $port_reference $inputs
set_output_delay -max [expr {500 + $port_offset_early}] -clock clk -reference_pin $port_reference $outputs
set_output_delay -min [expr {-30 - $port_offset_late}] -clock clk -reference_pin $port_reference $outputs

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
