# CLOCK
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT CLOCK
# The core and the L2 are clocked from the same tree as this block, so port delays count
# from a virtual clock whose source latency stands for that tree. The maximum is the
# largest insertion delay of clk at WC and the minimum the smallest at BC, each from the
# clock latency report of a routed full-size layout ("Timing constraints", section Port
# clock). Source latency is used because the flow drops a virtual clock's network
# latency once it propagates the clocks. Both corners take this one range, because the
# layout flow times its corners under a single mode.
set tree_latency_max 457.3
set tree_latency_min 220.5
create_clock -name port_clk -period 2500
set_clock_latency -source -max $tree_latency_max [get_clocks port_clk]
set_clock_latency -source -min $tree_latency_min [get_clocks port_clk]
set_clock_uncertainty -setup 100 [get_clocks port_clk]
set_clock_uncertainty -hold 20 [get_clocks port_clk]

# Until the tree is built, clk carries the maximum as an ideal latency, so that an input's
# launch and a flop's capture are shifted alike. It is one value, because a spread on an
# ideal clock would count as skew between every two flops. Propagated clocks ignore it.
set_clock_latency $tree_latency_max [get_clocks clk]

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
set_input_delay -max 500 -clock port_clk $core_inputs
set_input_delay -min 40 -clock port_clk $core_inputs
set_output_delay -max 500 -clock port_clk $core_outputs
set_output_delay -min -30 -clock port_clk $core_outputs

# L2 AND PAGE WALKER
set_input_delay -max 750 -clock port_clk $far_inputs
set_input_delay -min 40 -clock port_clk $far_inputs
set_output_delay -max 750 -clock port_clk $far_outputs
set_output_delay -min -30 -clock port_clk $far_outputs

# RESET
set_input_delay -max 500 -clock port_clk [get_ports rst_n]
set_input_delay -min 40 -clock port_clk [get_ports rst_n]

# Recovery and removal at the asynchronous reset pins are left untimed until the reset
# net is buffered in layout. The synchronized reset is still timed where it reaches data
# pins and outputs. Set TIME_RESET_PINS to 1 after placement.
if {![info exists ::env(TIME_RESET_PINS)] || $::env(TIME_RESET_PINS) != 1} {
  set_false_path -to [all_registers -async_pins]
}

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
