module lw_pf_checker #(
    parameter LINE_W = 38
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] pf_enable,
    input logic [         1:0] trn_valid,
    input logic [         1:0] trn_thread,
    input logic [2*LINE_W-1:0] trn_line,
    input logic [         1:0] trn_useful,
    input logic                req_valid,
    input logic                req_thread,
    input logic [  LINE_W-1:0] req_line,
    input logic                req_ready,
    input logic [         3:0] cnt_useful,
    input logic [         5:0] cnt_drop,
    input logic [         1:0] offer        // each thread's queue head, enabled
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PAGE_W = LINE_W - 6;

  typedef logic [PAGE_W-1:0] page_t;

  // RESET VALUES
  // The first edge is skipped, because with a random start the reset may not have had an edge
  // to act on yet.
  logic in_reset_q;

  always_ff @(posedge clk) in_reset_q <= !rst_n;

  a_reset_outputs :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> !req_valid && cnt_useful == '0 && cnt_drop == '0);

  // KNOWN OUTPUTS
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req_valid, cnt_useful, cnt_drop}));

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown({req_thread, req_line}));

  // EVENTS AS THE TABLE TAKES THEM
  logic [         1:0] ev_valid_q;
  logic [         1:0] ev_thread_q;
  logic [2*LINE_W-1:0] ev_line_q;
  logic [         1:0] ev_useful_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q  <= '0;
      ev_thread_q <= '0;
      ev_line_q   <= '0;
      ev_useful_q <= '0;
    end else begin
      ev_valid_q  <= trn_valid;
      ev_thread_q <= trn_thread;
      ev_line_q   <= trn_line;
      ev_useful_q <= trn_useful;
    end
  end

  // USEFUL COUNT
  // Every registered useful event counts in its thread, whatever the enable.
  logic [3:0] useful_expected;

  always_comb begin
    useful_expected = '0;
    for (int p = 0; p < 2; p++) begin
      if (ev_valid_q[p] && ev_useful_q[p]) begin
        if (ev_thread_q[p]) useful_expected[3:2] = useful_expected[3:2] + 2'd1;
        else useful_expected[1:0] = useful_expected[1:0] + 2'd1;
      end
    end
  end

  a_useful_count :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_useful == useful_expected);

  // TRAINED PAGES
  // A request lies in the page of an event its own thread's table took since reset. The
  // lookup is registered and checked one cycle later, because a property that reads the
  // arrays sees them after the edge in the four-state simulator.
  bit   trained_t0[page_t];
  bit   trained_t1[page_t];
  logic req_untrained_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trained_t0.delete();
      trained_t1.delete();
      req_untrained_q <= 1'b0;
    end else begin
      automatic page_t req_page = req_line[LINE_W-1:6];
      automatic logic  known = req_thread ? trained_t1.exists(req_page) : trained_t0.exists(req_page);

      req_untrained_q <= req_valid && !known;
      for (int p = 0; p < 2; p++) begin
        automatic page_t ev_page = ev_line_q[p*LINE_W+6+:PAGE_W];
        if (ev_valid_q[p] && pf_enable[ev_thread_q[p]]) begin
          if (ev_thread_q[p]) trained_t1[ev_page] = 1'b1;
          else trained_t0[ev_page] = 1'b1;
        end
      end
    end
  end

  a_req_in_trained_page :
  assert property (@(posedge clk) disable iff (!rst_n) !req_untrained_q);

  // OFFER
  // A disabled thread offers nothing, and its queue is empty in the cycle after.
  for (genvar t = 0; t < 2; t++) begin : g_thread
    logic [2:0] drops;

    assign drops = cnt_drop[3*t+:3];

    a_no_offer_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) !pf_enable[t] |-> !offer[t]);

    a_empty_after_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) $past(!pf_enable[t]) |-> !offer[t]);

    // DROPS
    // An enabled thread drops at most the issue refused by a full queue and one request out
    // of time. A disabled thread drops what its queue held, and nothing in the next cycle.
    a_drop_bound :
    assert property (@(posedge clk) disable iff (!rst_n) drops <= 3'(LW_PF_QUEUE));

    a_drop_bound_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) pf_enable[t] |-> drops <= 3'd2);

    a_drop_none_disabled_again :
    assert property (@(posedge clk) disable iff (!rst_n) !pf_enable[t] && $past(!pf_enable[t]) |-> drops == 3'd0);

    c_taken : cover property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready && req_thread == t);
    c_drop_two_enabled : cover property (@(posedge clk) disable iff (!rst_n) pf_enable[t] && drops == 3'd2);
    c_flush_full : cover property (@(posedge clk) disable iff (!rst_n) !pf_enable[t] && drops == 3'(LW_PF_QUEUE));
    c_useful_two : cover property (@(posedge clk) disable iff (!rst_n) cnt_useful[2*t+:2] == 2'd2);
  end

  a_req_disabled_thread :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> pf_enable[req_thread]);

  // OUTPUT ARBITER
  // With both heads waiting, the thread other than the one taken last is offered, thread 0
  // first after reset.
  logic last_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_taken_q <= 1'b1;
    else if (req_valid && req_ready) last_taken_q <= req_thread;
  end

  a_offer_valid :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid == |offer);

  a_offer_single :
  assert property (@(posedge clk) disable iff (!rst_n) offer == 2'b01 || offer == 2'b10 |-> req_thread == offer[1]);

  a_offer_alternates :
  assert property (@(posedge clk) disable iff (!rst_n) &offer |-> req_thread == !last_taken_q);

  c_both_offered : cover property (@(posedge clk) disable iff (!rst_n) &offer && req_ready);
  c_two_events_one_thread :
  cover property (@(posedge clk) disable iff (!rst_n) &trn_valid && trn_thread[0] == trn_thread[1]);

endmodule

bind lw_pf lw_pf_checker #(
    .LINE_W(LINE_W)
) u_pf_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .pf_enable (pf_enable),
    .trn_valid (trn_valid),
    .trn_thread(trn_thread),
    .trn_line  (trn_line),
    .trn_useful(trn_useful),
    .req_valid (req_valid),
    .req_thread(req_thread),
    .req_line  (req_line),
    .req_ready (req_ready),
    .cnt_useful(cnt_useful),
    .cnt_drop  (cnt_drop),
    .offer     (offer)
);
