// Committed store buffer entries: coalescing, forwarding and per-thread limits.
module lw_csb #(
    parameter CSB_ENTRIES    = 16,
    parameter CSB_THREAD_MAX = 12,
    parameter CSB_IDX_W      = $clog2(CSB_ENTRIES),
    parameter PA_W           = 44,
    parameter SET_W          = 6,
    parameter TAG_W          = PA_W - 6 - SET_W,
    parameter LINE_W         = PA_W - 6,
    parameter PINS           = 4
) (
    input wire clk,
    input wire rst_n,

    // COMMIT
    input  wire            cmt_valid,
    input  wire            cmt_thread,
    input  wire [PA_W-1:0] cmt_pa,
    input  wire [     1:0] cmt_size,
    input  wire [    63:0] cmt_data,
    output wire            cmt_ready,
    output wire [     1:0] thread_busy,

    // FORWARDING
    input  wire [       1:0] fwd_valid_s2,
    input  wire [       1:0] fwd_thread_s2,
    input  wire [2*PA_W-1:0] fwd_pa_s2,
    input  wire [       3:0] fwd_size_s2,
    output reg  [      15:0] fwd_mask_s3,
    output reg  [     127:0] fwd_data_s3,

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

    // BANK WRITES
    output wire             bg_wr_req,
    output wire             bg_wr_thread,
    output wire [      7:0] bg_wr_mask,
    output wire [SET_W-1:0] bg_wr_set,
    output wire [      2:0] bg_wr_way,
    output wire [    511:0] bg_wr_data,
    input  wire [      7:0] bg_wr_gnt,

    // BANK READS
    output wire             bg_rd_req,
    output wire             bg_rd_thread,
    output wire [      7:0] bg_rd_mask,
    output wire [SET_W-1:0] bg_rd_set,
    output wire [      2:0] bg_rd_way,
    input  wire [      7:0] bg_rd_gnt,
    input  wire [    511:0] bg_rd_data,

    // PINS, VICTIMS AND LOCKS
    output wire [      PINS-1:0] pin_valid,
    output wire [PINS*SET_W-1:0] pin_set,
    output wire [    PINS*3-1:0] pin_way,
    input  wire                  probe_pin_valid,
    input  wire [     SET_W-1:0] probe_pin_set,
    input  wire [           2:0] probe_pin_way,
    input  wire                  inv_valid,
    input  wire [     SET_W-1:0] inv_set,
    input  wire [           2:0] inv_way,
    input  wire                  lock_valid,
    input  wire [     SET_W-1:0] lock_set,
    input  wire [           2:0] lock_way,

    // ORDERING NOTIFICATION
    output wire              ntf_valid,
    output wire [LINE_W-1:0] ntf_line,
    output wire [       1:0] ntf_thread_mask,

    // STORE MISSES
    output wire                 sm_req_valid,
    output wire                 sm_req_thread,
    output wire [CSB_IDX_W-1:0] sm_req_idx,
    output wire [   LINE_W-1:0] sm_req_line,
    output wire                 sm_req_upgrade,
    output wire [          2:0] sm_req_way,
    input  wire                 sm_req_ready,
    input  wire                 sm_fill_valid,
    input  wire [CSB_IDX_W-1:0] sm_fill_idx,
    input  wire [          2:0] sm_fill_way,
    output wire                 sm_done_valid,
    output wire [CSB_IDX_W-1:0] sm_done_idx,
    output wire [   LINE_W-1:0] line_chk_line,
    input  wire                 line_chk_busy,

    // OCCUPANCY
    output wire [2*(CSB_IDX_W+1)-1:0] occ
);

  // Only a few of the shared encodings are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = CSB_IDX_W + 1;
  localparam HOLD_W = 3;
  localparam [HOLD_W-1:0] OPEN_HOLD = 3'd4;  // idle cycles before a thread's newest entry may drain
  localparam LIFE_W = 5;
  localparam [LIFE_W-1:0] OPEN_LIFE = 5'd16;  // cycles as the newest entry before it may drain
  localparam SHARE = CSB_ENTRIES - CSB_THREAD_MAX;  // the other thread's share
  localparam [6:0] SHARE_WINDOW = 7'd64;

  integer                                 bit_i;
  integer                                 search_i;
  integer                                 open_t;
  integer                                 hold_t;
  integer                                 wait_i;
  integer                                 fwd_p;
  integer                                 fwd_i;
  integer                                 payload_i;
  integer                                 held_i;

  // ENTRY STATE
  reg     [              CSB_ENTRIES-1:0] ent_valid_q;
  reg     [              CSB_ENTRIES-1:0] ent_thread_q;
  reg     [              CSB_ENTRIES-1:0] ent_lock_q;  // in the drain pipeline
  reg     [              CSB_ENTRIES-1:0] ent_closed_q;  // drain is writing it, takes no more stores
  reg     [              CSB_ENTRIES-1:0] ent_wait_q;  // older entry of the line still valid
  reg     [    CSB_ENTRIES*CSB_IDX_W-1:0] ent_pred_q;
  reg     [              CSB_ENTRIES-1:0] ent_miss_q;  // store miss accepted, waiting for the fill
  reg     [              CSB_ENTRIES-1:0] ent_filled_q;
  reg     [              CSB_ENTRIES-1:0] ent_held_q;  // kept from the pick by the other thread's hold
  reg     [            CSB_ENTRIES*3-1:0] ent_fill_way_q;
  reg     [       CSB_ENTRIES*LINE_W-1:0] ent_line_q;
  reg     [CSB_ENTRIES*LW_LINE_BYTES-1:0] ent_mask_q;
  reg     [ CSB_ENTRIES*LW_LINE_BITS-1:0] ent_data_q;

  // DRAIN EVENTS
  wire    [              CSB_ENTRIES-1:0] take_vec;
  wire    [              CSB_ENTRIES-1:0] close_vec;
  wire    [              CSB_ENTRIES-1:0] release_vec;
  wire    [              CSB_ENTRIES-1:0] park_vec;
  wire    [              CSB_ENTRIES-1:0] free_vec;
  wire                                    cross_drop;
  wire                                    plain_drop;
  wire                                    drop_thread;
  wire    [                CSB_IDX_W-1:0] drop_idx;
  wire                                    result_lost;
  wire    [                CSB_IDX_W-1:0] result_idx;

  // COMMIT DECODE
  wire    [                   LINE_W-1:0] cmt_line;
  wire    [                 LW_OFF_W-1:0] cmt_off;
  reg     [                          7:0] cmt_size_mask;
  wire    [            LW_LINE_BYTES-1:0] cmt_line_mask;
  wire    [             LW_LINE_BITS-1:0] cmt_line_data;
  reg     [             LW_LINE_BITS-1:0] cmt_line_bits;
  reg     [              CSB_ENTRIES-1:0] cmt_hit;
  reg     [                CSB_IDX_W-1:0] cmt_open_idx;
  reg     [                CSB_IDX_W-1:0] cmt_closed_idx;
  reg     [                CSB_IDX_W-1:0] cmt_free_idx;
  reg                                     cmt_free_any;
  reg     [                    CNT_W-1:0] cnt_t0;
  reg     [                    CNT_W-1:0] cnt_t1;
  reg     [                    CNT_W-1:0] lines_t0;
  reg     [                    CNT_W-1:0] lines_t1;
  wire    [                    CNT_W-1:0] cmt_cnt;
  wire    [                    CNT_W-1:0] cmt_lines;
  wire                                    cmt_hit_any;
  wire                                    cmt_hit_closed;
  wire                                    cmt_after;
  wire                                    cmt_at_cap;
  wire                                    cmt_over_share;
  reg     [                          6:0] refused_age_t0;
  reg     [                          6:0] refused_age_t1;
  wire    [                          1:0] refused_now;
  wire    [                          1:0] refused_recent;
  wire                                    cmt_fire;
  wire                                    cmt_merge;
  wire                                    cmt_alloc;
  wire    [                CSB_IDX_W-1:0] cmt_idx;
  reg     [              CSB_ENTRIES-1:0] alloc_vec;

  assign cmt_line = cmt_pa[PA_W-1:LW_OFF_W];
  assign cmt_off  = cmt_pa[LW_OFF_W-1:0];

  always @* begin
    case (cmt_size)
      LW_SIZE_B:   cmt_size_mask = 8'h01;
      LW_SIZE_H:   cmt_size_mask = 8'h03;
      LW_SIZE_W32: cmt_size_mask = 8'h0F;
      default:     cmt_size_mask = 8'hFF;
    endcase
  end

  assign cmt_line_mask = {{(LW_LINE_BYTES - 8) {1'b0}}, cmt_size_mask} << cmt_off;
  assign cmt_line_data = {{(LW_LINE_BITS - 64) {1'b0}}, cmt_data} << {cmt_off, 3'b000};

  always @* begin
    for (bit_i = 0; bit_i < LW_LINE_BYTES; bit_i = bit_i + 1) begin
      cmt_line_bits[8*bit_i+:8] = {8{cmt_line_mask[bit_i]}};
    end
  end

  // ENTRY SEARCH AND COUNTS
  // A store merges into the open entry of its line. When the line has only a closed entry, the
  // store opens a second one, which drains after the closed one. A second entry waits for its
  // predecessor, so the entries that do not wait count the lines a thread holds.
  always @* begin
    cmt_hit        = {CSB_ENTRIES{1'b0}};
    cmt_open_idx   = {CSB_IDX_W{1'b0}};
    cmt_closed_idx = {CSB_IDX_W{1'b0}};
    cmt_free_idx   = {CSB_IDX_W{1'b0}};
    cmt_free_any   = 1'b0;
    cnt_t0         = {CNT_W{1'b0}};
    cnt_t1         = {CNT_W{1'b0}};
    lines_t0       = {CNT_W{1'b0}};
    lines_t1       = {CNT_W{1'b0}};
    for (search_i = CSB_ENTRIES - 1; search_i >= 0; search_i = search_i - 1) begin
      cmt_hit[search_i] = ent_valid_q[search_i] && (ent_thread_q[search_i] == cmt_thread) &&
                   (ent_line_q[search_i*LINE_W+:LINE_W] == cmt_line);
      if (cmt_hit[search_i] && !ent_closed_q[search_i]) begin
        cmt_open_idx = search_i[CSB_IDX_W-1:0];
      end
      if (cmt_hit[search_i] && ent_closed_q[search_i]) begin
        cmt_closed_idx = search_i[CSB_IDX_W-1:0];
      end
      if (!ent_valid_q[search_i]) begin
        cmt_free_idx = search_i[CSB_IDX_W-1:0];
        cmt_free_any = 1'b1;
      end
      if (ent_valid_q[search_i] && !ent_thread_q[search_i]) begin
        cnt_t0 = cnt_t0 + 1'b1;
      end
      if (ent_valid_q[search_i] && ent_thread_q[search_i]) begin
        cnt_t1 = cnt_t1 + 1'b1;
      end
      if (ent_valid_q[search_i] && !ent_wait_q[search_i] && !ent_thread_q[search_i]) begin
        lines_t0 = lines_t0 + 1'b1;
      end
      if (ent_valid_q[search_i] && !ent_wait_q[search_i] && ent_thread_q[search_i]) begin
        lines_t1 = lines_t1 + 1'b1;
      end
    end
  end

  assign cmt_hit_any    = |(cmt_hit & ~ent_closed_q);
  assign cmt_hit_closed = |(cmt_hit & ent_closed_q);
  assign cmt_after      = cmt_hit_closed && !free_vec[cmt_closed_idx];
  assign cmt_cnt        = cmt_thread ? cnt_t1 : cnt_t0;
  assign cmt_lines      = cmt_thread ? lines_t1 : lines_t0;
  assign cmt_at_cap     = !(|cmt_hit) && ({{(32 - CNT_W) {1'b0}}, cmt_lines} >= CSB_THREAD_MAX);
  assign cmt_over_share = ({{(32 - CNT_W) {1'b0}}, cmt_cnt} >= CSB_THREAD_MAX) && refused_recent[~cmt_thread];
  assign cmt_ready      = rst_n && (cmt_hit_any || (cmt_free_any && !cmt_at_cap && !cmt_over_share));
  assign cmt_fire       = cmt_valid && cmt_ready;
  assign cmt_merge      = cmt_fire && cmt_hit_any;
  assign cmt_alloc      = cmt_fire && !cmt_hit_any;
  assign cmt_idx        = cmt_hit_any ? cmt_open_idx : cmt_free_idx;

  assign thread_busy    = {|(ent_valid_q & ent_thread_q), |(ent_valid_q & ~ent_thread_q)};
  assign occ            = {lines_t1, lines_t0};

  // SHARE WINDOW
  // A thread may pass CSB_THREAD_MAX entries with second entries, but not while the other
  // thread waits for an entry below its share. Its extra entries wait for closed entries,
  // which free in drain time, so the other thread then finds an entry free. The window closes
  // when the waiting thread takes an entry, or SHARE_WINDOW cycles after its last refusal,
  // so the window does not rest on the waiting thread being offered again.
  assign refused_recent = {refused_age_t1 != 7'd0, refused_age_t0 != 7'd0};
  assign refused_now[0] = cmt_valid && !cmt_ready && !cmt_thread && ({{(32 - CNT_W) {1'b0}}, cnt_t0} < SHARE);
  assign refused_now[1] = cmt_valid && !cmt_ready && cmt_thread && ({{(32 - CNT_W) {1'b0}}, cnt_t1} < SHARE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_age_t0 <= 7'd0;
      refused_age_t1 <= 7'd0;
    end else begin
      if (refused_now[0]) refused_age_t0 <= SHARE_WINDOW;
      else if (cmt_alloc && !cmt_thread) refused_age_t0 <= 7'd0;
      else if (refused_age_t0 != 7'd0) refused_age_t0 <= refused_age_t0 - 7'd1;
      if (refused_now[1]) refused_age_t1 <= SHARE_WINDOW;
      else if (cmt_alloc && cmt_thread) refused_age_t1 <= 7'd0;
      else if (refused_age_t1 != 7'd0) refused_age_t1 <= refused_age_t1 - 7'd1;
    end
  end

  // NEWEST ENTRY PER THREAD
  // A thread's newest entry is held back until it has seen no store for a few cycles, so a store
  // stream to one line coalesces instead of waiting behind its own drain. The hold ends anyway once
  // the entry is full or has been the newest for OPEN_LIFE cycles, so a line that the thread keeps
  // storing to still becomes visible.
  reg [            1:0] open_valid_q;
  reg [2*CSB_IDX_W-1:0] open_idx_q;
  reg [   2*HOLD_W-1:0] open_age_q;
  reg [   2*LIFE_W-1:0] open_life_q;
  reg [CSB_ENTRIES-1:0] open_hold;
  reg                   open_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 2'b00;
      open_idx_q   <= {2 * CSB_IDX_W{1'b0}};
      open_age_q   <= {2 * HOLD_W{1'b0}};
      open_life_q  <= {2 * LIFE_W{1'b0}};
    end else begin
      for (open_t = 0; open_t < 2; open_t = open_t + 1) begin
        if (cmt_fire && (cmt_thread == open_t[0]) &&
            (cmt_alloc || !open_valid_q[open_t] || (cmt_idx != open_idx_q[open_t*CSB_IDX_W+:CSB_IDX_W]))) begin
          open_life_q[open_t*LIFE_W+:LIFE_W] <= {LIFE_W{1'b0}};
        end else if (open_life_q[open_t*LIFE_W+:LIFE_W] != OPEN_LIFE) begin
          open_life_q[open_t*LIFE_W+:LIFE_W] <= open_life_q[open_t*LIFE_W+:LIFE_W] + 1'b1;
        end

        if (cmt_fire && (cmt_thread == open_t[0])) begin
          open_valid_q[open_t]                    <= 1'b1;
          open_idx_q[open_t*CSB_IDX_W+:CSB_IDX_W] <= cmt_idx;
          open_age_q[open_t*HOLD_W+:HOLD_W]       <= {HOLD_W{1'b0}};
        end else begin
          if (free_vec[open_idx_q[open_t*CSB_IDX_W+:CSB_IDX_W]]) begin
            open_valid_q[open_t] <= 1'b0;
          end
          if (open_age_q[open_t*HOLD_W+:HOLD_W] != OPEN_HOLD) begin
            open_age_q[open_t*HOLD_W+:HOLD_W] <= open_age_q[open_t*HOLD_W+:HOLD_W] + 1'b1;
          end
        end
      end
    end
  end

  always @* begin
    open_hold = {CSB_ENTRIES{1'b0}};
    for (hold_t = 0; hold_t < 2; hold_t = hold_t + 1) begin
      open_full = &ent_mask_q[open_idx_q[hold_t*CSB_IDX_W+:CSB_IDX_W]*LW_LINE_BYTES+:LW_LINE_BYTES];
      if (open_valid_q[hold_t] && (open_age_q[hold_t*HOLD_W+:HOLD_W] != OPEN_HOLD) &&
          (open_life_q[hold_t*LIFE_W+:LIFE_W] != OPEN_LIFE) && !open_full) begin
        open_hold[open_idx_q[hold_t*CSB_IDX_W+:CSB_IDX_W]] = 1'b1;
      end
    end
  end

  // HOT LINE HOLD
  // A thread storing to a line every cycle can have its next entry in D2 to D5 at each retry of
  // the other thread's entry. An entry that D1 drops for the other thread therefore holds the
  // line until it has written, and a thread never takes a line the other thread holds, so two
  // holders cannot wait on each other. The hold ends early when the holder meets an MSHR, a probe,
  // its own thread, a blocked way or a miss, because its wait is then set by the L2 or a lock.
  // Those ends are taken from registers, which keeps the late MSHR check and victim choice off
  // this path.
  reg  [            1:0] hold_valid_q;
  reg  [2*CSB_IDX_W-1:0] hold_idx_q;
  reg  [   2*LINE_W-1:0] hold_line_q;
  reg                    plain_drop_q;
  reg  [  CSB_IDX_W-1:0] plain_idx_q;
  reg                    result_lost_q;
  reg  [  CSB_IDX_W-1:0] result_idx_q;
  reg  [            1:0] hold_take;
  reg  [            1:0] hold_end;
  reg  [CSB_ENTRIES-1:0] held_take_vec;
  reg  [CSB_ENTRIES-1:0] held_end_vec;
  reg  [CSB_ENTRIES-1:0] holder_vec;
  wire [     LINE_W-1:0] hold_line_t0 = hold_line_q[0+:LINE_W];
  wire [     LINE_W-1:0] hold_line_t1 = hold_line_q[LINE_W+:LINE_W];
  wire [            1:0] hold_live = hold_valid_q & ~hold_end;
  wire                   hold_cmt_new;

  always @* begin
    for (held_i = 0; held_i < 2; held_i = held_i + 1) begin
      hold_take[held_i] = cross_drop && (drop_thread == held_i[0]) && !hold_valid_q[held_i] &&
                          !(held_i[0] ? (hold_valid_q[0] && (hold_line_t0 == line_chk_line)) :
                                        (hold_valid_q[1] && (hold_line_t1 == line_chk_line)));
      hold_end[held_i]  = hold_valid_q[held_i] &&
                          (free_vec[hold_idx_q[held_i*CSB_IDX_W+:CSB_IDX_W]] ||
                           (plain_drop_q && (plain_idx_q == hold_idx_q[held_i*CSB_IDX_W+:CSB_IDX_W])) ||
                           (result_lost_q && (result_idx_q == hold_idx_q[held_i*CSB_IDX_W+:CSB_IDX_W])));
    end
    for (held_i = 0; held_i < CSB_ENTRIES; held_i = held_i + 1) begin
      held_take_vec[held_i] = (|hold_take) && ent_valid_q[held_i] && (ent_thread_q[held_i] != drop_thread) &&
                              (ent_line_q[held_i*LINE_W+:LINE_W] == line_chk_line);
      held_end_vec[held_i]  = ent_thread_q[held_i] ? hold_end[0] : hold_end[1];
      holder_vec[held_i]    = (hold_valid_q[0] && (hold_idx_q[0+:CSB_IDX_W] == held_i[CSB_IDX_W-1:0])) ||
                              (hold_valid_q[1] && (hold_idx_q[CSB_IDX_W+:CSB_IDX_W] == held_i[CSB_IDX_W-1:0]));
    end
  end

  // New entries of the other thread for the held line
  assign hold_cmt_new = cmt_thread ? ((hold_take[0] && (cmt_line == line_chk_line)) ||
                                      (hold_live[0] && (cmt_line == hold_line_t0))) :
                                     ((hold_take[1] && (cmt_line == line_chk_line)) ||
                                      (hold_live[1] && (cmt_line == hold_line_t1)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q  <= 2'b00;
      ent_held_q    <= {CSB_ENTRIES{1'b0}};
      plain_drop_q  <= 1'b0;
      result_lost_q <= 1'b0;
    end else begin
      hold_valid_q  <= (hold_valid_q | hold_take) & ~hold_end;
      ent_held_q    <= (((ent_held_q & ~held_end_vec) | held_take_vec) & ~alloc_vec & ~free_vec) |
                       (alloc_vec & {CSB_ENTRIES{hold_cmt_new}});
      plain_drop_q  <= plain_drop;
      result_lost_q <= result_lost;
    end
  end

  always @(posedge clk) begin
    plain_idx_q  <= drop_idx;
    result_idx_q <= result_idx;
    for (held_i = 0; held_i < 2; held_i = held_i + 1) begin
      if (hold_take[held_i]) begin
        hold_idx_q[held_i*CSB_IDX_W+:CSB_IDX_W] <= drop_idx;
        hold_line_q[held_i*LINE_W+:LINE_W]      <= line_chk_line;
      end
    end
  end

  // DRAIN CANDIDATES
  wire [CSB_ENTRIES-1:0] ent_fill_ready;
  wire [CSB_ENTRIES-1:0] ent_drain_ready;
  wire [CSB_ENTRIES-1:0] ent_hold_ready;

  assign ent_fill_ready  = ent_valid_q & ent_miss_q & ent_filled_q & ~ent_lock_q;
  assign ent_drain_ready = ent_valid_q & ~ent_miss_q & ~ent_lock_q & ~ent_wait_q & ~open_hold & ~ent_held_q;
  assign ent_hold_ready  = ent_drain_ready & holder_vec;

  // DRAIN ENGINE
  lw_csb_drain #(
      .CSB_ENTRIES(CSB_ENTRIES),
      .CSB_IDX_W  (CSB_IDX_W),
      .SET_W      (SET_W),
      .TAG_W      (TAG_W),
      .LINE_W     (LINE_W),
      .PINS       (PINS)
  ) u_drain (
      .clk            (clk),
      .rst_n          (rst_n),
      .ent_thread     (ent_thread_q),
      .ent_drain_ready(ent_drain_ready),
      .ent_fill_ready (ent_fill_ready),
      .ent_hold_ready (ent_hold_ready),
      .ent_fill_way   (ent_fill_way_q),
      .ent_line       (ent_line_q),
      .ent_mask       (ent_mask_q),
      .ent_data       (ent_data_q),
      .merge_valid    (cmt_merge),
      .merge_idx      (cmt_open_idx),
      .merge_mask     (cmt_line_mask),
      .take_vec       (take_vec),
      .close_vec      (close_vec),
      .release_vec    (release_vec),
      .park_vec       (park_vec),
      .free_vec       (free_vec),
      .cross_drop     (cross_drop),
      .plain_drop     (plain_drop),
      .drop_thread    (drop_thread),
      .drop_idx       (drop_idx),
      .result_lost    (result_lost),
      .result_idx     (result_idx),
      .mnt_req        (mnt_req),
      .mnt_set        (mnt_set),
      .mnt_tag        (mnt_tag),
      .mnt_gnt        (mnt_gnt),
      .mnt_rsp_valid  (mnt_rsp_valid),
      .mnt_rsp_hit    (mnt_rsp_hit),
      .mnt_rsp_way    (mnt_rsp_way),
      .mnt_rsp_state  (mnt_rsp_state),
      .stw_valid      (stw_valid),
      .stw_set        (stw_set),
      .stw_way        (stw_way),
      .stw_state      (stw_state),
      .bg_wr_req      (bg_wr_req),
      .bg_wr_thread   (bg_wr_thread),
      .bg_wr_mask     (bg_wr_mask),
      .bg_wr_set      (bg_wr_set),
      .bg_wr_way      (bg_wr_way),
      .bg_wr_data     (bg_wr_data),
      .bg_wr_gnt      (bg_wr_gnt),
      .bg_rd_req      (bg_rd_req),
      .bg_rd_thread   (bg_rd_thread),
      .bg_rd_mask     (bg_rd_mask),
      .bg_rd_set      (bg_rd_set),
      .bg_rd_way      (bg_rd_way),
      .bg_rd_gnt      (bg_rd_gnt),
      .bg_rd_data     (bg_rd_data),
      .pin_valid      (pin_valid),
      .pin_set        (pin_set),
      .pin_way        (pin_way),
      .probe_pin_valid(probe_pin_valid),
      .probe_pin_set  (probe_pin_set),
      .probe_pin_way  (probe_pin_way),
      .inv_valid      (inv_valid),
      .inv_set        (inv_set),
      .inv_way        (inv_way),
      .lock_valid     (lock_valid),
      .lock_set       (lock_set),
      .lock_way       (lock_way),
      .ntf_valid      (ntf_valid),
      .ntf_line       (ntf_line),
      .ntf_thread_mask(ntf_thread_mask),
      .sm_req_valid   (sm_req_valid),
      .sm_req_thread  (sm_req_thread),
      .sm_req_idx     (sm_req_idx),
      .sm_req_line    (sm_req_line),
      .sm_req_upgrade (sm_req_upgrade),
      .sm_req_way     (sm_req_way),
      .sm_req_ready   (sm_req_ready),
      .sm_done_valid  (sm_done_valid),
      .sm_done_idx    (sm_done_idx),
      .line_chk_line  (line_chk_line),
      .line_chk_busy  (line_chk_busy)
  );

  // ENTRY CONTROL
  reg [CSB_ENTRIES-1:0] fill_vec;
  reg [CSB_ENTRIES-1:0] pred_free;

  always @* begin
    for (wait_i = 0; wait_i < CSB_ENTRIES; wait_i = wait_i + 1) begin
      alloc_vec[wait_i] = cmt_alloc && (cmt_free_idx == wait_i[CSB_IDX_W-1:0]);
      fill_vec[wait_i]  = sm_fill_valid && (sm_fill_idx == wait_i[CSB_IDX_W-1:0]);
      pred_free[wait_i] = free_vec[ent_pred_q[wait_i*CSB_IDX_W+:CSB_IDX_W]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q  <= {CSB_ENTRIES{1'b0}};
      ent_lock_q   <= {CSB_ENTRIES{1'b0}};
      ent_closed_q <= {CSB_ENTRIES{1'b0}};
      ent_wait_q   <= {CSB_ENTRIES{1'b0}};
      ent_miss_q   <= {CSB_ENTRIES{1'b0}};
      ent_filled_q <= {CSB_ENTRIES{1'b0}};
    end else begin
      ent_valid_q  <= (ent_valid_q | alloc_vec) & ~free_vec;
      ent_lock_q   <= (ent_lock_q | take_vec) & ~release_vec & ~park_vec & ~free_vec;
      ent_closed_q <= (ent_closed_q | close_vec) & ~alloc_vec & ~free_vec;
      ent_wait_q   <= (ent_wait_q & ~pred_free & ~alloc_vec) | (alloc_vec & {CSB_ENTRIES{cmt_after}});
      ent_miss_q   <= (ent_miss_q | park_vec) & ~alloc_vec & ~free_vec;
      ent_filled_q <= (ent_filled_q | fill_vec) & ~alloc_vec & ~free_vec;
    end
  end

  // ENTRY PAYLOAD
  // Each entry is written under its own hit or free bit, so the search result is not encoded
  // into an index and decoded again ahead of the line-wide writes. A thread has at most one
  // open entry per line, so at most one entry merges.
  wire [CSB_ENTRIES-1:0] merge_vec = {CSB_ENTRIES{rst_n && cmt_valid}} & cmt_hit & ~ent_closed_q;

  always @(posedge clk) begin
    for (payload_i = 0; payload_i < CSB_ENTRIES; payload_i = payload_i + 1) begin
      if (alloc_vec[payload_i]) begin
        ent_thread_q[payload_i]                            <= cmt_thread;
        ent_line_q[payload_i*LINE_W+:LINE_W]               <= cmt_line;
        ent_mask_q[payload_i*LW_LINE_BYTES+:LW_LINE_BYTES] <= cmt_line_mask;
        ent_data_q[payload_i*LW_LINE_BITS+:LW_LINE_BITS]   <= cmt_line_data & cmt_line_bits;
        ent_pred_q[payload_i*CSB_IDX_W+:CSB_IDX_W]         <= cmt_closed_idx;
      end else if (merge_vec[payload_i]) begin
        ent_mask_q[payload_i*LW_LINE_BYTES+:LW_LINE_BYTES] <=
            ent_mask_q[payload_i*LW_LINE_BYTES+:LW_LINE_BYTES] | cmt_line_mask;
        ent_data_q[payload_i*LW_LINE_BITS+:LW_LINE_BITS] <=
            (ent_data_q[payload_i*LW_LINE_BITS+:LW_LINE_BITS] & ~cmt_line_bits) |
            (cmt_line_data & cmt_line_bits);
      end
    end
    if (sm_fill_valid) begin
      ent_fill_way_q[sm_fill_idx*3+:3] <= sm_fill_way;
    end
  end

  // FORWARDING
  // Bytes of the open entry of a line lie over those of its closed entry, and a commit accepted in
  // the same cycle lies over both, so a load never misses its own latest store.
  reg [       LINE_W-1:0] fwd_line;
  reg [              7:0] fwd_size_mask;
  reg [LW_LINE_BYTES-1:0] fwd_open_mask;
  reg [ LW_LINE_BITS-1:0] fwd_open_data;
  reg [LW_LINE_BYTES-1:0] fwd_closed_mask;
  reg [ LW_LINE_BITS-1:0] fwd_closed_data;
  reg [LW_LINE_BYTES-1:0] fwd_line_mask;
  reg [ LW_LINE_BITS-1:0] fwd_line_data;
  reg [ LW_LINE_BITS-1:0] fwd_open_bits;
  reg [LW_LINE_BYTES+7:0] fwd_pad_mask;  // padded so that a read at any offset stays inside
  reg [LW_LINE_BITS+63:0] fwd_pad_data;
  reg [              7:0] fwd_shift_mask;
  reg [             63:0] fwd_shift_data;
  reg [             15:0] fwd_mask_s2;
  reg [            127:0] fwd_data_s2;
  reg                     fwd_match;

  always @* begin
    fwd_mask_s2 = 16'h0000;
    fwd_data_s2 = 128'h0;
    for (fwd_p = 0; fwd_p < 2; fwd_p = fwd_p + 1) begin
      fwd_line        = fwd_pa_s2[fwd_p*PA_W+LW_OFF_W+:LINE_W];
      fwd_open_mask   = {LW_LINE_BYTES{1'b0}};
      fwd_open_data   = {LW_LINE_BITS{1'b0}};
      fwd_closed_mask = {LW_LINE_BYTES{1'b0}};
      fwd_closed_data = {LW_LINE_BITS{1'b0}};
      case (fwd_size_s2[2*fwd_p+:2])
        LW_SIZE_B:   fwd_size_mask = 8'h01;
        LW_SIZE_H:   fwd_size_mask = 8'h03;
        LW_SIZE_W32: fwd_size_mask = 8'h0F;
        default:     fwd_size_mask = 8'hFF;
      endcase
      for (fwd_i = 0; fwd_i < CSB_ENTRIES; fwd_i = fwd_i + 1) begin
        fwd_match = ent_valid_q[fwd_i] && (ent_thread_q[fwd_i] == fwd_thread_s2[fwd_p]) &&
                    (ent_line_q[fwd_i*LINE_W+:LINE_W] == fwd_line);
        if (fwd_match && !ent_closed_q[fwd_i]) begin
          fwd_open_mask = fwd_open_mask | ent_mask_q[fwd_i*LW_LINE_BYTES+:LW_LINE_BYTES];
          fwd_open_data = fwd_open_data | ent_data_q[fwd_i*LW_LINE_BITS+:LW_LINE_BITS];
        end
        if (fwd_match && ent_closed_q[fwd_i]) begin
          fwd_closed_mask = fwd_closed_mask | ent_mask_q[fwd_i*LW_LINE_BYTES+:LW_LINE_BYTES];
          fwd_closed_data = fwd_closed_data | ent_data_q[fwd_i*LW_LINE_BITS+:LW_LINE_BITS];
        end
      end
      for (bit_i = 0; bit_i < LW_LINE_BYTES; bit_i = bit_i + 1) begin
        fwd_open_bits[8*bit_i+:8] = {8{fwd_open_mask[bit_i]}};
      end
      fwd_line_mask = fwd_closed_mask | fwd_open_mask;
      fwd_line_data = (fwd_closed_data & ~fwd_open_bits) | fwd_open_data;
      if (cmt_fire && (cmt_thread == fwd_thread_s2[fwd_p]) && (cmt_line == fwd_line)) begin
        fwd_line_mask = fwd_line_mask | cmt_line_mask;
        fwd_line_data = (fwd_line_data & ~cmt_line_bits) | (cmt_line_data & cmt_line_bits);
      end
      fwd_pad_mask   = {8'h00, fwd_line_mask};
      fwd_pad_data   = {64'h0, fwd_line_data};
      fwd_shift_mask = fwd_pad_mask[{1'b0, fwd_pa_s2[fwd_p*PA_W+:LW_OFF_W]}+:8];
      fwd_shift_data = fwd_pad_data[{1'b0, fwd_pa_s2[fwd_p*PA_W+:LW_OFF_W], 3'b000}+:64];
      fwd_mask_s2[8*fwd_p+:8]   = fwd_valid_s2[fwd_p] ? (fwd_shift_mask & fwd_size_mask) : 8'h00;
      fwd_data_s2[64*fwd_p+:64] = fwd_shift_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_mask_s3 <= 16'h0000;
    end else begin
      fwd_mask_s3 <= fwd_mask_s2;
    end
  end

  always @(posedge clk) begin
    fwd_data_s3 <= fwd_data_s2;
  end

endmodule
