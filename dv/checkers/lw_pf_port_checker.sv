module lw_pf_port_checker #(
    parameter SET_W       = 6,
    parameter TAG_W       = 32,
    parameter LINE_W      = 38,
    parameter WBB_ENTRIES = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          mnt_req,
    input logic [             SET_W-1:0] mnt_set,
    input logic [             TAG_W-1:0] mnt_tag,
    input logic                          mnt_gnt,
    input logic                          mnt_rsp_valid,
    input logic                          mnt_rsp_hit,
    input logic [       WBB_ENTRIES-1:0] wbb_valid,
    input logic [WBB_ENTRIES*LINE_W-1:0] wbb_line,
    input logic                          vic_line_valid,
    input logic [            LINE_W-1:0] vic_line,
    input logic                          pf_req_valid,
    input logic                          pf_req_thread,
    input logic [            LINE_W-1:0] pf_req_line,
    input logic                          pf_req_grant,
    input logic [                   5:0] pf_cnt_drop
);

  typedef logic [LINE_W-1:0] line_t;

  function automatic logic in_wbb(line_t line);
    in_wbb = 1'b0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (wbb_valid[e] && wbb_line[e*LINE_W+:LINE_W] == line) in_wbb = 1'b1;
    end
  endfunction

  // LOOKUP HISTORY
  // Each granted lookup is followed by its own record: its line, whether the line was held
  // by a WBB entry or the victim at the lookup, and then the hit of its response.
  line_t lk_line;
  logic  lk_held;
  logic  rs_valid_q;
  line_t rs_line_q;
  logic  rs_held_q;
  logic  al_valid_q;
  line_t al_line_q;
  logic  al_hit_q;
  logic  al_held_q;

  assign lk_line = {mnt_tag, mnt_set};
  assign lk_held = in_wbb(lk_line) || (vic_line_valid && vic_line == lk_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid_q <= 1'b0;
      al_valid_q <= 1'b0;
    end else begin
      rs_valid_q <= mnt_gnt;
      rs_line_q  <= lk_line;
      rs_held_q  <= lk_held;
      al_valid_q <= rs_valid_q;
      al_line_q  <= rs_line_q;
      al_hit_q   <= mnt_rsp_valid && mnt_rsp_hit;
      al_held_q  <= rs_held_q;
    end
  end

  // LOOKUP PORT
  a_gnt_only_on_req :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_gnt |-> mnt_req)
  else $error("lw_pf_port: maintenance grant without a request");

  a_rsp_follows_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid_q |-> mnt_rsp_valid)
  else $error("lw_pf_port: no response in the cycle after a granted lookup");

  a_grant_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) pf_req_grant |-> pf_req_valid)
  else $error("lw_pf_port: MSHR grant without a request");

  // REQUESTS
  a_req_from_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) pf_req_valid |-> al_valid_q && pf_req_line == al_line_q)
  else $error("lw_pf_port: request for line %h without its lookup two cycles before", pf_req_line);

  a_req_not_hit :
  assert property (@(posedge clk) disable iff (!rst_n) pf_req_valid |-> !al_hit_q)
  else $error("lw_pf_port: request for line %h that hit at its lookup", pf_req_line);

  a_req_not_held_at_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) pf_req_valid |-> !al_held_q)
  else $error("lw_pf_port: request for line %h held by a WBB entry or the victim at its lookup", pf_req_line);

  a_req_not_in_wbb :
  assert property (@(posedge clk) disable iff (!rst_n) pf_req_valid |-> !in_wbb(pf_req_line))
  else $error("lw_pf_port: request for line %h held by a WBB entry", pf_req_line);

  a_req_not_victim :
  assert property (@(posedge clk) disable iff (!rst_n) pf_req_valid |-> !(vic_line_valid && vic_line == pf_req_line))
  else $error("lw_pf_port: request for line %h chosen as victim in its allocation cycle", pf_req_line);

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pf_req_valid, pf_cnt_drop}))
  else $error("lw_pf_port: unknown request valid or drop count");

  // COVERS
  c_lookups_back_to_back : cover property (@(posedge clk) disable iff (!rst_n) mnt_gnt && rs_valid_q);
  c_lookup_hit : cover property (@(posedge clk) disable iff (!rst_n) rs_valid_q && mnt_rsp_hit);
  c_victim_at_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) mnt_gnt && vic_line_valid && vic_line == lk_line);
  c_request_granted : cover property (@(posedge clk) disable iff (!rst_n) pf_req_valid && pf_req_grant);
  c_request_refused : cover property (@(posedge clk) disable iff (!rst_n) pf_req_valid && !pf_req_grant);
  c_request_thread1 : cover property (@(posedge clk) disable iff (!rst_n) pf_req_valid && pf_req_thread);

endmodule

bind lw_pf_port lw_pf_port_checker #(
    .SET_W      (SET_W),
    .TAG_W      (TAG_W),
    .LINE_W     (LINE_W),
    .WBB_ENTRIES(WBB_ENTRIES)
) u_pf_port_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .mnt_req       (mnt_req),
    .mnt_set       (mnt_set),
    .mnt_tag       (mnt_tag),
    .mnt_gnt       (mnt_gnt),
    .mnt_rsp_valid (mnt_rsp_valid),
    .mnt_rsp_hit   (mnt_rsp_hit),
    .wbb_valid     (wbb_valid),
    .wbb_line      (wbb_line),
    .vic_line_valid(vic_line_valid),
    .vic_line      (vic_line),
    .pf_req_valid  (pf_req_valid),
    .pf_req_thread (pf_req_thread),
    .pf_req_line   (pf_req_line),
    .pf_req_grant  (pf_req_grant),
    .pf_cnt_drop   (pf_cnt_drop)
);
