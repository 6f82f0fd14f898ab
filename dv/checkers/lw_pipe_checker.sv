module lw_pipe_checker #(
    parameter LQ_IDX_W = 5,
    parameter ROB_W    = 8,
    parameter SET_W    = 6
) (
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
    input logic [SET_W-1:0] hit_set_s3,
    input logic [      2:0] hit_way_s3,
    input logic             pfm_use_valid,
    input logic [SET_W-1:0] pfm_use_set,
    input logic [      2:0] pfm_use_way,
    input logic       miss_valid_s3,
    input logic       addr_valid_s2,
    input logic       mshr_valid_s4,
    input logic       err_core_if,
    input logic                iss_thread,
    input logic [LQ_IDX_W-1:0] iss_lq_idx,
    input logic [   ROB_W-1:0] lq_rd_rob_s1,
    input logic                flush_thread,
    input logic [   ROB_W-1:0] flush_rob,
    input logic                rsp_thread,
    input logic [LQ_IDX_W-1:0] rsp_lq_idx,
    input logic [   ROB_W-1:0] rsp_rob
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

  // PREFETCHED MARK USE
  a_use_is_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pfm_use_valid |-> hit_valid_s3 && !miss_valid_s3 && pfm_use_set == hit_set_s3 && pfm_use_way == hit_way_s3)
  else $error("mark use by a load that did not read the array");

  a_use_answered :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      pfm_use_valid, 2
  ) && !$past(
      flush_valid, 1
  )) |-> (rsp_valid && rsp_kind == LW_RSP_DATA))
  else $error("mark use not answered with data");

  a_mshr_answers :
  assert property (@(posedge clk) disable iff (!rst_n) miss_valid_s3 |=> mshr_valid_s4);

  // ADDRESS BROADCAST
  // The LQ holds the S2 address of a load answered data or miss, and none for a load
  // answered with an exception.
  a_value_has_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && since_reset >= 3'd4 && (rsp_kind == LW_RSP_DATA || rsp_kind == LW_RSP_MISS) |-> $past(
      addr_valid_s2, 3
  ))
  else $error("load answered data or miss without its address broadcast in S2");

  a_exception_no_address :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && since_reset >= 3'd4 && rsp_kind == LW_RSP_EXC |-> !$past(
      addr_valid_s2, 3
  ))
  else $error("load answered with an exception after its address broadcast in S2");

  // FORMAL TWINS
  // The pipe_latency proof: a response exactly four cycles after each issue with a valid
  // LQ entry, with its thread, LQ index and ROB id, unless a flush names the load on the way.
  function automatic logic twin_flushed(logic [ROB_W-1:0] rob, logic [ROB_W-1:0] from);
    if (rob[ROB_W-1] == from[ROB_W-1]) return rob[ROB_W-2:0] >= from[ROB_W-2:0];
    return rob[ROB_W-2:0] < from[ROB_W-2:0];
  endfunction

  logic [         4:1] twin_live;
  logic [         4:1] twin_thread;
  logic [LQ_IDX_W-1:0] twin_lq      [4:1];
  logic [   ROB_W-1:0] twin_rob     [4:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) twin_live <= '0;
    else begin
      twin_live[1]   <= fire && !(flush_valid && flush_thread == iss_thread && twin_flushed(lq_rd_rob_s1, flush_rob));
      twin_thread[1] <= iss_thread;
      twin_lq[1]     <= iss_lq_idx;
      twin_rob[1]    <= lq_rd_rob_s1;
      for (int k = 2; k <= 4; k++) begin
        twin_live[k] <= twin_live[k-1] &&
                        !(flush_valid && flush_thread == twin_thread[k-1] && twin_flushed(twin_rob[k-1], flush_rob));
        twin_thread[k] <= twin_thread[k-1];
        twin_lq[k]     <= twin_lq[k-1];
        twin_rob[k]    <= twin_rob[k-1];
      end
    end
  end

  a_twin_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == twin_live[4])
  else $error("response valid %0b, but the issue four cycles before says %0b", $sampled(rsp_valid), $sampled(twin_live[4]));

  a_twin_latency_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   twin_live[4] |-> rsp_thread == twin_thread[4] && rsp_lq_idx == twin_lq[4] && rsp_rob == twin_rob[4])
  else $error("response names another load than the one issued four cycles before");

endmodule

bind lw_load_pipe lw_pipe_checker #(
    .LQ_IDX_W(LQ_IDX_W),
    .ROB_W   (ROB_W),
    .SET_W   (SET_W)
) u_pipe_checker (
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
    .hit_set_s3    (hit_set_s3),
    .hit_way_s3    (hit_way_s3),
    .pfm_use_valid (pfm_use_valid),
    .pfm_use_set   (pfm_use_set),
    .pfm_use_way   (pfm_use_way),
    .miss_valid_s3 (miss_valid_s3),
    .addr_valid_s2 (addr_valid_s2),
    .mshr_valid_s4 (mshr_valid_s4),
    .err_core_if   (err_core_if),
    .iss_thread    (iss_thread),
    .iss_lq_idx    (iss_lq_idx),
    .lq_rd_rob_s1  (lq_rd_rob_s1),
    .flush_thread  (flush_thread),
    .flush_rob     (flush_rob),
    .rsp_thread    (rsp_thread),
    .rsp_lq_idx    (rsp_lq_idx),
    .rsp_rob       (rsp_rob)
);
