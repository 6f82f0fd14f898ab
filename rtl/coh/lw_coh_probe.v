// Probe engine: one probe at a time, from lookup to ProbeAck or ProbeAckData.
module lw_coh_probe #(
    parameter PA_W      = 44,
    parameter SET_W     = 6,
    parameter TAG_W     = 32,
    parameter LINE_W    = 38,
    parameter WBB_IDX_W = 3,
    parameter DRAIN_PINS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire up,

    // PROBE CHANNEL
    input  wire            prb_valid,
    output wire            prb_ready,
    input  wire            prb_op,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [PA_W-1:0] prb_addr,   // offset bits are dropped
    /* verilator lint_on UNUSEDSIGNAL */

    // ANSWER TO THE RELEASE ARBITER
    output wire              ans_valid,
    output wire [       1:0] ans_op,
    output wire [       1:0] ans_param,
    output wire [LINE_W-1:0] ans_line,
    output wire              ans_beat,
    output wire [     255:0] ans_data,
    input  wire              ans_ready,

    // WRITE-BACK BUFFER
    output wire [   LINE_W-1:0] prb_chk_line,
    input  wire                 prb_wbb_hit,
    input  wire [WBB_IDX_W-1:0] prb_wbb_idx,
    input  wire                 prb_wbb_ready,
    input  wire                 prb_wbb_started,
    input  wire [        511:0] prb_wbb_data,
    output wire                 prb_wbb_drop,
    output wire [WBB_IDX_W-1:0] prb_wbb_drop_idx,
    output wire                 hold_valid,
    output wire [WBB_IDX_W-1:0] hold_idx,

    // MAINTENANCE LOOKUP
    output wire             mnt_req,
    output wire [SET_W-1:0] mnt_set,
    output wire [TAG_W-1:0] mnt_tag,
    input  wire             mnt_gnt,
    input  wire             mnt_rsp_valid,
    input  wire             mnt_rsp_hit,
    input  wire [      2:0] mnt_rsp_way,
    input  wire [      1:0] mnt_rsp_state,

    // STATE WRITE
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

    // ORDERING NOTIFICATION
    output wire              ntf_valid,
    output wire [LINE_W-1:0] ntf_line,
    output wire [       1:0] ntf_thread_mask
);

  // Shared encodings, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ST_W = 3;
  localparam ST_IDLE = 3'd0;
  localparam ST_LOOKUP = 3'd1;
  localparam ST_RESULT = 3'd2;
  localparam ST_DRAIN = 3'd3;  // drain pin, atomic lock or LR hold on the way
  localparam ST_READ = 3'd4;
  localparam ST_WRITE = 3'd5;
  localparam ST_WBB = 3'd6;  // line waits in the write-back buffer
  localparam ST_ANSWER = 3'd7;

  integer b;
  integer pin_i;

  reg [ST_W-1:0] prb_st_q;
  reg prb_op_q;
  reg [LINE_W-1:0] prb_line_q;
  reg [2:0] prb_way_q;
  reg [LW_ST_W-1:0] prb_state_q;
  reg [LW_ST_W-1:0] prb_keep_q;
  reg prb_with_data_q;
  reg prb_pin_q;
  reg prb_own_q;
  reg [WBB_IDX_W-1:0] prb_idx_q;
  reg prb_beat_q;
  reg [LW_BANKS-1:0] prb_need_q;
  reg [LW_BANKS-1:0] prb_cap_q;
  reg [LW_LINE_BITS-1:0] prb_data_q;

  wire [SET_W-1:0] prb_set = prb_line_q[SET_W-1:0];

  // LOOKUP RESULT
  wire prb_rsp_hit = (prb_st_q == ST_RESULT) && mnt_rsp_valid && mnt_rsp_hit;
  wire prb_rsp_miss = (prb_st_q == ST_RESULT) && mnt_rsp_valid && !mnt_rsp_hit;
  wire [2:0] prb_hit_way = prb_rsp_hit ? mnt_rsp_way : prb_way_q;
  reg prb_drain_busy;

  always @* begin
    prb_drain_busy = 1'b0;
    for (pin_i = 0; pin_i < DRAIN_PINS; pin_i = pin_i + 1) begin
      if (drain_pin_valid[pin_i] && (drain_pin_set[pin_i*SET_W+:SET_W] == prb_set) &&
          (drain_pin_way[pin_i*3+:3] == prb_hit_way)) begin
        prb_drain_busy = 1'b1;
      end
    end
  end

  wire prb_lock_busy = lock_valid && lock_set == prb_set && lock_way == prb_hit_way;
  wire prb_hold_busy = (resv_hold_valid[0] && resv_hold_line[0+:LINE_W] == prb_line_q) ||
                       (resv_hold_valid[1] && resv_hold_line[LINE_W+:LINE_W] == prb_line_q);
  wire prb_wait = prb_drain_busy || prb_lock_busy || prb_hold_busy;

  // NEW STATE
  wire [LW_ST_W-1:0] prb_new_state = (prb_op_q == LW_PRB_TON) ? LW_ST_I :
      (prb_state_q == LW_ST_I) ? LW_ST_I : LW_ST_S;

  // ANSWER
  wire ans_fire = ans_valid && ans_ready;
  wire ans_last = ans_fire && (!prb_with_data_q || prb_beat_q);

  // WRITE-BACK BUFFER DECISION
  wire prb_wbb_decide = (prb_st_q == ST_WBB) && prb_wbb_hit && prb_wbb_ready;
  wire prb_wbb_gone = (prb_st_q == ST_WBB) && !prb_wbb_hit;

  // READ-OUT
  wire [LW_BANKS-1:0] prb_rd_gnt = (prb_st_q == ST_READ) ? (bg_gnt & prb_need_q) : {LW_BANKS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_st_q        <= ST_IDLE;
      prb_op_q        <= 1'b0;
      prb_line_q      <= {LINE_W{1'b0}};
      prb_way_q       <= 3'd0;
      prb_state_q     <= LW_ST_I;
      prb_keep_q      <= LW_ST_I;
      prb_with_data_q <= 1'b0;
      prb_pin_q       <= 1'b0;
      prb_own_q       <= 1'b0;
      prb_idx_q       <= {WBB_IDX_W{1'b0}};
      prb_beat_q      <= 1'b0;
      prb_need_q      <= {LW_BANKS{1'b0}};
      prb_cap_q       <= {LW_BANKS{1'b0}};
    end else begin
      prb_cap_q <= prb_rd_gnt;
      case (prb_st_q)
        ST_IDLE: begin
          if (prb_valid && prb_ready) begin
            prb_op_q   <= prb_op;
            prb_line_q <= prb_addr[PA_W-1:LW_OFF_W];
            prb_st_q   <= ST_LOOKUP;
          end
        end

        ST_LOOKUP: begin
          if (mnt_gnt) prb_st_q <= ST_RESULT;
        end

        ST_RESULT: begin
          if (prb_rsp_hit) begin
            prb_pin_q   <= 1'b1;
            prb_way_q   <= mnt_rsp_way;
            prb_state_q <= mnt_rsp_state;
            if (prb_wait) begin
              prb_st_q <= ST_DRAIN;
            end else if (mnt_rsp_state == LW_ST_M) begin
              prb_need_q <= {LW_BANKS{1'b1}};
              prb_st_q   <= ST_READ;
            end else begin
              prb_st_q <= ST_WRITE;
            end
          end else if (prb_rsp_miss) begin
            if (prb_wbb_hit) begin
              prb_idx_q <= prb_wbb_idx;
              prb_st_q  <= ST_WBB;
            end else begin
              prb_keep_q      <= LW_ST_I;
              prb_with_data_q <= 1'b0;
              prb_beat_q      <= 1'b0;
              prb_st_q        <= ST_ANSWER;
            end
          end
        end

        // The drain or the atomic may have made the line M, so look it up again once it lets go.
        ST_DRAIN: begin
          if (!prb_wait) prb_st_q <= ST_LOOKUP;
        end

        ST_READ: begin
          prb_need_q <= prb_need_q & ~prb_rd_gnt;
          if (prb_need_q == {LW_BANKS{1'b0}} && prb_cap_q == {LW_BANKS{1'b0}}) prb_st_q <= ST_WRITE;
        end

        ST_WRITE: begin
          prb_keep_q      <= prb_new_state;
          prb_with_data_q <= prb_state_q == LW_ST_M;
          prb_beat_q      <= 1'b0;
          prb_st_q        <= ST_ANSWER;
        end

        ST_WBB: begin
          if (prb_wbb_gone) begin
            prb_keep_q      <= LW_ST_I;
            prb_with_data_q <= 1'b0;
            prb_beat_q      <= 1'b0;
            prb_st_q        <= ST_ANSWER;
          end else if (prb_wbb_decide) begin
            prb_keep_q      <= LW_ST_I;
            prb_with_data_q <= !prb_wbb_started;
            prb_own_q       <= !prb_wbb_started;
            prb_beat_q      <= 1'b0;
            prb_st_q        <= ST_ANSWER;
          end
        end

        default: begin
          if (ans_fire) prb_beat_q <= 1'b1;
          if (ans_last) begin
            prb_pin_q  <= 1'b0;
            prb_own_q  <= 1'b0;
            prb_beat_q <= 1'b0;
            prb_st_q   <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // LINE DATA
  always @(posedge clk) begin
    if (prb_wbb_decide && !prb_wbb_started) begin
      prb_data_q <= prb_wbb_data;
    end else begin
      for (b = 0; b < LW_BANKS; b = b + 1) begin
        if (prb_cap_q[b]) prb_data_q[b*LW_WORD_W+:LW_WORD_W] <= bg_rdata[b*LW_WORD_W+:LW_WORD_W];
      end
    end
  end

  // OUTPUTS
  assign prb_ready = up && (prb_st_q == ST_IDLE);
  assign prb_busy_valid = (prb_st_q != ST_IDLE);
  assign prb_busy_line = prb_line_q;
  assign prb_chk_line = prb_line_q;

  assign mnt_req = prb_st_q == ST_LOOKUP;
  assign mnt_set = prb_set;
  assign mnt_tag = prb_line_q[LINE_W-1:SET_W];

  assign pin_valid = prb_pin_q || prb_rsp_hit;
  assign pin_set = prb_set;
  assign pin_way = prb_hit_way;

  assign stw_valid = prb_st_q == ST_WRITE;
  assign stw_set = prb_set;
  assign stw_way = prb_way_q;
  assign stw_state = prb_new_state;

  assign ntf_valid = (prb_st_q == ST_WRITE) && (prb_new_state != prb_state_q);
  assign ntf_line = prb_line_q;
  assign ntf_thread_mask = 2'b11;

  assign bg_req = (prb_st_q == ST_READ) && (|prb_need_q);
  assign bg_write = 1'b0;
  assign bg_thread = 1'b0;
  assign bg_mask = prb_need_q;
  assign bg_set = prb_set;
  assign bg_way = prb_way_q;
  assign bg_wdata = {LW_LINE_BITS{1'b0}};

  assign ans_valid = prb_st_q == ST_ANSWER;
  assign ans_op = prb_with_data_q ? LW_REL_PACKD : LW_REL_PACK;
  assign ans_param = prb_keep_q;
  assign ans_line = prb_line_q;
  assign ans_beat = prb_beat_q;
  assign ans_data         = prb_beat_q ? prb_data_q[LW_LINE_BITS-1:LW_BEAT_BITS] : prb_data_q[LW_BEAT_BITS-1:0];

  assign prb_wbb_drop = prb_own_q && ans_last;
  assign prb_wbb_drop_idx = prb_idx_q;
  assign hold_valid = (prb_st_q == ST_WBB) || prb_own_q;
  assign hold_idx = prb_idx_q;

endmodule
