module lw_csr_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [7:0]  way_mask_t0,
    input logic [7:0]  way_mask_t1,
    input logic [3:0]  mshr_floor,
    input logic [1:0]  pf_enable,
    input logic [7:0]  pf_degree,
    input logic [1:0]  status_q,
    input logic        status_error,
    input logic        csr_valid,
    input logic        csr_write,
    input logic [11:0] csr_addr,
    input logic        csr_ready,
    input logic        csr_rvalid
);

  // RESET VALUES
  // Registers take their reset values at the first edge in reset, because simulation starts with
  // reset already low and gives no falling edge.
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;

  a_reset_values :
  assert property (@(posedge clk) !rst_n && reset_seen_q |->
                   (way_mask_t0 == 8'hFF) && (way_mask_t1 == 8'hFF) && (mshr_floor == 4'd4) &&
                   (status_q == 2'b00) && (pf_enable == 2'b00) && (pf_degree == 8'h44) &&
                   !csr_ready && !csr_rvalid);

  // FIELD RANGES
  a_way_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) (way_mask_t0 != 8'h00) && (way_mask_t1 != 8'h00));

  a_floor_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_floor <= 4'd8);

  a_degree_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (pf_degree[3:0] >= 4'd1) && (pf_degree[3:0] <= 4'd8) &&
                   (pf_degree[7:4] >= 4'd1) && (pf_degree[7:4] <= 4'd8));

  // PF_CTRL changes only at the edge that takes a write to it
  a_pf_ctrl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$past(csr_valid && csr_ready && csr_write && (csr_addr == 12'h020)) && $past(rst_n) |->
                   $stable(pf_enable) && $stable(pf_degree));

  a_status_error :
  assert property (@(posedge clk) disable iff (!rst_n) status_error == (|status_q));

  // BUS
  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> csr_ready);

  a_rvalid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rvalid |-> $past(
      csr_valid && csr_ready && !csr_write
  ));

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_valid && csr_ready && !csr_write |=> csr_rvalid);

endmodule

bind lw_csr lw_csr_checker u_lw_csr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .way_mask_t0 (way_mask_t0),
    .way_mask_t1 (way_mask_t1),
    .mshr_floor  (mshr_floor),
    .pf_enable   (pf_enable),
    .pf_degree   (pf_degree),
    .status_q    (status_q),
    .status_error(status_error),
    .csr_valid   (csr_valid),
    .csr_write   (csr_write),
    .csr_addr    (csr_addr),
    .csr_ready   (csr_ready),
    .csr_rvalid  (csr_rvalid)
);
