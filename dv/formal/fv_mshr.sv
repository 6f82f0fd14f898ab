module fv_mshr #(
    parameter MSHRS = 4,
    parameter TARGETS = 2,
    parameter FILL_BUFFERS = 2,
    parameter WBB_ENTRIES = 2,
    parameter LQ_IDX_W = 2,
    parameter SQ_IDX_W = 2,
    parameter CSB_IDX_W = 2,
    parameter MSHR_IDX_W = 2,
    parameter ROB_W = 4,
    parameter PA_W = 12,
    parameter SET_W = 2,
    parameter LINE_W = PA_W - 6,
    parameter TAG_W = LINE_W - SET_W,
    parameter SRC_W = 2,
    parameter CNT_W = MSHR_IDX_W + 1
) (
    input logic clk,
    input logic [1:0] req_valid_s3,
    input logic [1:0] req_alloc_s3,
    input logic [1:0] req_thread_s3,
    input logic [2*LQ_IDX_W-1:0] req_lq_idx_s3,
    input logic [2*ROB_W-1:0] req_rob_s3,
    input logic [2*PA_W-1:0] req_pa_s3,
    input logic [3:0] req_size_s3,
    input logic [1:0] req_signed_s3,
    input logic sm_req_valid,
    input logic sm_req_thread,
    input logic [CSB_IDX_W-1:0] sm_req_idx,
    input logic [LINE_W-1:0] sm_req_line,
    input logic sm_req_upgrade,
    input logic [2:0] sm_req_way,
    input logic sm_done_valid,
    input logic [CSB_IDX_W-1:0] sm_done_idx,
    input logic [LINE_W-1:0] line_chk_line,
    input logic vic_gnt,
    input logic [2:0] vic_way,
    input logic vic_settled_valid,
    input logic [MSHR_IDX_W-1:0] vic_settled_mshr,
    input logic [WBB_ENTRIES-1:0] wbb_valid,
    input logic [WBB_ENTRIES*LINE_W-1:0] wbb_line,
    input logic acq_ready,
    input logic gnt_valid,
    input logic [1:0] gnt_op,
    input logic [1:0] gnt_param,
    input logic [SRC_W-1:0] gnt_source,
    input logic gnt_beat,
    input logic [255:0] gnt_data,
    input logic gack_ready,
    input logic [7:0] bg_gnt,
    input logic flush_valid,
    input logic flush_thread,
    input logic [ROB_W-1:0] flush_rob,
    input logic [3:0] mshr_floor,
    input logic late_hold,
    input logic pf_req_valid,
    input logic pf_req_thread,
    input logic [LINE_W-1:0] pf_req_line,
    input logic pick_thread,
    input logic [LQ_IDX_W-1:0] pick_lq
);


  localparam [1:0] ACQ_GETS = 2'd0;
  localparam [1:0] ACQ_UPGRADE = 2'd2;
  localparam [1:0] GNT_DATA = 2'd0;
  localparam [1:0] GNT_GRANT = 2'd1;
  localparam [1:0] MK_DATA = 2'd0;
  localparam [1:0] MK_TARGET = 2'd1;
  localparam [1:0] MK_REFUSED = 2'd2;

  function automatic logic flushed(logic [ROB_W-1:0] rob, logic [ROB_W-1:0] from);
    if (rob[ROB_W-1] == from[ROB_W-1]) return rob[ROB_W-2:0] >= from[ROB_W-2:0];
    return rob[ROB_W-2:0] < from[ROB_W-2:0];
  endfunction

  // RESET
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;


  // OUTPUTS
  logic [1:0] rsp_valid_s4;
  logic [3:0] rsp_kind_s4;
  logic [127:0] rsp_data_s4;
  logic sm_req_ready;
  logic sm_fill_valid;
  logic [CSB_IDX_W-1:0] sm_fill_idx;
  logic [2:0] sm_fill_way;
  logic line_chk_busy;
  logic vic_req_valid;
  logic [MSHR_IDX_W-1:0] vic_req_mshr;
  logic vic_req_thread;
  logic [SET_W-1:0] vic_req_set;
  logic [MSHRS-1:0] rsv_valid;
  logic [MSHRS*SET_W-1:0] rsv_set;
  logic [MSHRS*3-1:0] rsv_way;
  logic acq_valid;
  logic [1:0] acq_op;
  logic [PA_W-1:0] acq_addr;
  logic [SRC_W-1:0] acq_source;
  logic gnt_ready;
  logic gack_valid;
  logic [PA_W-1:0] gack_addr;
  logic [SRC_W-1:0] gack_source;
  logic inst_valid;
  logic [SET_W-1:0] inst_set;
  logic [2:0] inst_way;
  logic [TAG_W-1:0] inst_tag;
  logic [1:0] inst_state;
  logic touch_valid;
  logic [SET_W-1:0] touch_set;
  logic [2:0] touch_way;
  logic bg_req;
  logic bg_write;
  logic bg_thread;
  logic [7:0] bg_mask;
  logic [SET_W-1:0] bg_set;
  logic [2:0] bg_way;
  logic [511:0] bg_wdata;
  logic late_valid;
  logic late_kind;
  logic late_thread;
  logic [ROB_W-1:0] late_rob;
  logic [LQ_IDX_W-1:0] late_lq_idx;
  logic [SQ_IDX_W-1:0] late_sq_idx;
  logic [63:0] late_data;
  logic [2*CNT_W-1:0] occ;
  logic err;
  logic pf_req_grant;
  logic [1:0] pf_sent;
  logic [1:0] trn_valid_s3;
  logic [1:0] trn_useful_s3;
  logic inst_pf;
  logic [1:0] pfm_fb_valid;
  logic [2*SET_W-1:0] pfm_fb_set;
  logic [5:0] pfm_fb_way;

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
      .*
  );

  // CONSTANT INPUTS
  logic [3:0] floor_seen;
  logic pick_thread_seen;
  logic [LQ_IDX_W-1:0] pick_lq_seen;
  always @(posedge clk) begin
    floor_seen <= mshr_floor;
    pick_thread_seen <= pick_thread;
    pick_lq_seen <= pick_lq;
  end
  always @*
    if (rst_n)
      assume (mshr_floor == floor_seen && pick_thread == pick_thread_seen && pick_lq == pick_lq_seen);

`ifndef FV_PF
  always @* assume (!pf_req_valid);
`elsif FV_FLOOR
  // At 4 MSHRs a floor of 2 leaves no prefetch grant reachable.
  always @* assume (mshr_floor == 4'd1);
`endif

  // FLOOR CLAMP
  // The clamp to 8 is taken at the input width, because 8 does not fit CNT_W at 4 MSHRs.
  logic [3:0] floor_in;
  logic [CNT_W-1:0] floor_eff;
  always @* begin
    floor_in  = (mshr_floor > 4'd8) ? 4'd8 : mshr_floor;
    floor_eff = (floor_in > 4'(MSHRS / 2)) ? CNT_W'(MSHRS / 2) : CNT_W'(floor_in);
  end

  // L2 AND VICTIM ENVIRONMENT
  logic [MSHRS-1:0] acq_out;  // acquire sent, grant not yet begun
  logic [1:0] acq_out_op[MSHRS];
  logic gnt_mid;
  logic [SRC_W-1:0] gnt_mid_src;
  logic gnt_mid_beat;
  logic [MSHRS-1:0] settle_due;
  logic [(1<<CSB_IDX_W)-1:0] sm_open;
  logic [(1<<CSB_IDX_W)-1:0] sm_filled;

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_out <= '0;
      gnt_mid <= 1'b0;
      settle_due <= '0;
      sm_open <= '0;
      sm_filled <= '0;
    end else begin
      if (acq_valid && acq_ready) begin
        acq_out[acq_source] <= 1'b1;
        acq_out_op[acq_source] <= acq_op;
      end
      if (gnt_valid && gnt_ready) begin
        if (!gnt_mid) acq_out[gnt_source] <= 1'b0;
        gnt_mid <= !gnt_mid && gnt_op == GNT_DATA;
        gnt_mid_src <= gnt_source;
        gnt_mid_beat <= gnt_beat;
      end
      if (vic_req_valid && vic_gnt) settle_due[vic_req_mshr] <= 1'b1;
      if (vic_settled_valid) settle_due[vic_settled_mshr] <= 1'b0;
      if (sm_req_valid && sm_req_ready) sm_open[sm_req_idx] <= 1'b1;
      if (sm_fill_valid) sm_filled[sm_fill_idx] <= 1'b1;
      if (sm_done_valid) begin
        sm_open[sm_done_idx]   <= 1'b0;
        sm_filled[sm_done_idx] <= 1'b0;
      end
    end
  end

`ifdef FV_BOUND
  // A load misses on a line held in S only after a probe took the S copy, and the L2 then
  // answers the Upgrade with GrantData. Grant comes only while no load waits in the MSHR.
  logic upgrade_has_load;
  always @* begin
    upgrade_has_load = dut.mshr_tlive[gnt_source*TARGETS+:TARGETS] != '0;
    for (int p = 0; p < 2; p++)
      if (dut.tw_valid[p] && !dut.tw_fb[p] && dut.tw_midx[p*MSHR_IDX_W+:MSHR_IDX_W] == gnt_source)
        upgrade_has_load = 1'b1;
  end
`endif

  always @* begin
    if (gnt_valid && !gnt_mid) begin
      assume (acq_out[gnt_source]);
`ifdef FV_BOUND
      if (acq_out_op[gnt_source] == ACQ_UPGRADE && upgrade_has_load) assume (gnt_op == GNT_DATA);
      else if (acq_out_op[gnt_source] == ACQ_UPGRADE) assume (gnt_op == GNT_GRANT || gnt_op == GNT_DATA);
`else
      if (acq_out_op[gnt_source] == ACQ_UPGRADE) assume (gnt_op == GNT_GRANT);
`endif
      else assume (gnt_op == GNT_DATA);
    end
    if (gnt_valid && gnt_mid)
      assume (gnt_op == GNT_DATA && gnt_source == gnt_mid_src && gnt_beat != gnt_mid_beat);
    if (gnt_mid) assume (gnt_valid);
    if (vic_gnt) assume (vic_req_valid);
    if (vic_settled_valid) assume (settle_due[vic_settled_mshr]);
    if (sm_req_valid) assume (!sm_open[sm_req_idx]);
    if (sm_done_valid)
      assume (sm_filled[sm_done_idx] && !(sm_fill_valid && sm_fill_idx == sm_done_idx));
  end

  // LOAD REQUESTS
  // Requests stay inside one line and carry distinct LQ tags, as the pipes send them.
  always @* begin
    for (int p = 0; p < 2; p++) begin
      assume ({1'b0, req_pa_s3[p*PA_W+:6]} + (7'd1 << req_size_s3[p*2+:2]) <= 7'd64);
    end
    if (req_valid_s3 == 2'b11 && req_thread_s3[0] == req_thread_s3[1])
      assume (req_lq_idx_s3[0+:LQ_IDX_W] != req_lq_idx_s3[LQ_IDX_W+:LQ_IDX_W]);
  end

  // LINE VIEW
  function automatic logic line_held(logic [LINE_W-1:0] line);
    line_held = 1'b0;
    for (int m = 0; m < MSHRS; m++)
      if (dut.mshr_valid[m] && dut.mshr_line[m*LINE_W+:LINE_W] == line) line_held = 1'b1;
    for (int f = 0; f < FILL_BUFFERS; f++)
      if (dut.fb_valid[f] && dut.fb_line[f*LINE_W+:LINE_W] == line) line_held = 1'b1;
  endfunction

`ifdef FV_PF
  // PREFETCH MSHRS
  // A grant takes the MSHR that was free in the grant cycle and holds the line in the next one.
  // A fill buffer keeps the mark of the MSHR it takes over.
  logic [MSHRS-1:0] pf_mshr;
  logic [FILL_BUFFERS-1:0] pf_fb;
  logic pf_granted;
  logic pf_granted_thread;
  logic [LINE_W-1:0] pf_granted_line;
  logic [MSHRS-1:0] pf_granted_free;
  logic [MSHRS-1:0] pf_new;
  logic [MSHRS-1:0] pf_now;
  logic [FILL_BUFFERS-1:0] pf_fb_now;
  logic [CNT_W-1:0] hold_cnt[2];
  logic [CNT_W-1:0] pf_cnt[2];
  logic [CNT_W-1:0] demand_cnt[2];
  logic [CNT_W:0] pf_new_cnt;

  always @* begin
    for (int t = 0; t < 2; t++) begin
      hold_cnt[t] = '0;
      pf_cnt[t] = '0;
    end
    pf_new_cnt = '0;
    for (int m = 0; m < MSHRS; m++) begin
      pf_new[m] = pf_granted && pf_granted_free[m] && dut.mshr_valid[m] &&
                  dut.mshr_line[m*LINE_W+:LINE_W] == pf_granted_line;
      pf_now[m] = (pf_mshr[m] || pf_new[m]) && dut.mshr_valid[m];
      pf_new_cnt = pf_new_cnt + pf_new[m];
      if (dut.mshr_valid[m]) begin
        if (dut.u_entry.thread[m]) hold_cnt[1] = hold_cnt[1] + 1'b1;
        else hold_cnt[0] = hold_cnt[0] + 1'b1;
      end
      if (pf_now[m]) begin
        if (dut.u_entry.thread[m]) pf_cnt[1] = pf_cnt[1] + 1'b1;
        else pf_cnt[0] = pf_cnt[0] + 1'b1;
      end
    end
    for (int t = 0; t < 2; t++) demand_cnt[t] = hold_cnt[t] - pf_cnt[t];
    for (int f = 0; f < FILL_BUFFERS; f++) pf_fb_now[f] = pf_fb[f] && dut.fb_valid[f];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_mshr <= '0;
      pf_fb <= '0;
      pf_granted <= 1'b0;
    end else begin
      pf_mshr <= pf_now;
      for (int f = 0; f < FILL_BUFFERS; f++)
        pf_fb[f] <= pf_fb_now[f] || (dut.mv_valid && dut.mv_fb == f && pf_now[dut.mv_src]);
      pf_granted <= pf_req_grant;
    end
    pf_granted_thread <= pf_req_thread;
    pf_granted_line <= pf_req_line;
    pf_granted_free <= dut.mshr_free;
  end

  function automatic logic pf_line_held(logic [LINE_W-1:0] line);
    pf_line_held = 1'b0;
    for (int m = 0; m < MSHRS; m++)
      if (pf_now[m] && dut.mshr_line[m*LINE_W+:LINE_W] == line) pf_line_held = 1'b1;
    for (int f = 0; f < FILL_BUFFERS; f++)
      if (pf_fb_now[f] && dut.fb_line[f*LINE_W+:LINE_W] == line) pf_line_held = 1'b1;
  endfunction

  // ACCOUNTING AFTER A GRANT
  // Pipe allocations of the grant cycle count, MSHRs freed at its edge do not.
  int hold_after[2];
  int demand_after[2];
  int reserve[2];
  int free_after;
  always @* begin
    for (int t = 0; t < 2; t++) begin
      hold_after[t] = hold_cnt[t];
      demand_after[t] = demand_cnt[t];
    end
    for (int p = 0; p < 2; p++)
      if (dut.u_alloc.al_valid[p]) begin
        if (dut.u_alloc.al_thread[p]) begin
          hold_after[1] = hold_after[1] + 1;
          demand_after[1] = demand_after[1] + 1;
        end else begin
          hold_after[0] = hold_after[0] + 1;
          demand_after[0] = demand_after[0] + 1;
        end
      end
    if (pf_req_thread) hold_after[1] = hold_after[1] + 1;
    else hold_after[0] = hold_after[0] + 1;
    for (int t = 0; t < 2; t++)
      reserve[t] = (int'(floor_eff) > demand_after[t]) ? int'(floor_eff) - demand_after[t] : 0;
    free_after = MSHRS - hold_after[0] - hold_after[1];
  end

  // FAIR-SHARE WINDOW
  // The window of a thread opens only in a cycle in which a demand miss of that thread is
  // refused. A pipe refusal shows in S4, so the check looks one cycle back.
  logic [1:0] s4_demand;
  logic [1:0] s4_demand_thread;
  logic [1:0] sm_refused_seen;
  logic [1:0] window_opened;
  logic [1:0] demand_refused;

  always @(posedge clk) begin
    s4_demand <= rst_n ? req_valid_s3 & req_alloc_s3 : 2'b00;
    s4_demand_thread <= req_thread_s3;
    for (int t = 0; t < 2; t++)
      sm_refused_seen[t] <= rst_n && sm_req_valid && !sm_req_ready && sm_req_thread == t;
  end

  always @* begin
    window_opened[0] = dut.u_alloc.refused_age_t0 == 7'd64;
    window_opened[1] = dut.u_alloc.refused_age_t1 == 7'd64;
    for (int t = 0; t < 2; t++) begin
      demand_refused[t] = sm_refused_seen[t];
      for (int p = 0; p < 2; p++)
        if (s4_demand[p] && s4_demand_thread[p] == t && rsp_kind_s4[p*2+:2] == MK_REFUSED)
          demand_refused[t] = 1'b1;
    end
  end

`ifdef FV_FLOOR
  // PREFETCH RULES
  // Only the floor environment checks these, where the bit-level engine keeps them cheap.
  logic [1:0] sent_expected;
  always @* begin
    sent_expected = 2'b00;
    for (int m = 0; m < MSHRS; m++)
      if (acq_valid && acq_ready && pf_now[m] && acq_source == m)
        sent_expected[dut.u_entry.thread[m]] = 1'b1;
  end

  always @* begin
    if (rst_n) begin
      assert (occ == {hold_cnt[1], hold_cnt[0]});
      assert (dut.dem == {demand_cnt[1], demand_cnt[0]});
      if (pf_req_grant) begin
        assert (pf_req_valid && !sm_req_valid);
        assert (!line_held(pf_req_line));
        for (int p = 0; p < 2; p++)
          assert (!(dut.u_alloc.al_valid[p] && dut.u_alloc.al_pa[p*PA_W+6+:LINE_W] == pf_req_line));
        assert (free_after >= reserve[0] + reserve[1]);
        assert ((pf_req_thread ? hold_after[1] : hold_after[0]) <= MSHRS - int'(floor_eff));
        assert (!dut.u_alloc.refused_recent[!pf_req_thread]);
      end
      if (pf_granted) begin
        assert (pf_new_cnt == 1);
        for (int m = 0; m < MSHRS; m++)
          if (pf_new[m]) assert (dut.u_entry.thread[m] == pf_granted_thread);
      end
      for (int m = 0; m < MSHRS; m++)
        if (acq_valid && pf_now[m] && acq_source == m) assert (acq_op == ACQ_GETS);
      assert (pf_sent == sent_expected);
      for (int t = 0; t < 2; t++) assert (!window_opened[t] || demand_refused[t]);
    end
  end
`endif
`endif

  // CLAIM COUNTS
  // The allocator's registered view of the counts must equal the popcounts of the MSHR states.
  // mshr_counts proves it by induction, in the environment of mshr_unique_pf, which leaves the
  // prefetch port free and so holds every other environment here. The unique and floor
  // proofs take it as given to keep their solver on their own property.
  wire claim_counts_ok = dut.u_alloc.held_c[0] == occ[0+:CNT_W] &&
                         dut.u_alloc.held_c[1] == occ[CNT_W+:CNT_W] &&
                         dut.u_alloc.dem_c[0] == dut.dem[0+:CNT_W] &&
                         dut.u_alloc.dem_c[1] == dut.dem[CNT_W+:CNT_W] &&
                         dut.u_alloc.free_c == CNT_W'(MSHRS) - occ[0+:CNT_W] - occ[CNT_W+:CNT_W];

  always @* begin
    if (rst_n) begin
`ifdef FV_COUNTS
      assert (claim_counts_ok);
`elsif FV_UNIQUE
      assume (claim_counts_ok);
`elsif FV_FLOOR
      assume (claim_counts_ok);
`endif
    end
  end

`ifdef FV_UNIQUE
  // UNIQUE LINES
  always @* begin
    if (rst_n) begin
      for (int a = 0; a < MSHRS; a++)
        for (int b = a + 1; b < MSHRS; b++)
          assert (!(dut.mshr_valid[a] && dut.mshr_valid[b] &&
                    dut.mshr_line[a*LINE_W+:LINE_W] == dut.mshr_line[b*LINE_W+:LINE_W]));
    end
  end
`endif

`ifdef FV_TARGET
  // GHOST TARGET
  wire g_thread = pick_thread;
  wire [LQ_IDX_W-1:0] g_lq = pick_lq;
  logic [1:0] s4_tag;
  logic [2*ROB_W-1:0] s4_rob;
  logic [2*LINE_W-1:0] s4_line;
  logic [1:0] s4_dead;
  logic pending;
  logic [ROB_W-1:0] g_rob;
  logic [LINE_W-1:0] g_line;
  logic [1:0] tag_s3;
  logic g_flush;

  always @* begin
    for (int p = 0; p < 2; p++)
      tag_s3[p] = req_valid_s3[p] && req_thread_s3[p] == g_thread &&
                  req_lq_idx_s3[p*LQ_IDX_W+:LQ_IDX_W] == g_lq;
    g_flush = flush_valid && flush_thread == g_thread && flushed(g_rob, flush_rob);
  end

  // The core issues no load again while its miss is outstanding.
  always @* if (rst_n && (pending || s4_tag != 2'b00)) assume (tag_s3 == 2'b00);

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_tag  <= 2'b00;
      pending <= 1'b0;
    end else begin
      s4_tag  <= tag_s3;
      s4_rob  <= req_rob_s3;
      s4_line <= {req_pa_s3[PA_W+6+:LINE_W], req_pa_s3[6+:LINE_W]};
      for (int p = 0; p < 2; p++)
        s4_dead[p] <= flush_valid && flush_thread == g_thread &&
                      flushed(req_rob_s3[p*ROB_W+:ROB_W], flush_rob);
      if (late_valid && late_thread == g_thread && late_lq_idx == g_lq) pending <= 1'b0;
      if (g_flush) pending <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (s4_tag[p] && rsp_valid_s4[p] && rsp_kind_s4[p*2+:2] == MK_TARGET && !s4_dead[p] &&
            !(flush_valid && flush_thread == g_thread &&
              flushed(s4_rob[p*ROB_W+:ROB_W], flush_rob))) begin
          pending <= 1'b1;
          g_rob   <= s4_rob[p*ROB_W+:ROB_W];
          g_line  <= s4_line[p*LINE_W+:LINE_W];
        end
      end
    end
  end

  // ANSWERED ONCE, BEFORE ITS GRANTACK
  always @* begin
    if (rst_n) begin
      if (late_valid && late_thread == g_thread && late_lq_idx == g_lq)
        assert (pending && late_rob == g_rob);
      if (gack_valid && gack_addr[PA_W-1:6] == g_line) assert (!pending);
    end
  end

`ifdef FV_BOUND
  // ANSWER BOUND
  // The fill is complete once its buffer holds both beats, or holds a Grant without data.
  // From then on the target is answered within ANSWER_BOUND cycles, not counting cycles in
  // which late_hold gives the next cycle's port to an atomic answer. A flush that names it
  // clears its slot at that clock edge, so no slot holds it once the ghost has dropped it.
  // The bound counts from the cycle of the last beat, one cycle before its buffer shows the fill
  // complete, and from the target's S4 cycle, in which its slot is already live. A hold in either
  // cycle lies before the ghost counts, so it adds one cycle to the bound.
`ifdef FV_ANSWER_BOUND
  localparam int ANSWER_BOUND = `FV_ANSWER_BOUND;
`else
  localparam int ANSWER_BOUND = FILL_BUFFERS * TARGETS;
`endif
  logic [FILL_BUFFERS-1:0] fb_done;
  logic [FILL_BUFFERS-1:0] fb_done_seen;
  logic hold_seen;
  logic g_filled;
  logic g_first;
  logic s4_filled;
  logic s4_first;
  logic [1:0] g_credit;
  logic [3:0] g_wait;

  always @*
    for (int f = 0; f < FILL_BUFFERS; f++)
      fb_done[f] = dut.fb_valid[f] && (dut.fb_present[f*2+:2] == 2'b11 || dut.fb_nodata[f]);

  function automatic logic fill_done(logic [LINE_W-1:0] line, logic first);
    fill_done = 1'b0;
    for (int f = 0; f < FILL_BUFFERS; f++)
      if (fb_done[f] && !(first && fb_done_seen[f]) && dut.fb_line[f*LINE_W+:LINE_W] == line) fill_done = 1'b1;
  endfunction

  always @* begin
    g_filled  = fill_done(g_line, 1'b0);
    g_first   = fill_done(g_line, 1'b1);
    s4_filled = (s4_tag[0] && fill_done(s4_line[0+:LINE_W], 1'b0)) ||
                (s4_tag[1] && fill_done(s4_line[LINE_W+:LINE_W], 1'b0));
    s4_first  = (s4_tag[0] && fill_done(s4_line[0+:LINE_W], 1'b1)) ||
                (s4_tag[1] && fill_done(s4_line[LINE_W+:LINE_W], 1'b1));
  end

  always @(posedge clk) begin
    fb_done_seen <= rst_n ? fb_done : '0;
    hold_seen <= rst_n && late_hold;
    if (!rst_n || !pending) g_wait <= 4'd0;
    else if (g_filled && !late_hold && g_wait != 4'hF) g_wait <= g_wait + 4'd1;
    if (!rst_n) g_credit <= 2'd0;
    else if (s4_tag != 2'b00) g_credit <= 2'(late_hold && s4_filled) + 2'(hold_seen && s4_first);
    else if (pending && g_first && hold_seen) g_credit <= g_credit + 2'd1;
  end

  localparam int TGT_W = 1 + LQ_IDX_W + ROB_W + 6 + 2 + 1;

  function automatic logic holds_tag(logic [TGT_W-1:0] tgt);
    return tgt[0] == g_thread && tgt[1+:LQ_IDX_W] == g_lq;
  endfunction

  always @* begin
    if (rst_n) begin
      assert (g_wait <= ANSWER_BOUND + g_credit);
      if (!pending && s4_tag == 2'b00) begin
        for (int m = 0; m < MSHRS; m++)
          for (int k = 0; k < TARGETS; k++)
            assert (!(dut.mshr_open[m] && dut.u_entry.tlive[m][k] &&
                      holds_tag(dut.u_entry.tdata[m*TARGETS+k])));
        for (int f = 0; f < FILL_BUFFERS; f++)
          for (int k = 0; k < TARGETS; k++)
            assert (!(dut.fb_valid[f] && dut.u_fill.tlive[f][k] &&
                      holds_tag(dut.u_fill.tdata[f*TARGETS+k])));
      end
    end
  end
`endif
`endif

`ifdef FV_FLOOR
  // FLOOR
  logic [CNT_W:0] mine[2];
  logic [1:0] below;
  logic [1:0] below_s4;
  logic [CNT_W:0] sm_mine;

  always @* begin
    for (int p = 0; p < 2; p++) begin
`ifdef FV_PF
      mine[p] = {1'b0, demand_cnt[req_thread_s3[p]]};
`else
      mine[p] = {1'b0, occ[req_thread_s3[p]*CNT_W+:CNT_W]};
`endif
      if (p == 1 && req_valid_s3[0] && req_alloc_s3[0] && req_thread_s3[0] == req_thread_s3[1])
        mine[p] = mine[p] + 1'b1;
      // A claim of the thread allocated in this cycle comes ahead of the S3 misses.
      if (dut.u_alloc.cl_go && dut.u_alloc.cl_thr == req_thread_s3[p]) mine[p] = mine[p] + 1'b1;
      below[p] = req_valid_s3[p] && req_alloc_s3[p] && !line_held(req_pa_s3[p*PA_W+6+:LINE_W]) &&
                 mine[p] < {1'b0, floor_eff} &&
                 !(p == 1 && req_valid_s3[0] && req_pa_s3[PA_W+6+:LINE_W] == req_pa_s3[6+:LINE_W]);
    end
    sm_mine = {1'b0, occ[sm_req_thread*CNT_W+:CNT_W]};
    if (dut.u_alloc.cl_go && dut.u_alloc.cl_thr == sm_req_thread) sm_mine = sm_mine + 1'b1;
    for (int p = 0; p < 2; p++)
      if (dut.u_alloc.al_valid[p] && dut.u_alloc.al_thread[p] == sm_req_thread)
        sm_mine = sm_mine + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) below_s4 <= 2'b00;
    else below_s4 <= below;
  end

  always @* begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++)
        if (below_s4[p]) assert (rsp_kind_s4[p*2+:2] != MK_REFUSED);
`ifdef FV_FLOOR_STORE
      if (sm_req_valid && !line_held(sm_req_line) && sm_mine < {1'b0, floor_eff} &&
          !(dut.u_alloc.al_valid[0] && req_pa_s3[6+:LINE_W] == sm_req_line) &&
          !(dut.u_alloc.al_valid[1] && req_pa_s3[PA_W+6+:LINE_W] == sm_req_line) &&
          !(dut.u_alloc.cl_go && dut.u_alloc.cl_line == sm_req_line))
        assert (sm_req_ready);
`endif
    end
  end
`endif

`ifdef FV_COVER
  // COVERS
  // A prefetch is granted and refused by the policy, a demand miss below its floor finds its
  // thread holding a prefetch MSHR, and a prefetch fill reaches its GrantAck.
  always @* begin
    if (rst_n) begin
      cover (pf_req_grant);
      cover (pf_req_valid && !pf_req_grant && req_valid_s3 == 2'b00 && !sm_req_valid &&
             !line_held(pf_req_line));
      cover (gack_valid && gack_ready && pf_line_held(gack_addr[PA_W-1:6]));
`ifdef FV_FLOOR
      for (int p = 0; p < 2; p++)
        cover (below[p] && (req_thread_s3[p] ? pf_cnt[1] : pf_cnt[0]) != '0);
`endif
    end
  end

`ifdef FV_TARGET
  // The ghost target is answered after merging into a prefetch MSHR or its fill buffer, and
  // after merging in the cycle of the last beat of that line. A load in the install cycle
  // finds both beats present and is answered data from the buffer.
  logic [1:0] s4_pf;
  logic [1:0] s4_last_beat;
  logic [1:0] s4_install;
  logic g_pf;
  logic g_last_beat;
  logic g_answer;

  function automatic logic pf_last_beat(logic [LINE_W-1:0] line);
    pf_last_beat = 1'b0;
    for (int m = 0; m < MSHRS; m++)
      if (gnt_valid && gnt_ready && gnt_mid && gnt_source == m && pf_now[m] &&
          dut.mshr_line[m*LINE_W+:LINE_W] == line)
        pf_last_beat = 1'b1;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      s4_pf[p] <= tag_s3[p] && pf_line_held(req_pa_s3[p*PA_W+6+:LINE_W]);
      s4_last_beat[p] <= tag_s3[p] && pf_last_beat(req_pa_s3[p*PA_W+6+:LINE_W]);
      s4_install[p] <= req_valid_s3[p] && req_alloc_s3[p] && pf_line_held(req_pa_s3[p*PA_W+6+:LINE_W]) &&
                       inst_valid && {inst_tag, inst_set} == req_pa_s3[p*PA_W+6+:LINE_W];
    end
    if (!rst_n) begin
      g_pf <= 1'b0;
      g_last_beat <= 1'b0;
    end else begin
      for (int p = 0; p < 2; p++)
        if (s4_tag[p] && rsp_valid_s4[p] && rsp_kind_s4[p*2+:2] == MK_TARGET) begin
          g_pf <= s4_pf[p];
          g_last_beat <= s4_last_beat[p];
        end
    end
  end

  always @* begin
    g_answer = late_valid && late_thread == g_thread && late_lq_idx == g_lq && pending;
    if (rst_n) begin
      cover (g_answer && g_pf);
      cover (g_answer && g_last_beat);
      for (int p = 0; p < 2; p++)
        cover (s4_install[p] && rsp_valid_s4[p] && rsp_kind_s4[p*2+:2] == MK_DATA);
    end
  end
`endif
`endif

endmodule
