# CLOCK
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT REFERENCE
# The core and the L2 are clocked from this block's tree, so every port delay counts from
# the arrival of clk at one register clock pin of it. That is the ideal latency before
# clock tree synthesis and each corner's own propagated arrival after it. The pin is the
# first flop of the reset synchronizer, which sits on a leaf of the tree with only the
# other synchronizer flop and so should be among the earliest sinks. Synthesis keeps the
# synchronizer as a unit and names the pin with a slash, while the flat netlist of layout
# joins the levels with a dot, so the pin is looked up under both names.
set port_reference [get_pins -quiet {u_rst_sync.sync_q\[0\]$_DFF_PN0_/CLK}]
if {[llength $port_reference] == 0} {
  set port_reference [get_pins {u_rst_sync/sync_q\[0\]$_DFF_PN0_/CLK}]
}

# The offsets cover the core's and the L2's flops anywhere in the tree. The late offset
# must cover the latest insertion delay less the pin's arrival, and the early offset the
# pin's arrival less the earliest insertion delay, at both corners. Each offset is the
# larger corner's figure plus 20 ps. The late one comes from sign-off attempt 4, which
# spread 62.8 ps at WC. The early one comes from layout attempt 9, where the pin was
# 30.9 ps behind the earliest sink at BC. A larger early offset lowers the minimum input
# delays and raises the maximum output delays, so it only tightens the ports.
# The layout report fails when either offset no longer covers a corner.
set port_offset_late 82.8
set port_offset_early 50.9

# PORT GROUPS
set core_inputs [get_ports {disp_ld_valid* disp_ld_thread* disp_ld_rob* disp_ld_size* disp_ld_signed*
  disp_st_valid disp_st_thread disp_st_rob* disp_st_op* disp_st_amo_func* disp_st_size* disp_st_pos*
  iss_ld_valid* iss_ld_thread* iss_ld_lq_idx* iss_ld_base* iss_ld_offset*
  st_iss_valid st_iss_thread st_iss_sq_idx* st_iss_base* st_iss_offset* st_iss_data*
  cmt_ld_valid* cmt_ld_thread* cmt_ld_lq_idx* cmt_st_valid cmt_st_thread cmt_st_sq_idx*
  flush_valid flush_thread flush_rob* ctx_satp_mode* ctx_asid* ctx_priv* ctx_sum* ctx_mxr*
  sfence_valid sfence_thread sfence_asid_valid sfence_asid* sfence_va_valid sfence_va*
  csr_valid csr_write csr_addr* csr_wdata*}]
set core_outputs [get_ports {disp_ld_ready* disp_ld_lq_idx* disp_st_ready disp_st_sq_idx*
  iss_ld_ready* ld_rsp_* st_iss_ready st_rsp_* late_* ordv_* cmt_ld_ready* cmt_st_ready
  sfence_ready csr_ready csr_rvalid csr_rdata* status_error}]
set far_inputs [get_ports {ptw_req_ready ptw_rsp_* acq_ready gnt_valid gnt_op* gnt_param*
  gnt_source* gnt_beat gnt_data* rel_ready prb_valid prb_op prb_addr*}]
set far_outputs [get_ports {ptw_req_valid ptw_req_thread ptw_req_asid* ptw_req_vpn*
  acq_valid acq_op* acq_addr* acq_source* gnt_ready rel_valid rel_op* rel_param* rel_addr*
  rel_source* rel_beat rel_data* prb_ready}]

# CORE SIDE
# Maximum input and minimum output delays take the late offset, minimum input and maximum
# output delays the early one.
set_input_delay -max [expr {500 + $port_offset_late}] -clock clk -reference_pin $port_reference $core_inputs
set_input_delay -min [expr {40 - $port_offset_early}] -clock clk -reference_pin $port_reference $core_inputs
set_output_delay -max [expr {500 + $port_offset_early}] -clock clk -reference_pin $port_reference $core_outputs
set_output_delay -min [expr {-30 - $port_offset_late}] -clock clk -reference_pin $port_reference $core_outputs

# L2 AND PAGE WALKER
set_input_delay -max [expr {750 + $port_offset_late}] -clock clk -reference_pin $port_reference $far_inputs
set_input_delay -min [expr {40 - $port_offset_early}] -clock clk -reference_pin $port_reference $far_inputs
set_output_delay -max [expr {750 + $port_offset_early}] -clock clk -reference_pin $port_reference $far_outputs
set_output_delay -min [expr {-30 - $port_offset_late}] -clock clk -reference_pin $port_reference $far_outputs

# RESET
set_input_delay -max [expr {500 + $port_offset_late}] -clock clk -reference_pin $port_reference [get_ports rst_n]
set_input_delay -min [expr {40 - $port_offset_early}] -clock clk -reference_pin $port_reference [get_ports rst_n]

# Recovery and removal at the asynchronous reset pins are left untimed until the reset
# net is buffered in layout. The synchronized reset is still timed where it reaches data
# pins and outputs. Set TIME_RESET_PINS to 1 after placement.
if {![info exists ::env(TIME_RESET_PINS)] || $::env(TIME_RESET_PINS) != 1} {
  set_false_path -to [all_registers -async_pins]
}

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
