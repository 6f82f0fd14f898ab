module lw_amo_checker #(
    parameter SET_W  = 6,
    parameter LINE_W = 38
) (
    input logic                clk,
    input logic                rst_n,
    input logic                lock_valid,
    input logic [   SET_W-1:0] lock_set,
    input logic [         2:0] lock_way,
    input logic                drain_pin_valid,
    input logic [   SET_W-1:0] drain_pin_set,
    input logic [         2:0] drain_pin_way,
    input logic [         1:0] hold_valid,
    input logic [2*LINE_W-1:0] hold_line,
    input logic                prb_take,
    input logic                prb_busy_valid,
    input logic [  LINE_W-1:0] prb_busy_line,
    input logic                prb_amo_wait,
    input logic                amo_late_valid,
    input logic                mshr_late_valid,
    input logic                amo_late_req,
    input logic                sm_req_valid,
    input logic                sm_req_ready,
    input logic                sm_fill_valid,
    input logic                sm_done_valid,
    input logic                sm_done_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // LOCK BOUND
  logic [7:0] lock_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lock_age_q <= '0;
    else if (!lock_valid) lock_age_q <= '0;
    else if (lock_age_q != 8'hFF) lock_age_q <= lock_age_q + 8'd1;
  end

  a_lock_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lock_age_q < LW_AMO_LOCK_MAX)
  else $error("line lock held for more than %0d cycles", LW_AMO_LOCK_MAX);

  // PROBE WAIT BOUND
  // Cycles a probe spends waiting on an atomic lock or an LR hold, counted from its acceptance.
  logic [8:0] prb_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prb_wait_q <= '0;
    else if (prb_take) prb_wait_q <= '0;
    else if (prb_amo_wait && prb_wait_q != 9'h1FF) prb_wait_q <= prb_wait_q + 9'd1;
  end

  a_probe_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) prb_wait_q <= LW_PRB_WAIT_MAX)
  else $error("probe waited more than %0d cycles on atomics", LW_PRB_WAIT_MAX);

  // LOCK AND DRAIN PIN EXCLUSION
  a_lock_not_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(lock_valid && drain_pin_valid && lock_set == drain_pin_set && lock_way == drain_pin_way))
  else $error("atomic lock and drain pin on one way");

  // HOLD GRANT
  for (genvar t = 0; t < 2; t++) begin : g_hold
    a_hold_not_under_probe :
    assert property (@(posedge clk) disable iff (!rst_n)
                     $rose(hold_valid[t]) |-> !($past(prb_busy_valid) &&
                                                 $past(prb_busy_line) == hold_line[t*LINE_W+:LINE_W]))
    else $error("thread %0d hold granted while a probe worked on the line", t);
  end

  // LATE PORT
  a_late_free :
  assert property (@(posedge clk) disable iff (!rst_n) amo_late_valid |-> !mshr_late_valid);

  a_late_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) amo_late_valid |-> $past(amo_late_req));

  // STORE-MISS HANDSHAKE
  // One atomic at a time: no second request while one waits for its fill or done.
  logic sm_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sm_open_q <= 1'b0;
    else if (sm_req_valid && sm_req_ready) sm_open_q <= 1'b1;
    else if (sm_done_valid && sm_done_ready) sm_open_q <= 1'b0;
  end

  a_sm_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) sm_open_q |-> !sm_req_valid);

  a_sm_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sm_fill_valid |-> sm_open_q);

  a_sm_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sm_done_valid |-> sm_open_q);

endmodule

bind lw_top lw_amo_checker #(
    .SET_W (SET_W),
    .LINE_W(LINE_W)
) u_amo_checker (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .lock_valid     (amo_lock_valid),
    .lock_set       (amo_lock_set),
    .lock_way       (amo_lock_way),
    .drain_pin_valid(pin_valid[0]),
    .drain_pin_set  (pin_set[0+:SET_W]),
    .drain_pin_way  (pin_way[0+:3]),
    .hold_valid     (amo_hold_valid),
    .hold_line      (amo_hold_line),
    .prb_take       (prb_valid && prb_ready),
    .prb_busy_valid (coh_prb_busy_valid),
    .prb_busy_line  (coh_prb_busy_line),
    .prb_amo_wait   ((u_coh.u_probe.prb_st_q == 3'd3) &&
                     (u_coh.u_probe.prb_lock_busy || u_coh.u_probe.prb_hold_busy)),
    .amo_late_valid (amo_late_valid),
    .mshr_late_valid(mshr_late_valid),
    .amo_late_req   (amo_late_req),
    .sm_req_valid   (amo_sm_req_valid),
    .sm_req_ready   (port_amo_sm_req_ready),
    .sm_fill_valid  (port_amo_sm_fill_valid),
    .sm_done_valid  (amo_sm_done_valid),
    .sm_done_ready  (port_amo_sm_done_ready)
);
