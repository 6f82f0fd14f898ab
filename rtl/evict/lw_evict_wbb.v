// Write-back buffer: dirty victim read-out, ReleaseData and probe lookup.
module lw_evict_wbb #(
    parameter MSHR_IDX_W     = 4,
    parameter WBB_ENTRIES    = 8,
    parameter WBB_THREAD_MAX = 6,
    parameter WBB_IDX_W      = 3,
    parameter SET_W          = 6,
    parameter LINE_W         = 38
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [3:0] mshr_floor,
    output wire [1:0] open,

    // ALLOCATION
    input wire                  alloc_valid,
    input wire                  alloc_thread,
    input wire [MSHR_IDX_W-1:0] alloc_mshr,
    input wire [     SET_W-1:0] alloc_set,
    input wire [           2:0] alloc_way,
    input wire [    LINE_W-1:0] alloc_line,

    // SETTLE
    output wire                  settle_valid,
    output wire [MSHR_IDX_W-1:0] settle_mshr,
    input  wire                  settle_take,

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

    // ENTRIES AND RELEASE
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
    input  wire [WBB_IDX_W-1:0] prb_wbb_drop_idx
);

  // Shared encodings, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = WBB_IDX_W + 1;
  localparam FLOOR_MAX = WBB_ENTRIES / 2;

  integer                    i;
  integer                    c;
  integer                    r;
  integer                    e;
  integer                    h;
  integer                    b;
  integer                    k;
  /* verilator lint_off UNUSEDSIGNAL */
  integer                    j;  // loop index, only its low bits name an entry
  /* verilator lint_on UNUSEDSIGNAL */

  // ENTRY STATE
  reg     [ WBB_ENTRIES-1:0] wbb_valid_q;
  reg     [ WBB_ENTRIES-1:0] wbb_thread_q;
  reg     [ WBB_ENTRIES-1:0] wbb_ready_q;  // all banks captured
  reg     [ WBB_ENTRIES-1:0] wbb_sent_q;  // first release beat accepted
  reg     [ WBB_ENTRIES-1:0] wbb_settle_q;  // settle not yet reported
  reg     [    LW_BANKS-1:0] wbb_need_q                                        [0:WBB_ENTRIES-1];
  reg     [      LINE_W-1:0] wbb_line_q                                        [0:WBB_ENTRIES-1];
  reg     [       SET_W-1:0] wbb_set_q                                         [0:WBB_ENTRIES-1];
  reg     [             2:0] wbb_way_q                                         [0:WBB_ENTRIES-1];
  reg     [  MSHR_IDX_W-1:0] wbb_mshr_q                                        [0:WBB_ENTRIES-1];
  reg     [LW_LINE_BITS-1:0] wbb_data_q                                        [0:WBB_ENTRIES-1];

  // OCCUPANCY
  // An entry stays held until its settle is reported, so the MSHR index is never lost.
  wire    [ WBB_ENTRIES-1:0] wbb_held = wbb_valid_q | wbb_settle_q;
  reg     [       CNT_W-1:0] wbb_cnt_t0;
  reg     [       CNT_W-1:0] wbb_cnt_t1;
  reg     [       CNT_W-1:0] wbb_free_cnt;
  reg     [   WBB_IDX_W-1:0] wbb_free_idx;

  always @* begin
    wbb_cnt_t0   = {CNT_W{1'b0}};
    wbb_cnt_t1   = {CNT_W{1'b0}};
    wbb_free_cnt = {CNT_W{1'b0}};
    wbb_free_idx = {WBB_IDX_W{1'b0}};
    for (c = WBB_ENTRIES - 1; c >= 0; c = c - 1) begin
      if (wbb_held[c] && !wbb_thread_q[c]) wbb_cnt_t0 = wbb_cnt_t0 + 1'b1;
      if (wbb_held[c] && wbb_thread_q[c]) wbb_cnt_t1 = wbb_cnt_t1 + 1'b1;
      if (!wbb_held[c]) begin
        wbb_free_cnt = wbb_free_cnt + 1'b1;
        wbb_free_idx = c[WBB_IDX_W-1:0];
      end
    end
  end

  // THREAD SHARE
  wire [CNT_W-1:0] wbb_floor = (mshr_floor > FLOOR_MAX) ? FLOOR_MAX[CNT_W-1:0] : mshr_floor[CNT_W-1:0];
  wire [CNT_W-1:0] wbb_owed_t0 = (wbb_cnt_t0 < wbb_floor) ? wbb_floor - wbb_cnt_t0 : {CNT_W{1'b0}};
  wire [CNT_W-1:0] wbb_owed_t1 = (wbb_cnt_t1 < wbb_floor) ? wbb_floor - wbb_cnt_t1 : {CNT_W{1'b0}};

  assign open[0] = (wbb_free_cnt != 0) && (wbb_cnt_t0 < WBB_THREAD_MAX) &&
      ((wbb_cnt_t0 < wbb_floor) || (wbb_free_cnt > wbb_owed_t1));
  assign open[1] = (wbb_free_cnt != 0) && (wbb_cnt_t1 < WBB_THREAD_MAX) &&
      ((wbb_cnt_t1 < wbb_floor) || (wbb_free_cnt > wbb_owed_t0));

  // READ-OUT PICK
  reg                 rd_any;
  reg [WBB_IDX_W-1:0] rd_idx;

  always @* begin
    rd_any = 1'b0;
    rd_idx = {WBB_IDX_W{1'b0}};
    for (r = WBB_ENTRIES - 1; r >= 0; r = r - 1) begin
      if (wbb_valid_q[r] && (|wbb_need_q[r])) begin
        rd_any = 1'b1;
        rd_idx = r[WBB_IDX_W-1:0];
      end
    end
  end

  assign bg_req    = rd_any;
  assign bg_write  = 1'b0;
  assign bg_thread = wbb_thread_q[rd_idx];
  assign bg_mask   = wbb_need_q[rd_idx];
  assign bg_set    = wbb_set_q[rd_idx];
  assign bg_way    = wbb_way_q[rd_idx];
  assign bg_wdata  = {LW_LINE_BITS{1'b0}};

  wire [ LW_BANKS-1:0] rd_gnt = rd_any ? (bg_gnt & wbb_need_q[rd_idx]) : {LW_BANKS{1'b0}};

  reg  [ LW_BANKS-1:0] cap_mask_q;
  reg  [WBB_IDX_W-1:0] cap_idx_q;
  wire                 cap_last = (|cap_mask_q) && (wbb_need_q[cap_idx_q] == {LW_BANKS{1'b0}});

  // SETTLE PICK
  reg                  settle_any;
  reg  [WBB_IDX_W-1:0] settle_idx;

  always @* begin
    settle_any = 1'b0;
    settle_idx = {WBB_IDX_W{1'b0}};
    for (e = WBB_ENTRIES - 1; e >= 0; e = e - 1) begin
      if (wbb_settle_q[e]) begin
        settle_any = 1'b1;
        settle_idx = e[WBB_IDX_W-1:0];
      end
    end
  end

  assign settle_valid = settle_any;
  assign settle_mshr  = wbb_mshr_q[settle_idx];

  // RELEASE PICK
  // Round-robin from the entry after the last one released.
  wire [WBB_ENTRIES-1:0] rel_cand = wbb_valid_q & wbb_ready_q & ~wbb_sent_q;
  reg                    rel_active_q;
  reg                    rel_beat_q;
  reg  [  WBB_IDX_W-1:0] rel_idx_q;
  reg  [  WBB_IDX_W-1:0] rel_start_q;
  reg                    rel_pick_any;
  reg  [  WBB_IDX_W-1:0] rel_pick_idx;

  always @* begin
    rel_pick_any = 1'b0;
    rel_pick_idx = {WBB_IDX_W{1'b0}};
    for (k = 2 * WBB_ENTRIES - 1; k >= 0; k = k - 1) begin
      j = (k >= WBB_ENTRIES) ? k - WBB_ENTRIES : k;
      if (rel_cand[j] && k >= rel_start_q) begin
        rel_pick_any = 1'b1;
        rel_pick_idx = j[WBB_IDX_W-1:0];
      end
    end
  end

  wire rel_fire = rel_active_q && rel_ready;
  wire rel_drop = rel_active_q && !rel_beat_q && prb_wbb_drop && (prb_wbb_drop_idx == rel_idx_q);

  assign rel_valid = rel_active_q;
  assign rel_beat = rel_beat_q;
  assign rel_line = wbb_line_q[rel_idx_q];
  assign rel_source = rel_idx_q;
  assign rel_data   = rel_beat_q ? wbb_data_q[rel_idx_q][LW_LINE_BITS-1:LW_BEAT_BITS] :
      wbb_data_q[rel_idx_q][LW_BEAT_BITS-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_active_q <= 1'b0;
      rel_beat_q   <= 1'b0;
      rel_idx_q    <= {WBB_IDX_W{1'b0}};
      rel_start_q  <= {WBB_IDX_W{1'b0}};
    end else if (!rel_active_q) begin
      rel_active_q <= rel_pick_any;
      rel_beat_q   <= 1'b0;
      rel_idx_q    <= rel_pick_idx;
    end else if (rel_drop) begin
      rel_active_q <= 1'b0;
    end else if (rel_fire) begin
      rel_beat_q <= ~rel_beat_q;
      if (rel_beat_q) begin
        rel_active_q <= 1'b0;
        rel_start_q  <= rel_idx_q + 1'b1;
      end
    end
  end

  // PROBE CHECK
  reg                 prb_hit;
  reg [WBB_IDX_W-1:0] prb_idx;

  always @* begin
    prb_hit = 1'b0;
    prb_idx = {WBB_IDX_W{1'b0}};
    for (h = WBB_ENTRIES - 1; h >= 0; h = h - 1) begin
      if (wbb_valid_q[h] && wbb_line_q[h] == prb_chk_line) begin
        prb_hit = 1'b1;
        prb_idx = h[WBB_IDX_W-1:0];
      end
    end
  end

  assign prb_wbb_hit   = prb_hit;
  assign prb_wbb_idx   = prb_idx;
  assign prb_wbb_ready = wbb_ready_q[prb_idx];
  assign prb_wbb_sent  = wbb_sent_q[prb_idx];
  assign prb_wbb_data  = wbb_data_q[prb_idx];

  // ENTRY UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_valid_q  <= {WBB_ENTRIES{1'b0}};
      wbb_thread_q <= {WBB_ENTRIES{1'b0}};
      wbb_ready_q  <= {WBB_ENTRIES{1'b0}};
      wbb_sent_q   <= {WBB_ENTRIES{1'b0}};
      wbb_settle_q <= {WBB_ENTRIES{1'b0}};
      cap_mask_q   <= {LW_BANKS{1'b0}};
      cap_idx_q    <= {WBB_IDX_W{1'b0}};
      for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
        wbb_need_q[i] <= {LW_BANKS{1'b0}};
        wbb_line_q[i] <= {LINE_W{1'b0}};
        wbb_set_q[i]  <= {SET_W{1'b0}};
        wbb_way_q[i]  <= 3'd0;
        wbb_mshr_q[i] <= {MSHR_IDX_W{1'b0}};
      end
    end else begin
      // read-out grant and capture
      cap_mask_q <= rd_gnt;
      cap_idx_q  <= rd_idx;
      if (rd_any) wbb_need_q[rd_idx] <= wbb_need_q[rd_idx] & ~bg_gnt;
      if (cap_last) begin
        wbb_ready_q[cap_idx_q]  <= 1'b1;
        wbb_settle_q[cap_idx_q] <= 1'b1;
      end

      // settle report
      if (settle_take) wbb_settle_q[settle_idx] <= 1'b0;

      // release progress
      if (rel_fire && !rel_beat_q && !rel_drop) wbb_sent_q[rel_idx_q] <= 1'b1;

      // release acknowledged or dropped by a probe
      if (rack_valid) wbb_valid_q[rack_source] <= 1'b0;
      if (prb_wbb_drop) wbb_valid_q[prb_wbb_drop_idx] <= 1'b0;

      // allocation
      if (alloc_valid) begin
        wbb_valid_q[wbb_free_idx]  <= 1'b1;
        wbb_thread_q[wbb_free_idx] <= alloc_thread;
        wbb_ready_q[wbb_free_idx]  <= 1'b0;
        wbb_sent_q[wbb_free_idx]   <= 1'b0;
        wbb_need_q[wbb_free_idx]   <= {LW_BANKS{1'b1}};
        wbb_line_q[wbb_free_idx]   <= alloc_line;
        wbb_set_q[wbb_free_idx]    <= alloc_set;
        wbb_way_q[wbb_free_idx]    <= alloc_way;
        wbb_mshr_q[wbb_free_idx]   <= alloc_mshr;
      end
    end
  end

  // LINE DATA
  always @(posedge clk) begin
    for (b = 0; b < LW_BANKS; b = b + 1) begin
      if (cap_mask_q[b])
        wbb_data_q[cap_idx_q][b*LW_WORD_W+:LW_WORD_W] <= bg_rdata[b*LW_WORD_W+:LW_WORD_W];
    end
  end

  // ENTRY LIST
  genvar g;
  generate
    for (g = 0; g < WBB_ENTRIES; g = g + 1) begin : g_list
      assign wbb_line[g*LINE_W+:LINE_W] = wbb_line_q[g];
    end
  endgenerate

  assign wbb_valid = wbb_valid_q;

endmodule
