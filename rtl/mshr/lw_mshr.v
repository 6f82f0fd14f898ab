// MSHR file and fill buffers for load and store misses.
module lw_mshr #(
    parameter MSHRS        = 16,
    parameter TARGETS      = 8,
    parameter FILL_BUFFERS = 4,
    parameter WBB_ENTRIES  = 8,
    parameter LQ_IDX_W     = 5,
    parameter SQ_IDX_W     = 5,
    parameter CSB_IDX_W    = 4,
    parameter MSHR_IDX_W   = 4,
    parameter ROB_W        = 8,
    parameter PA_W         = 44,
    parameter SET_W        = 6,
    parameter TAG_W        = 32,
    parameter LINE_W       = 38,
    parameter SRC_W        = 4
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
    output wire [           1:0] rsp_valid_s4,
    output wire [           3:0] rsp_kind_s4,
    output wire [         127:0] rsp_data_s4,

    // STORE MISSES
    input  wire                 sm_req_valid,
    input  wire                 sm_req_thread,
    input  wire [CSB_IDX_W-1:0] sm_req_idx,
    input  wire [   LINE_W-1:0] sm_req_line,
    input  wire                 sm_req_upgrade,
    input  wire [          2:0] sm_req_way,
    output wire                 sm_req_ready,
    output wire                 sm_fill_valid,
    output wire [CSB_IDX_W-1:0] sm_fill_idx,
    output wire [          2:0] sm_fill_way,
    input  wire                 sm_done_valid,
    input  wire [CSB_IDX_W-1:0] sm_done_idx,
    input  wire [   LINE_W-1:0] line_chk_line,
    output reg                  line_chk_busy,

    // PREFETCH REQUESTS AND TRAINING
    input  wire              pf_req_valid,
    input  wire              pf_req_thread,
    input  wire [LINE_W-1:0] pf_req_line,
    output wire              pf_req_grant,
    output wire [       1:0] pf_sent,
    output reg  [       1:0] trn_valid_s3,
    output reg  [       1:0] trn_useful_s3,

    // VICTIM CHOICE
    output wire                          vic_req_valid,
    output wire [        MSHR_IDX_W-1:0] vic_req_mshr,
    output wire                          vic_req_thread,
    output wire [             SET_W-1:0] vic_req_set,
    input  wire                          vic_gnt,
    input  wire [                   2:0] vic_way,
    input  wire                          vic_settled_valid,
    input  wire [        MSHR_IDX_W-1:0] vic_settled_mshr,
    output wire [             MSHRS-1:0] rsv_valid,
    output wire [       MSHRS*SET_W-1:0] rsv_set,
    output wire [           MSHRS*3-1:0] rsv_way,
    input  wire [       WBB_ENTRIES-1:0] wbb_valid,
    input  wire [WBB_ENTRIES*LINE_W-1:0] wbb_line,

    // ACQUIRE, GRANT AND GRANTACK
    output wire             acq_valid,
    output wire [      1:0] acq_op,
    output wire [ PA_W-1:0] acq_addr,
    output wire [SRC_W-1:0] acq_source,
    input  wire             acq_ready,
    input  wire             gnt_valid,
    input  wire [      1:0] gnt_op,
    input  wire [      1:0] gnt_param,
    input  wire [SRC_W-1:0] gnt_source,
    input  wire             gnt_beat,
    input  wire [    255:0] gnt_data,
    output wire             gnt_ready,
    output wire             gack_valid,
    output wire [ PA_W-1:0] gack_addr,
    output wire [SRC_W-1:0] gack_source,
    input  wire             gack_ready,

    // INSTALL
    output wire             inst_valid,
    output wire [SET_W-1:0] inst_set,
    output wire [      2:0] inst_way,
    output wire [TAG_W-1:0] inst_tag,
    output wire [      1:0] inst_state,
    output wire             inst_pf,
    output reg  [       1:0] pfm_fb_valid,
    output reg  [2*SET_W-1:0] pfm_fb_set,
    output reg  [       5:0] pfm_fb_way,
    output wire             touch_valid,
    output wire [SET_W-1:0] touch_set,
    output wire [      2:0] touch_way,
    output wire             bg_req,
    output wire             bg_write,
    output wire             bg_thread,
    output wire [      7:0] bg_mask,
    output wire [SET_W-1:0] bg_set,
    output wire [      2:0] bg_way,
    output wire [    511:0] bg_wdata,
    input  wire [      7:0] bg_gnt,

    // LATE ANSWERS
    output wire                late_valid,
    output wire                late_kind,
    output wire                late_thread,
    output wire [   ROB_W-1:0] late_rob,
    output wire [LQ_IDX_W-1:0] late_lq_idx,
    output wire [SQ_IDX_W-1:0] late_sq_idx,
    output wire [        63:0] late_data,
    input  wire                late_hold,  // port taken by an atomic answer next cycle

    // FLUSH, CONFIGURATION AND STATUS
    input  wire                        flush_valid,
    input  wire                        flush_thread,
    input  wire [           ROB_W-1:0] flush_rob,
    input  wire [                 3:0] mshr_floor,
    output wire [2*(MSHR_IDX_W+1)-1:0] occ,
    output wire                        err
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FB_IDX_W = (FILL_BUFFERS > 1) ? $clog2(FILL_BUFFERS) : 1;
  localparam TGT_IDX_W = (TARGETS > 1) ? $clog2(TARGETS) : 1;
  localparam TGT_W = 1 + LQ_IDX_W + ROB_W + 6 + 2 + 1;

  // SHARED VIEW
  wire [               MSHRS-1:0] mshr_valid;
  wire [               MSHRS-1:0] mshr_free;
  wire [               MSHRS-1:0] mshr_open;
  wire [        MSHRS*LINE_W-1:0] mshr_line;
  wire [       MSHRS*TARGETS-1:0] mshr_tlive;
  wire [       MSHRS*TARGETS-1:0] mshr_tthr;
  wire [    2*(MSHR_IDX_W+1)-1:0] held;
  wire [    2*(MSHR_IDX_W+1)-1:0] dem;
  wire [               MSHRS-1:0] mshr_pf;
  wire [               MSHRS-1:0] mshr_thread;
  wire [        FILL_BUFFERS-1:0] fb_valid;
  wire [ FILL_BUFFERS*LINE_W-1:0] fb_line;
  wire [      2*FILL_BUFFERS-1:0] fb_present;
  wire [        FILL_BUFFERS-1:0] fb_nodata;
  wire [    FILL_BUFFERS*512-1:0] fb_data;
  wire [FILL_BUFFERS*TARGETS-1:0] fb_tlive;
  wire [FILL_BUFFERS*TARGETS-1:0] fb_tthr;
  wire                            fb_free_any;
  wire [            FB_IDX_W-1:0] fb_free_idx;
  wire [               MSHRS-1:0] slot_hold;
  wire [               MSHRS-1:0] slot_busy;
  wire [         MSHRS*SET_W-1:0] slot_set;
  wire [        FILL_BUFFERS-1:0] fb_unshown;
  wire [             MSHRS*3-1:0] slot_way;

  // TARGET WRITES AND NEW MSHRS
  wire [                     1:0] tw_valid;
  wire [                     1:0] tw_fb;
  wire [        2*MSHR_IDX_W-1:0] tw_midx;
  wire [          2*FB_IDX_W-1:0] tw_fidx;
  wire [         2*TGT_IDX_W-1:0] tw_slot;
  wire [             2*TGT_W-1:0] tw_data;
  wire [                     1:0] al_valid;
  wire [        2*MSHR_IDX_W-1:0] al_idx;
  wire [                     1:0] al_thread;
  wire [              2*PA_W-1:0] al_pa;
  wire                            sm_al_valid;
  wire [          MSHR_IDX_W-1:0] sm_al_idx;
  wire                            la_valid;
  wire [          MSHR_IDX_W-1:0] la_idx;
  wire                            la_thread;
  wire [              LINE_W-1:0] la_line;
  wire                            la_pf;
  wire                            fr_valid;
  wire                            fr_thread;
  wire                            fr_pf;
  wire [                     1:0] use_valid;
  wire [                     1:0] use_fb;
  wire [        2*MSHR_IDX_W-1:0] use_midx;
  wire [          2*FB_IDX_W-1:0] use_fidx;
  wire [            FB_IDX_W-1:0] inst_fb;
  wire [        FILL_BUFFERS-1:0] fb_installed;
  wire [      FILL_BUFFERS*3-1:0] fb_way;

  // HAND-OVER
  wire                            mv_valid;
  wire [            FB_IDX_W-1:0] mv_fb;
  wire [          MSHR_IDX_W-1:0] mv_src;
  wire [              LINE_W-1:0] mv_line;
  wire [                     2:0] mv_way;
  wire                            mv_thread;
  wire [                     1:0] mv_state;
  wire                            mv_nodata;
  wire                            mv_st_valid;
  wire [           CSB_IDX_W-1:0] mv_st_idx;
  wire [             TARGETS-1:0] mv_tlive;
  wire [       TARGETS*TGT_W-1:0] mv_tdata;
  wire                            bw_valid;
  wire [            FB_IDX_W-1:0] bw_fb;
  wire                            entry_err;
  wire                            fb_err;

  lw_mshr_alloc #(
      .MSHRS       (MSHRS),
      .TARGETS     (TARGETS),
      .FILL_BUFFERS(FILL_BUFFERS),
      .LQ_IDX_W    (LQ_IDX_W),
      .ROB_W       (ROB_W),
      .PA_W        (PA_W),
      .LINE_W      (LINE_W),
      .MSHR_IDX_W  (MSHR_IDX_W),
      .FB_IDX_W    (FB_IDX_W),
      .TGT_IDX_W   (TGT_IDX_W),
      .TGT_W       (TGT_W)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid_s3 (req_valid_s3),
      .req_alloc_s3 (req_alloc_s3),
      .req_thread_s3(req_thread_s3),
      .req_lq_idx_s3(req_lq_idx_s3),
      .req_rob_s3   (req_rob_s3),
      .req_pa_s3    (req_pa_s3),
      .req_size_s3  (req_size_s3),
      .req_signed_s3(req_signed_s3),
      .rsp_valid_s4 (rsp_valid_s4),
      .rsp_kind_s4  (rsp_kind_s4),
      .rsp_data_s4  (rsp_data_s4),
      .sm_req_valid (sm_req_valid),
      .sm_req_thread(sm_req_thread),
      .sm_req_line  (sm_req_line),
      .sm_req_ready (sm_req_ready),
      .pf_req_valid (pf_req_valid),
      .pf_req_thread(pf_req_thread),
      .pf_req_line  (pf_req_line),
      .pf_req_grant (pf_req_grant),
      .flush_valid  (flush_valid),
      .flush_thread (flush_thread),
      .flush_rob    (flush_rob),
      .mshr_floor   (mshr_floor),
      .held         (held),
      .dem          (dem),
      .fr_valid     (fr_valid),
      .fr_thread    (fr_thread),
      .fr_pf        (fr_pf),
      .mshr_free    (mshr_free),
      .mshr_open    (mshr_open),
      .mshr_busy    (mshr_valid),
      .mshr_line    (mshr_line),
      .mshr_tlive   (mshr_tlive),
      .mshr_tthr    (mshr_tthr),
      .slot_hold    (slot_hold),
      .fb_valid     (fb_valid),
      .fb_line      (fb_line),
      .fb_present   (fb_present),
      .fb_nodata    (fb_nodata),
      .fb_data      (fb_data),
      .fb_tlive     (fb_tlive),
      .fb_tthr      (fb_tthr),
      .tw_valid     (tw_valid),
      .tw_fb        (tw_fb),
      .tw_midx      (tw_midx),
      .tw_fidx      (tw_fidx),
      .tw_slot      (tw_slot),
      .tw_data      (tw_data),
      .al_valid     (al_valid),
      .al_idx       (al_idx),
      .al_thread    (al_thread),
      .al_pa        (al_pa),
      .sm_al_valid  (sm_al_valid),
      .sm_al_idx    (sm_al_idx),
      .la_valid     (la_valid),
      .la_idx       (la_idx),
      .la_thread    (la_thread),
      .la_line      (la_line),
      .la_pf        (la_pf),
      .use_valid    (use_valid),
      .use_fb       (use_fb),
      .use_midx     (use_midx),
      .use_fidx     (use_fidx)
  );

  // REDIRECT TO THE BUFFER TAKING THE LINE
  // A merge into an MSHR whose first beat arrives this cycle goes straight to its new fill buffer.
  // The MSHR's own write is not held back by the grant, which arrives late from the L2. The
  // MSHR leaves the open set in that cycle, so nothing reads its targets again before they are
  // cleared at its next allocation.
  reg     [           1:0] twm_valid;
  reg     [           1:0] twf_valid;
  reg     [2*FB_IDX_W-1:0] twf_idx;
  integer                  p;
  always @* begin
    for (p = 0; p < 2; p = p + 1) begin
      twm_valid[p] = tw_valid[p] && !tw_fb[p];
      twf_valid[p] = tw_valid[p] && (tw_fb[p] || (mv_valid && mv_src == tw_midx[p*MSHR_IDX_W+:MSHR_IDX_W]));
      twf_idx[p*FB_IDX_W+:FB_IDX_W] = tw_fb[p] ? tw_fidx[p*FB_IDX_W+:FB_IDX_W] : mv_fb;
    end
  end

  lw_mshr_entry #(
      .MSHRS       (MSHRS),
      .TARGETS     (TARGETS),
      .FILL_BUFFERS(FILL_BUFFERS),
      .WBB_ENTRIES (WBB_ENTRIES),
      .CSB_IDX_W   (CSB_IDX_W),
      .ROB_W       (ROB_W),
      .PA_W        (PA_W),
      .SET_W       (SET_W),
      .LINE_W      (LINE_W),
      .SRC_W       (SRC_W),
      .MSHR_IDX_W  (MSHR_IDX_W),
      .FB_IDX_W    (FB_IDX_W),
      .TGT_IDX_W   (TGT_IDX_W),
      .TGT_W       (TGT_W)
  ) u_entry (
      .clk              (clk),
      .rst_n            (rst_n),
      .al_valid         (al_valid),
      .al_idx           (al_idx),
      .al_thread        (al_thread),
      .al_pa            (al_pa),
      .sm_al_valid      (sm_al_valid),
      .sm_al_idx        (sm_al_idx),
      .sm_req_thread    (sm_req_thread),
      .sm_req_idx       (sm_req_idx),
      .sm_req_line      (sm_req_line),
      .sm_req_upgrade   (sm_req_upgrade),
      .sm_req_way       (sm_req_way),
      .la_valid         (la_valid),
      .la_idx           (la_idx),
      .la_thread        (la_thread),
      .la_line          (la_line),
      .la_pf            (la_pf),
      .tw_valid         (twm_valid),
      .tw_midx          (tw_midx),
      .tw_slot          (tw_slot),
      .tw_data          (tw_data),
      .flush_valid      (flush_valid),
      .flush_thread     (flush_thread),
      .flush_rob        (flush_rob),
      .mshr_valid       (mshr_valid),
      .mshr_free        (mshr_free),
      .mshr_open        (mshr_open),
      .mshr_line        (mshr_line),
      .mshr_tlive       (mshr_tlive),
      .mshr_tthr        (mshr_tthr),
      .mshr_pf          (mshr_pf),
      .mshr_thread      (mshr_thread),
      .held             (held),
      .dem              (dem),
      .fr_valid         (fr_valid),
      .fr_thread        (fr_thread),
      .fr_pf            (fr_pf),
      .vic_req_valid    (vic_req_valid),
      .vic_req_mshr     (vic_req_mshr),
      .vic_req_thread   (vic_req_thread),
      .vic_req_set      (vic_req_set),
      .vic_gnt          (vic_gnt),
      .vic_way          (vic_way),
      .vic_settled_valid(vic_settled_valid),
      .vic_settled_mshr (vic_settled_mshr),
      .slot_hold        (slot_hold),
      .slot_busy        (slot_busy),
      .slot_set         (slot_set),
      .slot_way         (slot_way),
      .fb_unshown       (fb_unshown),
      .fb_line          (fb_line),
      .rsv_valid        (rsv_valid),
      .rsv_set          (rsv_set),
      .rsv_way          (rsv_way),
      .wbb_valid        (wbb_valid),
      .wbb_line         (wbb_line),
      .acq_valid        (acq_valid),
      .acq_op           (acq_op),
      .acq_addr         (acq_addr),
      .acq_source       (acq_source),
      .acq_ready        (acq_ready),
      .gnt_valid        (gnt_valid),
      .gnt_op           (gnt_op),
      .gnt_param        (gnt_param),
      .gnt_source       (gnt_source),
      .gnt_ready        (gnt_ready),
      .fb_free_any      (fb_free_any),
      .fb_free_idx      (fb_free_idx),
      .mv_valid         (mv_valid),
      .mv_fb            (mv_fb),
      .mv_src           (mv_src),
      .mv_line          (mv_line),
      .mv_way           (mv_way),
      .mv_thread        (mv_thread),
      .mv_state         (mv_state),
      .mv_nodata        (mv_nodata),
      .mv_st_valid      (mv_st_valid),
      .mv_st_idx        (mv_st_idx),
      .mv_tlive         (mv_tlive),
      .mv_tdata         (mv_tdata),
      .bw_valid         (bw_valid),
      .bw_fb            (bw_fb),
      .err              (entry_err)
  );

  lw_fill_buffer #(
      .MSHRS       (MSHRS),
      .TARGETS     (TARGETS),
      .FILL_BUFFERS(FILL_BUFFERS),
      .LQ_IDX_W    (LQ_IDX_W),
      .SQ_IDX_W    (SQ_IDX_W),
      .CSB_IDX_W   (CSB_IDX_W),
      .ROB_W       (ROB_W),
      .PA_W        (PA_W),
      .SET_W       (SET_W),
      .TAG_W       (TAG_W),
      .LINE_W      (LINE_W),
      .SRC_W       (SRC_W),
      .MSHR_IDX_W  (MSHR_IDX_W),
      .FB_IDX_W    (FB_IDX_W),
      .TGT_IDX_W   (TGT_IDX_W),
      .TGT_W       (TGT_W)
  ) u_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .mv_valid     (mv_valid),
      .mv_fb        (mv_fb),
      .mv_src       (mv_src),
      .mv_line      (mv_line),
      .mv_way       (mv_way),
      .mv_thread    (mv_thread),
      .mv_state     (mv_state),
      .mv_nodata    (mv_nodata),
      .mv_st_valid  (mv_st_valid),
      .mv_st_idx    (mv_st_idx),
      .mv_tlive     (mv_tlive),
      .mv_tdata     (mv_tdata),
      .bw_valid     (bw_valid),
      .bw_fb        (bw_fb),
      .gnt_beat     (gnt_beat),
      .gnt_data     (gnt_data),
      .tw_valid     (twf_valid),
      .tw_fidx      (twf_idx),
      .tw_slot      (tw_slot),
      .tw_data      (tw_data),
      .flush_valid  (flush_valid),
      .flush_thread (flush_thread),
      .flush_rob    (flush_rob),
      .fb_valid     (fb_valid),
      .fb_line      (fb_line),
      .fb_present   (fb_present),
      .fb_nodata    (fb_nodata),
      .fb_data      (fb_data),
      .fb_tlive     (fb_tlive),
      .fb_tthr      (fb_tthr),
      .fb_free_any  (fb_free_any),
      .fb_free_idx  (fb_free_idx),
      .slot_hold    (slot_hold),
      .slot_busy    (slot_busy),
      .slot_set     (slot_set),
      .slot_way     (slot_way),
      .fb_unshown   (fb_unshown),
      .bg_req       (bg_req),
      .bg_write     (bg_write),
      .bg_thread    (bg_thread),
      .bg_mask      (bg_mask),
      .bg_set       (bg_set),
      .bg_way       (bg_way),
      .bg_wdata     (bg_wdata),
      .bg_gnt       (bg_gnt),
      .inst_valid   (inst_valid),
      .inst_set     (inst_set),
      .inst_way     (inst_way),
      .inst_tag     (inst_tag),
      .inst_state   (inst_state),
      .inst_fb      (inst_fb),
      .fb_installed (fb_installed),
      .fb_way       (fb_way),
      .touch_valid  (touch_valid),
      .touch_set    (touch_set),
      .touch_way    (touch_way),
      .late_valid   (late_valid),
      .late_kind    (late_kind),
      .late_thread  (late_thread),
      .late_rob     (late_rob),
      .late_lq_idx  (late_lq_idx),
      .late_sq_idx  (late_sq_idx),
      .late_data    (late_data),
      .late_hold    (late_hold),
      .sm_fill_valid(sm_fill_valid),
      .sm_fill_idx  (sm_fill_idx),
      .sm_fill_way  (sm_fill_way),
      .sm_done_valid(sm_done_valid),
      .sm_done_idx  (sm_done_idx),
      .gack_valid   (gack_valid),
      .gack_addr    (gack_addr),
      .gack_source  (gack_source),
      .gack_ready   (gack_ready),
      .err          (fb_err)
  );

  // LINE CHECK FOR THE DRAIN
  integer i;
  always @* begin
    line_chk_busy = 1'b0;
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (mshr_valid[i] && mshr_line[i*LINE_W+:LINE_W] == line_chk_line) line_chk_busy = 1'b1;
    end
    for (i = 0; i < FILL_BUFFERS; i = i + 1) begin
      if (fb_valid[i] && fb_line[i*LINE_W+:LINE_W] == line_chk_line) line_chk_busy = 1'b1;
    end
  end

  // FIRST USE OF A PREFETCHED LINE
  // The used mark follows the line into its fill buffer and is set there by the install, from
  // which point the array's prefetched mark stands for it. A buffer read after the install is
  // therefore passed to the array as a use of the installed way, which clears the mark and
  // trains there if the mark was still set.
  reg     [       MSHRS-1:0] mshr_used;
  reg     [FILL_BUFFERS-1:0] fb_pf;
  reg     [FILL_BUFFERS-1:0] fb_used;
  reg     [             1:0] use_first;
  reg     [       MSHRS-1:0] use_mshr_now;
  reg     [FILL_BUFFERS-1:0] use_fb_now;
  integer                    u;
  always @* begin
    for (u = 0; u < 2; u = u + 1) begin
      if (use_fb[u])
        use_first[u] = fb_pf[use_fidx[u*FB_IDX_W+:FB_IDX_W]] && !fb_used[use_fidx[u*FB_IDX_W+:FB_IDX_W]];
      else
        use_first[u] = mshr_pf[use_midx[u*MSHR_IDX_W+:MSHR_IDX_W]] &&
                       !mshr_used[use_midx[u*MSHR_IDX_W+:MSHR_IDX_W]];
      use_first[u] = use_first[u] && use_valid[u];
    end
    if (use_first[0] && use_first[1] && use_fb[0] == use_fb[1] &&
        (use_fb[0] ? use_fidx[0+:FB_IDX_W] == use_fidx[FB_IDX_W+:FB_IDX_W] :
                     use_midx[0+:MSHR_IDX_W] == use_midx[MSHR_IDX_W+:MSHR_IDX_W]))
      use_first[1] = 1'b0;
    trn_useful_s3 = use_first;
    trn_valid_s3  = use_first | al_valid;

    for (u = 0; u < 2; u = u + 1) begin
      pfm_fb_valid[u] = use_valid[u] && use_fb[u] && fb_pf[use_fidx[u*FB_IDX_W+:FB_IDX_W]] &&
                        fb_installed[use_fidx[u*FB_IDX_W+:FB_IDX_W]];
      pfm_fb_set[u*SET_W+:SET_W] = fb_line[use_fidx[u*FB_IDX_W+:FB_IDX_W]*LINE_W+:SET_W];
      pfm_fb_way[u*3+:3] = fb_way[use_fidx[u*FB_IDX_W+:FB_IDX_W]*3+:3];
    end

    use_mshr_now = {MSHRS{1'b0}};
    use_fb_now   = {FILL_BUFFERS{1'b0}};
    for (u = 0; u < 2; u = u + 1) begin
      if (use_valid[u] && use_fb[u]) use_fb_now[use_fidx[u*FB_IDX_W+:FB_IDX_W]] = 1'b1;
      if (use_valid[u] && !use_fb[u]) use_mshr_now[use_midx[u*MSHR_IDX_W+:MSHR_IDX_W]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_used <= {MSHRS{1'b0}};
      fb_pf     <= {FILL_BUFFERS{1'b0}};
      fb_used   <= {FILL_BUFFERS{1'b0}};
    end else begin
      mshr_used <= mshr_used | use_mshr_now;
      for (u = 0; u < 2; u = u + 1) begin
        if (al_valid[u]) mshr_used[al_idx[u*MSHR_IDX_W+:MSHR_IDX_W]] <= 1'b0;
      end
      if (sm_al_valid) mshr_used[sm_al_idx] <= 1'b0;
      if (la_valid) mshr_used[la_idx] <= 1'b0;

      fb_used <= fb_used | use_fb_now;
      if (inst_valid) fb_used[inst_fb] <= 1'b1;
      if (mv_valid) begin
        fb_pf[mv_fb]   <= mshr_pf[mv_src];
        fb_used[mv_fb] <= mshr_used[mv_src] || use_mshr_now[mv_src];
      end
    end
  end

  assign inst_pf = fb_pf[inst_fb] && !fb_used[inst_fb] && !use_fb_now[inst_fb];

  // PREFETCH ACQUIRE TAKEN
  wire [MSHR_IDX_W-1:0] acq_mshr = acq_source[MSHR_IDX_W-1:0];
  wire                  acq_pf_taken = acq_valid && acq_ready && mshr_pf[acq_mshr];
  assign pf_sent = {acq_pf_taken && mshr_thread[acq_mshr], acq_pf_taken && !mshr_thread[acq_mshr]};

  assign occ = held;
  assign err = entry_err || fb_err;

endmodule
