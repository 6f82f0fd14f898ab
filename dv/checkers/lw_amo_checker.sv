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

  // SC OVER A CURRENT RESERVATION
  // Each thread's reservation is followed from the notification wires, and an SC may lock its
  // line only while no write or invalidation has reached it since the LR, this cycle included.
  logic [       1:0] shadow_valid_q;
  logic [LINE_W-1:0] shadow_line_q [2];
  logic [       1:0] shadow_clear;

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      shadow_clear[t] = 1'b0;
      for (int n = 0; n < 4; n++)
        if (u_amo.ntf_valid[n] && u_amo.ntf_thread_mask[2*n+t] &&
            u_amo.ntf_line[n*LINE_W+:LINE_W] == shadow_line_q[t])
          shadow_clear[t] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= 2'b00;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (shadow_clear[t]) shadow_valid_q[t] <= 1'b0;
        if (u_amo.lr_set && u_amo.am_thread_q == t[0]) begin
          shadow_valid_q[t] <= 1'b1;
          shadow_line_q[t]  <= u_amo.cur_line;
        end
        if (u_amo.sc_end && u_amo.am_thread_q == t[0]) shadow_valid_q[t] <= 1'b0;
      end
    end
  end

  a_sc_lock_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (u_amo.rsp_lock && u_amo.cur_sc) |->
                   (shadow_valid_q[u_amo.am_thread_q] && !shadow_clear[u_amo.am_thread_q] &&
                    shadow_line_q[u_amo.am_thread_q] == u_amo.cur_line))
  else $error("thread %0d SC locked line %h without a current reservation", u_amo.am_thread_q,
              u_amo.cur_line);

  // COVER POINTS
  // These points look across units, so they read the top's instances by name.
  logic [1:0] cov_hold_timeout;
  logic       cov_amo_meets_drain;
  logic       cov_victim_store;
  logic       cov_victim_spares_store;
  logic [1:0] evicted_by_other;
  logic       evict_thread_q;
  logic       cov_sc_after_evict;

  function automatic logic partial_word(logic [3:0] idx, logic [2:0] bank);
    logic [7:0] lanes;
    lanes = u_csb.ent_mask_q[idx*64+bank*8+:8];
    return lanes != 8'd0 && lanes != 8'hFF;
  endfunction

  function automatic logic drain_on_word(logic valid, logic thread, logic [LINE_W-1:0] line, logic [3:0] idx);
    return valid && thread != u_amo.am_thread_q && line == u_amo.cur_line &&
           partial_word(idx, u_amo.cur_bank);
  endfunction

  always_comb begin
    for (int t = 0; t < 2; t++)
      cov_hold_timeout[t] = u_amo.u_resv.hold_valid_q[t] && u_amo.u_resv.resv_valid_q[t] &&
                            u_amo.u_resv.hold_cnt_q[t] == '0;

    cov_amo_meets_drain = u_amo.am_state_q != 4'd0 && u_amo.cur_op == 3'd4 &&
        (drain_on_word(u_csb.u_drain.d3_valid_q, u_csb.u_drain.d3_thread_q, u_csb.u_drain.d3_line_q,
                       4'(u_csb.u_drain.d3_idx_q)) ||
         drain_on_word(u_csb.u_drain.d4_valid_q, u_csb.u_drain.d4_thread_q, u_csb.u_drain.d4_line_q,
                       4'(u_csb.u_drain.d4_idx_q)) ||
         drain_on_word(u_csb.u_drain.d5_valid_q, u_csb.u_drain.d5_thread_q, u_csb.u_drain.d5_line_q,
                       4'(u_csb.u_drain.d5_idx_q)));

    cov_victim_store = 1'b0;
    cov_victim_spares_store = 1'b0;
    for (int e = 0; e < $bits(u_csb.ent_valid_q); e++) begin
      if (u_evict.vic_gnt && u_evict.evict_line_valid && u_csb.ent_valid_q[e] &&
          u_csb.ent_line_q[e*LINE_W+:LINE_W] == u_evict.evict_line)
        cov_victim_store = 1'b1;
      for (int w = 0; w < 8; w++)
        if (u_evict.vic_gnt && u_evict.evict_thread_mask[w] && w != u_evict.evict_way &&
            u_evict.arr_state_row[2*w+:2] != 2'd0 && u_csb.ent_valid_q[e] &&
            u_csb.ent_line_q[e*LINE_W+:LINE_W] ==
            {u_evict.arr_tag_row[w*(LINE_W-SET_W)+:LINE_W-SET_W], u_evict.vic_req_set})
          cov_victim_spares_store = 1'b1;
    end
  end

  // Reservations lost to an eviction for a refill of the other thread
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evicted_by_other <= 2'b00;
      evict_thread_q   <= 1'b0;
    end else begin
      evict_thread_q <= u_evict.vic_req_thread;
      for (int t = 0; t < 2; t++) begin
        if (u_evict.evict_ntf_q && evict_thread_q != t[0] && u_amo.u_resv.resv_valid_q[t] &&
            u_amo.u_resv.resv_line_q[t] == u_evict.evict_ntf_line_q)
          evicted_by_other[t] <= 1'b1;
        else if (u_amo.lr_set && u_amo.am_thread_q == t[0]) evicted_by_other[t] <= 1'b0;
      end
    end
  end
  assign cov_sc_after_evict = u_amo.start && u_amo.pend_op_q[u_amo.start_thread] == 3'd3 &&
                              u_amo.start_sc_fail && evicted_by_other[u_amo.start_thread];

  lr_hold_timeout : cover property (@(posedge clk) disable iff (!rst_n) |cov_hold_timeout);
  amo_meets_partial_drain : cover property (@(posedge clk) disable iff (!rst_n) cov_amo_meets_drain);
  victim_with_pending_store : cover property (@(posedge clk) disable iff (!rst_n) cov_victim_store);
  victim_spares_pending_store :
  cover property (@(posedge clk) disable iff (!rst_n) cov_victim_spares_store);
  sc_fails_after_evict : cover property (@(posedge clk) disable iff (!rst_n) cov_sc_after_evict);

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
