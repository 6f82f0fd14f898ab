module lw_coh_checker #(
    parameter PA_W  = 44,
    parameter SET_W = 6,
    parameter SRC_W = 4,
    parameter DRAIN_PINS = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             acq_valid,
    input logic             acq_ready,
    input logic [SRC_W-1:0] acq_source,
    input logic             rel_valid,
    input logic             rel_ready,
    input logic [      1:0] rel_op,
    input logic [      1:0] rel_param,
    input logic [ PA_W-1:0] rel_addr,
    input logic [SRC_W-1:0] rel_source,
    input logic             rel_beat,
    input logic [    255:0] rel_data,
    input logic             prb_valid,
    input logic             prb_ready,
    input logic             gnt_valid,
    input logic             gnt_ready,
    input logic [      1:0] gnt_op,
    input logic [      1:0] gnt_param,
    input logic [SRC_W-1:0] gnt_source,
    input logic             gnt_beat,
    input logic [    255:0] gnt_data,
    input logic             mshr_gnt_ready,
    input logic             msg_valid,
    input logic [      1:0] msg_op,
    input logic [      1:0] msg_param,
    input logic [SRC_W-1:0] msg_source,
    input logic             msg_beat,
    input logic [    255:0] msg_data,
    input logic             gnt_complete,
    input logic             mshr_gack_valid,
    input logic             mshr_gack_ready,
    input logic [ PA_W-1:0] mshr_gack_addr,
    input logic [SRC_W-1:0] mshr_gack_source,
    input logic             stw_valid,
    input logic [SET_W-1:0] stw_set,
    input logic [      2:0] stw_way,
    input logic [      DRAIN_PINS-1:0] drain_pin_valid,
    input logic [DRAIN_PINS*SET_W-1:0] drain_pin_set,
    input logic [    DRAIN_PINS*3-1:0] drain_pin_way,
    input logic             probe_own_wbb,
    input logic             probe_pinned,
    input logic [      1:0] probe_state,
    input logic             err_protocol
);

  localparam logic [1:0] REL_DATA = 2'd0;
  localparam logic [1:0] REL_PACK = 2'd1;
  localparam logic [1:0] REL_PACKD = 2'd2;
  localparam logic [1:0] REL_GACK = 2'd3;
  localparam int PROBE_BOUND = 4096;

  // Set by a testbench that sends unexpected messages on purpose, or by the plusarg
  // lw_protocol_error_ok for a top-level test that does the same.
  bit  allow_protocol_error = 1'b0;

  initial allow_protocol_error = $test$plusargs("lw_protocol_error_ok");

  wire rel_fire = rel_valid && rel_ready;
  wire rel_two = rel_op == REL_DATA || rel_op == REL_PACKD;

  // RELEASE CHANNEL HANDSHAKE
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      {rel_op, rel_param, rel_addr, rel_source, rel_beat, rel_data}
  ));
  a_rel_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> rel_addr[5:0] == 6'd0);
  a_rel_param :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> (rel_op == REL_GACK && rel_param == 2'd0) || (rel_op == REL_DATA && rel_param == 2'd0) ||
      ((rel_op == REL_PACK || rel_op == REL_PACKD) && (rel_param == 2'd0 || rel_param == 2'd1)));

  // NO INTERLEAVING
  logic             second_due;
  logic [      1:0] first_op;
  logic [ PA_W-1:0] first_addr;
  logic [SRC_W-1:0] first_source;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_due   <= 1'b0;
      first_op     <= '0;
      first_addr   <= '0;
      first_source <= '0;
    end else if (rel_fire) begin
      second_due   <= rel_two && !rel_beat;
      first_op     <= rel_op;
      first_addr   <= rel_addr;
      first_source <= rel_source;
    end
  end

  a_rel_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rel_fire && !second_due |-> !rel_beat);
  a_rel_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_fire && second_due |-> rel_beat && rel_op == first_op && rel_addr == first_addr && rel_source == first_source);

  // PROBE ANSWERED EXACTLY ONCE
  logic probe_open;
  int   probe_age;
  wire  probe_take = prb_valid && prb_ready;
  wire  probe_answer = rel_fire && (rel_op == REL_PACK || (rel_op == REL_PACKD && rel_beat));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_open <= 1'b0;
      probe_age  <= 0;
    end else begin
      if (probe_take) probe_open <= 1'b1;
      else if (probe_answer) probe_open <= 1'b0;
      probe_age <= probe_open ? probe_age + 1 : 0;
    end
  end

  a_probe_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) probe_take |-> !probe_open);
  a_probe_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) probe_answer |-> probe_open);
  a_probe_bound :
  assert property (@(posedge clk) disable iff (!rst_n) probe_age < PROBE_BOUND);

  // PROBEACKDATA SOURCE
  a_probe_data_from_m_or_wbb :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && rel_op == REL_PACKD |-> probe_own_wbb || (probe_pinned && probe_state == 2'd3));

  // STATE WRITE AGAINST THE DRAIN
  logic stw_drain_pinned;

  always_comb begin
    stw_drain_pinned = 1'b0;
    for (int p = 0; p < DRAIN_PINS; p++) begin
      if (drain_pin_valid[p] && drain_pin_set[p*SET_W+:SET_W] == stw_set && drain_pin_way[p*3+:3] == stw_way)
        stw_drain_pinned = 1'b1;
    end
  end

  a_stw_not_drain_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) stw_valid |-> !stw_drain_pinned);

  // ACQUIRE SOURCES
  logic [(1<<SRC_W)-1:0] source_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) source_busy <= '0;
    else begin
      // The MSHR frees at the last grant beat, so its source may carry a new acquire
      // before the old GrantAck leaves.
      if (gnt_complete) source_busy[msg_source] <= 1'b0;
      if (acq_valid && acq_ready) source_busy[acq_source] <= 1'b1;
    end
  end

  a_acq_source_free :
  assert property (@(posedge clk) disable iff (!rst_n) acq_valid && acq_ready |-> !source_busy[acq_source]);

  // GRANTACK HANDSHAKE
  // The MSHR checker frees a fill buffer on the MSHR file's GrantAck handshake, so that
  // handshake must be the one on the release channel.
  wire gack_taken = mshr_gack_valid && mshr_gack_ready;
  wire gack_on_channel = rel_fire && rel_op == REL_GACK;

  a_gack_taken_on_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      gack_taken == gack_on_channel &&
      (!gack_taken || (rel_addr[PA_W-1:6] == mshr_gack_addr[PA_W-1:6] && rel_source == mshr_gack_source)));

  // GRANT HOLDING REGISTER
  // A model of the channel's messages between taken and handled, one deep: each handled
  // message is the oldest taken one, none is dropped or handled twice, and the channel
  // stalls only behind a held grant.
  localparam logic [1:0] GNT_DATA = 2'd0;
  localparam logic [1:0] GNT_GRANT = 2'd1;
  localparam logic [1:0] GNT_RACK = 2'd2;

  typedef struct packed {
    logic [1:0]       op;
    logic [1:0]       param;
    logic [SRC_W-1:0] source;
    logic             beat;
    logic [255:0]     data;
  } gnt_msg_t;

  logic     taken_valid;
  gnt_msg_t taken;
  int       taken_age;
  wire      gnt_take = gnt_valid && gnt_ready;
  gnt_msg_t chan_msg;
  gnt_msg_t handled_msg;
  gnt_msg_t oldest;

  assign chan_msg    = '{gnt_op, gnt_param, gnt_source, gnt_beat, gnt_data};
  assign handled_msg = '{msg_op, msg_param, msg_source, msg_beat, msg_data};
  assign oldest      = taken_valid ? taken : chan_msg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
      taken_age   <= 0;
    end else begin
      if (msg_valid && taken_valid) begin
        taken_valid <= gnt_take;
        taken       <= chan_msg;
      end else if (gnt_take && !msg_valid) begin
        taken_valid <= 1'b1;
        taken       <= chan_msg;
      end
      taken_age <= (taken_valid && !msg_valid) ? taken_age + 1 : 0;
    end
  end

  a_gnt_handled_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid |-> (taken_valid || gnt_take) && handled_msg == oldest);
  a_gnt_none_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_take && !msg_valid |-> !taken_valid);
  a_gnt_direct_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_take && !taken_valid && mshr_gnt_ready |-> msg_valid);
  a_gnt_stall_only_behind_held :
  assert property (@(posedge clk) disable iff (!rst_n) taken_valid && !msg_valid |-> !gnt_ready);
  // The reset is also sampled here, because disable iff reads its current value and the
  // edge that releases it would otherwise check the ready of the cycle before.
  a_gnt_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n === 1'b1 && !taken_valid |-> gnt_ready);
  a_gnt_held_rack_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_valid && taken.op == GNT_RACK |-> msg_valid && gnt_ready);
  a_gnt_held_grant_on_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_valid && (taken.op == GNT_DATA || taken.op == GNT_GRANT) && mshr_gnt_ready |-> msg_valid);
  a_gnt_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) taken_age < PROBE_BOUND);

  // UNEXPECTED MESSAGES
  a_no_protocol_error :
  assert property (@(posedge clk) disable iff (!rst_n) err_protocol |-> allow_protocol_error);

  // COVER POINTS
  // A probe crosses an acquire when a source of its line has sent the acquire and has no grant
  // yet at the lookup result. It crosses a release when its line's ReleaseData has started.
  localparam logic [2:0] PRB_RESULT = 3'd2;
  localparam logic [2:0] PRB_WBB = 3'd6;
  logic cov_lookup;
  logic cov_cross_acquire;
  always_comb begin
    cov_lookup = u_probe.prb_st_q == PRB_RESULT && u_probe.mnt_rsp_valid;
    cov_cross_acquire = 1'b0;
    for (int s = 0; s < (1 << SRC_W); s++)
      if (lw_coh.src_st_q[s] == 2'd1 && lw_coh.src_line_q[s] == u_probe.prb_line_q) cov_cross_acquire = cov_lookup;
  end

  probe_hits_wbb :
  cover property (@(posedge clk) disable iff (!rst_n) cov_lookup && !u_probe.mnt_rsp_hit && u_probe.prb_wbb_hit);
  probe_takes_wbb_line :
  cover property (@(posedge clk) disable iff (!rst_n) u_probe.prb_wbb_decide && !u_probe.prb_wbb_started);
  probe_crosses_release :
  cover property (@(posedge clk) disable iff (!rst_n) u_probe.prb_wbb_decide && u_probe.prb_wbb_started);
  probe_crosses_acquire : cover property (@(posedge clk) disable iff (!rst_n) cov_cross_acquire);
  probe_meets_lock :
  cover property (@(posedge clk) disable iff (!rst_n) u_probe.prb_rsp_hit && u_probe.prb_lock_busy);
  probe_meets_lr_hold :
  cover property (@(posedge clk) disable iff (!rst_n) u_probe.prb_rsp_hit && u_probe.prb_hold_busy);
  grant_held_data :
  cover property (@(posedge clk) disable iff (!rst_n) msg_valid && taken_valid && taken.op == GNT_DATA);
  grant_held_grant :
  cover property (@(posedge clk) disable iff (!rst_n) msg_valid && taken_valid && taken.op == GNT_GRANT);
  grant_held_rack :
  cover property (@(posedge clk) disable iff (!rst_n) msg_valid && taken_valid && taken.op == GNT_RACK);
  grant_taken_behind_held :
  cover property (@(posedge clk) disable iff (!rst_n) msg_valid && taken_valid && gnt_take);
  probe_meets_drain_pin :
  cover property (@(posedge clk) disable iff (!rst_n) u_probe.prb_rsp_hit && u_probe.prb_drain_busy);

  // A held grant that waited in the cycle a GrantAck was taken leaves in the next one, into
  // the fill buffer that the GrantAck freed.
  logic cov_wait_at_gack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cov_wait_at_gack <= 1'b0;
    else cov_wait_at_gack <= taken_valid && !msg_valid && gack_on_channel;
  end

  fb_taken_after_gack :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_wait_at_gack && msg_valid && taken_valid && (taken.op == GNT_DATA || taken.op == GNT_GRANT));

endmodule

bind lw_coh lw_coh_checker #(
    .PA_W (PA_W),
    .SET_W(SET_W),
    .SRC_W(SRC_W),
    .DRAIN_PINS(DRAIN_PINS)
) u_coh_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .acq_valid       (acq_valid),
    .acq_ready       (acq_ready),
    .acq_source      (acq_source),
    .rel_valid       (rel_valid),
    .rel_ready       (rel_ready),
    .rel_op          (rel_op),
    .rel_param       (rel_param),
    .rel_addr        (rel_addr),
    .rel_source      (rel_source),
    .rel_beat        (rel_beat),
    .rel_data        (rel_data),
    .prb_valid       (prb_valid),
    .prb_ready       (prb_ready),
    .gnt_valid       (gnt_valid),
    .gnt_ready       (gnt_ready),
    .gnt_op          (gnt_op),
    .gnt_param       (gnt_param),
    .gnt_source      (gnt_source),
    .gnt_beat        (gnt_beat),
    .gnt_data        (gnt_data),
    .mshr_gnt_ready  (mshr_gnt_ready),
    .msg_valid       (msg_valid),
    .msg_op          (msg_op),
    .msg_param       (mshr_gnt_param),
    .msg_source      (msg_source),
    .msg_beat        (msg_beat),
    .msg_data        (mshr_gnt_data),
    .gnt_complete    (gnt_complete),
    .mshr_gack_valid (mshr_gack_valid),
    .mshr_gack_ready (mshr_gack_ready),
    .mshr_gack_addr  (mshr_gack_addr),
    .mshr_gack_source(mshr_gack_source),
    .stw_valid       (stw_valid),
    .stw_set         (stw_set),
    .stw_way         (stw_way),
    .drain_pin_valid (drain_pin_valid),
    .drain_pin_set   (drain_pin_set),
    .drain_pin_way   (drain_pin_way),
    .probe_own_wbb   (u_probe.prb_own_q),
    .probe_pinned    (u_probe.prb_pin_q),
    .probe_state     (u_probe.prb_state_q),
    .err_protocol    (err_protocol)
);
