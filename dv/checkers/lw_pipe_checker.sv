module lw_pipe_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       port_busy,
    input logic       iss_valid,
    input logic       iss_ready,
    input logic       lq_rd_valid_s1,
    input logic       flush_valid,
    input logic       rsp_valid,
    input logic [1:0] rsp_kind,
    input logic       hit_valid_s3,
    input logic       miss_valid_s3,
    input logic       mshr_valid_s4,
    input logic       err_core_if
);

  `include "lw_defs.vh"

  logic fire;
  logic fire_bad;

  // Cycles since reset, so the four-cycle history holds only live cycles.
  logic [2:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 3'd7) since_reset <= since_reset + 3'd1;
  end

  assign fire     = iss_valid && iss_ready && lq_rd_valid_s1;
  assign fire_bad = iss_valid && iss_ready && !lq_rd_valid_s1;

  // ISSUE AND READY
  a_busy_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) port_busy |-> !iss_ready);

  a_err_core_if :
  assert property (@(posedge clk) disable iff (!rst_n) err_core_if |-> $past(fire_bad));

  // RESPONSE TIMING
  a_rsp_from_issue :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && since_reset >= 3'd4 |-> $past(
      fire, 4
  ))
  else $error("response without an issue four cycles before");

  // A flush in any cycle of the load's flight may drop it, so only unflushed loads are checked.
  a_issue_answered :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset >= 3'd4 && $past(
      fire && !flush_valid, 4
  ) && !$past(
      flush_valid, 3
  ) && !$past(
      flush_valid, 2
  ) && !$past(
      flush_valid, 1
  )) |-> rsp_valid)
  else $error("issued load not answered at issue plus 4");

  a_hit_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      hit_valid_s3 && !flush_valid, 2
  ) && !$past(
      flush_valid, 1
  )) |-> (rsp_valid && rsp_kind == LW_RSP_DATA))
  else $error("hit not answered with data at issue plus 4");

  a_mshr_answers :
  assert property (@(posedge clk) disable iff (!rst_n) miss_valid_s3 |=> mshr_valid_s4);

endmodule

bind lw_load_pipe lw_pipe_checker u_pipe_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_busy     (port_busy),
    .iss_valid     (iss_valid),
    .iss_ready     (iss_ready),
    .lq_rd_valid_s1(lq_rd_valid_s1),
    .flush_valid   (flush_valid),
    .rsp_valid     (rsp_valid),
    .rsp_kind      (rsp_kind),
    .hit_valid_s3  (hit_valid_s3),
    .miss_valid_s3 (miss_valid_s3),
    .mshr_valid_s4 (mshr_valid_s4),
    .err_core_if   (err_core_if)
);
