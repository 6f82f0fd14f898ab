// Coherence agent: L2 channels, message checking and the probe engine.
module lw_coh #(
    parameter PA_W      = 44,
    parameter SET_W     = 6,
    parameter TAG_W     = 32,
    parameter LINE_W    = 38,
    parameter SRC_W     = 4,
    parameter WBB_IDX_W = 3,
    parameter DRAIN_PINS = 1
) (
    input wire clk,
    input wire rst_n,

    // L2 ACQUIRE
    output wire             acq_valid,
    input  wire             acq_ready,
    output wire [      1:0] acq_op,
    output wire [ PA_W-1:0] acq_addr,
    output wire [SRC_W-1:0] acq_source,

    // L2 GRANT
    input  wire             gnt_valid,
    output wire             gnt_ready,
    input  wire [      1:0] gnt_op,
    input  wire [      1:0] gnt_param,
    input  wire [SRC_W-1:0] gnt_source,
    input  wire             gnt_beat,
    input  wire [    255:0] gnt_data,

    // L2 RELEASE
    output wire             rel_valid,
    input  wire             rel_ready,
    output wire [      1:0] rel_op,
    output wire [      1:0] rel_param,
    output wire [ PA_W-1:0] rel_addr,
    output wire [SRC_W-1:0] rel_source,
    output wire             rel_beat,
    output wire [    255:0] rel_data,

    // L2 PROBE
    input  wire            prb_valid,
    output wire            prb_ready,
    input  wire            prb_op,
    input  wire [PA_W-1:0] prb_addr,

    // MSHR FILE
    input  wire             mshr_acq_valid,
    input  wire [      1:0] mshr_acq_op,
    input  wire [ PA_W-1:0] mshr_acq_addr,
    input  wire [SRC_W-1:0] mshr_acq_source,
    output wire             mshr_acq_ready,
    output wire             mshr_gnt_valid,
    output wire [      1:0] mshr_gnt_op,
    output wire [      1:0] mshr_gnt_param,
    output wire [SRC_W-1:0] mshr_gnt_source,
    output wire             mshr_gnt_beat,
    output wire [    255:0] mshr_gnt_data,
    input  wire             mshr_gnt_ready,
    input  wire             mshr_gack_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ PA_W-1:0] mshr_gack_addr,    // offset bits are dropped
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [SRC_W-1:0] mshr_gack_source,
    output wire             mshr_gack_ready,

    // WRITE-BACK BUFFER
    input  wire                 wbb_rel_valid,
    input  wire                 wbb_rel_beat,
    input  wire [   LINE_W-1:0] wbb_rel_line,
    input  wire [WBB_IDX_W-1:0] wbb_rel_source,
    input  wire [        255:0] wbb_rel_data,
    output wire                 wbb_rel_ready,
    output wire                 wbb_rack_valid,
    output wire [WBB_IDX_W-1:0] wbb_rack_source,
    output wire [   LINE_W-1:0] prb_chk_line,
    input  wire                 prb_wbb_hit,
    input  wire [WBB_IDX_W-1:0] prb_wbb_idx,
    input  wire                 prb_wbb_ready,
    input  wire                 prb_wbb_sent,
    input  wire [        511:0] prb_wbb_data,
    output wire                 prb_wbb_drop,
    output wire [WBB_IDX_W-1:0] prb_wbb_drop_idx,

    // MAINTENANCE LOOKUP AND STATE WRITE
    output wire             mnt_req,
    output wire [SET_W-1:0] mnt_set,
    output wire [TAG_W-1:0] mnt_tag,
    input  wire             mnt_gnt,
    input  wire             mnt_rsp_valid,
    input  wire             mnt_rsp_hit,
    input  wire [      2:0] mnt_rsp_way,
    input  wire [      1:0] mnt_rsp_state,
    output wire             stw_valid,
    output wire [SET_W-1:0] stw_set,
    output wire [      2:0] stw_way,
    output wire [      1:0] stw_state,

    // BACKGROUND READ-OUT
    output wire             bg_req,
    output wire             bg_write,
    output wire             bg_thread,
    output wire [      7:0] bg_mask,
    output wire [SET_W-1:0] bg_set,
    output wire [      2:0] bg_way,
    output wire [    511:0] bg_wdata,
    input  wire [      7:0] bg_gnt,
    input  wire [    511:0] bg_rdata,

    // PINS
    output wire             pin_valid,
    output wire [SET_W-1:0] pin_set,
    output wire [      2:0] pin_way,
    input  wire [      DRAIN_PINS-1:0] drain_pin_valid,
    input  wire [DRAIN_PINS*SET_W-1:0] drain_pin_set,
    input  wire [    DRAIN_PINS*3-1:0] drain_pin_way,

    // ATOMIC LOCK AND LR HOLDS
    input  wire                lock_valid,
    input  wire [   SET_W-1:0] lock_set,
    input  wire [         2:0] lock_way,
    input  wire [         1:0] resv_hold_valid,
    input  wire [2*LINE_W-1:0] resv_hold_line,
    output wire                prb_busy_valid,
    output wire [  LINE_W-1:0] prb_busy_line,

    // ORDERING NOTIFICATION AND ERROR
    output wire              ntf_valid,
    output wire [LINE_W-1:0] ntf_line,
    output wire [       1:0] ntf_thread_mask,
    output wire              err_protocol
);

  // Shared encodings, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SOURCES = 1 << SRC_W;
  localparam RELS = 1 << WBB_IDX_W;

  // Source life: acquire sent, granted (GrantAck owed), back to idle on GrantAck.
  localparam SRC_ST_W = 2;
  localparam SRC_IDLE = 2'd0;
  localparam SRC_ACQ = 2'd1;
  localparam SRC_GRANTED = 2'd2;

  // Release channel requesters
  localparam REQ_WBB = 2'd0;
  localparam REQ_PROBE = 2'd1;
  localparam REQ_GACK = 2'd2;

  integer s;
  integer q;

  // OUT OF RESET
  reg coh_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) coh_up_q <= 1'b0;
    else coh_up_q <= 1'b1;
  end

  // ACQUIRE
  wire acq_fire = acq_valid && acq_ready;

  assign acq_valid      = coh_up_q && mshr_acq_valid;
  assign acq_op         = mshr_acq_op;
  assign acq_addr       = mshr_acq_addr;
  assign acq_source     = mshr_acq_source;
  assign mshr_acq_ready = coh_up_q && acq_ready;

  // SOURCE TRACKING
  reg [SRC_ST_W-1:0] src_st_q[0:SOURCES-1];
  reg [1:0] src_op_q[0:SOURCES-1];
  reg [LINE_W-1:0] src_line_q[0:SOURCES-1];
  reg [SOURCES-1:0] src_half_q;  // one GrantData beat in
  reg [SOURCES-1:0] src_beat_q;  // index of that beat
  reg [RELS-1:0] rel_out_q;  // ReleaseData sent, ReleaseAck owed

  // GRANT HOLDING REGISTER
  // gnt_ready comes from flops only, so no path runs from the grant channel to it. A message
  // taken while the MSHR file can take a grant and the register is empty goes straight on.
  // Any other message taken waits here. A held ReleaseAck or bad message leaves in the next
  // cycle, so ready stays high then. A held grant waits for a fill buffer with ready low.
  localparam HOLD_MSHR = 2'd0;
  localparam HOLD_RACK = 2'd1;
  localparam HOLD_BAD = 2'd2;

  reg              hold_valid_q;
  reg [       1:0] hold_kind_q;
  reg              hold_half_q;  // the grant's other beat was handled before it
  reg [       1:0] hold_op_q;
  reg [       1:0] hold_param_q;
  reg [ SRC_W-1:0] hold_source_q;
  reg              hold_beat_q;
  reg [     255:0] hold_data_q;

  wire hold_waits = hold_valid_q && hold_kind_q == HOLD_MSHR;

  // Ready follows the synchronized reset itself, so that it is high in the first cycle
  // after the release, as every ready must be.
  assign gnt_ready = rst_n && !hold_waits;

  wire gnt_take = gnt_valid && gnt_ready;
  wire gnt_direct = gnt_take && !hold_valid_q && mshr_gnt_ready;
  wire hold_load = gnt_take && !gnt_direct;
  wire hold_leave = hold_valid_q && (!hold_waits || mshr_gnt_ready);

  // GRANT CHECK
  // The channel's message is checked as it is taken, and a held one keeps the result. Only
  // its own handling changes the state it was checked against, except for a ReleaseAck
  // leaving the register, which is matched here.
  wire [SRC_ST_W-1:0] gnt_src_st = src_st_q[gnt_source];
  wire [1:0] gnt_src_op = src_op_q[gnt_source];
  wire gnt_src_half = src_half_q[gnt_source];
  wire gnt_need_m = gnt_src_op != LW_ACQ_GETS;
  // Widened first so the shift never reaches past the operand at small sizes.
  wire [SRC_W+WBB_IDX_W-1:0] gnt_source_wide = {{WBB_IDX_W{1'b0}}, gnt_source};
  wire gnt_rel_src = (gnt_source_wide >> WBB_IDX_W) == {(SRC_W + WBB_IDX_W) {1'b0}};
  wire rack_leaving = hold_valid_q && hold_kind_q == HOLD_RACK &&
      hold_source_q[WBB_IDX_W-1:0] == gnt_source[WBB_IDX_W-1:0];

  wire gnt_data_ok = (gnt_op == LW_GNT_DATA) && (gnt_src_st == SRC_ACQ) &&
      (gnt_param != LW_ST_I) && (!gnt_need_m || gnt_param == LW_ST_M) &&
      (!gnt_src_half || gnt_beat != src_beat_q[gnt_source]);
  wire gnt_grant_ok = (gnt_op == LW_GNT_GRANT) && (gnt_src_st == SRC_ACQ) &&
      (gnt_src_op == LW_ACQ_UPGRADE) && !gnt_src_half && (gnt_param == LW_ST_M);
  wire gnt_rack_ok = (gnt_op == LW_GNT_RACK) && gnt_rel_src &&
      rel_out_q[gnt_source[WBB_IDX_W-1:0]] && !rack_leaving;
  wire [1:0] gnt_kind = (gnt_data_ok || gnt_grant_ok) ? HOLD_MSHR : gnt_rack_ok ? HOLD_RACK : HOLD_BAD;

  // HANDLED MESSAGE
  wire             msg_valid = hold_leave || gnt_direct;
  wire [      1:0] msg_kind = hold_valid_q ? hold_kind_q : gnt_kind;
  wire             msg_half = hold_valid_q ? hold_half_q : gnt_src_half;
  wire [      1:0] msg_op = hold_valid_q ? hold_op_q : gnt_op;
  wire [ SRC_W-1:0] msg_source = hold_valid_q ? hold_source_q : gnt_source;
  wire             msg_beat = hold_valid_q ? hold_beat_q : gnt_beat;

  wire msg_to_mshr = msg_valid && msg_kind == HOLD_MSHR;
  wire gnt_bad = msg_valid && msg_kind == HOLD_BAD;
  wire gnt_first = msg_to_mshr && msg_op == LW_GNT_DATA && !msg_half;
  wire gnt_complete = msg_to_mshr && (msg_op == LW_GNT_GRANT || msg_half);

  assign mshr_gnt_valid  = msg_to_mshr;
  assign mshr_gnt_op     = msg_op;
  assign mshr_gnt_param  = hold_valid_q ? hold_param_q : gnt_param;
  assign mshr_gnt_source = msg_source;
  assign mshr_gnt_beat   = msg_beat;
  assign mshr_gnt_data   = hold_valid_q ? hold_data_q : gnt_data;

  assign wbb_rack_valid  = msg_valid && msg_kind == HOLD_RACK;
  assign wbb_rack_source = msg_source[WBB_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_kind_q  <= HOLD_BAD;
    end else begin
      if (hold_load) begin
        hold_valid_q <= 1'b1;
        hold_kind_q  <= gnt_kind;
      end else if (hold_leave) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (hold_load) begin
      hold_half_q   <= gnt_src_half;
      hold_op_q     <= gnt_op;
      hold_param_q  <= gnt_param;
      hold_source_q <= gnt_source;
      hold_beat_q   <= gnt_beat;
      hold_data_q   <= gnt_data;
    end
  end

  // RELEASE ARBITER
  wire                 ans_valid;
  wire [          1:0] ans_op;
  wire [          1:0] ans_param;
  wire [   LINE_W-1:0] ans_line;
  wire                 ans_beat;
  wire [        255:0] ans_data;
  wire                 hold_valid;
  wire [WBB_IDX_W-1:0] hold_idx;

  reg                  arb_lock_q;
  reg  [          1:0] arb_owner_q;
  reg  [          1:0] arb_last_q;

  // A ReleaseData whose entry the probe engine holds never starts.
  wire                 wbb_blocked = hold_valid && (hold_idx == wbb_rel_source) && !wbb_rel_beat;

  wire [          2:0] arb_req;
  assign arb_req[REQ_WBB]   = wbb_rel_valid && !wbb_blocked;
  assign arb_req[REQ_PROBE] = ans_valid;
  assign arb_req[REQ_GACK]  = mshr_gack_valid;

  reg       arb_any;
  reg [1:0] arb_pick;

  always @* begin
    arb_any  = |arb_req;
    arb_pick = REQ_WBB;
    case (arb_last_q)
      REQ_WBB:   arb_pick = arb_req[REQ_PROBE] ? REQ_PROBE : arb_req[REQ_GACK] ? REQ_GACK : REQ_WBB;
      REQ_PROBE: arb_pick = arb_req[REQ_GACK] ? REQ_GACK : arb_req[REQ_WBB] ? REQ_WBB : REQ_PROBE;
      default:   arb_pick = arb_req[REQ_WBB] ? REQ_WBB : arb_req[REQ_PROBE] ? REQ_PROBE : REQ_GACK;
    endcase
  end

  wire [       1:0] arb_owner = arb_lock_q ? arb_owner_q : arb_pick;
  wire              arb_valid = coh_up_q && (arb_lock_q || arb_any);

  reg               out_two_beat;
  reg               out_beat;
  reg  [       1:0] out_op;
  reg  [       1:0] out_param;
  reg  [LINE_W-1:0] out_line;
  reg  [ SRC_W-1:0] out_source;
  reg  [     255:0] out_data;

  always @* begin
    case (arb_owner)
      REQ_WBB: begin
        out_two_beat = 1'b1;
        out_beat     = wbb_rel_beat;
        out_op       = LW_REL_DATA;
        out_param    = LW_ST_I;
        out_line     = wbb_rel_line;
        out_source   = {{(SRC_W - WBB_IDX_W) {1'b0}}, wbb_rel_source};
        out_data     = wbb_rel_data;
      end
      REQ_PROBE: begin
        out_two_beat = ans_op == LW_REL_PACKD;
        out_beat     = ans_beat;
        out_op       = ans_op;
        out_param    = ans_param;
        out_line     = ans_line;
        out_source   = {SRC_W{1'b0}};
        out_data     = ans_op == LW_REL_PACKD ? ans_data : 256'd0;
      end
      default: begin
        out_two_beat = 1'b0;
        out_beat     = 1'b0;
        out_op       = LW_REL_GACK;
        out_param    = 2'd0;
        out_line     = mshr_gack_addr[PA_W-1:LW_OFF_W];
        out_source   = mshr_gack_source;
        out_data     = 256'd0;
      end
    endcase
  end

  wire rel_fire = rel_valid && rel_ready;
  wire rel_last = rel_fire && (!out_two_beat || out_beat);

  assign rel_valid       = arb_valid;
  assign rel_op          = out_op;
  assign rel_param       = out_param;
  assign rel_addr        = {out_line, {LW_OFF_W{1'b0}}};
  assign rel_source      = out_source;
  assign rel_beat        = out_beat;
  assign rel_data        = out_data;

  assign wbb_rel_ready   = rel_ready && arb_valid && (arb_owner == REQ_WBB);
  assign mshr_gack_ready = rel_ready && arb_valid && (arb_owner == REQ_GACK);
  wire ans_ready = rel_ready && arb_valid && (arb_owner == REQ_PROBE);

  // The channel stays on one requester from a presented beat to the last beat.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_lock_q  <= 1'b0;
      arb_owner_q <= REQ_WBB;
      arb_last_q  <= REQ_GACK;
    end else if (arb_valid) begin
      arb_owner_q <= arb_owner;
      if (rel_last) begin
        arb_lock_q <= 1'b0;
        arb_last_q <= arb_owner;
      end else begin
        arb_lock_q <= 1'b1;
      end
    end
  end

  // A release counts as started once its first beat is accepted or is on the channel.
  wire wbb_started = prb_wbb_sent ||
      (arb_lock_q && arb_owner_q == REQ_WBB && wbb_rel_source == prb_wbb_idx);

  // SOURCE UPDATE
  wire gack_fire = rel_fire && arb_owner == REQ_GACK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_half_q <= {SOURCES{1'b0}};
      src_beat_q <= {SOURCES{1'b0}};
      rel_out_q  <= {RELS{1'b0}};
      for (s = 0; s < SOURCES; s = s + 1) begin
        src_st_q[s]   <= SRC_IDLE;
        src_op_q[s]   <= LW_ACQ_GETS;
        src_line_q[s] <= {LINE_W{1'b0}};
      end
    end else begin
      if (gack_fire && src_st_q[mshr_gack_source] == SRC_GRANTED) begin
        src_st_q[mshr_gack_source] <= SRC_IDLE;
      end

      if (gnt_first) begin
        src_half_q[msg_source] <= 1'b1;
        src_beat_q[msg_source] <= msg_beat;
      end
      if (gnt_complete) begin
        src_half_q[msg_source] <= 1'b0;
        src_st_q[msg_source]   <= SRC_GRANTED;
      end

      if (acq_fire) begin
        src_st_q[mshr_acq_source]   <= SRC_ACQ;
        src_op_q[mshr_acq_source]   <= mshr_acq_op;
        src_line_q[mshr_acq_source] <= mshr_acq_addr[PA_W-1:LW_OFF_W];
      end

      if (wbb_rack_valid) rel_out_q[wbb_rack_source] <= 1'b0;
      if (rel_last && arb_owner == REQ_WBB) rel_out_q[wbb_rel_source] <= 1'b1;
    end
  end

  // PROBE TO A GRANTED LINE
  // The L2 must not probe a line between its grant and the GrantAck.
  reg prb_on_granted;

  always @* begin
    prb_on_granted = 1'b0;
    for (q = 0; q < SOURCES; q = q + 1) begin
      if (src_st_q[q] == SRC_GRANTED && src_line_q[q] == prb_addr[PA_W-1:LW_OFF_W])
        prb_on_granted = 1'b1;
    end
  end

  wire prb_bad = prb_valid && prb_ready && prb_on_granted;

  // ERROR PULSE
  reg  err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_q <= 1'b0;
    else err_q <= gnt_bad || prb_bad;
  end

  assign err_protocol = err_q;

  // PROBE ENGINE
  lw_coh_probe #(
      .PA_W     (PA_W),
      .SET_W    (SET_W),
      .TAG_W    (TAG_W),
      .LINE_W   (LINE_W),
      .WBB_IDX_W(WBB_IDX_W),
      .DRAIN_PINS(DRAIN_PINS)
  ) u_probe (
      .clk             (clk),
      .rst_n           (rst_n),
      .up              (rst_n),
      .prb_valid       (prb_valid),
      .prb_ready       (prb_ready),
      .prb_op          (prb_op),
      .prb_addr        (prb_addr),
      .ans_valid       (ans_valid),
      .ans_op          (ans_op),
      .ans_param       (ans_param),
      .ans_line        (ans_line),
      .ans_beat        (ans_beat),
      .ans_data        (ans_data),
      .ans_ready       (ans_ready),
      .prb_chk_line    (prb_chk_line),
      .prb_wbb_hit     (prb_wbb_hit),
      .prb_wbb_idx     (prb_wbb_idx),
      .prb_wbb_ready   (prb_wbb_ready),
      .prb_wbb_started (wbb_started),
      .prb_wbb_data    (prb_wbb_data),
      .prb_wbb_drop    (prb_wbb_drop),
      .prb_wbb_drop_idx(prb_wbb_drop_idx),
      .hold_valid      (hold_valid),
      .hold_idx        (hold_idx),
      .mnt_req         (mnt_req),
      .mnt_set         (mnt_set),
      .mnt_tag         (mnt_tag),
      .mnt_gnt         (mnt_gnt),
      .mnt_rsp_valid   (mnt_rsp_valid),
      .mnt_rsp_hit     (mnt_rsp_hit),
      .mnt_rsp_way     (mnt_rsp_way),
      .mnt_rsp_state   (mnt_rsp_state),
      .stw_valid       (stw_valid),
      .stw_set         (stw_set),
      .stw_way         (stw_way),
      .stw_state       (stw_state),
      .bg_req          (bg_req),
      .bg_write        (bg_write),
      .bg_thread       (bg_thread),
      .bg_mask         (bg_mask),
      .bg_set          (bg_set),
      .bg_way          (bg_way),
      .bg_wdata        (bg_wdata),
      .bg_gnt          (bg_gnt),
      .bg_rdata        (bg_rdata),
      .pin_valid       (pin_valid),
      .pin_set         (pin_set),
      .pin_way         (pin_way),
      .drain_pin_valid (drain_pin_valid),
      .drain_pin_set   (drain_pin_set),
      .drain_pin_way   (drain_pin_way),
      .lock_valid      (lock_valid),
      .lock_set        (lock_set),
      .lock_way        (lock_way),
      .resv_hold_valid (resv_hold_valid),
      .resv_hold_line  (resv_hold_line),
      .prb_busy_valid  (prb_busy_valid),
      .prb_busy_line   (prb_busy_line),
      .ntf_valid       (ntf_valid),
      .ntf_line        (ntf_line),
      .ntf_thread_mask (ntf_thread_mask)
  );

endmodule
