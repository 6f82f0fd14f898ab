// MSHR array: victim, acquire and grant sequencing, and target tables up to the first beat.
module lw_mshr_entry #(
    parameter MSHRS        = 16,
    parameter TARGETS      = 8,
    parameter FILL_BUFFERS = 4,
    parameter WBB_ENTRIES  = 8,
    parameter CSB_IDX_W    = 4,
    parameter ROB_W        = 8,
    parameter PA_W         = 44,
    parameter SET_W        = 6,
    parameter LINE_W       = 38,
    parameter SRC_W        = 4,
    parameter MSHR_IDX_W   = 4,
    parameter FB_IDX_W     = 2,
    parameter TGT_IDX_W    = 3,
    parameter TGT_W        = 23
) (
    input wire clk,
    input wire rst_n,

    // NEW MSHRS
    input wire [             1:0] al_valid,
    input wire [2*MSHR_IDX_W-1:0] al_idx,
    input wire [             1:0] al_thread,
    input wire [      2*PA_W-1:0] al_pa,
    input wire                    sm_al_valid,
    input wire [  MSHR_IDX_W-1:0] sm_al_idx,
    input wire                    sm_req_thread,
    input wire [   CSB_IDX_W-1:0] sm_req_idx,
    input wire [      LINE_W-1:0] sm_req_line,
    input wire                    sm_req_upgrade,
    input wire [             2:0] sm_req_way,
    input wire                    la_valid,  // claim or prefetch, no target
    input wire [  MSHR_IDX_W-1:0] la_idx,
    input wire                    la_thread,
    input wire [      LINE_W-1:0] la_line,
    input wire                    la_pf,

    // TARGET WRITES
    input wire [             1:0] tw_valid,
    input wire [2*MSHR_IDX_W-1:0] tw_midx,
    input wire [ 2*TGT_IDX_W-1:0] tw_slot,
    input wire [     2*TGT_W-1:0] tw_data,

    // FLUSH
    input wire             flush_valid,
    input wire             flush_thread,
    input wire [ROB_W-1:0] flush_rob,

    // STATE VIEW
    output wire [           MSHRS-1:0] mshr_valid,
    output wire [           MSHRS-1:0] mshr_free,
    output wire [           MSHRS-1:0] mshr_open,
    output wire [    MSHRS*LINE_W-1:0] mshr_line,
    output wire [   MSHRS*TARGETS-1:0] mshr_tlive,
    output wire [   MSHRS*TARGETS-1:0] mshr_tthr,
    output wire [           MSHRS-1:0] mshr_pf,
    output wire [           MSHRS-1:0] mshr_thread,
    output wire [2*(MSHR_IDX_W+1)-1:0] held,
    output wire [2*(MSHR_IDX_W+1)-1:0] dem,
    output wire                        fr_valid,  // an MSHR frees at this edge
    output wire                        fr_thread,
    output wire                        fr_pf,

    // VICTIM
    output wire                           vic_req_valid,
    output wire [         MSHR_IDX_W-1:0] vic_req_mshr,
    output wire                           vic_req_thread,
    output wire [              SET_W-1:0] vic_req_set,
    input  wire                           vic_gnt,
    input  wire [                    2:0] vic_way,
    input  wire                           vic_settled_valid,
    input  wire [         MSHR_IDX_W-1:0] vic_settled_mshr,
    input  wire [              MSHRS-1:0] slot_hold,
    input  wire [              MSHRS-1:0] slot_busy,
    input  wire [        MSHRS*SET_W-1:0] slot_set,
    input  wire [            MSHRS*3-1:0] slot_way,
    input  wire [       FILL_BUFFERS-1:0] fb_unshown,
    input  wire [FILL_BUFFERS*LINE_W-1:0] fb_line,
    output reg  [              MSHRS-1:0] rsv_valid,
    output reg  [        MSHRS*SET_W-1:0] rsv_set,
    output reg  [            MSHRS*3-1:0] rsv_way,
    input  wire [        WBB_ENTRIES-1:0] wbb_valid,
    input  wire [ WBB_ENTRIES*LINE_W-1:0] wbb_line,

    // ACQUIRE
    output reg              acq_valid,
    output reg  [      1:0] acq_op,
    output reg  [ PA_W-1:0] acq_addr,
    output reg  [SRC_W-1:0] acq_source,
    input  wire             acq_ready,

    // GRANT
    input  wire                gnt_valid,
    input  wire [         1:0] gnt_op,
    input  wire [         1:0] gnt_param,
    input  wire [   SRC_W-1:0] gnt_source,
    output wire                gnt_ready,
    input  wire                fb_free_any,
    input  wire [FB_IDX_W-1:0] fb_free_idx,

    // HAND-OVER TO A FILL BUFFER
    output reg                      mv_valid,
    output wire [     FB_IDX_W-1:0] mv_fb,
    output wire [   MSHR_IDX_W-1:0] mv_src,
    output wire [       LINE_W-1:0] mv_line,
    output wire [              2:0] mv_way,
    output wire                     mv_thread,
    output wire [              1:0] mv_state,
    output wire                     mv_nodata,
    output wire                     mv_st_valid,
    output wire [    CSB_IDX_W-1:0] mv_st_idx,
    output wire [      TARGETS-1:0] mv_tlive,
    output wire [TARGETS*TGT_W-1:0] mv_tdata,
    output reg                      bw_valid,
    output wire [     FB_IDX_W-1:0] bw_fb,

    output reg err
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = MSHR_IDX_W + 1;
  localparam ROB_LSB = TGT_W - ROB_W - 9;  // target is {sign, size, offset, rob, lq index, thread}
  localparam [31:0] LAST_IDX_I = MSHRS - 1;
  localparam [31:0] SRC_LIMIT_I = MSHRS;
  localparam [MSHR_IDX_W:0] LAST_IDX = LAST_IDX_I[MSHR_IDX_W:0];
  localparam [SRC_W:0] SRC_LIMIT = SRC_LIMIT_I[SRC_W:0];
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_VIC = 3'd1;  // waiting for a victim way
  localparam [ST_W-1:0] ST_SETTLE = 3'd2;  // victim chosen, not yet settled
  localparam [ST_W-1:0] ST_READY = 3'd3;  // may acquire once the WBB has no copy
  localparam [ST_W-1:0] ST_GNT = 3'd4;  // acquire sent, waiting for the grant
  localparam [ST_W-1:0] ST_FILL = 3'd5;  // first beat in, second beat pending

  function flushed;
    input [ROB_W-1:0] rob;
    input [ROB_W-1:0] from;
    begin
      if (rob[ROB_W-1] == from[ROB_W-1]) flushed = rob[ROB_W-2:0] >= from[ROB_W-2:0];
      else flushed = rob[ROB_W-2:0] < from[ROB_W-2:0];
    end
  endfunction

  // ENTRY STATE
  reg [     ST_W-1:0] state    [        0:MSHRS-1];
  reg [   LINE_W-1:0] line     [        0:MSHRS-1];
  reg [          5:0] first_off[        0:MSHRS-1];
  reg                 thread   [        0:MSHRS-1];
  reg                 pf       [        0:MSHRS-1];  // prefetch MSHR until freed
  reg [          1:0] op       [        0:MSHRS-1];
  reg [          2:0] way      [        0:MSHRS-1];
  reg                 way_ok   [        0:MSHRS-1];
  reg [ FB_IDX_W-1:0] fb       [        0:MSHRS-1];
  reg                 st_valid [        0:MSHRS-1];
  reg [CSB_IDX_W-1:0] st_idx   [        0:MSHRS-1];
  reg [  TARGETS-1:0] tlive    [        0:MSHRS-1];
  reg [    TGT_W-1:0] tdata    [0:MSHRS*TARGETS-1];

  genvar g;
  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_view
      assign mshr_valid[g] = state[g] != ST_IDLE;
      assign mshr_free[g] = state[g] == ST_IDLE;
      assign mshr_open[g] = state[g] != ST_IDLE && state[g] != ST_FILL;
      assign mshr_line[g*LINE_W+:LINE_W] = line[g];
      assign mshr_tlive[g*TARGETS+:TARGETS] = tlive[g];
      assign mshr_pf[g] = pf[g];
      assign mshr_thread[g] = thread[g];
    end
    for (g = 0; g < MSHRS * TARGETS; g = g + 1) begin : g_tthr
      assign mshr_tthr[g] = tdata[g][0];
    end
  endgenerate

  // OCCUPANCY
  reg [CNT_W-1:0] held_t0;
  reg [CNT_W-1:0] held_t1;
  reg [CNT_W-1:0] dem_t0;
  reg [CNT_W-1:0] dem_t1;
  integer i;
  integer k;
  always @* begin
    held_t0 = {CNT_W{1'b0}};
    held_t1 = {CNT_W{1'b0}};
    dem_t0  = {CNT_W{1'b0}};
    dem_t1  = {CNT_W{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (state[i] != ST_IDLE && !thread[i]) held_t0 = held_t0 + {{(CNT_W - 1) {1'b0}}, 1'b1};
      if (state[i] != ST_IDLE && thread[i]) held_t1 = held_t1 + {{(CNT_W - 1) {1'b0}}, 1'b1};
      if (state[i] != ST_IDLE && !pf[i] && !thread[i]) dem_t0 = dem_t0 + {{(CNT_W - 1) {1'b0}}, 1'b1};
      if (state[i] != ST_IDLE && !pf[i] && thread[i]) dem_t1 = dem_t1 + {{(CNT_W - 1) {1'b0}}, 1'b1};
    end
  end
  assign held = {held_t1, held_t0};
  assign dem  = {dem_t1, dem_t0};

  // RESERVATIONS
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (state[i] != ST_IDLE && way_ok[i]) begin
        rsv_valid[i] = 1'b1;
        rsv_set[i*SET_W+:SET_W] = line[i][SET_W-1:0];
        rsv_way[i*3+:3] = way[i];
      end else begin
        rsv_valid[i] = slot_hold[i];
        rsv_set[i*SET_W+:SET_W] = slot_set[i*SET_W+:SET_W];
        rsv_way[i*3+:3] = slot_way[i*3+:3];
      end
    end
  end

  // HIDDEN BUFFER WAYS
  // An Upgrade in a held slot shows its own way, which hides the buffer's way. No victim is taken in
  // that buffer's set while it holds the slot, and fb_unshown covers the set from then on.
  reg [MSHRS-1:0] hidden;
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) hidden[i] = slot_hold[i] && state[i] != ST_IDLE && way_ok[i];
  end

  // VICTIM REQUEST
  // The MSHR that asks is chosen a cycle ahead and registered with its set, so that the victim
  // choice starts from flops. The request is dropped if the MSHR does not qualify in its own
  // cycle. The choice takes, other than the registered MSHR, a waiting MSHR that qualifies now,
  // then an MSHR allocated in this cycle, then a waiting MSHR that is held back now. A new miss
  // then still asks in the cycle after its allocation, and an MSHR whose slot or set is freed
  // asks in the cycle it is freed when it is the only one waiting.
  reg     [MSHR_IDX_W-1:0] vic_ptr;
  reg     [     MSHRS-1:0] vic_want;
  reg     [     MSHRS-1:0] vic_wait;
  reg                      vic_any;
  reg     [MSHR_IDX_W-1:0] vic_sel;
  reg                      vic_sel_thread;
  reg     [     SET_W-1:0] vic_sel_set;
  reg                      vic_want_any;
  reg     [MSHR_IDX_W-1:0] vic_want_sel;
  reg                      vic_wait_any;
  reg     [MSHR_IDX_W-1:0] vic_wait_sel;
  reg                      vic_cand_valid;
  reg     [MSHR_IDX_W-1:0] vic_cand;
  reg                      vic_cand_thread;
  reg     [     SET_W-1:0] vic_cand_set;
  integer                  scan;
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      vic_wait[i] = state[i] == ST_VIC;
      vic_want[i] = state[i] == ST_VIC && !slot_busy[i];
      for (k = 0; k < MSHRS; k = k + 1) begin
        if (vic_want[i] && hidden[k] && slot_set[k*SET_W+:SET_W] == line[i][SET_W-1:0]) vic_want[i] = 1'b0;
      end
      for (k = 0; k < FILL_BUFFERS; k = k + 1) begin
        if (vic_want[i] && fb_unshown[k] && fb_line[k*LINE_W+:SET_W] == line[i][SET_W-1:0]) vic_want[i] = 1'b0;
      end
    end

    // waiting MSHRs, round-robin
    vic_want_any = 1'b0;
    vic_want_sel = {MSHR_IDX_W{1'b0}};
    vic_wait_any = 1'b0;
    vic_wait_sel = {MSHR_IDX_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      scan = {{(32 - MSHR_IDX_W) {1'b0}}, vic_ptr} + i;
      if (scan >= MSHRS) scan = scan - MSHRS;
      if (!(vic_cand_valid && vic_cand == scan[MSHR_IDX_W-1:0])) begin
        if (vic_want[scan[MSHR_IDX_W-1:0]]) begin
          vic_want_any = 1'b1;
          vic_want_sel = scan[MSHR_IDX_W-1:0];
        end
        if (vic_wait[scan[MSHR_IDX_W-1:0]]) begin
          vic_wait_any = 1'b1;
          vic_wait_sel = scan[MSHR_IDX_W-1:0];
        end
      end
    end
    vic_any = vic_want_any;
    vic_sel = vic_want_sel;
    vic_sel_thread = thread[vic_want_sel];
    vic_sel_set = line[vic_want_sel][SET_W-1:0];

    // new allocations, pipe 0, pipe 1, then a store miss or a prefetch
    for (i = 0; i < 2; i = i + 1) begin
      if (!vic_any && al_valid[i]) begin
        vic_any = 1'b1;
        vic_sel = al_idx[i*MSHR_IDX_W+:MSHR_IDX_W];
        vic_sel_thread = al_thread[i];
        vic_sel_set = al_pa[i*PA_W+6+:SET_W];
      end
    end
    if (!vic_any && sm_al_valid && !sm_req_upgrade) begin
      vic_any = 1'b1;
      vic_sel = sm_al_idx;
      vic_sel_thread = sm_req_thread;
      vic_sel_set = sm_req_line[SET_W-1:0];
    end
    if (!vic_any && la_valid) begin
      vic_any = 1'b1;
      vic_sel = la_idx;
      vic_sel_thread = la_thread;
      vic_sel_set = la_line[SET_W-1:0];
    end

    // held back now, then the registered one again
    if (!vic_any && vic_wait_any) begin
      vic_any = 1'b1;
      vic_sel = vic_wait_sel;
      vic_sel_thread = thread[vic_wait_sel];
      vic_sel_set = line[vic_wait_sel][SET_W-1:0];
    end
    if (!vic_any && vic_cand_valid && vic_wait[vic_cand]) begin
      vic_any = 1'b1;
      vic_sel = vic_cand;
      vic_sel_thread = vic_cand_thread;
      vic_sel_set = vic_cand_set;
    end
  end
  assign vic_req_valid = vic_cand_valid && vic_want[vic_cand];
  assign vic_req_mshr = vic_cand;
  assign vic_req_thread = vic_cand_thread;
  assign vic_req_set = vic_cand_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_cand_valid <= 1'b0;
      vic_cand <= {MSHR_IDX_W{1'b0}};
      vic_cand_thread <= 1'b0;
      vic_cand_set <= {SET_W{1'b0}};
      vic_ptr <= {MSHR_IDX_W{1'b0}};
    end else begin
      vic_cand_valid <= vic_any;
      vic_cand <= vic_sel;
      vic_cand_thread <= vic_sel_thread;
      vic_cand_set <= vic_sel_set;
      if (vic_any) vic_ptr <= ({1'b0, vic_sel} == LAST_IDX) ? {MSHR_IDX_W{1'b0}} : vic_sel + 1'b1;
    end
  end

  // ACQUIRE CHOICE
  reg     [     MSHRS-1:0] acq_want;
  reg     [           1:0] acq_thr_any;
  reg     [MSHR_IDX_W-1:0] acq_thr_sel  [0:1];
  reg                      acq_last_thr;
  reg                      acq_pick_thr;
  integer                  w;
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      // The grant would hand a second buffer to a slot whose first buffer still holds it.
      acq_want[i] = state[i] == ST_READY && !slot_hold[i];
      for (w = 0; w < WBB_ENTRIES; w = w + 1) begin
        if (acq_want[i] && wbb_valid[w] && wbb_line[w*LINE_W+:LINE_W] == line[i]) acq_want[i] = 1'b0;
      end
    end
    acq_thr_any = 2'b00;
    acq_thr_sel[0] = {MSHR_IDX_W{1'b0}};
    acq_thr_sel[1] = {MSHR_IDX_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (acq_want[i]) begin
        acq_thr_any[thread[i]] = 1'b1;
        acq_thr_sel[thread[i]] = i[MSHR_IDX_W-1:0];
      end
    end
    if (acq_thr_any == 2'b11) acq_pick_thr = !acq_last_thr;
    else acq_pick_thr = acq_thr_any[1];
  end
  wire                  acq_load = (acq_thr_any != 2'b00) && (!acq_valid || acq_ready);
  wire [MSHR_IDX_W-1:0] acq_sel = acq_thr_sel[acq_pick_thr];
  wire [     SRC_W-1:0] acq_sel_src;
  generate
    if (SRC_W > MSHR_IDX_W) begin : g_src_pad
      assign acq_sel_src = {{(SRC_W - MSHR_IDX_W) {1'b0}}, acq_sel};
    end else begin : g_src_same
      assign acq_sel_src = acq_sel;
    end
  endgenerate

  // GRANT ACCEPTANCE
  reg gnt_mid;  // first beat of a GrantData taken
  reg out_of_reset;
  assign gnt_ready = out_of_reset && (fb_free_any || gnt_mid);
  wire gnt_fire = gnt_valid && gnt_ready;
  wire src_ok = {1'b0, gnt_source} < SRC_LIMIT;
  wire [MSHR_IDX_W-1:0] src = gnt_source[MSHR_IDX_W-1:0];
  wire first_data = gnt_fire && src_ok && gnt_op == LW_GNT_DATA && !gnt_mid && state[src] == ST_GNT;
  wire                  second_data = gnt_fire && src_ok && gnt_op == LW_GNT_DATA && gnt_mid &&
                                      state[src] == ST_FILL;
  wire                  plain_grant = gnt_fire && src_ok && gnt_op == LW_GNT_GRANT && !gnt_mid &&
                                      state[src] == ST_GNT && op[src] == LW_ACQ_UPGRADE;
  wire gnt_bad = gnt_fire && !first_data && !second_data && !plain_grant;

  assign fr_valid  = second_data || plain_grant;
  assign fr_thread = thread[src];
  assign fr_pf     = pf[src];

  always @* begin
    mv_valid = first_data || plain_grant;
    bw_valid = second_data;
  end
  assign mv_fb = fb_free_idx;
  assign mv_src = src;
  assign mv_line = line[src];
  assign mv_way = way[src];
  assign mv_thread = thread[src];
  assign mv_state = plain_grant ? LW_ST_M : gnt_param;
  assign mv_nodata = plain_grant;
  assign mv_st_valid = st_valid[src];
  assign mv_st_idx = st_idx[src];
  assign mv_tlive = tlive[src];
  assign bw_fb = fb[src];
  generate
    for (g = 0; g < TARGETS; g = g + 1) begin : g_mv
      assign mv_tdata[g*TGT_W+:TGT_W] = tdata[src*TARGETS+g];
    end
  endgenerate

  // SEQUENCING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        state[i] <= ST_IDLE;
        pf[i] <= 1'b0;
        way_ok[i] <= 1'b0;
        st_valid[i] <= 1'b0;
        tlive[i] <= {TARGETS{1'b0}};
      end
      acq_valid <= 1'b0;
      acq_last_thr <= 1'b0;
      gnt_mid <= 1'b0;
      out_of_reset <= 1'b0;
      err <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
      err <= gnt_bad || (vic_gnt && !vic_req_valid) ||
             (vic_settled_valid && state[vic_settled_mshr] != ST_SETTLE) ||
             (plain_grant && tlive[src] != {TARGETS{1'b0}});

      // allocation
      for (i = 0; i < 2; i = i + 1) begin
        if (al_valid[i]) begin
          state[al_idx[i*MSHR_IDX_W+:MSHR_IDX_W]] <= ST_VIC;
          line[al_idx[i*MSHR_IDX_W+:MSHR_IDX_W]] <= al_pa[i*PA_W+6+:LINE_W];
          first_off[al_idx[i*MSHR_IDX_W+:MSHR_IDX_W]] <= al_pa[i*PA_W+:6];
          thread[al_idx[i*MSHR_IDX_W+:MSHR_IDX_W]] <= al_thread[i];
          pf[al_idx[i*MSHR_IDX_W+:MSHR_IDX_W]] <= 1'b0;
          op[al_idx[i*MSHR_IDX_W+:MSHR_IDX_W]] <= LW_ACQ_GETS;
          way_ok[al_idx[i*MSHR_IDX_W+:MSHR_IDX_W]] <= 1'b0;
          st_valid[al_idx[i*MSHR_IDX_W+:MSHR_IDX_W]] <= 1'b0;
          tlive[al_idx[i*MSHR_IDX_W+:MSHR_IDX_W]] <= {TARGETS{1'b0}};
        end
      end
      if (sm_al_valid) begin
        state[sm_al_idx] <= sm_req_upgrade ? ST_READY : ST_VIC;
        line[sm_al_idx] <= sm_req_line;
        first_off[sm_al_idx] <= 6'd0;
        thread[sm_al_idx] <= sm_req_thread;
        pf[sm_al_idx] <= 1'b0;
        op[sm_al_idx] <= sm_req_upgrade ? LW_ACQ_UPGRADE : LW_ACQ_GETM;
        way[sm_al_idx] <= sm_req_way;
        way_ok[sm_al_idx] <= sm_req_upgrade;
        st_valid[sm_al_idx] <= 1'b1;
        st_idx[sm_al_idx] <= sm_req_idx;
        tlive[sm_al_idx] <= {TARGETS{1'b0}};
      end
      if (la_valid) begin
        state[la_idx] <= ST_VIC;
        line[la_idx] <= la_line;
        first_off[la_idx] <= 6'd0;
        thread[la_idx] <= la_thread;
        pf[la_idx] <= la_pf;
        op[la_idx] <= LW_ACQ_GETS;
        way_ok[la_idx] <= 1'b0;
        st_valid[la_idx] <= 1'b0;
        tlive[la_idx] <= {TARGETS{1'b0}};
      end

      // flush of live targets
      if (flush_valid) begin
        for (i = 0; i < MSHRS; i = i + 1) begin
          for (k = 0; k < TARGETS; k = k + 1) begin
            if (tlive[i][k] && tdata[i*TARGETS+k][0] == flush_thread && flushed(
                    tdata[i*TARGETS+k][ROB_LSB+:ROB_W], flush_rob
                ))
              tlive[i][k] <= 1'b0;
          end
        end
      end

      // victim
      if (vic_req_valid && vic_gnt) begin
        state[vic_cand] <= ST_SETTLE;
        way[vic_cand] <= vic_way;
        way_ok[vic_cand] <= 1'b1;
      end
      if (vic_settled_valid && state[vic_settled_mshr] == ST_SETTLE)
        state[vic_settled_mshr] <= ST_READY;

      // acquire
      if (acq_load) begin
        acq_valid <= 1'b1;
        acq_op <= op[acq_sel];
        acq_addr <= {line[acq_sel], first_off[acq_sel]};
        acq_source <= acq_sel_src;
        acq_last_thr <= acq_pick_thr;
        state[acq_sel] <= ST_GNT;
      end else if (acq_ready) begin
        acq_valid <= 1'b0;
      end

      // grant
      if (first_data) begin
        state[src] <= ST_FILL;
        fb[src] <= fb_free_idx;
        gnt_mid <= 1'b1;
      end
      if (second_data || plain_grant) begin
        state[src] <= ST_IDLE;
        way_ok[src] <= 1'b0;
        gnt_mid <= 1'b0;
      end
      if (gnt_fire && gnt_op == LW_GNT_DATA && gnt_mid && !second_data) gnt_mid <= 1'b0;

      // targets, after the allocation clear
      for (i = 0; i < 2; i = i + 1) begin
        if (tw_valid[i]) begin
          tlive[tw_midx[i*MSHR_IDX_W+:MSHR_IDX_W]][tw_slot[i*TGT_IDX_W+:TGT_IDX_W]] <=
              !(flush_valid && tw_data[i*TGT_W] == flush_thread &&
                flushed(tw_data[i*TGT_W+ROB_LSB+:ROB_W], flush_rob));
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1) begin
      if (tw_valid[i])
        tdata[tw_midx[i*MSHR_IDX_W+:MSHR_IDX_W]*TARGETS+tw_slot[i*TGT_IDX_W+:TGT_IDX_W]] <=
            tw_data[i*TGT_W+:TGT_W];
    end
  end

endmodule
