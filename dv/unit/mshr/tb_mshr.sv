`timescale 1ns / 1ps

module tb_mshr;

  parameter int MSHRS = 16;
  parameter int TARGETS = 8;
  parameter string NAME = "tb_mshr";

  localparam int FILL_BUFFERS = 4;
  localparam int WBB_ENTRIES = 8;
  localparam int LQ_IDX_W = 5;
  localparam int SQ_IDX_W = 5;
  localparam int CSB_IDX_W = 4;
  localparam int MSHR_IDX_W = $clog2(MSHRS);
  localparam int ROB_W = 8;
  localparam int PA_W = 44;
  localparam int SET_W = 6;
  localparam int TAG_W = PA_W - 6 - SET_W;
  localparam int LINE_W = PA_W - 6;
  localparam int SRC_W = (MSHR_IDX_W > 3) ? MSHR_IDX_W : 3;
  localparam int CNT_W = MSHR_IDX_W + 1;
  localparam int LQ_PER_THR = 1 << LQ_IDX_W;
  localparam int WATCHDOG = 400000;
  localparam int DRAIN_LIMIT = 20000;

  localparam logic [1:0] MK_DATA = 2'd0;
  localparam logic [1:0] MK_TARGET = 2'd1;
  localparam logic [1:0] MK_REFUSED = 2'd2;
  localparam logic [1:0] MK_NODATA = 2'd3;
  localparam logic [1:0] ST_S = 2'd1;
  localparam logic [1:0] ST_E = 2'd2;
  localparam logic [1:0] ST_M = 2'd3;
  localparam logic [1:0] ACQ_GETS = 2'd0;
  localparam logic [1:0] ACQ_GETM = 2'd1;
  localparam logic [1:0] ACQ_UPGRADE = 2'd2;
  localparam logic [1:0] GNT_DATA = 2'd0;
  localparam logic [1:0] GNT_GRANT = 2'd1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [                   1:0] req_valid_s3;
  logic [                   1:0] req_alloc_s3;
  logic [                   1:0] req_thread_s3;
  logic [        2*LQ_IDX_W-1:0] req_lq_idx_s3;
  logic [           2*ROB_W-1:0] req_rob_s3;
  logic [            2*PA_W-1:0] req_pa_s3;
  logic [                   3:0] req_size_s3;
  logic [                   1:0] req_signed_s3;
  logic [                   1:0] rsp_valid_s4;
  logic [                   3:0] rsp_kind_s4;
  logic [                 127:0] rsp_data_s4;
  logic                          sm_req_valid;
  logic                          sm_req_thread;
  logic [         CSB_IDX_W-1:0] sm_req_idx;
  logic [            LINE_W-1:0] sm_req_line;
  logic                          sm_req_upgrade;
  logic [                   2:0] sm_req_way;
  logic                          sm_req_ready;
  logic                          sm_fill_valid;
  logic [         CSB_IDX_W-1:0] sm_fill_idx;
  logic [                   2:0] sm_fill_way;
  logic                          sm_done_valid;
  logic [         CSB_IDX_W-1:0] sm_done_idx;
  logic [            LINE_W-1:0] line_chk_line;
  logic                          line_chk_busy;
  logic                          pf_req_valid;
  logic                          pf_req_thread;
  logic [            LINE_W-1:0] pf_req_line;
  logic                          pf_req_grant;
  logic [                   1:0] pf_sent;
  logic [                   1:0] trn_valid_s3;
  logic [                   1:0] trn_useful_s3;
  logic                          inst_pf;
  logic                          vic_req_valid;
  logic [        MSHR_IDX_W-1:0] vic_req_mshr;
  logic                          vic_req_thread;
  logic [             SET_W-1:0] vic_req_set;
  logic                          vic_gnt;
  logic [                   2:0] vic_way;
  logic                          vic_settled_valid;
  logic [        MSHR_IDX_W-1:0] vic_settled_mshr;
  logic [             MSHRS-1:0] rsv_valid;
  logic [       MSHRS*SET_W-1:0] rsv_set;
  logic [           MSHRS*3-1:0] rsv_way;
  logic [       WBB_ENTRIES-1:0] wbb_valid;
  logic [WBB_ENTRIES*LINE_W-1:0] wbb_line;
  logic                          acq_valid;
  logic [                   1:0] acq_op;
  logic [              PA_W-1:0] acq_addr;
  logic [             SRC_W-1:0] acq_source;
  logic                          acq_ready;
  logic                          gnt_valid;
  logic [                   1:0] gnt_op;
  logic [                   1:0] gnt_param;
  logic [             SRC_W-1:0] gnt_source;
  logic                          gnt_beat;
  logic [                 255:0] gnt_data;
  logic                          gnt_ready;
  logic                          gack_valid;
  logic [              PA_W-1:0] gack_addr;
  logic [             SRC_W-1:0] gack_source;
  logic                          gack_ready;
  logic                          inst_valid;
  logic [             SET_W-1:0] inst_set;
  logic [                   2:0] inst_way;
  logic [             TAG_W-1:0] inst_tag;
  logic [                   1:0] inst_state;
  logic                          touch_valid;
  logic [             SET_W-1:0] touch_set;
  logic [                   2:0] touch_way;
  logic                          bg_req;
  logic                          bg_write;
  logic                          bg_thread;
  logic [                   7:0] bg_mask;
  logic [             SET_W-1:0] bg_set;
  logic [                   2:0] bg_way;
  logic [                 511:0] bg_wdata;
  logic [                   7:0] bg_gnt;
  logic                          late_valid;
  logic                          late_kind;
  logic                          late_thread;
  logic [             ROB_W-1:0] late_rob;
  logic [          LQ_IDX_W-1:0] late_lq_idx;
  logic [          SQ_IDX_W-1:0] late_sq_idx;
  logic [                  63:0] late_data;
  logic                          flush_valid;
  logic                          flush_thread;
  logic [             ROB_W-1:0] flush_rob;
  logic [                   3:0] mshr_floor;
  logic [           2*CNT_W-1:0] occ;
  logic                          err;

  lw_mshr #(
      .MSHRS       (MSHRS),
      .TARGETS     (TARGETS),
      .FILL_BUFFERS(FILL_BUFFERS),
      .WBB_ENTRIES (WBB_ENTRIES),
      .LQ_IDX_W    (LQ_IDX_W),
      .SQ_IDX_W    (SQ_IDX_W),
      .CSB_IDX_W   (CSB_IDX_W),
      .MSHR_IDX_W  (MSHR_IDX_W),
      .ROB_W       (ROB_W),
      .PA_W        (PA_W),
      .SET_W       (SET_W),
      .TAG_W       (TAG_W),
      .LINE_W      (LINE_W),
      .SRC_W       (SRC_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid_s3     (req_valid_s3),
      .req_alloc_s3     (req_alloc_s3),
      .req_thread_s3    (req_thread_s3),
      .req_lq_idx_s3    (req_lq_idx_s3),
      .req_rob_s3       (req_rob_s3),
      .req_pa_s3        (req_pa_s3),
      .req_size_s3      (req_size_s3),
      .req_signed_s3    (req_signed_s3),
      .rsp_valid_s4     (rsp_valid_s4),
      .rsp_kind_s4      (rsp_kind_s4),
      .rsp_data_s4      (rsp_data_s4),
      .sm_req_valid     (sm_req_valid),
      .sm_req_thread    (sm_req_thread),
      .sm_req_idx       (sm_req_idx),
      .sm_req_line      (sm_req_line),
      .sm_req_upgrade   (sm_req_upgrade),
      .sm_req_way       (sm_req_way),
      .sm_req_ready     (sm_req_ready),
      .sm_fill_valid    (sm_fill_valid),
      .sm_fill_idx      (sm_fill_idx),
      .sm_fill_way      (sm_fill_way),
      .sm_done_valid    (sm_done_valid),
      .sm_done_idx      (sm_done_idx),
      .line_chk_line    (line_chk_line),
      .line_chk_busy    (line_chk_busy),
      .pf_req_valid     (pf_req_valid),
      .pf_req_thread    (pf_req_thread),
      .pf_req_line      (pf_req_line),
      .pf_req_grant     (pf_req_grant),
      .pf_sent          (pf_sent),
      .trn_valid_s3     (trn_valid_s3),
      .trn_useful_s3    (trn_useful_s3),
      .vic_req_valid    (vic_req_valid),
      .vic_req_mshr     (vic_req_mshr),
      .vic_req_thread   (vic_req_thread),
      .vic_req_set      (vic_req_set),
      .vic_gnt          (vic_gnt),
      .vic_way          (vic_way),
      .vic_settled_valid(vic_settled_valid),
      .vic_settled_mshr (vic_settled_mshr),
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
      .gnt_beat         (gnt_beat),
      .gnt_data         (gnt_data),
      .gnt_ready        (gnt_ready),
      .gack_valid       (gack_valid),
      .gack_addr        (gack_addr),
      .gack_source      (gack_source),
      .gack_ready       (gack_ready),
      .inst_valid       (inst_valid),
      .inst_set         (inst_set),
      .inst_way         (inst_way),
      .inst_tag         (inst_tag),
      .inst_state       (inst_state),
      .inst_pf          (inst_pf),
      .touch_valid      (touch_valid),
      .touch_set        (touch_set),
      .touch_way        (touch_way),
      .bg_req           (bg_req),
      .bg_write         (bg_write),
      .bg_thread        (bg_thread),
      .bg_mask          (bg_mask),
      .bg_set           (bg_set),
      .bg_way           (bg_way),
      .bg_wdata         (bg_wdata),
      .bg_gnt           (bg_gnt),
      .late_valid       (late_valid),
      .late_kind        (late_kind),
      .late_thread      (late_thread),
      .late_rob         (late_rob),
      .late_lq_idx      (late_lq_idx),
      .late_sq_idx      (late_sq_idx),
      .late_data        (late_data),
      .late_hold        (1'b0),
      .flush_valid      (flush_valid),
      .flush_thread     (flush_thread),
      .flush_rob        (flush_rob),
      .mshr_floor       (mshr_floor),
      .occ              (occ),
      .err              (err)
  );

  longint             cycle;
  longint             chk_line;
  bit                 dflush;
  bit                 dflush_thread;
  logic   [ROB_W-1:0] dflush_rob;
  bit                 bad_grant;
  int                 bad_source = MSHRS - 1;

  // MEMORY IMAGE
  function automatic logic [7:0] mem_byte(longint unsigned addr);
    longint unsigned x;
    x = addr ^ (addr >> 13) ^ 64'h5bd1e995;
    x = x * 64'h2545F4914F6CDD1D;
    return x[47:40];
  endfunction

  function automatic logic [511:0] line_image(longint unsigned line);
    logic [511:0] d;
    for (int b = 0; b < 64; b++) d[b*8+:8] = mem_byte((line << 6) + longint'(b));
    return d;
  endfunction

  function automatic logic [63:0] load_value(longint unsigned pa, int size, bit sign);
    logic [63:0] v;
    int n;
    n = 1 << size;
    v = '0;
    for (int b = 0; b < n; b++) v[b*8+:8] = mem_byte(pa + longint'(b));
    if (sign && v[n*8-1]) for (int b = n * 8; b < 64; b++) v[b] = 1'b1;
    return v;
  endfunction

  function automatic bit rob_flushed(logic [ROB_W-1:0] rob, logic [ROB_W-1:0] from);
    if (rob[ROB_W-1] == from[ROB_W-1]) return rob[ROB_W-2:0] >= from[ROB_W-2:0];
    return rob[ROB_W-2:0] < from[ROB_W-2:0];
  endfunction

  function automatic void fail(string msg);
    $fatal(1, "tb_mshr: cycle %0d: %s", cycle, msg);
  endfunction

  // REFERENCE MODEL STATE
  typedef struct {
    int         phase;          // 1 MSHR, 2 fill buffer
    bit         thr;
    bit [1:0]   present;
    bit         nodata;
    int         live[2];
    longint     inst_cyc;
    longint     gack_cyc;
    bit         store;
    bit         store_done;
    bit         filled;
    bit         keep_in_array;  // Upgrade of a line still in S, loads hit the array
    bit         probed;
    longint     first_pa;
    logic [1:0] op;
    int         way;
    int         src;
    logic [1:0] gstate;
    bit         pf;             // prefetch MSHR, no target of its own
    bit         used;           // a demand load took the line from it
    bit         claim;          // allocated for a claim, no target of its own
  } hold_t;

  // A GetS MSHR of a load miss, a prefetch or a claim, just allocated
  function automatic hold_t gets_holder(bit t, longint first_pa, bit pf, bit claim);
    return '{
        phase: 1,
        thr: t,
        present: 2'b00,
        nodata: 0,
        live: '{0, 0},
        inst_cyc: -1,
        gack_cyc: -1,
        store: 0,
        store_done: 0,
        filled: 0,
        keep_in_array: 0,
        probed: 0,
        first_pa: first_pa,
        op: ACQ_GETS,
        way: -1,
        src: -1,
        gstate: 2'd0,
        pf: pf,
        used: 0,
        claim: claim
    };
  endfunction

  typedef struct {
    bit               live;
    longint           line;
    longint           pa;
    int               size;
    bit               sign;
    logic [ROB_W-1:0] rob;
    longint           born;
  } tgt_t;

  hold_t              holder      [longint];
  tgt_t               tgts        [    2]   [LQ_PER_THR];
  bit                 lq_busy     [    2]   [LQ_PER_THR];
  int                 held        [    2];
  int                 dem         [    2];
  int                 refused_age [    2];
  logic   [ROB_W-1:0] rob_next    [    2];
  int                 claim_left  [    2];
  logic   [ROB_W-1:0] claim_rob   [    2];
  longint             claim_line  [    2];
  int                 claim_last = -1;  // thread of the last claim allocation
  int                 hold_left   [    2];  // cycles left of the store-miss hold

  // ARRAY, EVICTION AND WBB MODEL
  bit                 arr_valid   [   64]   [         8];
  longint             arr_line    [   64]   [         8];
  logic   [      1:0] arr_state   [   64]   [         8];
  bit                 way_pending [   64]   [         8];
  bit                 way_pin     [   64]   [         8];
  bit     [      7:0] bank_written[   64]   [         8];
  logic   [    511:0] bank_data   [   64]   [         8];
  int                 vic_of_set  [MSHRS];
  int                 vic_of_way  [MSHRS];
  bit                 settled     [MSHRS];
  bit                 vic_chosen  [MSHRS];
  typedef struct {
    int     mshr;
    longint due;
  } settle_t;
  settle_t settle_q [          $];
  longint  wbb_until[WBB_ENTRIES];
  longint  wbb_l    [WBB_ENTRIES];

  // L2 MODEL
  typedef struct {
    int         src;
    longint     addr;
    logic [1:0] op;
    longint     due;
  } acq_t;
  acq_t   l2_q     [    $];
  bit     line_out [longint];
  longint src_line [MSHRS];
  bit     l2_busy;
  acq_t   l2_cur;
  int     l2_beat;
  bit     l2_probed[longint];

  // CSB MODEL
  typedef struct {
    bit     busy;
    longint line;
    bit     upgrade;
    int     way;
    bit     filled;
    longint done_at;
    bit     thr;
  } csb_t;
  csb_t   csb                                                   [16];
  longint inst_line_way                                         [longint];

  // KNOBS
  int     l2_lat = 12;
  int     l2_gap_pct = 0;
  bit     l2_hold = 0;
  int     acq_rdy_pct = 100;
  int     vic_pct = 100;
  int     settle_max = 1;
  int     bg_pct = 100;
  int     gack_pct = 100;
  int     load_pct = 0;
  int     thread_mode = 2;  // 0 or 1 for one thread, 2 for both
  int     hot_pct = 50;
  int     alloc_pct = 95;
  int     flush_pct = 0;
  int     sm_pct = 0;
  int     wbb_pct = 0;
  bit     expect_err = 0;
  bit     err_seen = 0;
  int     gnt_stall_cycles = 0;
  int     l2_beat_gap = 0;
  int     l2_hold_beat = 0;
  bit     vic_rand = 1'b0;
  bit     count_beats = 1'b0;
  longint beats_seen = 0;
  longint fresh_line = 64'h100;
  longint sm_fresh_line = 64'h4000_0000;
  longint hot_lines                                             [ $];
  int     pf_pct = 0;
  bit     bg_block = 1'b0;
  bit     sm_once = 1'b0;  // a refused store miss is withdrawn, as the drain does
  int     l2_allow = 0;  // grants the L2 may start while held

  // DIRECTED REQUESTS
  typedef struct {
    bit     thr;
    longint pa;
    int     size;
    bit     sign;
    bit     alloc;
    int     rob;       // -1 for the thread's next id
    int     at_claim;  // -1, or the thread whose claim allocation the load waits for
  } dreq_t;
  dreq_t dq     [2] [$];
  dreq_t sq_pend[$];
  typedef struct {
    longint line;
    bit     upgrade;
    bit     probe;
    bit     thr;
  } dsm_t;
  dsm_t dsm_q[$];
  typedef struct {
    bit     thr;
    longint line;
    bit     with_sm;    // wait for a cycle with a store miss
    bit     with_load;  // wait for a cycle with a pipe 0 load
    int     at_claim;   // -1, or the thread whose claim allocation the request waits for
  } dpf_t;
  dpf_t dpf_q[$];

  // COVERAGE OF THE NAMED CASES
  int cov_same_cycle, cov_last_beat, cov_inst_cycle, cov_hit_fill, cov_not_arrived, cov_window;
  int cov_flush, cov_floor_only, cov_cap, cov_fair, cov_slot_full, cov_upgrade, cov_probed;
  int cov_getm, cov_wbb_wait, cov_first_beat;
  int cov_cap_closed, cov_pf_useful, cov_pf_marked, cov_pf_unmarked, cov_pf_sent, cov_pf_gack;
  int cov_pf_install_use, cov_pf_grant, cov_pf_held_pipe, cov_pf_held_fb, cov_pf_held_mshr;
  int cov_pf_refused[256];
  int cov_claim_yield, cov_claim_move, cov_claim_alloc, cov_claim_merge_now, cov_claim_return;
  int cov_claim_held, cov_claim_pick[2];
  int cov_hold_start, cov_hold_load, cov_hold_claim, cov_hold_below, cov_hold_taken, cov_hold_timeout;
  int cov_hold_found, cov_load_alloc[2], sm_taken[2], sm_refused[2], sm_found[2], fills_done[2];

  // POLICY REFERENCE
  function automatic int floor_now();
    int f;
    f = (mshr_floor > 8) ? 8 : int'(mshr_floor);
    if (f > MSHRS / 2) f = MSHRS / 2;
    return f;
  endfunction

  // The floor and the reserves count demand MSHRs, the cap and the fair-share limit count all.
  function automatic int reserve(bit t);
    return (floor_now() > dem[t]) ? floor_now() - dem[t] : 0;
  endfunction

  function automatic bit policy_ok(bit t, output bit by_floor_only, output bit fair_blocked);
    int mine, free, fl, cap;
    bit shared;
    mine = held[t];
    free = MSHRS - held[0] - held[1];
    fl = floor_now();
    cap = MSHRS - fl;
    shared = mine < cap && free > reserve(!t);
    fair_blocked = shared && refused_age[!t] > 0 && mine >= MSHRS / 2;
    shared = shared && !fair_blocked;
    by_floor_only = (dem[t] < fl) && !shared;
    return free > 0 && (dem[t] < fl || shared);
  endfunction

  // Only a demand miss refused below its cap opens the thread's window.
  function automatic bit opens_window(bit t);
    return held[t] < MSHRS - floor_now();
  endfunction

  // STORE-MISS HOLD
  // A refusal at the store-miss port sets the count for the next 16 cycles. The hold keeps a
  // thread's loads and claims at or above its floor, and its prefetches at any count.
  bit hold_start[2];
  bit hold_end  [2];

  function automatic bit hold_keeps(bit t);
    return hold_left[t] > 0 && dem[t] >= floor_now();
  endfunction

  task automatic update_holds();
    for (int t = 0; t < 2; t++) begin
      if (hold_left[t] > 0) begin
        hold_left[t]--;
        if (hold_left[t] == 0 && !hold_start[t] && !hold_end[t]) cov_hold_timeout++;
      end
      if (hold_end[t]) hold_left[t] = 0;
      if (hold_start[t]) hold_left[t] = 16;
    end
  endtask

  // Pipe 0 gives way to an older pipe 1 miss of its thread when only the last MSHR is left to it.
  function automatic bit rob_older(logic [ROB_W-1:0] a, logic [ROB_W-1:0] b);
    return a != b && !rob_flushed(a, b);
  endfunction

  function automatic bit last_for(bit t);
    int free;
    free = MSHRS - held[0] - held[1];
    return dem[t] >= floor_now() && (held[t] + 1 >= MSHRS - floor_now() || free <= reserve(!t) + 1);
  endfunction

  bit claim_refusal[2];  // refused by the policy, this cycle

  function automatic bit pipe0_yields();
    longint l0, l1;
    bit t;
    l0 = longint'(req_pa_s3[6+:LINE_W]);
    l1 = longint'(req_pa_s3[PA_W+6+:LINE_W]);
    t  = req_thread_s3[0];
    return req_valid_s3 == 2'b11 && req_alloc_s3 == 2'b11 && req_thread_s3[1] == t &&
           !holder.exists(l1) && l0 != l1 && rob_older(req_rob_s3[ROB_W+:ROB_W], req_rob_s3[0+:ROB_W]) &&
           last_for(t);
  endfunction

  // CLAIMS
  // A standing claim whose line no MSHR or fill buffer holds takes the first MSHR the policy
  // leaves to its thread, before the pipes. The claim state is that of the start of the cycle,
  // so the same functions predict the next cycle's allocation from drive_next.
  int     claim_now = -1;  // thread whose claim is allocated this cycle, or -1
  longint claim_now_line;
  bit     claim_found[2];  // line found held, the claim ends this cycle

  function automatic bit claim_ready(bit t);
    bit fl_only, fair;
    return claim_left[t] > 0 && !holder.exists(claim_line[t]) && policy_ok(t, fl_only, fair) &&
           !hold_keeps(t);
  endfunction

  // With no allocation since reset, thread 0 is taken to go first.
  function automatic int claim_pick();
    bit ready0, ready1;
    ready0 = claim_ready(1'b0);
    ready1 = claim_ready(1'b1);
    if (ready0 && ready1) return (claim_last == 0) ? 1 : 0;
    if (ready0) return 0;
    if (ready1) return 1;
    return -1;
  endfunction

  task automatic allocate_claims();
    longint l;
    bit t;
    claim_now = -1;
    claim_now_line = -1;
    for (int i = 0; i < 2; i++) begin
      automatic bit fl_only, fair;
      claim_found[i] = claim_left[i] > 0 && holder.exists(claim_line[i]);
      if (claim_found[i]) cov_claim_held++;
      else if (claim_left[i] > 0 && hold_keeps(1'(i)) && policy_ok(1'(i), fl_only, fair)) cov_hold_claim++;
    end
    if (claim_ready(1'b0) && claim_ready(1'b1)) cov_claim_pick[claim_pick()]++;
    claim_now = claim_pick();
    if (claim_now < 0) return;
    t = 1'(claim_now);
    l = claim_line[t];
    holder[l] = gets_holder(t, l << 6, 0, 1);
    held[t]++;
    dem[t]++;
    claim_last = claim_now;
    claim_now_line = l;
    cov_claim_alloc++;
    hot_lines.push_back(l);
  endtask

  // The claimant is the oldest load of its thread refused by the policy since the claim last
  // ended. Endings of this cycle are applied before its refusals, because the allocation and an
  // accepted claimant both come ahead of the other misses of the cycle.
  task automatic update_claims();
    for (int t = 0; t < 2; t++) begin
      if (claim_left[t] > 0) claim_left[t]--;
      if (claim_now == t || claim_found[t]) claim_left[t] = 0;
      for (int p = 0; p < 2; p++)
        if (req_valid_s3[p] && req_thread_s3[p] == t && !claim_refusal[p] &&
            req_rob_s3[p*ROB_W+:ROB_W] == claim_rob[t])
          claim_left[t] = 0;
      for (int p = 0; p < 2; p++)
        if (req_valid_s3[p] && req_thread_s3[p] == t && claim_refusal[p] &&
            (claim_left[t] == 0 || !rob_older(claim_rob[t], req_rob_s3[p*ROB_W+:ROB_W]))) begin
          if (claim_left[t] > 0 && claim_rob[t] != req_rob_s3[p*ROB_W+:ROB_W]) cov_claim_move++;
          claim_rob[t]  = req_rob_s3[p*ROB_W+:ROB_W];
          claim_line[t] = longint'(req_pa_s3[p*PA_W+6+:LINE_W]);
          claim_left[t] = 16;
        end
      if (flush_valid && flush_thread == t && rob_flushed(claim_rob[t], flush_rob)) claim_left[t] = 0;
    end
  endtask

  // Prefetch rule, a bit per failed condition
  localparam int PF_SM = 1, PF_HELD = 2, PF_RESERVE = 4, PF_CAP = 8, PF_WINDOW = 16, PF_CLAIM = 32;
  localparam int PF_CLAIM_ALLOC = 64, PF_HOLD = 128;
  function automatic int pf_refusal(bit t, longint line);
    int why, free;
    why  = 0;
    free = MSHRS - held[0] - held[1];
    if (sm_req_valid) why |= PF_SM;
    if (holder.exists(line)) why |= PF_HELD;
    if (free - 1 < reserve(0) + reserve(1)) why |= PF_RESERVE;
    if (held[t] + 1 > MSHRS - floor_now()) why |= PF_CAP;
    if (refused_age[!t] > 0) why |= PF_WINDOW;
    if (claim_left[t] > 0) why |= PF_CLAIM;
    if (claim_now >= 0) why |= PF_CLAIM_ALLOC;
    if (hold_left[t] > 0) why |= PF_HOLD;
    return why;
  endfunction

  // REQUEST EVALUATION
  logic   [1:0] exp_valid;
  logic   [1:0] exp_kind       [2];
  longint       exp_pa         [2];
  int           exp_size       [2];
  bit           exp_thr        [2];
  int           exp_lq         [2];
  bit           refused_now    [2];
  bit     [1:0] exp_trn_valid;
  bit     [1:0] exp_trn_useful;
  longint       last_beat_line;
  longint       inst_line_now;
  longint       pf_use_line_now;
  longint       alloc_line_now [2];

  function automatic bit beats_cover(bit [1:0] present, longint pa, int size);
    int lo, hi;
    lo = int'(pa[5:0]) / 32;
    hi = (int'(pa[5:0]) + (1 << size) - 1) / 32;
    return present[lo] && present[hi];
  endfunction

  task automatic evaluate(int p);
    longint pa, line;
    bit t;
    int lq, size;
    logic [1:0] kind;
    bit fl_only, fair;
    pa = longint'(req_pa_s3[p*PA_W+:PA_W]);
    line = pa >> 6;
    t = req_thread_s3[p];
    lq = int'(req_lq_idx_s3[p*LQ_IDX_W+:LQ_IDX_W]);
    size = int'(req_size_s3[p*2+:2]);
    if (holder.exists(line)) begin
      if (holder[line].phase == 2 && !holder[line].nodata && beats_cover(
              holder[line].present, pa, size
          )) begin
        kind = MK_DATA;
        if (holder[line].inst_cyc >= 0) cov_window++;
        else cov_hit_fill++;
        first_use(p, line);
      end else if (!req_alloc_s3[p]) kind = MK_NODATA;
      else if (holder[line].nodata) kind = MK_REFUSED;
      else if (holder[line].live[t] >= TARGETS - 1 || holder[line].live[0] + holder[line].live[1] >= TARGETS) begin
        kind = MK_REFUSED;
        cov_slot_full++;
      end else begin
        kind = MK_TARGET;
        first_use(p, line);
        if (p == 1 && req_valid_s3[0] && req_pa_s3[6+:LINE_W] == req_pa_s3[PA_W+6+:LINE_W])
          cov_same_cycle++;
        if (line == last_beat_line) cov_last_beat++;
        if (holder[line].phase == 2) cov_not_arrived++;
        if (holder[line].claim && line == claim_now_line) cov_claim_merge_now++;
        else if (holder[line].claim) cov_claim_return++;
      end
    end else if (!req_alloc_s3[p]) begin
      kind = MK_NODATA;
    end else if (hold_keeps(t)) begin
      // The hold refuses both pipes of the thread, so the last-MSHR order is not applied, and
      // the refusal opens the window only when the policy refuses the miss as well.
      kind = MK_REFUSED;
      claim_refusal[p] = 1'b1;
      if (policy_ok(t, fl_only, fair)) cov_hold_load++;
      else if (opens_window(t)) refused_now[t] = 1'b1;
    end else if (p == 0 && policy_ok(t, fl_only, fair) && pipe0_yields()) begin
      kind = MK_REFUSED;
      claim_refusal[p] = 1'b1;
      if (opens_window(t)) refused_now[t] = 1'b1;
      cov_claim_yield++;
    end else if (policy_ok(t, fl_only, fair)) begin
      kind = MK_TARGET;
      if (held[t] < floor_now() && held[!t] >= MSHRS - floor_now()) cov_floor_only++;
      if (hold_left[t] > 0) cov_hold_below++;
      cov_load_alloc[t]++;
      holder[line] = gets_holder(t, pa, 0, 0);
      held[t]++;
      dem[t]++;
      exp_trn_valid[p] = 1'b1;
      alloc_line_now[p] = line;
    end else begin
      kind = MK_REFUSED;
      claim_refusal[p] = 1'b1;
      if (opens_window(t)) refused_now[t] = 1'b1;
      else cov_cap_closed++;
      if (fair) cov_fair++;
      else cov_cap++;
    end
    if (line == inst_line_now && (kind == MK_DATA || kind == MK_TARGET)) cov_inst_cycle++;
    exp_kind[p] = kind;
    exp_pa[p]   = pa;
    exp_size[p] = size;
    exp_thr[p]  = t;
    exp_lq[p]   = lq;
    if (kind == MK_TARGET) begin
      if (rob_flushed(req_rob_s3[p*ROB_W+:ROB_W], rob_next[t]))
        rob_next[t] = req_rob_s3[p*ROB_W+:ROB_W] + 1;
      holder[line].live[t]++;
      tgts[t][lq] = '{
          live: 1,
          line: line,
          pa: pa,
          size: size,
          sign: req_signed_s3[p],
          rob: req_rob_s3[p*ROB_W+:ROB_W],
          born: cycle
      };
    end else begin
      lq_busy[t][lq] = 1'b0;
    end
  endtask

  // A line read or merged from a prefetch MSHR or its fill buffer before the install trains once.
  // From the install on, the array's prefetched mark stands for the line.
  task automatic first_use(int p, longint line);
    if (holder[line].pf && !holder[line].used && holder[line].inst_cyc < 0) begin
      exp_trn_valid[p]  = 1'b1;
      exp_trn_useful[p] = 1'b1;
      pf_use_line_now   = line;
      cov_pf_useful++;
    end
    holder[line].used = 1'b1;
  endtask

  task automatic drop_target(bit t, int lq);
    tgts[t][lq].live = 1'b0;
    lq_busy[t][lq]   = 1'b0;
    if (holder.exists(tgts[t][lq].line)) holder[tgts[t][lq].line].live[t]--;
  endtask

  // CHECKS ON DUT OUTPUTS
  task automatic check_rsp();
    for (int p = 0; p < 2; p++) begin
      if (rsp_valid_s4[p] !== exp_valid[p]) fail($sformatf("port %0d answer valid mismatch", p));
      if (exp_valid[p]) begin
        if (rsp_kind_s4[p*2+:2] !== exp_kind[p])
          fail($sformatf(
               "port %0d kind %0d, reference %0d for pa %h thread %0d",
               p,
               rsp_kind_s4[p*2+:2],
               exp_kind[p],
               exp_pa[p],
               exp_thr[p]
               ));
        if (exp_kind[p] == MK_DATA) begin
          for (int b = 0; b < (1 << exp_size[p]); b++) begin
            if (rsp_data_s4[p*64+b*8+:8] !== mem_byte(exp_pa[p] + longint'(b)))
              fail($sformatf("port %0d data byte %0d wrong for pa %h", p, b, exp_pa[p]));
          end
        end
      end
    end
  endtask

  task automatic check_late();
    tgt_t g;
    if (!late_valid) return;
    if (late_kind !== 1'b0) fail("late kind is not load");
    if (!tgts[late_thread][late_lq_idx].live)
      fail($sformatf("late answer for thread %0d lq %0d not open", late_thread, late_lq_idx));
    g = tgts[late_thread][late_lq_idx];
    if (late_rob !== g.rob) fail("late answer rob mismatch");
    if (late_data !== load_value(g.pa, g.size, g.sign))
      fail($sformatf(
           "late data %h, reference %h for pa %h size %0d",
           late_data,
           load_value(
               g.pa, g.size, g.sign
           ),
           g.pa,
           g.size
           ));
    if (!holder.exists(g.line) || !beats_cover(holder[g.line].present, g.pa, g.size))
      fail("late answer before its beat");
    drop_target(late_thread, late_lq_idx);
  endtask

  function automatic bit rsv_has(int set, int way);
    for (int m = 0; m < MSHRS; m++)
    if (rsv_valid[m] && int'(rsv_set[m*SET_W+:SET_W]) == set && int'(rsv_way[m*3+:3]) == way)
      return 1'b1;
    return 1'b0;
  endfunction

  // EVICT STAND-IN, CHOICE IN THE REQUEST CYCLE
  logic       vic_allow;
  logic [2:0] vic_rot;
  always_comb begin
    automatic bit found = 1'b0;
    automatic int w = 0;
    vic_gnt = 1'b0;
    vic_way = 3'd0;
    if (vic_req_valid && vic_allow) begin
      for (int pass = 0; pass < 2; pass++) begin
        for (int k = 0; k < 8; k++) begin
          w = (int'(vic_rot) + k) % 8;
          if (!found && !rsv_has(
                  int'(vic_req_set), w
              ) && !way_pin[vic_req_set][w] && (pass == 1 || !arr_valid[vic_req_set][w])) begin
            found   = 1'b1;
            vic_way = w[2:0];
          end
        end
      end
      vic_gnt = found;
    end
  end

  logic [7:0] bg_rand;
  assign bg_gnt = bg_req ? (bg_mask & bg_rand) : 8'd0;

  // L2 AND CYCLE BOOKKEEPING
  task automatic on_acquire();
    longint line;
    int s;
    line = longint'(acq_addr) >> 6;
    s = int'(acq_source);
    if (s >= MSHRS) fail("acquire source out of range");
    if (line_out.exists(line)) fail($sformatf("second acquire for line %h", line));
    if (!holder.exists(line) || holder[line].phase != 1)
      fail($sformatf("acquire for line %h with no MSHR in the reference", line));
    if (acq_op !== holder[line].op)
      fail($sformatf("acquire op %0d, reference %0d", acq_op, holder[line].op));
    if (longint'(acq_addr) != holder[line].first_pa)
      fail($sformatf("acquire address %h, first target %h", acq_addr, holder[line].first_pa));
    if (acq_op != ACQ_UPGRADE) begin
      if (!settled[s]) fail("acquire before the victim settled");
      holder[line].way = vic_of_way[s];
      if (vic_of_set[s] != int'(line[SET_W-1:0])) fail("victim chosen in another set");
    end
    for (int w = 0; w < WBB_ENTRIES; w++)
      if (wbb_valid[w] && longint'(wbb_line[w*LINE_W+:LINE_W]) == line)
        fail("acquire while the WBB holds the line");
    if (pf_sent !== {holder[line].pf && holder[line].thr, holder[line].pf && !holder[line].thr})
      fail($sformatf("pf_sent %b for the acquire of line %h, prefetch %0d", pf_sent, line, holder[line].pf));
    if (holder[line].pf) cov_pf_sent++;
    settled[s] = 1'b0;
    holder[line].src = s;
    line_out[line] = 1'b1;
    src_line[s] = line;
    l2_q.push_back('{src: s, addr: longint'(acq_addr), op: acq_op, due: cycle + l2_lat});
  endtask

  task automatic on_grant();
    longint line;
    int s;
    s = int'(gnt_source);
    line = src_line[s];
    if (!holder.exists(line)) fail("grant for a line the reference does not hold");
    if (gnt_op == GNT_GRANT) begin
      holder[line].phase  = 2;
      holder[line].nodata = 1'b1;
      holder[line].gstate = ST_M;
      held[holder[line].thr]--;
      dem[holder[line].thr]--;
      fills_done[holder[line].thr]++;
      cov_upgrade++;
    end else begin
      if (count_beats) beats_seen++;
      if (holder[line].phase == 1) begin
        holder[line].phase  = 2;
        holder[line].gstate = gnt_param;
        cov_first_beat++;
      end else begin
        held[holder[line].thr]--;
        fills_done[holder[line].thr]++;
        if (!holder[line].pf) dem[holder[line].thr]--;
        last_beat_line = line;
      end
      holder[line].present[gnt_beat] = 1'b1;
    end
  endtask

  task automatic on_install();
    longint line;
    int set, way;
    line = longint'({inst_tag, inst_set});
    set  = int'(inst_set);
    way  = int'(inst_way);
    if (!holder.exists(line) || holder[line].phase != 2)
      fail($sformatf("install of line %h with no fill", line));
    if (holder[line].inst_cyc >= 0) fail("second install of a line");
    if (way != holder[line].way)
      fail($sformatf("install into way %0d, reserved way %0d", way, holder[line].way));
    if (inst_state !== holder[line].gstate) fail("install state differs from the grant");
    if (!holder[line].nodata) begin
      if (holder[line].present != 2'b11) fail("install before both beats");
      if (bank_written[set][way] != 8'hFF) fail("install before every bank was written");
      if (bank_data[set][way] !== line_image(line)) fail("bank data differs from the memory image");
    end
    if (inst_pf !== (holder[line].pf && !holder[line].used))
      fail($sformatf("inst_pf %0d for line %h, prefetch %0d used %0d", inst_pf, line, holder[line].pf,
                     holder[line].used));
    if (holder[line].pf && holder[line].used) cov_pf_unmarked++;
    if (holder[line].pf && !holder[line].used) cov_pf_marked++;
    if (holder[line].pf && line == pf_use_line_now) cov_pf_install_use++;
    holder[line].inst_cyc = cycle;
    inst_line_now = line;
    arr_valid[set][way] = 1'b1;
    arr_line[set][way] = line;
    arr_state[set][way] = inst_state;
    way_pending[set][way] = 1'b0;
    inst_line_way[line] = way;
  endtask

  task automatic on_gack();
    longint line;
    line = longint'(gack_addr) >> 6;
    if (gack_addr[5:0] != 0) fail("GrantAck address is not line aligned");
    if (!line_out.exists(line)) fail("GrantAck with no acquire outstanding");
    if (!holder.exists(line) || holder[line].inst_cyc < 0) fail("GrantAck before install");
    if (holder[line].live[0] + holder[line].live[1] != 0)
      fail($sformatf(
           "GrantAck for line %h with targets open (%0d/%0d, store %0d, inst %0d)",
           line,
           holder[line].live[0],
           holder[line].live[1],
           holder[line].store,
           holder[line].inst_cyc
           ));
    if (holder[line].store && !holder[line].store_done)
      fail("GrantAck before the store target is done");
    if (int'(gack_source) != holder[line].src) fail("GrantAck source differs from the acquire");
    if (holder[line].pf && holder[line].live[0] + holder[line].live[1] == 0 && !holder[line].used)
      cov_pf_gack++;
    holder[line].gack_cyc = cycle;
    line_out.delete(line);
  endtask

  // THE CYCLE
  logic [1:0] touch_exp;
  logic [SET_W-1:0] touch_exp_set;
  logic [2:0] touch_exp_way;
  bit l2_inject[2];
  longint inject_line;
  bit     inject_beat;  // the beat still missing when the loads arrive

  function automatic bit missable(longint line, longint at);
    int set;
    set = int'(line[SET_W-1:0]);
    if (holder.exists(line)) begin
      if (holder[line].keep_in_array) return 1'b0;
      if (holder[line].inst_cyc >= 0 && at > holder[line].inst_cyc + 2) return 1'b0;
      if (holder[line].gack_cyc >= 0) return 1'b0;
      return 1'b1;
    end
    for (int w = 0; w < 8; w++) if (arr_valid[set][w] && arr_line[set][w] == line) return 1'b0;
    return 1'b1;
  endfunction

  function automatic longint pick_line(bit hot);
    if (hot && hot_lines.size() > 0) return hot_lines[$urandom_range(hot_lines.size()-1)];
    fresh_line = fresh_line + 1 + longint'($urandom_range(3)) * 64;
    return fresh_line;
  endfunction

  function automatic longint oldest_gap(bit t);
    int gap;
    gap = 0;
    for (int i = 0; i < LQ_PER_THR; i++) begin
      if (tgts[t][i].live) begin
        automatic int d = int'(rob_next[t] - tgts[t][i].rob) & 8'hFF;
        if (d > gap) gap = d;
      end
    end
    return gap;
  endfunction

  bit p0_sent;
  bit p0_thr;

  task automatic drive_request(int p, bit t, longint pa, int size, bit sign, bit alloc,
                               output bit sent, input int rob = -1);
    int lq;
    sent = 1'b0;
    if (oldest_gap(t) > 90) return;
    lq = -1;
    for (int i = 0; i < LQ_PER_THR; i++) if (lq < 0 && !lq_busy[t][i]) lq = i;
    if (lq < 0) return;
    lq_busy[t][lq] = 1'b1;
    req_valid_s3[p] <= 1'b1;
    req_alloc_s3[p] <= alloc;
    req_thread_s3[p] <= t;
    req_lq_idx_s3[p*LQ_IDX_W+:LQ_IDX_W] <= lq[LQ_IDX_W-1:0];
    if (rob >= 0) req_rob_s3[p*ROB_W+:ROB_W] <= rob[ROB_W-1:0];
    else req_rob_s3[p*ROB_W+:ROB_W] <= (p == 1 && p0_sent && p0_thr == t) ? rob_next[t] + 1 : rob_next[t];
    if (p == 0) begin
      p0_sent = 1'b1;
      p0_thr  = t;
    end
    req_pa_s3[p*PA_W+:PA_W] <= pa[PA_W-1:0];
    req_size_s3[p*2+:2] <= size[1:0];
    req_signed_s3[p] <= sign;
    sent = 1'b1;
  endtask

  task automatic random_request(int p);
    bit t, sent;
    longint line, pa;
    int size, off;
    t = (thread_mode == 2) ? 1'($urandom_range(1)) : 1'(thread_mode);
    line = pick_line($urandom_range(99) < hot_pct);
    if (!missable(line, cycle + 1)) return;
    size = $urandom_range(3);
    off  = $urandom_range(64 - (1 << size));
    pa   = (line << 6) | longint'(off);
    drive_request(p, t, pa, size, 1'($urandom_range(1)), $urandom_range(99) < alloc_pct, sent);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) fail("watchdog");
      last_beat_line = -1;
      inst_line_now  = -1;

      // answers of the last cycle
      check_rsp();
      if (occ[0+:CNT_W] != held[0] || occ[CNT_W+:CNT_W] != held[1])
        fail($sformatf(
             "occupancy %0d/%0d, reference %0d/%0d",
             occ[0+:CNT_W],
             occ[CNT_W+:CNT_W],
             held[0],
             held[1]
             ));
      if (holder.exists(chk_line) && holder[chk_line].gack_cyc < 0 && !line_chk_busy)
        fail("line check missed a held line");
      if (!holder.exists(chk_line) && line_chk_busy)
        fail("line check reports a line no MSHR holds");
      check_late();
      if (err && !expect_err) fail("err pulsed");
      if (err) err_seen = 1'b1;

      // grant beats of this cycle land after the request decision
      if (gnt_valid && gnt_ready && gnt_op == GNT_DATA && holder.exists(
              src_line[int'(gnt_source)]
          ) && holder[src_line[int'(gnt_source)]].phase == 2)
        last_beat_line = src_line[int'(gnt_source)];
      if (inst_valid) inst_line_now = longint'({inst_tag, inst_set});

      if (dut.u_alloc.refused_recent !== {refused_age[1] > 0, refused_age[0] > 0})
        fail($sformatf("fair-share windows %b, reference %0d/%0d", dut.u_alloc.refused_recent,
                       refused_age[0], refused_age[1]));

      // requests of this cycle
      refused_now = '{0, 0};
      claim_refusal = '{0, 0};
      exp_trn_valid = 2'b00;
      exp_trn_useful = 2'b00;
      pf_use_line_now = -1;
      alloc_line_now = '{-1, -1};
      allocate_claims();
      for (int p = 0; p < 2; p++) begin
        exp_valid[p] = req_valid_s3[p];
        if (req_valid_s3[p]) evaluate(p);
      end
      if (trn_valid_s3 !== exp_trn_valid || trn_useful_s3 !== exp_trn_useful)
        fail($sformatf("training events %b useful %b, reference %b useful %b", trn_valid_s3,
                       trn_useful_s3, exp_trn_valid, exp_trn_useful));

      // flush
      if (flush_valid) begin
        for (int i = 0; i < LQ_PER_THR; i++) begin
          if (tgts[flush_thread][i].live && rob_flushed(tgts[flush_thread][i].rob, flush_rob)) begin
            drop_target(flush_thread, i);
            cov_flush++;
          end
        end
      end

      // store misses
      hold_start = '{0, 0};
      hold_end = '{0, 0};
      if (sm_req_valid) begin
        automatic bit fo, fb;
        automatic bit ok = policy_ok(sm_req_thread, fo, fb);
        automatic bit busy = holder.exists(longint'(sm_req_line));
        if (busy) begin
          sm_found[sm_req_thread]++;
          if (hold_left[sm_req_thread] > 0) cov_hold_found++;
        end
        if (sm_req_ready || busy) hold_end[sm_req_thread] = 1'b1;
        else begin
          hold_start[sm_req_thread] = 1'b1;
          sm_refused[sm_req_thread]++;
          cov_hold_start++;
        end
        if (sm_req_ready) begin
          automatic longint l = longint'(sm_req_line);
          sm_taken[sm_req_thread]++;
          if (hold_left[sm_req_thread] > 0) cov_hold_taken++;
          if (busy || !ok)
            fail($sformatf(
                 "store miss for line %h accepted against the rules (busy %0d ok %0d held %0d/%0d upgrade %0d)",
                 l,
                 busy,
                 ok,
                 held[0],
                 held[1],
                 sm_req_upgrade
                 ));
          holder[l] = '{
              phase: 1,
              thr: sm_req_thread,
              present: 2'b00,
              nodata: 0,
              live: '{0, 0},
              inst_cyc: -1,
              gack_cyc: -1,
              store: 1,
              store_done: 0,
              filled: 0,
              keep_in_array: sm_req_upgrade && !l2_probed.exists(l),
              probed: l2_probed.exists(l),
              first_pa: l << 6,
              op: sm_req_upgrade ? ACQ_UPGRADE : ACQ_GETM,
              way: sm_req_upgrade ? int'(sm_req_way) : -1,
              src: -1,
              gstate: 2'd0,
              pf: 0,
              used: 0,
              claim: 0
          };
          held[sm_req_thread]++;
          dem[sm_req_thread]++;
          csb[sm_req_idx].busy = 1'b1;
          csb[sm_req_idx].line = l;
          csb[sm_req_idx].upgrade = sm_req_upgrade;
          csb[sm_req_idx].way = int'(sm_req_way);
          csb[sm_req_idx].filled = 1'b0;
          csb[sm_req_idx].done_at = -1;
          way_pin[l[SET_W-1:0]][sm_req_way] = 1'b0;
          if (l2_probed.exists(l)) begin
            arr_valid[l[SET_W-1:0]][sm_req_way] = 1'b0;
            bank_written[l[SET_W-1:0]][sm_req_way] = 8'd0;
            hot_lines.push_back(l);
          end
          if (sm_req_upgrade) way_pending[l[SET_W-1:0]][sm_req_way] = 1'b1;
          else begin
            cov_getm++;
            hot_lines.push_back(l);
          end
          if (sm_req_upgrade && l2_probed.exists(l)) cov_probed++;
        end else if (!busy && !ok) begin
          if (opens_window(sm_req_thread)) refused_now[sm_req_thread] = 1'b1;
        end else if (!busy && !sm_req_upgrade) begin
          fail("GetM store miss refused with an MSHR available");
        end
      end

      // prefetch request, after the pipes and the store miss
      if (pf_req_valid) begin
        automatic longint l = longint'(pf_req_line);
        automatic bit t = pf_req_thread;
        automatic int why = pf_refusal(t, l);
        if (holder.exists(l) && holder[l].gack_cyc >= 0 && holder[l].gack_cyc < cycle)
          fail("bench drove a prefetch for a line whose fill has just left");
        if (pf_req_grant !== (why == 0))
          fail($sformatf("prefetch for line %h thread %0d grant %0d, reference refusal %b", l, t,
                         pf_req_grant, why[7:0]));
        if (why == 0) begin
          holder[l] = gets_holder(t, l << 6, 1, 0);
          held[t]++;
          cov_pf_grant++;
          if (pf_pct > 0) hot_lines.push_back(l);
        end else begin
          cov_pf_refused[why]++;
          if ((why & PF_HELD) != 0) begin
            if (l == alloc_line_now[0] || l == alloc_line_now[1]) cov_pf_held_pipe++;
            else if (holder[l].phase == 2) cov_pf_held_fb++;
            else cov_pf_held_mshr++;
          end
        end
      end else if (pf_req_grant !== 1'b0) fail("prefetch grant with no request");
      if (!(acq_valid && acq_ready) && pf_sent !== 2'b00) fail("pf_sent with no acquire taken");

      update_claims();
      update_holds();

      // fair-share window
      for (int t = 0; t < 2; t++) begin
        if (refused_now[t]) refused_age[t] = 64;
        else if (refused_age[t] > 0) refused_age[t]--;
      end

      // victims
      if (vic_req_valid && vic_gnt) begin
        automatic int s = int'(vic_req_set);
        automatic int w = int'(vic_way);
        automatic int m = int'(vic_req_mshr);
        if (way_pending[s][w])
          fail($sformatf("victim way %0d of set %0d is still waiting for its install", w, s));
        if (vic_chosen[m]) fail("second victim for one MSHR");
        way_pending[s][w] = 1'b1;
        bank_written[s][w] = 8'd0;
        vic_of_set[m] = s;
        vic_of_way[m] = w;
        vic_chosen[m] = 1'b1;
        if (arr_valid[s][w] && holder.exists(
                arr_line[s][w]
            ) && holder[arr_line[s][w]].store && !holder[arr_line[s][w]].store_done)
          fail($sformatf("victim line %h still has a store target to write", arr_line[s][w]));
        if (arr_valid[s][w]) begin
          if ($urandom_range(99) < wbb_pct) begin
            for (int e = 0; e < WBB_ENTRIES; e++) begin
              if (wbb_until[e] < cycle && arr_valid[s][w]) begin
                wbb_until[e] = cycle + $urandom_range(60, 10);
                wbb_l[e] = arr_line[s][w];
                hot_lines.push_back(arr_line[s][w]);
                arr_valid[s][w] = 1'b0;
              end
            end
          end
          arr_valid[s][w] = 1'b0;
        end
        settle_q.push_back('{mshr: m, due: cycle + $urandom_range(settle_max, 1)});
      end
      if (vic_settled_valid) begin
        settled[vic_settled_mshr] = 1'b1;
        vic_chosen[vic_settled_mshr] = 1'b0;
      end

      // acquire, grant, install, bank writes
      if (acq_valid && acq_ready) on_acquire();
      if (gnt_valid && gnt_ready && !expect_err) on_grant();
      if (gnt_valid && !gnt_ready) gnt_stall_cycles++;
      if (bg_req) begin
        for (int b = 0; b < 8; b++) begin
          if (bg_gnt[b]) begin
            if (!bg_write) fail("refill bank request is not a write");
            bank_written[bg_set][bg_way][b] = 1'b1;
            bank_data[bg_set][bg_way][b*64+:64] = bg_wdata[b*64+:64];
          end
        end
      end
      if (touch_exp[0]) begin
        if (!touch_valid || touch_set != touch_exp_set || touch_way != touch_exp_way)
          fail("PLRU touch missing after install");
      end else if (touch_valid) fail("PLRU touch without an install");
      touch_exp[0]  = inst_valid;
      touch_exp_set = inst_set;
      touch_exp_way = inst_way;
      if (inst_valid) on_install();

      // store targets
      if (sm_fill_valid) begin
        automatic longint l = csb[sm_fill_idx].line;
        if (!csb[sm_fill_idx].busy || csb[sm_fill_idx].filled)
          fail("store fill for an idle CSB entry");
        if (!holder.exists(l) || holder[l].inst_cyc < 0) fail("store fill before install");
        if (holder[l].live[0] + holder[l].live[1] != 0)
          fail("store fill while load targets are open");
        if (int'(sm_fill_way) != holder[l].way) fail("store fill into the wrong way");
        csb[sm_fill_idx].filled  = 1'b1;
        csb[sm_fill_idx].done_at = cycle + $urandom_range(40, 1);
      end
      if (gack_valid && gack_ready) on_gack();

      // retire holders once the fill buffer has surely gone
      begin
        automatic longint gone[$];
        foreach (holder[l])
        if (holder[l].gack_cyc >= 0 && cycle > holder[l].gack_cyc + 3 && cycle > holder[l].inst_cyc + 3)
          gone.push_back(l);
        foreach (gone[i]) holder.delete(gone[i]);
      end

      for (int i = hot_lines.size() - 1; i >= 0; i--) begin
        if (!holder.exists(hot_lines[i]) && $urandom_range(99) < 5) hot_lines.delete(i);
      end

      // targets must not starve
      for (int t = 0; t < 2; t++)
      for (int i = 0; i < LQ_PER_THR; i++)
      if (tgts[t][i].live && cycle - tgts[t][i].born > 5000) fail("target never answered");

      drive_next();
    end
  end

  // NEXT-CYCLE STIMULUS

  task automatic drive_next();
    bit sent;
    bit dsm_sent;
    dsm_sent = 1'b0;
    p0_sent = 1'b0;
    req_valid_s3 <= 2'b00;
    flush_valid <= 1'b0;
    vic_settled_valid <= 1'b0;
    sm_done_valid <= 1'b0;

    // L2 grant channel
    if (gnt_valid && gnt_ready) begin
      l2_beat++;
      if (l2_beat == 1) l2_hold_beat = l2_beat_gap;
      if (gnt_op == GNT_GRANT || l2_beat == 2) l2_busy = 1'b0;
    end
    if (!(gnt_valid && !gnt_ready)) begin
      gnt_valid <= 1'b0;
      if (!l2_busy && (!l2_hold || l2_allow > 0) && l2_q.size() > 0 && l2_q[0].due <= cycle + 1 &&
          $urandom_range(99) >= l2_gap_pct) begin
        if (l2_hold) l2_allow--;
        l2_cur  = l2_q.pop_front();
        l2_busy = 1'b1;
        l2_beat = 0;
      end
      if (l2_busy && l2_beat == 1 && l2_hold_beat > 0) l2_hold_beat--;
      else if (l2_busy && (l2_beat == 0 || $urandom_range(99) >= l2_gap_pct)) begin
        automatic longint line = l2_cur.addr >> 6;
        automatic bit crit = l2_cur.addr[5];
        automatic bit beat = (l2_beat == 0) ? crit : !crit;
        automatic logic [511:0] img = line_image(line);
        gnt_valid  <= 1'b1;
        gnt_source <= l2_cur.src[SRC_W-1:0];
        gnt_beat   <= beat;
        gnt_data   <= img[beat*256+:256];
        if (l2_cur.op == ACQ_UPGRADE && !l2_probed.exists(line)) begin
          gnt_op <= GNT_GRANT;
          gnt_param <= ST_M;
        end else begin
          gnt_op <= GNT_DATA;
          gnt_param <= (l2_cur.op == ACQ_GETS) ? (($urandom_range(1) == 1) ? ST_E : ST_S) : ST_M;
        end
        if (l2_beat == 1 && inject_line == -2 && l2_cur.op == ACQ_GETS) begin
          l2_inject   = '{1, 1};
          inject_line = line;
          inject_beat = !crit;
        end
      end
    end

    if (bad_grant) begin
      gnt_valid <= 1'b1;
      gnt_op <= GNT_DATA;
      gnt_source <= SRC_W'(bad_source);
      bad_grant = 1'b0;
    end

    // line check
    chk_line = (hot_lines.size() > 0 && $urandom_range(1) == 1) ?
        hot_lines[$urandom_range(hot_lines.size()-1)] : fresh_line;
    line_chk_line <= chk_line[LINE_W-1:0];

    // loads
    for (int p = 0; p < 2; p++) begin
      if (dq[p].size() > 0) begin
        if (dq[p][0].at_claim >= 0 && claim_pick() != dq[p][0].at_claim) begin
          // held until the claim is allocated in the next cycle
        end else if (missable(dq[p][0].pa >> 6, cycle + 1)) begin
          drive_request(p, dq[p][0].thr, dq[p][0].pa, dq[p][0].size, dq[p][0].sign, dq[p][0].alloc,
                        sent, dq[p][0].rob);
          if (sent) void'(dq[p].pop_front());
        end else void'(dq[p].pop_front());
      end else if (l2_inject[p]) begin
        automatic int sz = 3;
        automatic longint pa = (inject_line << 6) | longint'(inject_beat) << 5 | longint'($urandom_range(3) * 8);
        if (missable(inject_line, cycle + 1)) drive_request(p, 1'(p), pa, sz, 1'b0, 1'b1, sent);
      end else if ($urandom_range(99) < load_pct) begin
        random_request(p);
      end
    end
    l2_inject = '{0, 0};

    // flush
    if (dflush) begin
      flush_valid <= 1'b1;
      flush_thread <= dflush_thread;
      flush_rob <= dflush_rob;
      rob_next[dflush_thread] = dflush_rob;
      dflush = 1'b0;
    end else if ($urandom_range(999) < flush_pct) begin
      automatic bit t = 1'($urandom_range(1));
      automatic logic [ROB_W-1:0] r = rob_next[t] - ROB_W'($urandom_range(12));
      flush_valid <= 1'b1;
      flush_thread <= t;
      flush_rob <= r;
      rob_next[t] = r;
    end

    // settle
    for (int i = 0; i < settle_q.size(); i++) begin
      if (settle_q[i].due <= cycle + 1) begin
        vic_settled_valid <= 1'b1;
        vic_settled_mshr  <= settle_q[i].mshr[MSHR_IDX_W-1:0];
        settle_q.delete(i);
        break;
      end
    end

    // CSB stand-in
    if (!(sm_req_valid && !sm_req_ready) || sm_once) begin
      sm_req_valid <= 1'b0;
      if (dsm_q.size() > 0 || ($urandom_range(999) < sm_pct)) begin
        automatic dsm_t d;
        automatic int   idx = -1;
        automatic bit   ok = 1'b1;
        for (int i = 0; i < 16; i++) if (idx < 0 && !csb[i].busy) idx = i;
        if (dsm_q.size() > 0) d = dsm_q[0];
        else begin
          d.upgrade = $urandom_range(1);
          d.probe = $urandom_range(1);
          d.thr = $urandom_range(1);
          d.line = 0;
        end
        if (idx >= 0) begin
          automatic int way = 0;
          if (d.upgrade) begin
            ok = 1'b0;
            if (d.line == 0) begin
              for (int s = 0; s < 64 && !ok; s++)
              for (int w = 0; w < 8 && !ok; w++)
              if (arr_valid[s][w] && arr_state[s][w] == ST_S && !way_pending[s][w] && !holder.exists(
                      arr_line[s][w]
                  )) begin
                d.line = arr_line[s][w];
                way = w;
                ok = 1'b1;
              end
            end else begin
              for (int w = 0; w < 8; w++)
              if (arr_valid[d.line[SET_W-1:0]][w] && arr_line[d.line[SET_W-1:0]][w] == d.line) begin
                way = w;
                ok  = !holder.exists(d.line);
              end
            end
          end else if (d.line == 0) begin
            sm_fresh_line = sm_fresh_line + 64 + 1;
            d.line = sm_fresh_line;
          end
          if (ok) begin
            if (dsm_q.size() > 0) void'(dsm_q.pop_front());
            dsm_sent = 1'b1;
            sm_req_valid <= 1'b1;
            sm_req_thread <= d.thr;
            sm_req_idx <= idx[CSB_IDX_W-1:0];
            sm_req_line <= d.line[LINE_W-1:0];
            sm_req_upgrade <= d.upgrade;
            sm_req_way <= way[2:0];
            csb[idx].thr = d.thr;
            if (d.upgrade) begin
              way_pin[d.line[SET_W-1:0]][way] = 1'b1;
              if (d.probe) l2_probed[d.line] = 1'b1;
            end
          end else if (dsm_q.size() > 0) begin
            $display("tb_mshr: directed store miss for line %h dropped", d.line);
            void'(dsm_q.pop_front());
          end
        end
      end
    end
    for (int i = 0; i < 16; i++) begin
      if (csb[i].busy && csb[i].filled && csb[i].done_at >= 0 && csb[i].done_at <= cycle + 1) begin
        sm_done_valid <= 1'b1;
        sm_done_idx   <= i[CSB_IDX_W-1:0];
        csb[i].busy = 1'b0;
        if (holder.exists(csb[i].line)) holder[csb[i].line].store_done = 1'b1;
        break;
      end
    end

    // prefetch requests, one cycle each
    pf_req_valid <= 1'b0;
    if (dpf_q.size() > 0) begin
      automatic bit sm_next = dsm_sent || (sm_req_valid && !sm_req_ready);
      if ((!dpf_q[0].with_sm || sm_next) && (!dpf_q[0].with_load || p0_sent) &&
          (dpf_q[0].at_claim < 0 || claim_pick() == dpf_q[0].at_claim)) begin
        pf_req_valid <= 1'b1;
        pf_req_thread <= dpf_q[0].thr;
        pf_req_line <= dpf_q[0].line[LINE_W-1:0];
        void'(dpf_q.pop_front());
      end
    end else if (pf_pct > 0 && $urandom_range(99) < pf_pct) begin
      automatic longint l = pick_line(1'b0);
      if (!holder.exists(l) && missable(l, cycle + 1)) begin
        pf_req_valid <= 1'b1;
        pf_req_thread <= 1'($urandom_range(1));
        pf_req_line <= l[LINE_W-1:0];
      end
    end

    // WBB stand-in
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      wbb_valid[e] <= wbb_until[e] > cycle + 1;
      wbb_line[e*LINE_W+:LINE_W] <= wbb_l[e][LINE_W-1:0];
    end

    // handshake randomness
    acq_ready <= $urandom_range(99) < acq_rdy_pct;
    vic_allow <= $urandom_range(99) < vic_pct;
    vic_rot <= vic_rand ? 3'($urandom_range(7)) : 3'd0;
    if (bg_block) bg_rand <= 8'h00;
    else bg_rand <= ($urandom_range(99) < bg_pct) ? 8'hFF : 8'($urandom);
    gack_ready <= $urandom_range(99) < gack_pct;

  endtask

  // PHASES
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string name);
    automatic int n = 0;
    load_pct = 0;
    sm_pct = 0;
    flush_pct = 0;
    pf_pct = 0;
    wait_cycles(3);
    while (holder.size() > 0 || req_valid_s3 != 2'b00 || exp_valid != 2'b00 || dq[0].size() > 0 || dq[1].size() > 0 || dsm_q.size() > 0 || sm_req_valid || dpf_q.size() > 0 || pf_req_valid) begin
      @(posedge clk);
      n++;
      if (n > DRAIN_LIMIT) begin
        foreach (holder[l])
        $display(
            "tb_mshr: open line %h phase %0d inst %0d gack %0d live %0d/%0d",
            l,
            holder[l].phase,
            holder[l].inst_cyc,
            holder[l].gack_cyc,
            holder[l].live[0],
            holder[l].live[1]
        );
        fail($sformatf("%s did not drain", name));
      end
    end
    wait_cycles(8);
    $display("tb_mshr: %s done at cycle %0d", name, cycle);
  endtask

  task automatic push_pf(bit t, longint line, bit with_sm = 1'b0, bit with_load = 1'b0, int at_claim = -1);
    dpf_q.push_back('{thr: t, line: line, with_sm: with_sm, with_load: with_load, at_claim: at_claim});
  endtask

  task automatic wait_pf_sent();
    automatic int n = 0;
    while (dpf_q.size() > 0 || pf_req_valid) begin
      wait_cycles(1);
      if (++n > 200) fail("directed prefetch never driven");
    end
  endtask

  task automatic push_load(int p, bit t, longint pa, int size, bit sign, int rob = -1, int at_claim = -1);
    dq[p].push_back('{thr: t, pa: pa, size: size, sign: sign, alloc: 1'b1, rob: rob, at_claim: at_claim});
  endtask

  task automatic wait_quiet();
    automatic int n = 0;
    while (refused_age[0] > 0 || refused_age[1] > 0 || claim_left[0] > 0 || claim_left[1] > 0 ||
           hold_left[0] > 0 || hold_left[1] > 0) begin
      wait_cycles(1);
      if (++n > 200) fail("windows, claims and holds did not clear");
    end
  endtask

  // one miss every third cycle, so none is refused when the count is reached
  task automatic fill_thread(bit t, int count, longint first_line);
    for (int n = 0; held[t] < count; n++) begin
      if (n > 4 * MSHRS) fail($sformatf("thread %0d did not reach %0d MSHRs", t, count));
      push_load(0, t, (first_line + longint'(n)) << 6, 3, 1'b0);
      wait_cycles(3);
    end
  endtask

  task automatic refuse_claimant(bit t, longint pa, int rob);
    automatic int n = 0;
    push_load(0, t, pa, 3, 1'b0, rob);
    while (!(claim_left[t] > 0 && int'(claim_rob[t]) == rob)) begin
      wait_cycles(1);
      if (++n > 50) fail($sformatf("load at %h did not become the claimant of thread %0d", pa, t));
    end
  endtask

  // The drain offers a store miss for one cycle, so sm_once must be set.
  task automatic offer_store(bit t, longint line, output bit taken);
    automatic int base_taken = sm_taken[t];
    automatic int base_refused = sm_refused[t];
    automatic int base_found = sm_found[t];
    automatic int n = 0;
    dsm_q.push_back('{line: line, upgrade: 1'b0, probe: 1'b0, thr: t});
    while (sm_taken[t] == base_taken && sm_refused[t] == base_refused && sm_found[t] == base_found) begin
      wait_cycles(1);
      if (++n > 50) fail($sformatf("store miss for line %h never offered", line));
    end
    taken = sm_taken[t] != base_taken;
  endtask

  task automatic wait_acquired();
    automatic int n = 0;
    while (l2_q.size() < held[0] + held[1]) begin
      wait_cycles(1);
      if (++n > 200) fail("acquires of the held MSHRs not all sent");
    end
  endtask

  // The grants go out in acquire order, so the oldest acquires must be the thread's.
  task automatic release_fills(bit t, int count);
    automatic int target = fills_done[t] + count;
    automatic int n = 0;
    l2_allow = count;
    while (fills_done[t] < target) begin
      wait_cycles(1);
      if (++n > 100) fail($sformatf("%0d fills of thread %0d did not complete", count, t));
    end
  endtask

  task automatic reset_knobs();
    l2_lat = 12;
    l2_gap_pct = 0;
    l2_hold = 0;
    acq_rdy_pct = 100;
    vic_pct = 100;
    settle_max = 1;
    bg_pct = 100;
    gack_pct = 100;
    load_pct = 0;
    thread_mode = 2;
    hot_pct = 50;
    alloc_pct = 95;
    flush_pct = 0;
    sm_pct = 0;
    wbb_pct = 0;
    vic_rand = 1'b0;
    pf_pct = 0;
    bg_block = 1'b0;
    sm_once = 1'b0;
    l2_allow = 0;
  endtask

  // The knobs shared by the random runs, which then set their own
  task automatic random_knobs();
    reset_knobs();
    l2_gap_pct = 20;
    acq_rdy_pct = 70;
    vic_pct = 70;
    settle_max = 6;
    bg_pct = 60;
    gack_pct = 70;
    flush_pct = 8;
    wbb_pct = 30;
    vic_rand = 1'b1;
    alloc_pct = 90;
  endtask

  initial begin
    longint l;
    int base_cov;
    int open_count;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 20261;
    void'($urandom(seed));
    $display("tb_mshr: seed %0d", seed);
    req_valid_s3 = '0;
    req_alloc_s3 = '0;
    req_thread_s3 = '0;
    req_lq_idx_s3 = '0;
    req_rob_s3 = '0;
    req_pa_s3 = '0;
    req_size_s3 = '0;
    req_signed_s3 = '0;
    sm_req_valid = 1'b0;
    pf_req_valid = 1'b0;
    pf_req_thread = 1'b0;
    pf_req_line = '0;
    sm_req_thread = 1'b0;
    sm_req_idx = '0;
    sm_req_line = '0;
    sm_req_upgrade = 1'b0;
    sm_req_way = '0;
    sm_done_valid = 1'b0;
    sm_done_idx = '0;
    line_chk_line = '0;
    vic_settled_valid = 1'b0;
    vic_settled_mshr = '0;
    wbb_valid = '0;
    wbb_line = '0;
    acq_ready = 1'b1;
    gnt_valid = 1'b0;
    gnt_op = '0;
    gnt_param = '0;
    gnt_source = '0;
    gnt_beat = 1'b0;
    gnt_data = '0;
    gack_ready = 1'b1;
    flush_valid = 1'b0;
    flush_thread = 1'b0;
    flush_rob = '0;
    // At 4 MSHRs a floor of 2 leaves a cap of 2, where the fair-share limit can never act.
    mshr_floor = (MSHRS >= 16) ? 4'd4 : 4'd1;
    vic_allow = 1'b1;
    vic_rot = 3'd0;
    bg_rand = 8'hFF;
    exp_valid = 2'b00;
    touch_exp = 2'b00;
    held = '{0, 0};
    dem = '{0, 0};
    refused_age = '{0, 0};
    hold_left = '{0, 0};
    rob_next = '{8'd0, 8'd0};
    inject_line = -1;
    l2_busy = 1'b0;
    dflush = 1'b0;
    bad_grant = 1'b0;
    chk_line = 0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      wbb_until[e] = -1;
      wbb_l[e] = 0;
    end
    for (int i = 0; i < 16; i++)
    csb[i] = '{busy: 0, line: 0, upgrade: 0, way: 0, filled: 0, done_at: -1, thr: 0};
    for (int t = 0; t < 2; t++)
    for (int i = 0; i < LQ_PER_THR; i++) begin
      tgts[t][i].live = 1'b0;
      lq_busy[t][i]   = 1'b0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(4);

    // single miss, then two same-cycle misses to one line
    push_load(0, 0, 64'h1234_5678, 3, 1'b1);
    wait_cycles(1);
    push_load(0, 0, 64'h2000_0010, 2, 1'b1);
    push_load(1, 1, 64'h2000_0031, 0, 1'b1);
    drain("basic misses");
    if (cov_same_cycle == 0) fail("same-cycle merge not reached");

    // hit under fill, a beat not yet arrived, merges on the last beat and the install cycle
    l2_lat = 20;
    l2_beat_gap = 6;
    l = 64'h3000_0000 >> 6;
    push_load(0, 0, (l << 6) | 64'd8, 3, 1'b0);
    wait_cycles(2);
    while (!(holder.exists(l) && holder[l].phase == 2)) wait_cycles(1);
    for (int c = 0; c < 200; c++) begin
      if (holder.exists(l) && holder[l].inst_cyc >= 0 && cycle > holder[l].inst_cyc + 3) break;
      push_load(c % 2, 1'(c % 2), (l << 6) | longint'(((c * 7) % 8) * 8), 3, 1'(c % 3 == 0));
      wait_cycles(1);
    end
    l2_beat_gap = 0;
    drain("hit under fill");
    if (cov_hit_fill == 0 || cov_not_arrived == 0 || cov_window == 0)
      fail($sformatf(
           "hit-under-fill cases not reached (%0d %0d %0d)",
           cov_hit_fill,
           cov_not_arrived,
           cov_window
           ));
    if (cov_inst_cycle == 0) fail("merge in the install cycle not reached");

    // merge in the cycle of the final beat, injected by the L2
    l2_gap_pct = 0;
    for (int r = 0; r < 6; r++) begin
      inject_line = -2;
      l = (64'h3100_0000 >> 6) + r * 3;
      push_load(0, 0, (l << 6) | 64'd40, 3, 1'b0);
      wait_cycles(40);
    end
    drain("last-beat merge");
    if (cov_last_beat == 0) fail("merge in the final-beat cycle not reached");
    inject_line = -1;

    // flush cancels targets while the fill completes
    l2_lat = 30;
    for (int i = 0; i < 6; i++) push_load(i % 2, 1'b1, 64'h5000_0000 + i * 64 * 5, 3, 1'b0);
    wait_cycles(8);
    base_cov   = cov_flush;
    open_count = 0;
    for (int i = 0; i < LQ_PER_THR; i++) if (tgts[1][i].live) open_count++;
    dflush_thread = 1'b1;
    dflush_rob = rob_next[1] - 8'd6;
    dflush = 1'b1;
    drain("flush during fill");
    if (open_count == 0 || cov_flush - base_cov < open_count)
      fail("flush did not cancel the outstanding targets");

    // WBB holds the acquire
    reset_knobs();
    wbb_until[0] = cycle + 60;
    wbb_l[0] = 64'h6000_0000 >> 6;
    push_load(0, 0, 64'h6000_0008, 3, 1'b0);
    wait_cycles(30);
    if (line_out.exists(64'h6000_0000 >> 6)) fail("acquire sent while the WBB held the line");
    cov_wbb_wait++;
    drain("WBB wait");

    // store misses: GetM with merged loads, Upgrade granted, Upgrade probed
    dsm_q.push_back('{line: 64'h7000_0000 >> 6, upgrade: 0, probe: 0, thr: 0});
    wait_cycles(3);
    push_load(1, 1, 64'h7000_0010, 3, 1'b0);
    push_load(0, 0, 64'h7000_0028, 1, 1'b1);
    drain("GetM store miss");
    push_load(0, 1, 64'h7100_0000, 3, 1'b0);
    drain("line for Upgrade");
    dsm_q.push_back('{line: 64'h7100_0000 >> 6, upgrade: 1, probe: 0, thr: 1});
    drain("Upgrade store miss");
    push_load(0, 0, 64'h7200_0000, 3, 1'b0);
    drain("line for probed Upgrade");
    l2_lat = 20;
    dsm_q.push_back('{line: 64'h7200_0000 >> 6, upgrade: 1, probe: 1, thr: 0});
    wait_cycles(4);
    push_load(0, 0, 64'h7200_0030, 3, 1'b1);
    push_load(1, 1, 64'h7200_0008, 2, 1'b1);
    drain("probed Upgrade");
    if (cov_getm == 0 || cov_upgrade == 0 || cov_probed == 0)
      fail($sformatf("store-miss cases not reached (%0d %0d %0d)", cov_getm, cov_upgrade, cov_probed
           ));

    // prefetch MSHRs: a targetless fill, a demand merge, first uses around the install
    reset_knobs();
    base_cov = cov_pf_grant;
    l = 64'h8000_0000 >> 6;
    push_pf(1'b0, l);
    drain("lone prefetch");
    if (cov_pf_grant == base_cov || cov_pf_sent == 0 || cov_pf_marked == 0 || cov_pf_gack == 0)
      fail($sformatf("lone prefetch not granted, sent, marked and acknowledged (%0d %0d %0d %0d)",
                     cov_pf_grant - base_cov, cov_pf_sent, cov_pf_marked, cov_pf_gack));

    l2_lat = 30;
    base_cov = cov_pf_useful;
    l = 64'h8100_0000 >> 6;
    push_pf(1'b1, l);
    wait_pf_sent();
    wait_cycles(3);
    push_load(0, 1'b1, (l << 6) | 64'd8, 3, 1'b0);
    push_load(1, 1'b0, (l << 6) | 64'd48, 2, 1'b1);
    wait_cycles(4);
    push_load(1, 1'b1, (l << 6) | 64'd16, 3, 1'b0);
    drain("demand merge into a prefetch");
    if (cov_pf_useful - base_cov != 1 || cov_pf_unmarked == 0)
      fail($sformatf("merge into a prefetch gave %0d useful events", cov_pf_useful - base_cov));

    // The banks are held until both beats are in, then a load is sent at growing delays, so one
    // of them reaches S3 in the install cycle.
    l2_lat = 12;
    for (int d = 0; d < 4; d++) begin
      l = (64'h8200_0000 >> 6) + d * 5;
      bg_block = 1'b1;
      push_pf(1'(d % 2), l);
      wait_pf_sent();
      while (!(holder.exists(l) && holder[l].present == 2'b11)) wait_cycles(1);
      wait_cycles(2);
      bg_block = 1'b0;
      wait_cycles(d);
      push_load(d % 2, 1'(d % 2), (l << 6) | 64'd24, 3, 1'b0);
      drain($sformatf("prefetch use at install delay %0d", d));
    end
    if (cov_pf_install_use == 0) fail("first use of a prefetch in its install cycle not reached");

    // loads on both pipes in the cycle of a prefetch's final beat
    base_cov = cov_last_beat;
    for (int r = 0; r < 4; r++) begin
      inject_line = -2;
      l = (64'h8300_0000 >> 6) + r * 3;
      push_pf(1'(r % 2), l);
      wait_cycles(40);
    end
    drain("last-beat merge into a prefetch");
    inject_line = -1;
    if (cov_last_beat == base_cov) fail("merge in a prefetch's final-beat cycle not reached");

    // prefetch refusals: a line in an MSHR, in a fill buffer, allocated by a pipe, a store miss
    reset_knobs();
    l2_lat = 20;
    l = 64'h8400_0000 >> 6;
    push_load(0, 1'b0, l << 6, 3, 1'b0);
    wait_cycles(4);
    push_pf(1'b1, l);
    l2_beat_gap = 8;
    l = 64'h8500_0000 >> 6;
    push_load(1, 1'b1, l << 6, 3, 1'b0);
    while (!(holder.exists(l) && holder[l].phase == 2)) wait_cycles(1);
    push_pf(1'b0, l);
    wait_pf_sent();
    l2_beat_gap = 0;
    l = 64'h8600_0000 >> 6;
    push_load(0, 1'b0, (l << 6) | 64'd8, 3, 1'b0);
    push_pf(1'b0, l, 1'b0, 1'b1);
    wait_pf_sent();
    dsm_q.push_back('{line: 64'h8700_0000 >> 6, upgrade: 0, probe: 0, thr: 1});
    push_pf(1'b0, 64'h8800_0000 >> 6, 1'b1, 1'b0);
    drain("prefetch on a held line");
    if (cov_pf_held_mshr == 0 || cov_pf_held_fb == 0 || cov_pf_held_pipe == 0 || cov_pf_refused[PF_SM] == 0)
      fail($sformatf("held-line prefetch refusals not reached (%0d %0d %0d %0d)", cov_pf_held_mshr,
                     cov_pf_held_fb, cov_pf_held_pipe, cov_pf_refused[PF_SM]));

    // Thread 1 fills its cap with the L2 stalled, so its refusals leave its window closed. Both
    // threads' prefetches are then refused at the reserves, thread 1's also at its cap.
    reset_knobs();
    l2_hold = 1'b1;
    thread_mode = 1;
    hot_pct = 0;
    alloc_pct = 100;
    load_pct = 100;
    base_cov = cov_cap_closed;
    while (held[1] < MSHRS - floor_now() || cov_cap_closed == base_cov) wait_cycles(1);
    load_pct = 0;
    wait_cycles(2);
    if (refused_age[1] != 0) fail("a refusal at the cap opened the window");
    while (claim_left[1] > 0) wait_cycles(1);
    push_pf(1'b0, 64'h8900_0000 >> 6);
    push_pf(1'b1, 64'h8a00_0000 >> 6);
    wait_pf_sent();
    wait_cycles(2);
    if (refused_age[0] != 0) fail("a refused prefetch opened the window");
    l2_hold = 1'b0;
    drain("prefetch at the cap");
    if (cov_pf_refused[PF_RESERVE] == 0 || cov_pf_refused[PF_RESERVE|PF_CAP] == 0)
      fail("prefetch refusals at the reserve and the cap not reached");

    // A prefetch of thread 0 is granted, then thread 1 is refused below its cap and opens its
    // window. Once thread 1's claim has ended and the MSHRs drain, thread 0's prefetch meets the
    // window alone, and after it closes, a grant.
    reset_knobs();
    l2_lat = 2;
    l2_hold = 1'b1;
    push_pf(1'b0, 64'h8b00_0000 >> 6);
    wait_pf_sent();
    thread_mode = 1;
    hot_pct = 0;
    alloc_pct = 100;
    load_pct = 100;
    while (refused_age[1] == 0) wait_cycles(1);
    load_pct = 0;
    l2_hold = 1'b0;
    while (refused_age[1] > 0 && (claim_left[1] > 0 || MSHRS - held[0] - held[1] - 1 < reserve(0) + reserve(1)))
      wait_cycles(1);
    if (refused_age[1] < 4) fail("window closed before the MSHRs drained");
    push_pf(1'b0, 64'h8c00_0000 >> 6);
    wait_pf_sent();
    while (refused_age[1] > 0) wait_cycles(1);
    push_pf(1'b0, 64'h8d00_0000 >> 6);
    drain("prefetch against the fair-share window");
    if (cov_pf_refused[PF_WINDOW] == 0) fail("prefetch refusal by the window alone not reached");

    // Floor, cap and fair share with the L2 stalled. Claims take most MSHRs that free while a
    // window is open, so at 4 MSHRs a round can pass without a fair-share refusal, and the
    // rounds repeat until every case is reached.
    for (int round = 0; round < 8 && (cov_cap == 0 || cov_fair == 0 || cov_floor_only == 0); round++) begin
      reset_knobs();
      l2_hold = 1'b1;
      thread_mode = 1;
      hot_pct = 0;
      alloc_pct = 100;
      load_pct = 100;
      wait_cycles(40);
      thread_mode = 0;
      wait_cycles(40);
      thread_mode = 2;
      l2_hold = 1'b0;
      wait_cycles(300);
      load_pct = 0;
      drain($sformatf("quota round %0d", round));
    end
    if (cov_cap == 0 || cov_fair == 0 || cov_floor_only == 0)
      fail($sformatf("floor, cap or fair-share case not reached (%0d %0d %0d)", cov_floor_only, cov_cap,
                     cov_fair));

    // Thread 0 fills its cap with the L2 held and its claimant is refused at the cap, so both
    // windows stay closed. The first MSHR the thread frees goes to the claimant's line, ahead of a
    // younger miss of the thread in every cycle, and the GetS leaves before the claimant returns.
    begin
      automatic longint line_a = 64'h9100_0000 >> 6;
      automatic int rob_a, base, n;
      reset_knobs();
      wait_quiet();
      l2_hold = 1'b1;
      fill_thread(1'b0, MSHRS - floor_now(), 64'h9000_0000 >> 6);
      rob_a = int'(rob_next[0]);
      refuse_claimant(1'b0, (line_a << 6) | 64'd8, rob_a);
      base = cov_claim_alloc;
      l2_hold = 1'b0;
      for (n = 0; cov_claim_alloc == base; n++) begin
        if (n > 200) fail("no claim allocated once the thread freed an MSHR");
        if (dq[1].size() == 0) push_load(1, 1'b0, 64'h9200_0000, 3, 1'b0, (rob_a + 40) % 256);
        wait_cycles(1);
      end
      if (!holder.exists(line_a) || !holder[line_a].claim || holder[line_a].thr != 1'b0)
        fail("the freed MSHR did not go to the claimant's line");
      for (n = 0; !line_out.exists(line_a); n++) begin
        if (n > 200) fail("no GetS for the claimant's line");
        wait_cycles(1);
      end
      base = cov_claim_return;
      push_load(0, 1'b0, (line_a << 6) | 64'd8, 3, 1'b0, rob_a);
      wait_cycles(4);
      if (cov_claim_return == base) fail("the returning claimant did not merge into its MSHR");
      drain("claim allocated while the claimant is away");
    end

    // loads of both threads to the claimant's line in the allocation cycle
    begin
      automatic longint line_b = 64'h9400_0000 >> 6;
      automatic int rob_b, base, n;
      reset_knobs();
      wait_quiet();
      l2_hold = 1'b1;
      fill_thread(1'b0, MSHRS - floor_now(), 64'h9300_0000 >> 6);
      rob_b = int'(rob_next[0]);
      refuse_claimant(1'b0, (line_b << 6) | 64'd16, rob_b);
      base = cov_claim_merge_now;
      push_load(0, 1'b0, (line_b << 6) | 64'd40, 3, 1'b0, (rob_b + 3) % 256, 0);
      push_load(1, 1'b1, (line_b << 6) | 64'd56, 2, 1'b1, -1, 0);
      l2_hold = 1'b0;
      for (n = 0; dq[0].size() > 0 || dq[1].size() > 0; n++) begin
        if (n > 200) fail("loads for the claim allocation cycle never issued");
        wait_cycles(1);
      end
      wait_cycles(2);
      if (cov_claim_merge_now - base != 2)
        fail($sformatf("%0d of 2 loads merged in the claim allocation cycle", cov_claim_merge_now - base));
      drain("merges in the claim allocation cycle");
    end

    // Thread 1 allocates the claimant's line, which ends the claim with no allocation. A younger
    // load refused later becomes the claimant and takes the thread's next free MSHR.
    begin
      automatic longint line_c = 64'h9600_0000 >> 6;
      automatic longint line_d = 64'h9700_0000 >> 6;
      automatic int rob_c, base, n;
      reset_knobs();
      wait_quiet();
      l2_hold = 1'b1;
      fill_thread(1'b0, MSHRS - floor_now(), 64'h9500_0000 >> 6);
      rob_c = int'(rob_next[0]);
      refuse_claimant(1'b0, line_c << 6, rob_c);
      base = cov_claim_held;
      push_load(1, 1'b1, (line_c << 6) | 64'd24, 3, 1'b0);
      for (n = 0; cov_claim_held == base; n++) begin
        if (n > 50) fail("the claim did not find its line held");
        wait_cycles(1);
      end
      if (!holder.exists(line_c) || holder[line_c].thr != 1'b1 || holder[line_c].claim)
        fail("the claimant's line is not held by thread 1's miss alone");
      wait_cycles(3);
      refuse_claimant(1'b0, line_d << 6, (rob_c + 5) % 256);
      base = cov_claim_alloc;
      l2_hold = 1'b0;
      for (n = 0; cov_claim_alloc == base; n++) begin
        if (n > 200) fail("no claim allocated after the held line ended the first claim");
        wait_cycles(1);
      end
      if (!holder.exists(line_d) || !holder[line_d].claim || holder[line_d].thr != 1'b0)
        fail("the freed MSHR did not go to the younger claimant's line");
      drain("claim ended by its line held");
    end

    // Thread u fills its cap and thread t its floor. A miss of t is then refused below its cap
    // and opens its window, and u's claimant is refused at its cap. As u frees MSHRs, t's claims
    // take them while u holds N/2 or more, until both claims can be allocated in one cycle, where
    // u must go first because t was allocated last. Each thread plays u once. The floor is raised
    // at 16 MSHRs so that u reaches N/2 - 1 within the 16 cycles of its claim.
    mshr_floor = (MSHRS >= 16) ? 4'd6 : 4'd1;
    for (int first = 0; first < 2; first++) begin
      automatic bit u = 1'(first);
      automatic bit t = !u;
      automatic longint base_pa = 64'h9800_0000 + longint'(first) * 64'h10_0000;
      automatic int rob_t, base, n;
      reset_knobs();
      wait_quiet();
      l2_hold = 1'b1;
      fill_thread(u, MSHRS - floor_now(), base_pa >> 6);
      fill_thread(t, floor_now(), (base_pa + 64'h1_0000) >> 6);
      rob_t = int'(rob_next[t]);
      refuse_claimant(t, base_pa + 64'h2_0000, rob_t);
      refuse_claimant(u, base_pa + 64'h3_0000, int'(rob_next[u]));
      if (refused_age[t] == 0 || refused_age[u] != 0) fail("windows not set up for the claim order");
      base = cov_claim_pick[u];
      l2_hold = 1'b0;
      for (n = 1; cov_claim_pick[u] == base; n++) begin
        if (n > 100) fail($sformatf("thread %0d's claim never went first", u));
        if (dq[1].size() == 0)
          push_load(1, t, base_pa + 64'h4_0000 + longint'(n) * 64, 3, 1'b0, (rob_t + n) % 256);
        wait_cycles(1);
      end
      drain($sformatf("claims of both threads, thread %0d first", u));
    end
    if (cov_claim_pick[0] == 0 || cov_claim_pick[1] == 0)
      fail("claim order not reached for both threads");

    // As above with thread 0 at its cap and thread 1 at its floor, thread 1's claim takes the
    // first free MSHR and thread 0's waits until it holds fewer than N/2. A thread 1 prefetch in
    // that cycle then fails only for the claim allocation. At 4 MSHRs the reserve refuses it too.
    if (MSHRS == 16) begin
      automatic int base, n;
      reset_knobs();
      wait_quiet();
      l2_hold = 1'b1;
      fill_thread(1'b0, MSHRS - floor_now(), 64'h9a00_0000 >> 6);
      fill_thread(1'b1, floor_now(), 64'h9b00_0000 >> 6);
      refuse_claimant(1'b1, 64'h9c00_0000, int'(rob_next[1]));
      refuse_claimant(1'b0, 64'h9d00_0000, int'(rob_next[0]));
      push_pf(1'b1, 64'h9e00_0000 >> 6, 1'b0, 1'b0, 0);
      base = cov_pf_refused[PF_CLAIM_ALLOC];
      l2_hold = 1'b0;
      wait_pf_sent();
      wait_cycles(1);
      if (cov_pf_refused[PF_CLAIM_ALLOC] == base)
        fail("prefetch in a claim allocation cycle not refused by the allocation alone");
      drain("prefetch in a claim allocation cycle");
    end
    mshr_floor = (MSHRS >= 16) ? 4'd4 : 4'd1;

    // An older pipe 1 miss goes before the pipe 0 miss of its cycle when one MSHR is left.
    if (MSHRS == 16) begin
      automatic int base_yield, base_rob;
      reset_knobs();
      wait_quiet();
      l2_lat = 60;
      base_yield = cov_claim_yield;
      base_rob = int'(rob_next[0]);
      for (int n = 0; held[0] < MSHRS - floor_now() - 1; n++) begin
        push_load(0, 1'b0, 64'h5300_0000 + longint'(n) * 64, 3, 1'b0, (base_rob + n % 16) % 256);
        wait_cycles(3);
      end
      push_load(0, 1'b0, 64'h5400_0000, 3, 1'b0, (base_rob + 30) % 256);
      push_load(1, 1'b0, 64'h5400_0040, 3, 1'b0, (base_rob + 20) % 256);
      wait_cycles(3);
      if (cov_claim_yield == base_yield) fail("pipe 0 did not give way to an older pipe 1 miss");
      if (!holder.exists(64'h5400_0040 >> 6) || holder.exists(64'h5400_0000 >> 6))
        fail("the older pipe 1 miss did not take the last MSHR");
      drain("older pipe 1 miss first");
    end

    // STORE-MISS HOLD
    // Thread 0 runs a load stream at its cap with the L2 held, and its store miss is refused.
    // The MSHR that frees next stays free through the loads of the following cycles, and the
    // claim stays back, until the store is offered again and takes it.
    begin
      automatic longint line_s = 64'ha100_0000 >> 6;
      automatic int base_load, base_claim, base_taken;
      automatic bit taken;
      reset_knobs();
      wait_quiet();
      sm_once = 1'b1;
      l2_hold = 1'b1;
      fill_thread(1'b0, MSHRS - floor_now(), 64'ha000_0000 >> 6);
      wait_acquired();
      thread_mode = 0;
      hot_pct = 0;
      alloc_pct = 100;
      load_pct = 100;
      wait_cycles(4);
      offer_store(1'b0, line_s, taken);
      if (taken) fail("store miss at the cap was taken");
      base_load = cov_hold_load;
      base_claim = cov_hold_claim;
      base_taken = cov_hold_taken;
      release_fills(1'b0, 1);
      for (int n = 0; cov_hold_load == base_load; n++) begin
        if (n > 40) fail("no load refused for the hold with an MSHR free");
        wait_cycles(1);
      end
      wait_cycles(2);
      if (cov_hold_claim == base_claim) fail("the claim was not kept back by the hold");
      offer_store(1'b0, line_s, taken);
      if (!taken || cov_hold_taken == base_taken)
        fail("store miss offered again during its hold did not take the freed MSHR");
      load_pct = 0;
      l2_hold = 1'b0;
      drain("store miss offered again during its hold");
    end

    // As above with no second offer. The claim takes the freed MSHR in the first cycle after
    // the 16 of the hold. Once the L2 runs and the claim has ended, a load of the thread takes
    // an MSHR again.
    begin
      automatic int base_load, base_timeout, base_claim, base_alloc, n;
      automatic bit taken;
      reset_knobs();
      wait_quiet();
      sm_once = 1'b1;
      l2_hold = 1'b1;
      fill_thread(1'b0, MSHRS - floor_now(), 64'ha200_0000 >> 6);
      wait_acquired();
      thread_mode = 0;
      hot_pct = 0;
      alloc_pct = 100;
      load_pct = 100;
      wait_cycles(4);
      offer_store(1'b0, 64'ha300_0000 >> 6, taken);
      if (taken) fail("store miss at the cap was taken");
      base_load = cov_hold_load;
      base_timeout = cov_hold_timeout;
      base_claim = cov_claim_alloc;
      release_fills(1'b0, 1);
      for (int n = 0; cov_hold_load == base_load; n++) begin
        if (n > 40) fail("no load refused for the hold with an MSHR free");
        wait_cycles(1);
      end
      if (cov_claim_alloc != base_claim) fail("claim allocated during the hold");
      for (int n = 0; cov_hold_timeout == base_timeout; n++) begin
        if (n > 40) fail("the hold did not end after 16 cycles");
        wait_cycles(1);
      end
      for (n = 0; cov_claim_alloc == base_claim; n++) begin
        if (n > 2) fail("the claim did not take the freed MSHR after the hold");
        wait_cycles(1);
      end
      load_pct = 0;
      l2_hold = 1'b0;
      for (n = 0; claim_left[0] > 0; n++) begin
        if (n > 40) fail("the claim did not end after the hold");
        wait_cycles(1);
      end
      base_alloc = cov_load_alloc[0];
      push_load(0, 1'b0, 64'ha300_1000, 3, 1'b0);
      for (n = 0; cov_load_alloc[0] == base_alloc; n++) begin
        if (n > 40) fail("no load of the thread took an MSHR after the hold");
        wait_cycles(1);
      end
      drain("store-miss hold ended by time");
    end

    // Thread 0 holds one MSHR beyond its floor and thread 1 the rest, so thread 0's store miss
    // is refused for want of a free MSHR. Two of thread 0's fills complete. A load below the
    // floor then takes an MSHR in the hold, and the next load, at the floor, is refused.
    begin
      automatic int base_below, base_load;
      automatic bit taken;
      reset_knobs();
      wait_quiet();
      sm_once = 1'b1;
      l2_hold = 1'b1;
      fill_thread(1'b0, floor_now() + 1, 64'ha400_0000 >> 6);
      fill_thread(1'b1, MSHRS - floor_now() - 1, 64'ha500_0000 >> 6);
      wait_acquired();
      if (held[0] + held[1] != MSHRS) fail("MSHRs not all held before the floor case");
      offer_store(1'b0, 64'ha600_0000 >> 6, taken);
      if (taken) fail("store miss with no free MSHR was taken");
      release_fills(1'b0, 2);
      base_below = cov_hold_below;
      base_load = cov_hold_load;
      push_load(0, 1'b0, 64'ha700_0008, 3, 1'b0);
      for (int n = 0; cov_hold_below == base_below; n++) begin
        if (n > 40) fail("load below the floor not allocated during the hold");
        wait_cycles(1);
      end
      push_load(0, 1'b0, 64'ha700_1010, 3, 1'b0);
      for (int n = 0; cov_hold_load == base_load; n++) begin
        if (n > 40) fail("load at the floor not refused for the hold");
        wait_cycles(1);
      end
      l2_hold = 1'b0;
      drain("store-miss hold below the floor");
    end

    // Thread 0 at its cap has its store miss refused and one fill completes. Its prefetch then
    // fails for the hold alone, and a prefetch after the hold is granted.
    begin
      automatic int base_refused, base_grant, n;
      automatic bit taken;
      reset_knobs();
      wait_quiet();
      sm_once = 1'b1;
      l2_hold = 1'b1;
      fill_thread(1'b0, MSHRS - floor_now(), 64'ha800_0000 >> 6);
      wait_acquired();
      offer_store(1'b0, 64'ha900_0000 >> 6, taken);
      if (taken) fail("store miss at the cap was taken");
      release_fills(1'b0, 1);
      base_refused = cov_pf_refused[PF_HOLD];
      push_pf(1'b0, 64'haa00_0000 >> 6);
      wait_pf_sent();
      wait_cycles(1);
      if (cov_pf_refused[PF_HOLD] == base_refused) fail("prefetch not refused for the hold alone");
      for (n = 0; hold_left[0] > 0; n++) begin
        if (n > 20) fail("the hold did not end");
        wait_cycles(1);
      end
      base_grant = cov_pf_grant;
      push_pf(1'b0, 64'hab00_0000 >> 6);
      wait_pf_sent();
      wait_cycles(1);
      if (cov_pf_grant == base_grant) fail("prefetch after the hold not granted");
      l2_hold = 1'b0;
      drain("prefetch during the store-miss hold");
    end

    // With the floor at N/2 both threads fill their caps, so thread 0's store miss is refused at
    // its cap and opens no window. The floor then drops, a fill of thread 0 completes, and a load
    // of thread 0 is refused for the hold alone. Its window stays closed, so thread 1, holding
    // N/2, takes the free MSHR.
    begin
      automatic int base_load, base_alloc;
      automatic bit taken;
      reset_knobs();
      wait_quiet();
      sm_once = 1'b1;
      l2_hold = 1'b1;
      mshr_floor = 4'(MSHRS / 2);
      fill_thread(1'b0, MSHRS / 2, 64'hac00_0000 >> 6);
      fill_thread(1'b1, MSHRS / 2, 64'had00_0000 >> 6);
      wait_acquired();
      offer_store(1'b0, 64'hae00_0000 >> 6, taken);
      if (taken) fail("store miss at the cap was taken");
      if (refused_age[0] != 0) fail("a store miss refused at the cap opened the window");
      mshr_floor = (MSHRS >= 16) ? 4'd4 : 4'd1;
      release_fills(1'b0, 1);
      base_load = cov_hold_load;
      push_load(0, 1'b0, 64'haf00_0000, 3, 1'b0);
      for (int n = 0; cov_hold_load == base_load; n++) begin
        if (n > 40) fail("load not refused for the hold alone");
        wait_cycles(1);
      end
      wait_cycles(1);
      if (refused_age[0] != 0) fail("a refusal for the hold alone opened the window");
      base_alloc = cov_load_alloc[1];
      push_load(0, 1'b1, 64'haf00_1000, 3, 1'b0);
      for (int n = 0; cov_load_alloc[1] == base_alloc; n++) begin
        if (n > 40) fail("thread 1 at N/2 refused beside the hold of thread 0");
        wait_cycles(1);
      end
      l2_hold = 1'b0;
      drain("store-miss hold and the fair-share window");
    end

    // The hold also ends when a store miss of the thread finds its line held. Here the line is
    // one of the thread's own misses, and the claim takes the next MSHR that frees.
    begin
      automatic int base_found, base_claim, n;
      automatic bit taken;
      reset_knobs();
      wait_quiet();
      sm_once = 1'b1;
      l2_hold = 1'b1;
      fill_thread(1'b0, MSHRS - floor_now(), 64'hb000_0000 >> 6);
      wait_acquired();
      thread_mode = 0;
      hot_pct = 0;
      alloc_pct = 100;
      load_pct = 100;
      wait_cycles(4);
      offer_store(1'b0, 64'hb100_0000 >> 6, taken);
      if (taken) fail("store miss at the cap was taken");
      base_found = cov_hold_found;
      offer_store(1'b0, 64'hb000_0000 >> 6, taken);
      if (taken || cov_hold_found == base_found) fail("store miss did not find its line held during the hold");
      if (hold_left[0] != 0) fail("the hold outlived the store miss that found its line held");
      base_claim = cov_claim_alloc;
      release_fills(1'b0, 1);
      for (n = 0; cov_claim_alloc == base_claim; n++) begin
        if (n > 4) fail("the claim did not take the freed MSHR after the hold ended");
        wait_cycles(1);
      end
      load_pct = 0;
      l2_hold = 1'b0;
      drain("store-miss hold ended by a held line");
    end

    // a floor above both clamps, with the L2 stalled
    reset_knobs();
    mshr_floor = 4'd15;
    l2_hold = 1'b1;
    hot_pct = 0;
    alloc_pct = 100;
    load_pct = 100;
    wait_cycles(60);
    l2_hold = 1'b0;
    wait_cycles(100);
    load_pct = 0;
    drain("floor clamp");
    mshr_floor = (MSHRS >= 16) ? 4'd4 : 4'd1;

    // random traffic, the last two runs starve GrantAck so grant beats back up
    for (int run = 0; run < 6; run++) begin
      random_knobs();
      l2_lat = 8 + (run % 3) * 10;
      bg_pct = (run == 3) ? 10 : 60;
      gack_pct = (run >= 4) ? 5 : 70;
      load_pct = 60;
      sm_pct = 30;
      hot_pct = 60;
      wait_cycles(4000);
      drain($sformatf("random run %0d", run));
    end
    if (gnt_stall_cycles == 0) fail("grant back-pressure not reached");

    // random traffic with prefetch requests
    for (int run = 0; run < 3; run++) begin
      random_knobs();
      l2_lat = 8 + run * 8;
      load_pct = 60;
      sm_pct = 20;
      hot_pct = 70;
      pf_pct = 30;
      wait_cycles(4000);
      drain($sformatf("random run %0d with prefetches", run));
    end

    // random traffic with store misses offered once, as the drain does, so holds end by time
    // and by a second offer
    begin
      automatic int base_timeout = cov_hold_timeout;
      automatic int base_taken = cov_hold_taken;
      random_knobs();
      l2_lat = 16;
      load_pct = 70;
      sm_pct = 60;
      sm_once = 1'b1;
      hot_pct = 60;
      pf_pct = 30;
      wait_cycles(4000);
      drain("random run with store misses offered once");
      if (cov_hold_timeout == base_timeout || cov_hold_taken == base_taken)
        fail("random holds did not end both by time and by a second offer");
    end

    // refill bandwidth, one thread at its cap against a 24-cycle L2
    if (MSHRS == 16) begin
      reset_knobs();
      l2_lat = 24;
      thread_mode = 0;
      hot_pct = 0;
      alloc_pct = 100;
      load_pct = 100;
      wait_cycles(300);
      beats_seen  = 0;
      count_beats = 1'b1;
      wait_cycles(2000);
      count_beats = 1'b0;
      $display("tb_mshr: refill %0.2f bytes/cycle with %0d MSHRs of one thread, L2 latency %0d",
               real'(beats_seen * 32) / 2000.0, MSHRS - floor_now(), l2_lat);
      if (beats_seen * 32 < 24 * 2000) fail("refill below 24 bytes/cycle");
      drain("refill");
    end else begin
      $display("tb_mshr: refill measurement needs the 16-MSHR build, not run at %0d MSHRs", MSHRS);
    end

    // grant for a source with no acquire must raise err
    expect_err = 1'b1;
    err_seen   = 1'b0;
    bad_grant  = 1'b1;
    wait_cycles(4);
    if (!err_seen) fail("err did not pulse for a grant with no acquire");
    expect_err = 1'b0;
    wait_cycles(2);

    // A beat of another source between the two beats of a GrantData must raise err. The
    // entry is left waiting for a beat that is never accepted, so this case comes last.
    l2_lat = 20;
    l2_beat_gap = 6;
    l = 64'h3400_0000 >> 6;
    push_load(0, 0, l << 6, 3, 1'b0);
    while (!(holder.exists(l) && holder[l].phase == 2)) wait_cycles(1);
    expect_err = 1'b1;
    err_seen   = 1'b0;
    bad_source = (holder[l].src + 1) % MSHRS;
    bad_grant  = 1'b1;
    wait_cycles(3);
    if (!err_seen) fail("err did not pulse for a beat of another source inside a GrantData");

    $display(
        "tb_mshr: cases same-cycle %0d last-beat %0d install-cycle %0d hit-under-fill %0d not-arrived %0d window %0d",
        cov_same_cycle, cov_last_beat, cov_inst_cycle, cov_hit_fill, cov_not_arrived, cov_window);
    $display(
        "tb_mshr: cases flush %0d floor %0d cap %0d fair %0d slot-full %0d GetM %0d Upgrade %0d probed %0d",
        cov_flush, cov_floor_only, cov_cap, cov_fair, cov_slot_full, cov_getm, cov_upgrade,
        cov_probed);
    $display(
        "tb_mshr: prefetch grant %0d sent %0d useful %0d marked %0d unmarked %0d install-use %0d acked %0d",
        cov_pf_grant, cov_pf_sent, cov_pf_useful, cov_pf_marked, cov_pf_unmarked, cov_pf_install_use,
        cov_pf_gack);
    $display(
        "tb_mshr: prefetch refused mshr %0d fb %0d pipe %0d sm %0d reserve %0d reserve+cap %0d window %0d, cap refusals with the window closed %0d",
        cov_pf_held_mshr, cov_pf_held_fb, cov_pf_held_pipe, cov_pf_refused[PF_SM],
        cov_pf_refused[PF_RESERVE], cov_pf_refused[PF_RESERVE|PF_CAP], cov_pf_refused[PF_WINDOW],
        cov_cap_closed);
    $display(
        "tb_mshr: claims allocated %0d, merged in the allocation cycle %0d, merged later %0d, found held %0d, moved %0d",
        cov_claim_alloc, cov_claim_merge_now, cov_claim_return, cov_claim_held, cov_claim_move);
    $display(
        "tb_mshr: both claims ready, thread 0 first %0d, thread 1 first %0d, pipe 0 gave way %0d, prefetches refused by a claim %0d, by a claim allocation alone %0d",
        cov_claim_pick[0], cov_claim_pick[1], cov_claim_yield, cov_pf_refused[PF_CLAIM],
        cov_pf_refused[PF_CLAIM_ALLOC]);
    $display(
        "tb_mshr: store-miss holds %0d, loads refused %0d, claims kept back %0d, loads below the floor %0d, taken again %0d, line found held %0d, timed out %0d, prefetches refused %0d",
        cov_hold_start, cov_hold_load, cov_hold_claim, cov_hold_below, cov_hold_taken, cov_hold_found,
        cov_hold_timeout, cov_pf_refused[PF_HOLD]);
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
