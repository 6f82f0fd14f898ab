// MSHR file front end: S3 search, allocation policy and the registered S4 answer.
module lw_mshr_alloc #(
    parameter MSHRS        = 16,
    parameter TARGETS      = 8,
    parameter FILL_BUFFERS = 4,
    parameter LQ_IDX_W     = 5,
    parameter ROB_W        = 8,
    parameter PA_W         = 44,
    parameter LINE_W       = 38,
    parameter MSHR_IDX_W   = 4,
    parameter FB_IDX_W     = 2,
    parameter TGT_IDX_W    = 3,
    parameter TGT_W        = 23
) (
    input wire clk,
    input wire rst_n,

    // LOAD PIPE REQUESTS
    input  wire [           1:0] req_valid_s3,
    input  wire [           1:0] req_alloc_s3,
    input  wire [           1:0] req_thread_s3,
    input  wire [2*LQ_IDX_W-1:0] req_lq_idx_s3,
    input  wire [   2*ROB_W-1:0] req_rob_s3,
    input  wire [    2*PA_W-1:0] req_pa_s3,
    input  wire [           3:0] req_size_s3,
    input  wire [           1:0] req_signed_s3,
    output reg  [           1:0] rsp_valid_s4,
    output reg  [           3:0] rsp_kind_s4,
    output reg  [         127:0] rsp_data_s4,

    // STORE MISS REQUEST
    input  wire              sm_req_valid,
    input  wire              sm_req_thread,
    input  wire [LINE_W-1:0] sm_req_line,
    output reg               sm_req_ready,

    // PREFETCH REQUEST
    input  wire              pf_req_valid,
    input  wire              pf_req_thread,
    input  wire [LINE_W-1:0] pf_req_line,
    output reg               pf_req_grant,

    // POLICY INPUTS
    input wire                        flush_valid,
    input wire                        flush_thread,
    input wire [           ROB_W-1:0] flush_rob,
    input wire [                 3:0] mshr_floor,
    input wire [2*(MSHR_IDX_W+1)-1:0] held,
    input wire [2*(MSHR_IDX_W+1)-1:0] dem,
    input wire                        fr_valid,
    input wire                        fr_thread,
    input wire                        fr_pf,

    // MSHR VIEW
    input wire [        MSHRS-1:0] mshr_free,
    input wire [        MSHRS-1:0] mshr_open,
    input wire [        MSHRS-1:0] mshr_busy,
    input wire [ MSHRS*LINE_W-1:0] mshr_line,
    input wire [MSHRS*TARGETS-1:0] mshr_tlive,
    input wire [MSHRS*TARGETS-1:0] mshr_tthr,
    input wire [        MSHRS-1:0] slot_hold,

    // FILL BUFFER VIEW
    input wire [        FILL_BUFFERS-1:0] fb_valid,
    input wire [ FILL_BUFFERS*LINE_W-1:0] fb_line,
    input wire [      2*FILL_BUFFERS-1:0] fb_present,
    input wire [        FILL_BUFFERS-1:0] fb_nodata,
    input wire [    FILL_BUFFERS*512-1:0] fb_data,
    input wire [FILL_BUFFERS*TARGETS-1:0] fb_tlive,
    input wire [FILL_BUFFERS*TARGETS-1:0] fb_tthr,

    // TARGET WRITES
    output reg [             1:0] tw_valid,
    output reg [             1:0] tw_fb,
    output reg [2*MSHR_IDX_W-1:0] tw_midx,
    output reg [  2*FB_IDX_W-1:0] tw_fidx,
    output reg [ 2*TGT_IDX_W-1:0] tw_slot,
    output reg [     2*TGT_W-1:0] tw_data,

    // NEW MSHRS
    output reg [             1:0] al_valid,
    output reg [2*MSHR_IDX_W-1:0] al_idx,
    output reg [             1:0] al_thread,
    output reg [      2*PA_W-1:0] al_pa,
    output reg                    sm_al_valid,
    output reg [  MSHR_IDX_W-1:0] sm_al_idx,
    output reg                    la_valid,
    output reg [  MSHR_IDX_W-1:0] la_idx,
    output reg                    la_thread,
    output reg [      LINE_W-1:0] la_line,
    output reg                    la_pf,

    // FIRST-USE CANDIDATES
    output reg [             1:0] use_valid,
    output reg [             1:0] use_fb,
    output reg [2*MSHR_IDX_W-1:0] use_midx,
    output reg [  2*FB_IDX_W-1:0] use_fidx
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = MSHR_IDX_W + 1;
  localparam TCNT_W = TGT_IDX_W + 1;
  localparam [31:0] HALF_I = MSHRS / 2;
  localparam [31:0] ALL_I = MSHRS;
  localparam [31:0] THREAD_SLOTS_I = TARGETS - 1;
  localparam [CNT_W-1:0] HALF = HALF_I[CNT_W-1:0];
  localparam [CNT_W-1:0] ALL = ALL_I[CNT_W-1:0];
  localparam [TCNT_W-1:0] THREAD_SLOTS = THREAD_SLOTS_I[TCNT_W-1:0];
  localparam [6:0] FAIR_WINDOW = 7'd64;
  localparam [4:0] CLAIM_HOLD = 5'd16;
  localparam [4:0] STORE_HOLD = 5'd16;

  // POLICY
  // The floor counts demand MSHRs only, the cap and the fair-share limit count all of a thread's.
  function [CNT_W-1:0] reserve;
    input [CNT_W-1:0] dem_v;
    input [CNT_W-1:0] floor_v;
    begin
      reserve = (floor_v > dem_v) ? floor_v - dem_v : {CNT_W{1'b0}};
    end
  endfunction

  function can_take;
    input [CNT_W-1:0] dem_mine;
    input [CNT_W-1:0] mine;
    input [CNT_W-1:0] dem_other;
    input [CNT_W-1:0] free_now;
    input [CNT_W-1:0] floor_v;
    input blocked;
    input held_off;
    reg [CNT_W-1:0] cap;
    begin
      cap = ALL - floor_v;
      can_take = (free_now != 0) &&
                 ((dem_mine < floor_v) ||
                  (!held_off && (mine < cap) && (free_now > reserve(dem_other, floor_v)) &&
                   !(blocked && (mine >= HALF))));
    end
  endfunction

  function [MSHR_IDX_W:0] first_set;  // top bit flags none found
    input [MSHRS-1:0] vec;
    integer n;
    begin
      first_set = {1'b1, {MSHR_IDX_W{1'b0}}};
      for (n = MSHRS - 1; n >= 0; n = n - 1) begin
        if (vec[n]) first_set = {1'b0, n[MSHR_IDX_W-1:0]};
      end
    end
  endfunction

  // Prefer a slot whose rsv entry no fill buffer still uses, so the victim request is not held.
  function [MSHR_IDX_W:0] free_pick;  // top bit flags none found
    input [MSHRS-1:0] free_vec;
    input [MSHRS-1:0] hold_vec;
    begin
      free_pick = first_set(free_vec & ~hold_vec);
      if (free_pick[MSHR_IDX_W]) free_pick = first_set(free_vec);
    end
  endfunction

  // A valid MSHR or fill buffer holds the line.
  function line_held;
    input [LINE_W-1:0] line_v;
    input [MSHRS-1:0] busy_vec;
    input [MSHRS*LINE_W-1:0] busy_lines;
    input [FILL_BUFFERS-1:0] fb_vec;
    input [FILL_BUFFERS*LINE_W-1:0] fb_lines;
    integer n;
    begin
      line_held = 1'b0;
      for (n = 0; n < MSHRS; n = n + 1) begin
        if (busy_vec[n] && busy_lines[n*LINE_W+:LINE_W] == line_v) line_held = 1'b1;
      end
      for (n = 0; n < FILL_BUFFERS; n = n + 1) begin
        if (fb_vec[n] && fb_lines[n*LINE_W+:LINE_W] == line_v) line_held = 1'b1;
      end
    end
  endfunction

  function [63:0] line_bytes;
    input [511:0] line_data;
    input [5:0] byte_off;
    /* verilator lint_off UNUSEDSIGNAL */  // only the low word of the shift is used
    reg [511:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      shifted = line_data >> {byte_off, 3'b000};
      line_bytes = shifted[63:0];
    end
  endfunction

  function older;  // same-thread ROB ids
    input [ROB_W-1:0] a;
    input [ROB_W-1:0] b;
    begin
      older = (a[ROB_W-2:0] != b[ROB_W-2:0]) && ((a[ROB_W-2:0] < b[ROB_W-2:0]) == (a[ROB_W-1] == b[ROB_W-1]));
    end
  endfunction

  // FLOOR CLAMP
  reg [CNT_W-1:0] floor_eff;
  reg [CNT_W+3:0] floor_wide;
  always @* begin
    floor_wide = {{CNT_W{1'b0}}, (mshr_floor > LW_MSHR_FLOOR_MAX) ? LW_MSHR_FLOOR_MAX : mshr_floor};
    if (floor_wide > {4'd0, HALF}) floor_wide = {4'd0, HALF};
    floor_eff = floor_wide[CNT_W-1:0];
  end

  // FAIR-SHARE WINDOW
  reg  [6:0] refused_age_t0;
  reg  [6:0] refused_age_t1;
  reg  [1:0] sm_refused;
  reg  [1:0] pol_refused;
  wire [1:0] refused_now = pol_refused | sm_refused;
  wire [1:0] refused_recent = {refused_age_t1 != 7'd0, refused_age_t0 != 7'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_age_t0 <= 7'd0;
      refused_age_t1 <= 7'd0;
    end else begin
      if (refused_now[0]) refused_age_t0 <= FAIR_WINDOW;
      else if (refused_age_t0 != 7'd0) refused_age_t0 <= refused_age_t0 - 7'd1;
      if (refused_now[1]) refused_age_t1 <= FAIR_WINDOW;
      else if (refused_age_t1 != 7'd0) refused_age_t1 <= refused_age_t1 - 7'd1;
    end
  end

  // STORE-MISS HOLD
  // A store or atomic miss refused an MSHR keeps its thread's loads and prefetches from new
  // MSHRs above the floor until it is offered again, because the drain offers a miss for one
  // cycle only and the loads would otherwise take every MSHR in the cycle it frees.
  reg  [9:0] store_age;
  reg  [9:0] store_age_nx;
  wire [1:0] store_hold = {store_age[5+:5] != 5'd0, store_age[0+:5] != 5'd0};

  // OLDEST REFUSED LOAD
  // The oldest load refused by the policy claims the next MSHR free to its thread, which is
  // allocated for its line at once, so the acquire does not wait for the core to reissue the
  // load and no younger load passes it. The claim lapses when its load is not refused again
  // within CLAIM_HOLD cycles.
  reg  [  2*ROB_W-1:0] claim_rob;
  reg  [ 2*LINE_W-1:0] claim_line;
  reg  [          9:0] claim_age;
  reg  [          1:0] claim_refused;  // per pipe
  reg  [  2*ROB_W-1:0] claim_rob_nx;
  reg  [ 2*LINE_W-1:0] claim_line_nx;
  reg  [          9:0] claim_age_nx;
  wire [          1:0] claim_valid = {claim_age[5+:5] != 5'd0, claim_age[0+:5] != 5'd0};
  reg                  claim_last;  // thread of the last claim allocation
  reg  [          1:0] claim_held;
  reg  [          1:0] claim_ok;
  reg                  cl_go;
  reg                  cl_thr;
  reg  [   LINE_W-1:0] cl_line;
  /* verilator lint_off UNUSEDSIGNAL */  // cl_go tests for a free MSHR on its own, off the pick
  reg  [ MSHR_IDX_W:0] cl_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                  c_hit;
  reg                  take_ok;
  reg                  store_off;
  reg                  sm_held;
  reg                  held_s3_p1;
  reg                  yield_p0;

  // COUNTS FOR THE CLAIM
  // The claim reads the counts from last cycle's registered popcounts and its allocations and
  // free, so its decision does not wait for the popcount of the MSHR states.
  reg [CNT_W-1:0] held_q    [0:1];
  reg [CNT_W-1:0] dem_q     [0:1];
  reg [      1:0] ev_al_q;
  reg [      1:0] ev_al_thr_q;
  reg             ev_sm_q;
  reg             ev_sm_thr_q;
  reg             ev_la_q;
  reg             ev_la_thr_q;
  reg             ev_la_pf_q;
  reg             ev_fr_q;
  reg             ev_fr_thr_q;
  reg             ev_fr_pf_q;
  reg [CNT_W-1:0] held_c    [0:1];
  reg [CNT_W-1:0] dem_c     [0:1];
  reg [CNT_W-1:0] free_c;
  integer         c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q[0]   <= {CNT_W{1'b0}};
      held_q[1]   <= {CNT_W{1'b0}};
      dem_q[0]    <= {CNT_W{1'b0}};
      dem_q[1]    <= {CNT_W{1'b0}};
      ev_al_q     <= 2'b00;
      ev_al_thr_q <= 2'b00;
      ev_sm_q     <= 1'b0;
      ev_sm_thr_q <= 1'b0;
      ev_la_q     <= 1'b0;
      ev_la_thr_q <= 1'b0;
      ev_la_pf_q  <= 1'b0;
      ev_fr_q     <= 1'b0;
      ev_fr_thr_q <= 1'b0;
      ev_fr_pf_q  <= 1'b0;
    end else begin
      held_q[0]   <= held[0+:CNT_W];
      held_q[1]   <= held[CNT_W+:CNT_W];
      dem_q[0]    <= dem[0+:CNT_W];
      dem_q[1]    <= dem[CNT_W+:CNT_W];
      ev_al_q     <= al_valid;
      ev_al_thr_q <= al_thread;
      ev_sm_q     <= sm_al_valid;
      ev_sm_thr_q <= sm_req_thread;
      ev_la_q     <= la_valid;
      ev_la_thr_q <= la_thread;
      ev_la_pf_q  <= la_pf;
      ev_fr_q     <= fr_valid;
      ev_fr_thr_q <= fr_thread;
      ev_fr_pf_q  <= fr_pf;
    end
  end

  // Last cycle's events are summed on their own first, so each count takes one adder.
  always @* begin
    for (c = 0; c < 2; c = c + 1) begin
      held_c[c] = {CNT_W{1'b0}};
      dem_c[c]  = {CNT_W{1'b0}};
      if (ev_al_q[0] && ev_al_thr_q[0] == c[0]) begin
        held_c[c] = held_c[c] + {{(CNT_W - 1) {1'b0}}, 1'b1};
        dem_c[c]  = dem_c[c] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
      if (ev_al_q[1] && ev_al_thr_q[1] == c[0]) begin
        held_c[c] = held_c[c] + {{(CNT_W - 1) {1'b0}}, 1'b1};
        dem_c[c]  = dem_c[c] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
      if (ev_sm_q && ev_sm_thr_q == c[0]) begin
        held_c[c] = held_c[c] + {{(CNT_W - 1) {1'b0}}, 1'b1};
        dem_c[c]  = dem_c[c] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
      if (ev_la_q && ev_la_thr_q == c[0]) begin
        held_c[c] = held_c[c] + {{(CNT_W - 1) {1'b0}}, 1'b1};
        if (!ev_la_pf_q) dem_c[c] = dem_c[c] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
      if (ev_fr_q && ev_fr_thr_q == c[0]) begin
        held_c[c] = held_c[c] - {{(CNT_W - 1) {1'b0}}, 1'b1};
        if (!ev_fr_pf_q) dem_c[c] = dem_c[c] - {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
    free_c = ALL - held_q[0] - held_q[1] - held_c[0] - held_c[1];
    for (c = 0; c < 2; c = c + 1) begin
      held_c[c] = held_q[c] + held_c[c];
      dem_c[c]  = dem_q[c] + dem_c[c];
    end
  end

  // REQUEST DECISION
  reg     [     CNT_W-1:0] held_now   [0:1];
  reg     [     CNT_W-1:0] dem_now    [0:1];
  reg     [     CNT_W-1:0] cap_eff;
  reg     [     CNT_W-1:0] pf_reserve;
  reg     [    LINE_W-1:0] chk_line;
  reg     [     CNT_W-1:0] free_cnt;
  reg     [     MSHRS-1:0] avail;
  reg     [    LINE_W-1:0] line;
  reg     [           5:0] off;
  /* verilator lint_off UNUSEDSIGNAL */  // only the beat bit of the last byte is used
  reg     [           6:0] end_off;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                      thr;
  reg                      m_hit;
  reg                      f_hit;
  reg                      n_hit;
  reg     [MSHR_IDX_W-1:0] m_sel;
  reg     [  FB_IDX_W-1:0] f_sel;
  reg                      f_ready;
  reg     [   TARGETS-1:0] own_live;
  reg     [   TARGETS-1:0] own_thr;
  reg     [    TCNT_W-1:0] own_cnt;
  reg                      slot_found;
  reg     [ TGT_IDX_W-1:0] slot_sel;
  reg     [  MSHR_IDX_W:0] pick;
  reg     [          63:0] hit_word   [0:1];
  reg     [           1:0] hit_data;
  reg     [   LW_MK_W-1:0] kind       [0:1];
  reg     [    LINE_W-1:0] new_line0;
  reg                      same_owner;
  integer                  p;
  integer                  i;

  always @* begin
    held_now[0] = held[0+:CNT_W];
    held_now[1] = held[CNT_W+:CNT_W];
    dem_now[0] = dem[0+:CNT_W];
    dem_now[1] = dem[CNT_W+:CNT_W];
    cap_eff = ALL - floor_eff;
    avail = mshr_free;
    free_cnt = {CNT_W{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) free_cnt = free_cnt + {{(CNT_W - 1) {1'b0}}, mshr_free[i]};
    tw_valid = 2'b00;
    tw_fb = 2'b00;
    tw_midx = {2 * MSHR_IDX_W{1'b0}};
    tw_fidx = {2 * FB_IDX_W{1'b0}};
    tw_slot = {2 * TGT_IDX_W{1'b0}};
    tw_data = {2 * TGT_W{1'b0}};
    al_valid = 2'b00;
    al_idx = {2 * MSHR_IDX_W{1'b0}};
    al_thread = 2'b00;
    al_pa = {2 * PA_W{1'b0}};
    pol_refused = 2'b00;
    claim_refused = 2'b00;
    hit_data = 2'b00;
    use_valid = 2'b00;
    use_fb = 2'b00;
    use_midx = {2 * MSHR_IDX_W{1'b0}};
    use_fidx = {2 * FB_IDX_W{1'b0}};
    new_line0 = {LINE_W{1'b0}};

    // claim allocation
    // The claims read flops only, so the pick is settled before the S3 requests arrive.
    for (i = 0; i < 2; i = i + 1) begin
      claim_held[i] = line_held(claim_line[i*LINE_W+:LINE_W], mshr_busy, mshr_line, fb_valid, fb_line);
      claim_ok[i] = claim_valid[i] && !claim_held[i] &&
                    can_take(dem_c[i], held_c[i], dem_c[1-i], free_c, floor_eff, refused_recent[1-i], store_hold[i]);
    end
    cl_thr = claim_ok[1] && (!claim_ok[0] || !claim_last);
    cl_line = claim_line[cl_thr*LINE_W+:LINE_W];
    cl_pick = free_pick(avail, slot_hold);
    cl_go = claim_ok[cl_thr] && |mshr_free;
    if (cl_go) begin
      avail[cl_pick[MSHR_IDX_W-1:0]] = 1'b0;
      held_now[cl_thr] = held_now[cl_thr] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      dem_now[cl_thr] = dem_now[cl_thr] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      free_cnt = free_cnt - {{(CNT_W - 1) {1'b0}}, 1'b1};
    end

    // pipe 1 first when it is older and only one MSHR is left to the thread
    held_s3_p1 = cl_go && cl_line == req_pa_s3[PA_W+6+:LINE_W];
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (mshr_open[i] && mshr_line[i*LINE_W+:LINE_W] == req_pa_s3[PA_W+6+:LINE_W]) held_s3_p1 = 1'b1;
    end
    for (i = 0; i < FILL_BUFFERS; i = i + 1) begin
      if (fb_valid[i] && fb_line[i*LINE_W+:LINE_W] == req_pa_s3[PA_W+6+:LINE_W]) held_s3_p1 = 1'b1;
    end
    thr = req_thread_s3[0];
    yield_p0 = req_valid_s3 == 2'b11 && req_alloc_s3 == 2'b11 && req_thread_s3[1] == thr &&
               !held_s3_p1 && req_pa_s3[6+:LINE_W] != req_pa_s3[PA_W+6+:LINE_W] &&
               older(req_rob_s3[ROB_W+:ROB_W], req_rob_s3[0+:ROB_W]) && dem_now[thr] >= floor_eff &&
               (held_now[thr] + {{(CNT_W - 1) {1'b0}}, 1'b1} >= cap_eff ||
                free_cnt <= reserve(dem_now[!thr], floor_eff) + {{(CNT_W - 1) {1'b0}}, 1'b1});

    for (p = 0; p < 2; p = p + 1) begin
      line = req_pa_s3[p*PA_W+6+:LINE_W];
      off = req_pa_s3[p*PA_W+:6];
      end_off = {1'b0, off} + ({6'd0, 1'b1} << req_size_s3[p*2+:2]) - 7'd1;
      thr = req_thread_s3[p];
      kind[p] = LW_MK_NODATA;
      take_ok = can_take(dem_now[thr], held_now[thr], dem_now[!thr], free_cnt, floor_eff, refused_recent[!thr], 1'b0);
      store_off = store_hold[thr] && dem_now[thr] >= floor_eff;
      hit_word[p] = 64'd0;

      // holder search
      m_hit = 1'b0;
      m_sel = {MSHR_IDX_W{1'b0}};
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (mshr_open[i] && mshr_line[i*LINE_W+:LINE_W] == line) begin
          m_hit = 1'b1;
          m_sel = i[MSHR_IDX_W-1:0];
        end
      end
      f_hit = 1'b0;
      f_sel = {FB_IDX_W{1'b0}};
      for (i = 0; i < FILL_BUFFERS; i = i + 1) begin
        if (fb_valid[i] && fb_line[i*LINE_W+:LINE_W] == line) begin
          f_hit = 1'b1;
          f_sel = i[FB_IDX_W-1:0];
        end
      end
      n_hit = (p == 1) && al_valid[0] && (new_line0 == line);
      c_hit = cl_go && cl_line == line;
      f_ready = f_hit && !fb_nodata[f_sel] && fb_present[f_sel*2+off[5]] &&
                fb_present[f_sel*2+end_off[5]];

      // target occupancy of the holder
      own_live = {TARGETS{1'b0}};
      own_thr = {TARGETS{1'b0}};
      if (f_hit) begin
        own_live = fb_tlive[f_sel*TARGETS+:TARGETS];
        own_thr  = fb_tthr[f_sel*TARGETS+:TARGETS];
      end else if (c_hit) begin
        own_live = {TARGETS{1'b0}};
        own_thr  = {TARGETS{1'b0}};
      end else if (m_hit) begin
        own_live = mshr_tlive[m_sel*TARGETS+:TARGETS];
        own_thr  = mshr_tthr[m_sel*TARGETS+:TARGETS];
      end
      same_owner = 1'b0;
      if (p == 1 && tw_valid[0]) begin
        if (n_hit) same_owner = 1'b1;
        else if (c_hit && !tw_fb[0] && tw_midx[0+:MSHR_IDX_W] == cl_pick[MSHR_IDX_W-1:0]) same_owner = 1'b1;
        else if (f_hit && tw_fb[0] && tw_fidx[0+:FB_IDX_W] == f_sel) same_owner = 1'b1;
        else if (m_hit && !tw_fb[0] && tw_midx[0+:MSHR_IDX_W] == m_sel) same_owner = 1'b1;
      end
      if (same_owner) begin
        own_live[tw_slot[0+:TGT_IDX_W]] = 1'b1;
        own_thr[tw_slot[0+:TGT_IDX_W]]  = tw_data[0];
      end
      own_cnt = {TCNT_W{1'b0}};
      slot_found = 1'b0;
      slot_sel = {TGT_IDX_W{1'b0}};
      for (i = TARGETS - 1; i >= 0; i = i - 1) begin
        if (own_live[i] && own_thr[i] == thr) own_cnt = own_cnt + {{(TCNT_W - 1) {1'b0}}, 1'b1};
        if (!own_live[i]) begin
          slot_found = 1'b1;
          slot_sel   = i[TGT_IDX_W-1:0];
        end
      end

      use_fb[p] = f_hit;
      use_midx[p*MSHR_IDX_W+:MSHR_IDX_W] = m_sel;
      use_fidx[p*FB_IDX_W+:FB_IDX_W] = f_sel;

      if (req_valid_s3[p]) begin
        if (f_ready) begin
          kind[p] = LW_MK_DATA;
          hit_data[p] = 1'b1;
          hit_word[p] = line_bytes(fb_data[f_sel*512+:512], off);
          use_valid[p] = 1'b1;
        end else if (f_hit || m_hit || n_hit || c_hit) begin
          if (!req_alloc_s3[p]) kind[p] = LW_MK_NODATA;
          else if ((f_hit && fb_nodata[f_sel]) || !slot_found || own_cnt >= THREAD_SLOTS)
            kind[p] = LW_MK_REFUSED;
          else begin
            kind[p] = LW_MK_TARGET;
            use_valid[p] = !n_hit && !c_hit;
            tw_valid[p] = 1'b1;
            tw_fb[p] = f_hit;
            tw_fidx[p*FB_IDX_W+:FB_IDX_W] = f_sel;
            tw_midx[p*MSHR_IDX_W+:MSHR_IDX_W] = n_hit ? al_idx[0+:MSHR_IDX_W] :
                                                c_hit ? cl_pick[MSHR_IDX_W-1:0] : m_sel;
            tw_slot[p*TGT_IDX_W+:TGT_IDX_W] = slot_sel;
          end
        end else if (!req_alloc_s3[p]) begin
          kind[p] = LW_MK_NODATA;
        end else if (!(p == 0 && yield_p0) && take_ok && !store_off) begin
          pick = free_pick(avail, slot_hold);
          kind[p] = LW_MK_TARGET;
          al_valid[p] = 1'b1;
          al_idx[p*MSHR_IDX_W+:MSHR_IDX_W] = pick[MSHR_IDX_W-1:0];
          al_thread[p] = thr;
          al_pa[p*PA_W+:PA_W] = req_pa_s3[p*PA_W+:PA_W];
          avail[pick[MSHR_IDX_W-1:0]] = 1'b0;
          held_now[thr] = held_now[thr] + {{(CNT_W - 1) {1'b0}}, 1'b1};
          dem_now[thr] = dem_now[thr] + {{(CNT_W - 1) {1'b0}}, 1'b1};
          free_cnt = free_cnt - {{(CNT_W - 1) {1'b0}}, 1'b1};
          if (p == 0) new_line0 = line;
          tw_valid[p] = 1'b1;
          tw_fb[p] = 1'b0;
          tw_midx[p*MSHR_IDX_W+:MSHR_IDX_W] = pick[MSHR_IDX_W-1:0];
          tw_slot[p*TGT_IDX_W+:TGT_IDX_W] = {TGT_IDX_W{1'b0}};
        end else begin
          // A refusal for the store-miss hold alone does not open the window.
          kind[p] = LW_MK_REFUSED;
          if (!take_ok || (p == 0 && yield_p0)) pol_refused[thr] = pol_refused[thr] | (held_now[thr] < cap_eff);
          claim_refused[p] = 1'b1;
        end
      end
      tw_data[p*TGT_W+:TGT_W] = {
        req_signed_s3[p],
        req_size_s3[p*2+:2],
        off,
        req_rob_s3[p*ROB_W+:ROB_W],
        req_lq_idx_s3[p*LQ_IDX_W+:LQ_IDX_W],
        thr
      };
    end

    // store miss, then prefetch
    // A prefetch is never granted beside a store miss, so both share one line search and one pick.
    sm_req_ready = 1'b0;
    sm_al_valid = 1'b0;
    sm_al_idx = {MSHR_IDX_W{1'b0}};
    sm_refused = 2'b00;
    pf_req_grant = 1'b0;
    chk_line = sm_req_valid ? sm_req_line : pf_req_line;
    m_hit = line_held(chk_line, mshr_busy, mshr_line, fb_valid, fb_line);
    for (i = 0; i < 2; i = i + 1) begin
      if (al_valid[i] && al_pa[i*PA_W+6+:LINE_W] == chk_line) m_hit = 1'b1;
    end
    if (cl_go && cl_line == chk_line) m_hit = 1'b1;
    sm_held = m_hit;
    // An Upgrade may take a held slot. Its own way is shown there at once, and the entry file keeps
    // victims out of the buffer's set until the buffer frees.
    pick = free_pick(avail, slot_hold);
    // Only a policy refusal below the cap opens the fair-share window. A line in use or a missing
    // free slot does not.
    if (sm_req_valid && !m_hit) begin
      if (!can_take(
              dem_now[sm_req_thread],
              held_now[sm_req_thread],
              dem_now[!sm_req_thread],
              free_cnt,
              floor_eff,
              refused_recent[!sm_req_thread],
              1'b0
          )) begin
        sm_refused[sm_req_thread] = held_now[sm_req_thread] < cap_eff;
      end else if (!pick[MSHR_IDX_W]) begin
        sm_req_ready = 1'b1;
        sm_al_valid = 1'b1;
        sm_al_idx = pick[MSHR_IDX_W-1:0];
      end
    end

    pf_reserve = reserve(dem_now[0], floor_eff) + reserve(dem_now[1], floor_eff);
    if (pf_req_valid && !sm_req_valid && !cl_go && !m_hit && !pick[MSHR_IDX_W] &&
        free_cnt > pf_reserve && held_now[pf_req_thread] < cap_eff &&
        !refused_recent[!pf_req_thread] && !claim_valid[pf_req_thread] && !store_hold[pf_req_thread])
      pf_req_grant = 1'b1;

    // A claim and a prefetch share the allocation with no target, never in one cycle.
    la_valid = cl_go || pf_req_grant;
    la_idx = cl_go ? cl_pick[MSHR_IDX_W-1:0] : pick[MSHR_IDX_W-1:0];
    la_thread = cl_go ? cl_thr : pf_req_thread;
    la_line = cl_go ? cl_line : pf_req_line;
    la_pf = !cl_go;
  end

  integer t;
  integer q;

  // STORE-MISS HOLD UPDATE
  // A refusal starts the hold, and an allocation of the thread's store miss or its line found
  // held ends it.
  always @* begin
    for (t = 0; t < 2; t = t + 1) begin
      store_age_nx[t*5+:5] = store_hold[t] ? store_age[t*5+:5] - 5'd1 : 5'd0;
      if (sm_req_valid && sm_req_thread == t[0])
        store_age_nx[t*5+:5] = (sm_held || sm_req_ready) ? 5'd0 : STORE_HOLD;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_age <= 10'd0;
    else store_age <= store_age_nx;
  end

  // CLAIM UPDATE
  // The oldest of the refused loads and the standing claim keeps it. The claim ends at its
  // allocation or when its line is found held, the claimant drops it when it comes back with
  // any other answer, and a flush drops a claim it squashes.
  always @* begin
    for (t = 0; t < 2; t = t + 1) begin
      claim_rob_nx[t*ROB_W+:ROB_W] = claim_rob[t*ROB_W+:ROB_W];
      claim_line_nx[t*LINE_W+:LINE_W] = claim_line[t*LINE_W+:LINE_W];
      claim_age_nx[t*5+:5] = claim_valid[t] ? claim_age[t*5+:5] - 5'd1 : 5'd0;
      if (claim_held[t] || (cl_go && cl_thr == t[0])) claim_age_nx[t*5+:5] = 5'd0;
      for (q = 0; q < 2; q = q + 1) begin
        if (req_valid_s3[q] && req_thread_s3[q] == t[0] && !claim_refused[q] &&
            req_rob_s3[q*ROB_W+:ROB_W] == claim_rob[t*ROB_W+:ROB_W])
          claim_age_nx[t*5+:5] = 5'd0;
      end
      for (q = 0; q < 2; q = q + 1) begin
        if (req_valid_s3[q] && req_thread_s3[q] == t[0] && claim_refused[q] &&
            (claim_age_nx[t*5+:5] == 5'd0 ||
             !older(claim_rob_nx[t*ROB_W+:ROB_W], req_rob_s3[q*ROB_W+:ROB_W]))) begin
          claim_rob_nx[t*ROB_W+:ROB_W] = req_rob_s3[q*ROB_W+:ROB_W];
          claim_line_nx[t*LINE_W+:LINE_W] = req_pa_s3[q*PA_W+6+:LINE_W];
          claim_age_nx[t*5+:5] = CLAIM_HOLD;
        end
      end
      if (flush_valid && flush_thread == t[0] &&
          !older(claim_rob_nx[t*ROB_W+:ROB_W], flush_rob))
        claim_age_nx[t*5+:5] = 5'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_age  <= 10'd0;
      claim_last <= 1'b0;
    end else begin
      claim_age <= claim_age_nx;
      if (cl_go) claim_last <= cl_thr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_rob  <= {2 * ROB_W{1'b0}};
      claim_line <= {2 * LINE_W{1'b0}};
    end else begin
      claim_rob  <= claim_rob_nx;
      claim_line <= claim_line_nx;
    end
  end

  // S4 ANSWER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s4 <= 2'b00;
      rsp_kind_s4  <= 4'd0;
    end else begin
      rsp_valid_s4 <= req_valid_s3;
      rsp_kind_s4  <= {kind[1], kind[0]};
    end
  end

  always @(posedge clk) begin
    if (hit_data[0]) rsp_data_s4[0+:64] <= hit_word[0];
    if (hit_data[1]) rsp_data_s4[64+:64] <= hit_word[1];
  end

endmodule
