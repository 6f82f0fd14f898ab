// Victim choice under way masks, reservations and pins, with tree PLRU per set.
module lw_evict #(
    parameter MSHRS          = 16,
    parameter MSHR_IDX_W     = 4,
    parameter WBB_ENTRIES    = 8,
    parameter WBB_THREAD_MAX = 6,
    parameter WBB_IDX_W      = 3,
    parameter SETS           = 64,
    parameter SET_W          = 6,
    parameter TAG_W          = 32,
    parameter LINE_W         = 38,
    parameter PINS           = 2
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [7:0] way_mask_t0,
    input wire [7:0] way_mask_t1,
    input wire [3:0] mshr_floor,

    // VICTIM REQUEST
    input  wire                  vic_req_valid,
    input  wire [MSHR_IDX_W-1:0] vic_req_mshr,
    input  wire                  vic_req_thread,
    input  wire [     SET_W-1:0] vic_req_set,
    output wire                  vic_gnt,
    output wire [           2:0] vic_way,
    output wire                  vic_settled_valid,
    output wire [MSHR_IDX_W-1:0] vic_settled_mshr,
    output wire                  vic_line_valid,
    output wire [    LINE_W-1:0] vic_line,

    // RESERVATIONS AND PINS
    input wire [      MSHRS-1:0] rsv_valid,
    input wire [MSHRS*SET_W-1:0] rsv_set,
    input wire [    MSHRS*3-1:0] rsv_way,
    input wire [       PINS-1:0] pin_valid,  // drain pins, then the probe pin
    input wire [ PINS*SET_W-1:0] pin_set,
    input wire [     PINS*3-1:0] pin_way,
    input wire                   lock_valid,
    input wire [      SET_W-1:0] lock_set,
    input wire [            2:0] lock_way,

    // ARRAY
    output wire [  SET_W-1:0] arr_set,
    input  wire [8*TAG_W-1:0] arr_tag_row,
    input  wire [       15:0] arr_state_row,
    output wire               inv_valid,
    output wire [  SET_W-1:0] inv_set,
    output wire [        2:0] inv_way,

    // PLRU TOUCH (pipe 0, pipe 1, install)
    input wire [        2:0] touch_valid,
    input wire [3*SET_W-1:0] touch_set,
    input wire [        8:0] touch_way,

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

    // WRITE-BACK BUFFER
    output wire [       WBB_ENTRIES-1:0] wbb_valid,
    output wire [WBB_ENTRIES*LINE_W-1:0] wbb_line,
    output wire                          rel_valid,
    output wire                          rel_beat,
    output wire [            LINE_W-1:0] rel_line,
    output wire [         WBB_IDX_W-1:0] rel_source,
    output wire [                 255:0] rel_data,
    input  wire                          rel_ready,
    input  wire                          rack_valid,
    input  wire [         WBB_IDX_W-1:0] rack_source,

    // PROBE CHECK
    input  wire [   LINE_W-1:0] prb_chk_line,
    output wire                 prb_wbb_hit,
    output wire [WBB_IDX_W-1:0] prb_wbb_idx,
    output wire                 prb_wbb_ready,
    output wire                 prb_wbb_sent,
    output wire [        511:0] prb_wbb_data,
    input  wire                 prb_wbb_drop,
    input  wire [WBB_IDX_W-1:0] prb_wbb_drop_idx,

    // ORDERING NOTIFICATION
    output wire              ntf_valid,
    output wire [LINE_W-1:0] ntf_line,
    output wire [       1:0] ntf_thread_mask
);

  // Shared encodings, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  integer                 m;
  integer                 p;
  integer                 w;
  integer                 v;
  integer                 k;

  // PLRU BITS
  // Not reset. Each touch writes the three bits on its path, and later touches of the
  // same cycle win, which orders them pipe 0, pipe 1, install.
  reg     [LW_PLRU_W-1:0] plru_q[0:SETS-1];

  always @(posedge clk) begin
    for (k = 0; k < 3; k = k + 1) begin
      if (touch_valid[k]) begin
        plru_q[touch_set[k*SET_W+:SET_W]][0] <= ~touch_way[k*3+2];
        plru_q[touch_set[k*SET_W+:SET_W]][1+touch_way[k*3+2]] <= ~touch_way[k*3+1];
        plru_q[touch_set[k*SET_W+:SET_W]][3+touch_way[k*3+1+:2]] <= ~touch_way[k*3];
      end
    end
  end

  // ELIGIBLE WAYS
  reg  [LW_WAYS-1:0] evict_rsv_ways;
  reg  [LW_WAYS-1:0] evict_pin_ways;
  reg  [LW_WAYS-1:0] evict_inval_ways;
  wire [LW_WAYS-1:0] evict_thread_mask;
  wire [LW_WAYS-1:0] evict_elig;
  wire [LW_WAYS-1:0] evict_elig_inval;

  always @* begin
    evict_rsv_ways = {LW_WAYS{1'b0}};
    for (m = 0; m < MSHRS; m = m + 1) begin
      if (rsv_valid[m] && rsv_set[m*SET_W+:SET_W] == vic_req_set) begin
        evict_rsv_ways[rsv_way[m*3+:3]] = 1'b1;
      end
    end
  end

  always @* begin
    evict_pin_ways = {LW_WAYS{1'b0}};
    for (p = 0; p < PINS; p = p + 1) begin
      if (pin_valid[p] && pin_set[p*SET_W+:SET_W] == vic_req_set) begin
        evict_pin_ways[pin_way[p*3+:3]] = 1'b1;
      end
    end
    if (lock_valid && lock_set == vic_req_set) begin
      evict_pin_ways[lock_way] = 1'b1;
    end
  end

  always @* begin
    for (w = 0; w < LW_WAYS; w = w + 1) begin
      evict_inval_ways[w] = arr_state_row[w*LW_ST_W+:LW_ST_W] == LW_ST_I;
    end
  end

  assign evict_thread_mask = vic_req_thread ? way_mask_t1 : way_mask_t0;
  assign evict_elig        = evict_thread_mask & ~evict_rsv_ways & ~evict_pin_ways;
  assign evict_elig_inval  = evict_elig & evict_inval_ways;

  // INVALID WAY FIRST
  reg [2:0] evict_inval_way;

  always @* begin
    evict_inval_way = 3'd0;
    for (v = LW_WAYS - 1; v >= 0; v = v - 1) begin
      if (evict_elig_inval[v]) begin
        evict_inval_way = v[2:0];
      end
    end
  end

  // PLRU WALK
  // A node whose preferred subtree holds no eligible way turns to the other side.
  wire [LW_PLRU_W-1:0] evict_plru_row;
  wire                 evict_go_upper;
  wire [          3:0] evict_quad;
  wire                 evict_go_pair;
  wire [          1:0] evict_pair;
  wire                 evict_go_odd;
  wire [          2:0] evict_plru_way;

  assign evict_plru_row = plru_q[vic_req_set];
  assign evict_go_upper = evict_plru_row[0] ? (|evict_elig[7:4]) : ~(|evict_elig[3:0]);
  assign evict_quad = evict_go_upper ? evict_elig[7:4] : evict_elig[3:0];
  assign evict_go_pair  = evict_plru_row[1+evict_go_upper] ? (|evict_quad[3:2]) : ~(|evict_quad[1:0]);
  assign evict_pair = evict_go_pair ? evict_quad[3:2] : evict_quad[1:0];
  assign evict_go_odd   = evict_plru_row[3+{evict_go_upper, evict_go_pair}] ? evict_pair[1] : ~evict_pair[0];
  assign evict_plru_way = {evict_go_upper, evict_go_pair, evict_go_odd};

  // CHOICE
  wire [        2:0] evict_way;
  wire [LW_ST_W-1:0] evict_way_state;
  wire               evict_dirty;
  wire               evict_line_valid;
  wire [  TAG_W-1:0] evict_tag;
  wire [ LINE_W-1:0] evict_line;
  wire [        1:0] evict_wbb_open;
  wire               evict_can_take;

  assign evict_way        = (|evict_elig_inval) ? evict_inval_way : evict_plru_way;
  assign evict_way_state  = arr_state_row[evict_way*LW_ST_W+:LW_ST_W];
  assign evict_dirty      = evict_way_state == LW_ST_M;
  assign evict_line_valid = evict_way_state != LW_ST_I;
  assign evict_tag        = arr_tag_row[evict_way*TAG_W+:TAG_W];
  assign evict_line       = {evict_tag, vic_req_set};
  assign evict_can_take   = evict_wbb_open[vic_req_thread];

  // OUT OF RESET
  reg evict_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) evict_up_q <= 1'b0;
    else evict_up_q <= 1'b1;
  end

  assign vic_gnt = evict_up_q && vic_req_valid && (|evict_elig) && (!evict_dirty || evict_can_take);
  assign vic_way = evict_way;
  assign arr_set = vic_req_set;
  assign inv_valid = vic_gnt;
  assign inv_set = vic_req_set;
  assign inv_way = evict_way;
  assign vic_line_valid = vic_gnt && evict_line_valid;
  assign vic_line = evict_line;

  // NOTIFY AND SETTLE CLEAN
  reg                  evict_ntf_q;
  reg [    LINE_W-1:0] evict_ntf_line_q;
  reg                  evict_clean_q;
  reg [MSHR_IDX_W-1:0] evict_clean_mshr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_ntf_q        <= 1'b0;
      evict_ntf_line_q   <= {LINE_W{1'b0}};
      evict_clean_q      <= 1'b0;
      evict_clean_mshr_q <= {MSHR_IDX_W{1'b0}};
    end else begin
      evict_ntf_q        <= vic_gnt && evict_line_valid;
      evict_ntf_line_q   <= evict_line;
      evict_clean_q      <= vic_gnt && !evict_dirty;
      evict_clean_mshr_q <= vic_req_mshr;
    end
  end

  assign ntf_valid       = evict_ntf_q;
  assign ntf_line        = evict_ntf_line_q;
  assign ntf_thread_mask = 2'b11;

  // Clean settles take the port first. A dirty settle waits in its entry.
  wire                  evict_dirty_settle;
  wire [MSHR_IDX_W-1:0] evict_dirty_settle_mshr;

  assign vic_settled_valid = evict_clean_q || evict_dirty_settle;
  assign vic_settled_mshr  = evict_clean_q ? evict_clean_mshr_q : evict_dirty_settle_mshr;

  // WRITE-BACK BUFFER
  lw_evict_wbb #(
      .MSHR_IDX_W    (MSHR_IDX_W),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .WBB_THREAD_MAX(WBB_THREAD_MAX),
      .WBB_IDX_W     (WBB_IDX_W),
      .SET_W         (SET_W),
      .LINE_W        (LINE_W)
  ) u_wbb (
      .clk             (clk),
      .rst_n           (rst_n),
      .mshr_floor      (mshr_floor),
      .open            (evict_wbb_open),
      .alloc_valid     (vic_gnt && evict_dirty),
      .alloc_thread    (vic_req_thread),
      .alloc_mshr      (vic_req_mshr),
      .alloc_set       (vic_req_set),
      .alloc_way       (evict_way),
      .alloc_line      (evict_line),
      .settle_valid    (evict_dirty_settle),
      .settle_mshr     (evict_dirty_settle_mshr),
      .settle_take     (evict_dirty_settle && !evict_clean_q),
      .bg_req          (bg_req),
      .bg_write        (bg_write),
      .bg_thread       (bg_thread),
      .bg_mask         (bg_mask),
      .bg_set          (bg_set),
      .bg_way          (bg_way),
      .bg_wdata        (bg_wdata),
      .bg_gnt          (bg_gnt),
      .bg_rdata        (bg_rdata),
      .wbb_valid       (wbb_valid),
      .wbb_line        (wbb_line),
      .rel_valid       (rel_valid),
      .rel_beat        (rel_beat),
      .rel_line        (rel_line),
      .rel_source      (rel_source),
      .rel_data        (rel_data),
      .rel_ready       (rel_ready),
      .rack_valid      (rack_valid),
      .rack_source     (rack_source),
      .prb_chk_line    (prb_chk_line),
      .prb_wbb_hit     (prb_wbb_hit),
      .prb_wbb_idx     (prb_wbb_idx),
      .prb_wbb_ready   (prb_wbb_ready),
      .prb_wbb_sent    (prb_wbb_sent),
      .prb_wbb_data    (prb_wbb_data),
      .prb_wbb_drop    (prb_wbb_drop),
      .prb_wbb_drop_idx(prb_wbb_drop_idx)
  );

endmodule
