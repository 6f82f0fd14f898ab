// Fill buffers: grant data, install, target answers, store-target hand-off and GrantAck.
module lw_fill_buffer #(
    parameter MSHRS        = 16,
    parameter TARGETS      = 8,
    parameter FILL_BUFFERS = 4,
    parameter LQ_IDX_W     = 5,
    parameter SQ_IDX_W     = 5,
    parameter CSB_IDX_W    = 4,
    parameter ROB_W        = 8,
    parameter PA_W         = 44,
    parameter SET_W        = 6,
    parameter TAG_W        = 32,
    parameter LINE_W       = 38,
    parameter SRC_W        = 4,
    parameter MSHR_IDX_W   = 4,
    parameter FB_IDX_W     = 2,
    parameter TGT_IDX_W    = 3,
    parameter TGT_W        = 23
) (
    input wire clk,
    input wire rst_n,

    // HAND-OVER FROM AN MSHR
    input wire                     mv_valid,
    input wire [     FB_IDX_W-1:0] mv_fb,
    input wire [   MSHR_IDX_W-1:0] mv_src,
    input wire [       LINE_W-1:0] mv_line,
    input wire [              2:0] mv_way,
    input wire                     mv_thread,
    input wire [              1:0] mv_state,
    input wire                     mv_nodata,
    input wire                     mv_st_valid,
    input wire [    CSB_IDX_W-1:0] mv_st_idx,
    input wire [      TARGETS-1:0] mv_tlive,
    input wire [TARGETS*TGT_W-1:0] mv_tdata,
    input wire                     bw_valid,
    input wire [     FB_IDX_W-1:0] bw_fb,
    input wire                     gnt_beat,
    input wire [            255:0] gnt_data,

    // TARGET WRITES
    input wire [            1:0] tw_valid,
    input wire [ 2*FB_IDX_W-1:0] tw_fidx,
    input wire [2*TGT_IDX_W-1:0] tw_slot,
    input wire [    2*TGT_W-1:0] tw_data,

    // FLUSH
    input wire             flush_valid,
    input wire             flush_thread,
    input wire [ROB_W-1:0] flush_rob,

    // STATE VIEW
    output wire [        FILL_BUFFERS-1:0] fb_valid,
    output wire [ FILL_BUFFERS*LINE_W-1:0] fb_line,
    output wire [      2*FILL_BUFFERS-1:0] fb_present,
    output wire [        FILL_BUFFERS-1:0] fb_nodata,
    output wire [    FILL_BUFFERS*512-1:0] fb_data,
    output wire [FILL_BUFFERS*TARGETS-1:0] fb_tlive,
    output wire [FILL_BUFFERS*TARGETS-1:0] fb_tthr,
    output reg                             fb_free_any,
    output reg  [            FB_IDX_W-1:0] fb_free_idx,

    // RESERVATIONS HELD PAST THE MSHR
    output reg [       MSHRS-1:0] slot_hold,
    output reg [       MSHRS-1:0] slot_busy,
    output reg [ MSHRS*SET_W-1:0] slot_set,
    output reg [     MSHRS*3-1:0] slot_way,
    output reg [FILL_BUFFERS-1:0] fb_unshown,

    // INSTALL
    output reg              bg_req,
    output wire             bg_write,
    output reg              bg_thread,
    output reg  [      7:0] bg_mask,
    output reg  [SET_W-1:0] bg_set,
    output reg  [      2:0] bg_way,
    output reg  [    511:0] bg_wdata,
    input  wire [      7:0] bg_gnt,
    output reg              inst_valid,
    output reg  [SET_W-1:0] inst_set,
    output reg  [      2:0] inst_way,
    output reg  [TAG_W-1:0] inst_tag,
    output reg  [      1:0] inst_state,
    output wire [FB_IDX_W-1:0] inst_fb,
    output wire [FILL_BUFFERS-1:0] fb_installed,
    output wire [FILL_BUFFERS*3-1:0] fb_way,
    output reg              touch_valid,
    output reg  [SET_W-1:0] touch_set,
    output reg  [      2:0] touch_way,

    // LATE ANSWERS
    output reg                 late_valid,
    output wire                late_kind,
    output reg                 late_thread,
    output reg  [   ROB_W-1:0] late_rob,
    output reg  [LQ_IDX_W-1:0] late_lq_idx,
    output wire [SQ_IDX_W-1:0] late_sq_idx,
    output reg  [        63:0] late_data,
    input  wire                late_hold,

    // STORE TARGETS
    output reg                  sm_fill_valid,
    output reg  [CSB_IDX_W-1:0] sm_fill_idx,
    output reg  [          2:0] sm_fill_way,
    input  wire                 sm_done_valid,
    input  wire [CSB_IDX_W-1:0] sm_done_idx,

    // GRANTACK
    output reg              gack_valid,
    output reg  [ PA_W-1:0] gack_addr,
    output reg  [SRC_W-1:0] gack_source,
    input  wire             gack_ready,

    output reg err
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROB_LSB = TGT_W - ROB_W - 9;  // target is {sign, size, offset, rob, lq index, thread}
  localparam OFF_LSB = ROB_LSB + ROB_W;
  localparam SIZE_LSB = OFF_LSB + 6;
  localparam SIGN_BIT = SIZE_LSB + 2;
  localparam LAST_FB = FILL_BUFFERS - 1;

  function flushed;
    input [ROB_W-1:0] rob;
    input [ROB_W-1:0] from;
    begin
      if (rob[ROB_W-1] == from[ROB_W-1]) flushed = rob[ROB_W-2:0] >= from[ROB_W-2:0];
      else flushed = rob[ROB_W-2:0] < from[ROB_W-2:0];
    end
  endfunction

  function [63:0] extend;
    input [511:0] line_data;
    input [5:0] byte_off;
    input [1:0] size;
    input sign;
    /* verilator lint_off UNUSEDSIGNAL */  // only the low word of the shift is used
    reg [511:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      shifted = line_data >> {byte_off, 3'b000};
      case (size)
        LW_SIZE_B: extend = {{56{sign & shifted[7]}}, shifted[7:0]};
        LW_SIZE_H: extend = {{48{sign & shifted[15]}}, shifted[15:0]};
        LW_SIZE_W32: extend = {{32{sign & shifted[31]}}, shifted[31:0]};
        default: extend = shifted[63:0];
      endcase
    end
  endfunction

  function beats_in;
    input [TGT_W-1:0] tgt;
    input [1:0] beats;
    /* verilator lint_off UNUSEDSIGNAL */  // only the beat bit of the last byte is used
    reg [6:0] last;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      last = {1'b0, tgt[OFF_LSB+:6]} + ({6'd0, 1'b1} << tgt[SIZE_LSB+:2]) - 7'd1;
      beats_in = beats[tgt[OFF_LSB+5]] && beats[last[5]];
    end
  endfunction

  // BUFFER STATE
  reg                  valid    [        0:FILL_BUFFERS-1];
  reg [    LINE_W-1:0] line     [        0:FILL_BUFFERS-1];
  reg [           2:0] way      [        0:FILL_BUFFERS-1];
  reg                  thread   [        0:FILL_BUFFERS-1];
  reg [MSHR_IDX_W-1:0] src      [        0:FILL_BUFFERS-1];
  reg [           1:0] grant_st [        0:FILL_BUFFERS-1];
  reg                  nodata   [        0:FILL_BUFFERS-1];
  reg [           1:0] present  [        0:FILL_BUFFERS-1];
  reg                  last_in  [        0:FILL_BUFFERS-1];
  reg [           7:0] bank_pend[        0:FILL_BUFFERS-1];
  reg                  inst_done[        0:FILL_BUFFERS-1];
  reg [           1:0] visible  [        0:FILL_BUFFERS-1];  // cycles since the install
  reg                  st_valid [        0:FILL_BUFFERS-1];
  reg [ CSB_IDX_W-1:0] st_idx   [        0:FILL_BUFFERS-1];
  reg                  st_sent  [        0:FILL_BUFFERS-1];
  reg                  st_done  [        0:FILL_BUFFERS-1];
  reg                  gack_sent[        0:FILL_BUFFERS-1];
  reg                  gack_done[        0:FILL_BUFFERS-1];
  reg [   TARGETS-1:0] tlive    [        0:FILL_BUFFERS-1];
  reg [     TGT_W-1:0] tdata    [0:FILL_BUFFERS*TARGETS-1];
  reg [         511:0] data     [        0:FILL_BUFFERS-1];

  genvar g;
  generate
    for (g = 0; g < FILL_BUFFERS; g = g + 1) begin : g_view
      assign fb_valid[g] = valid[g];
      assign fb_line[g*LINE_W+:LINE_W] = line[g];
      assign fb_present[g*2+:2] = present[g];
      assign fb_nodata[g] = nodata[g];
      assign fb_data[g*512+:512] = data[g];
      assign fb_tlive[g*TARGETS+:TARGETS] = tlive[g];
      assign fb_installed[g] = inst_done[g];
      assign fb_way[g*3+:3] = way[g];
    end
    for (g = 0; g < FILL_BUFFERS * TARGETS; g = g + 1) begin : g_tthr
      assign fb_tthr[g] = tdata[g][0];
    end
  endgenerate

  assign bg_write = 1'b1;
  assign late_kind = LW_LATE_LOAD;
  assign late_sq_idx = {SQ_IDX_W{1'b0}};

  integer i;
  integer k;

  // FREE BUFFER
  always @* begin
    fb_free_any = 1'b0;
    fb_free_idx = {FB_IDX_W{1'b0}};
    for (i = FILL_BUFFERS - 1; i >= 0; i = i - 1) begin
      if (!valid[i]) begin
        fb_free_any = 1'b1;
        fb_free_idx = i[FB_IDX_W-1:0];
      end
    end
  end

  // BANK WRITES
  reg [         7:0] bank_ready[0:FILL_BUFFERS-1];
  reg [FB_IDX_W-1:0] bg_sel;
  always @* begin
    bg_req = 1'b0;
    bg_sel = {FB_IDX_W{1'b0}};
    for (i = FILL_BUFFERS - 1; i >= 0; i = i - 1) begin
      bank_ready[i] = bank_pend[i] & {{4{present[i][1]}}, {4{present[i][0]}}};
      if (valid[i] && bank_ready[i] != 8'd0) begin
        bg_req = 1'b1;
        bg_sel = i[FB_IDX_W-1:0];
      end
    end
    bg_mask = bank_ready[bg_sel];
    bg_thread = thread[bg_sel];
    bg_set = line[bg_sel][SET_W-1:0];
    bg_way = way[bg_sel];
    bg_wdata = data[bg_sel];
  end

  // TAG AND STATE INSTALL
  reg [FB_IDX_W-1:0] inst_sel;
  always @* begin
    inst_valid = 1'b0;
    inst_sel   = {FB_IDX_W{1'b0}};
    for (i = FILL_BUFFERS - 1; i >= 0; i = i - 1) begin
      if (valid[i] && last_in[i] && bank_pend[i] == 8'd0 && !inst_done[i]) begin
        inst_valid = 1'b1;
        inst_sel   = i[FB_IDX_W-1:0];
      end
    end
    inst_set   = line[inst_sel][SET_W-1:0];
    inst_tag   = line[inst_sel][LINE_W-1:SET_W];
    inst_way   = way[inst_sel];
    inst_state = grant_st[inst_sel];
  end
  assign inst_fb = inst_sel;

  // TARGET ANSWER CHOICE
  // The search starts at the buffer after the last one answered. With a fixed order, new
  // fills in low buffers could hold a finished fill's targets back without bound. In
  // rotation a finished fill has all of its targets answered within FILL_BUFFERS * TARGETS
  // cycles. A cycle lost to late_hold leaves ans_last just ahead of its choice, so that
  // buffer is searched first in the next cycle. Otherwise a buffer that became ready during
  // the hold would take its turn, and one hold would cost two cycles.
  reg                 ans_any;
  reg [ FB_IDX_W-1:0] ans_fb;
  reg [TGT_IDX_W-1:0] ans_slot;
  reg [    TGT_W-1:0] ans_tgt;
  reg [    TGT_W-1:0] cand;
  reg [ FB_IDX_W-1:0] ans_last;
  reg [   FB_IDX_W:0] buf_sum;
  reg [ FB_IDX_W-1:0] buf_idx;
  integer             turn;
  always @* begin
    ans_any  = 1'b0;
    ans_fb   = {FB_IDX_W{1'b0}};
    ans_slot = {TGT_IDX_W{1'b0}};
    for (turn = FILL_BUFFERS - 1; turn >= 0; turn = turn - 1) begin
      buf_sum = {1'b0, ans_last} + turn[FB_IDX_W:0] + 1'b1;
      if (buf_sum >= FILL_BUFFERS[FB_IDX_W:0]) buf_sum = buf_sum - FILL_BUFFERS[FB_IDX_W:0];
      buf_idx = buf_sum[FB_IDX_W-1:0];
      for (k = TARGETS - 1; k >= 0; k = k - 1) begin
        cand = tdata[buf_idx*TARGETS+k];
        if (valid[buf_idx] && !nodata[buf_idx] && tlive[buf_idx][k] && beats_in(cand, present[buf_idx])) begin
          ans_any  = 1'b1;
          ans_fb   = buf_idx;
          ans_slot = k[TGT_IDX_W-1:0];
        end
      end
    end
    ans_tgt = tdata[ans_fb*TARGETS+ans_slot];
  end

  wire [FB_IDX_W-1:0] ans_before = (ans_fb == {FB_IDX_W{1'b0}}) ? LAST_FB[FB_IDX_W-1:0] : ans_fb - 1'b1;

  // A flush of the chosen target only drops the answer. The choice ignores the flush, which
  // arrives late from the core, and the flush clears the target like an answer would.
  wire ans_flushed = flush_valid && ans_tgt[0] == flush_thread && flushed(ans_tgt[ROB_LSB+:ROB_W], flush_rob);

  // STORE FILL AND GRANTACK CHOICE
  reg                st_any;
  reg [FB_IDX_W-1:0] st_sel;
  reg                ack_any;
  reg [FB_IDX_W-1:0] ack_sel;
  reg [FB_IDX_W-1:0] ack_fb;  // buffer whose GrantAck is in the register
  reg                done_hit;
  reg [FB_IDX_W-1:0] done_sel;
  always @* begin
    st_any   = 1'b0;
    st_sel   = {FB_IDX_W{1'b0}};
    ack_any  = 1'b0;
    ack_sel  = {FB_IDX_W{1'b0}};
    done_hit = 1'b0;
    done_sel = {FB_IDX_W{1'b0}};
    for (i = FILL_BUFFERS - 1; i >= 0; i = i - 1) begin
      if (valid[i] && st_valid[i] && inst_done[i] && !st_sent[i] && tlive[i] == {TARGETS{1'b0}}) begin
        st_any = 1'b1;
        st_sel = i[FB_IDX_W-1:0];
      end
      if (valid[i] && inst_done[i] && tlive[i] == {TARGETS{1'b0}} && (!st_valid[i] || st_done[i]) &&
          !gack_sent[i]) begin
        ack_any = 1'b1;
        ack_sel = i[FB_IDX_W-1:0];
      end
      if (valid[i] && st_valid[i] && st_sent[i] && !st_done[i] && st_idx[i] == sm_done_idx) begin
        done_hit = 1'b1;
        done_sel = i[FB_IDX_W-1:0];
      end
    end
  end
  wire ack_load = ack_any && (!gack_valid || gack_ready);
  wire [SRC_W-1:0] ack_src;
  generate
    if (SRC_W > MSHR_IDX_W) begin : g_src_pad
      assign ack_src = {{(SRC_W - MSHR_IDX_W) {1'b0}}, src[ack_sel]};
    end else begin : g_src_same
      assign ack_src = src[ack_sel];
    end
  endgenerate
  wire ack_fire = gack_valid && gack_ready;

  // RESERVATIONS PER MSHR SLOT
  // A buffer shows its way in the rsv slot of the MSHR it came from until the install, or until the
  // store target is done. The next MSHR in that slot holds its victim request until then. From then
  // on until the buffer frees, fb_unshown keeps victims out of its set instead, because an eviction
  // before the GrantAck would leave the buffer answering loads with grant data that the store
  // target has since changed.
  reg hold[0:FILL_BUFFERS-1];
  reg release_now[0:FILL_BUFFERS-1];
  always @* begin
    for (i = 0; i < FILL_BUFFERS; i = i + 1) begin
      hold[i] = valid[i] && !(inst_done[i] && (!st_valid[i] || st_done[i]));
      release_now[i] = hold[i] &&
          ((inst_valid && inst_sel == i[FB_IDX_W-1:0] && !st_valid[i]) ||
           (inst_done[i] && sm_done_valid && done_hit && done_sel == i[FB_IDX_W-1:0]));
      fb_unshown[i] = valid[i] && (!hold[i] || release_now[i]);
    end
    slot_hold = {MSHRS{1'b0}};
    slot_busy = {MSHRS{1'b0}};
    slot_set  = {MSHRS * SET_W{1'b0}};
    slot_way  = {MSHRS * 3{1'b0}};
    for (i = 0; i < FILL_BUFFERS; i = i + 1) begin
      if (hold[i]) begin
        slot_hold[src[i]] = 1'b1;
        slot_busy[src[i]] = !release_now[i];
        slot_set[src[i]*SET_W+:SET_W] = line[i][SET_W-1:0];
        slot_way[src[i]*3+:3] = way[i];
      end
    end
  end

  // SEQUENCING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < FILL_BUFFERS; i = i + 1) begin
        valid[i] <= 1'b0;
        present[i] <= 2'b00;
        last_in[i] <= 1'b0;
        bank_pend[i] <= 8'd0;
        inst_done[i] <= 1'b0;
        visible[i] <= 2'd0;
        st_valid[i] <= 1'b0;
        st_sent[i] <= 1'b0;
        st_done[i] <= 1'b0;
        gack_sent[i] <= 1'b0;
        gack_done[i] <= 1'b0;
        tlive[i] <= {TARGETS{1'b0}};
        nodata[i] <= 1'b0;
      end
      touch_valid <= 1'b0;
      late_valid <= 1'b0;
      ans_last <= {FB_IDX_W{1'b0}};
      sm_fill_valid <= 1'b0;
      gack_valid <= 1'b0;
      ack_fb <= {FB_IDX_W{1'b0}};
      err <= 1'b0;
    end else begin
      err <= (bw_valid && present[bw_fb][gnt_beat]) ||
             (sm_done_valid && !done_hit) ||
             (mv_valid && valid[mv_fb]);

      // hand-over
      if (mv_valid) begin
        valid[mv_fb] <= 1'b1;
        line[mv_fb] <= mv_line;
        way[mv_fb] <= mv_way;
        thread[mv_fb] <= mv_thread;
        src[mv_fb] <= mv_src;
        grant_st[mv_fb] <= mv_state;
        nodata[mv_fb] <= mv_nodata;
        present[mv_fb] <= mv_nodata ? 2'b00 : (gnt_beat ? 2'b10 : 2'b01);
        last_in[mv_fb] <= mv_nodata;
        bank_pend[mv_fb] <= mv_nodata ? 8'h00 : 8'hFF;
        inst_done[mv_fb] <= 1'b0;
        visible[mv_fb] <= 2'd0;
        st_valid[mv_fb] <= mv_st_valid;
        st_idx[mv_fb] <= mv_st_idx;
        st_sent[mv_fb] <= 1'b0;
        st_done[mv_fb] <= 1'b0;
        gack_sent[mv_fb] <= 1'b0;
        gack_done[mv_fb] <= 1'b0;
        for (k = 0; k < TARGETS; k = k + 1) begin
          tlive[mv_fb][k] <= mv_tlive[k] &&
              !(flush_valid && mv_tdata[k*TGT_W] == flush_thread &&
                flushed(mv_tdata[k*TGT_W+ROB_LSB+:ROB_W], flush_rob));
        end
      end
      if (bw_valid) begin
        present[bw_fb][gnt_beat] <= 1'b1;
        last_in[bw_fb] <= 1'b1;
      end

      // flush of live targets, except in the buffer taking a line, whose fields are stale
      if (flush_valid) begin
        for (i = 0; i < FILL_BUFFERS; i = i + 1) begin
          for (k = 0; k < TARGETS; k = k + 1) begin
            if (tlive[i][k] && !(mv_valid && mv_fb == i[FB_IDX_W-1:0]) &&
                tdata[i*TARGETS+k][0] == flush_thread && flushed(
                    tdata[i*TARGETS+k][ROB_LSB+:ROB_W], flush_rob
                ))
              tlive[i][k] <= 1'b0;
          end
        end
      end

      // install
      if (bg_req) bank_pend[bg_sel] <= bank_pend[bg_sel] & ~(bg_gnt & bg_mask);
      if (inst_valid) inst_done[inst_sel] <= 1'b1;
      touch_valid <= inst_valid;
      touch_set   <= inst_set;
      touch_way   <= inst_way;
      for (i = 0; i < FILL_BUFFERS; i = i + 1) begin
        if (valid[i] && inst_done[i] && visible[i] != 2'd2) visible[i] <= visible[i] + 2'd1;
      end

      // late answer
      late_valid <= ans_any && !late_hold && !ans_flushed;
      if (ans_any) ans_last <= late_hold ? ans_before : ans_fb;
      if (ans_any && !late_hold) begin
        tlive[ans_fb][ans_slot] <= 1'b0;
        late_thread <= ans_tgt[0];
        late_rob <= ans_tgt[ROB_LSB+:ROB_W];
        late_lq_idx <= ans_tgt[1+:LQ_IDX_W];
        late_data <= extend(
            data[ans_fb], ans_tgt[OFF_LSB+:6], ans_tgt[SIZE_LSB+:2], ans_tgt[SIGN_BIT]
        );
      end

      // store target
      sm_fill_valid <= st_any;
      if (st_any) begin
        st_sent[st_sel] <= 1'b1;
        sm_fill_idx <= st_idx[st_sel];
        sm_fill_way <= way[st_sel];
      end
      if (sm_done_valid && done_hit) st_done[done_sel] <= 1'b1;

      // GrantAck
      if (ack_load) begin
        gack_valid <= 1'b1;
        gack_addr <= {line[ack_sel], 6'd0};
        gack_source <= ack_src;
        gack_sent[ack_sel] <= 1'b1;
        ack_fb <= ack_sel;
      end else if (ack_fire) begin
        gack_valid <= 1'b0;
      end
      if (ack_fire) gack_done[ack_fb] <= 1'b1;

      // release, at least two cycles after the install
      for (i = 0; i < FILL_BUFFERS; i = i + 1) begin
        if (valid[i] && visible[i] != 2'd0 && (gack_done[i] || (ack_fire && ack_fb == i[FB_IDX_W-1:0])))
          valid[i] <= 1'b0;
      end

      // targets, after the hand-over copy
      for (i = 0; i < 2; i = i + 1) begin
        if (tw_valid[i]) begin
          tlive[tw_fidx[i*FB_IDX_W+:FB_IDX_W]][tw_slot[i*TGT_IDX_W+:TGT_IDX_W]] <=
              !(flush_valid && tw_data[i*TGT_W] == flush_thread &&
                flushed(tw_data[i*TGT_W+ROB_LSB+:ROB_W], flush_rob));
        end
      end
      if (mv_valid) valid[mv_fb] <= 1'b1;
    end
  end

  // DATA AND TARGET FIELDS
  always @(posedge clk) begin
    if (mv_valid && !mv_nodata) data[mv_fb][{gnt_beat, 8'd0}+:256] <= gnt_data;
    if (bw_valid) data[bw_fb][{gnt_beat, 8'd0}+:256] <= gnt_data;
    if (mv_valid) begin
      for (k = 0; k < TARGETS; k = k + 1) tdata[mv_fb*TARGETS+k] <= mv_tdata[k*TGT_W+:TGT_W];
    end
    for (i = 0; i < 2; i = i + 1) begin
      if (tw_valid[i])
        tdata[tw_fidx[i*FB_IDX_W+:FB_IDX_W]*TARGETS+tw_slot[i*TGT_IDX_W+:TGT_IDX_W]] <= tw_data[i*TGT_W+:TGT_W];
    end
  end

endmodule
