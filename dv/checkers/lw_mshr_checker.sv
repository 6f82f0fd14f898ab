module lw_mshr_checker #(
    parameter MSHRS          = 16,
    parameter TARGETS        = 8,
    parameter FILL_BUFFERS   = 4,
    parameter WBB_ENTRIES    = 8,
    parameter LQ_IDX_W       = 5,
    parameter MSHR_IDX_W     = 4,
    parameter ROB_W          = 8,
    parameter PA_W           = 44,
    parameter SET_W          = 6,
    parameter TAG_W          = 32,
    parameter LINE_W         = 38,
    parameter GNT_WAIT_MAX   = 256,
    parameter TARGET_AGE_MAX = 20000,
    parameter ANSWER_BOUND   = FILL_BUFFERS * TARGETS,
    parameter TGT_W          = 1 + LQ_IDX_W + ROB_W + 6 + 2 + 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [                    1:0] req_valid_s3,
    input logic [                    1:0] req_alloc_s3,
    input logic [                    1:0] req_thread_s3,
    input logic [         2*LQ_IDX_W-1:0] req_lq_idx_s3,
    input logic [            2*ROB_W-1:0] req_rob_s3,
    input logic [             2*PA_W-1:0] req_pa_s3,
    input logic [                    1:0] rsp_valid_s4,
    input logic [                    3:0] rsp_kind_s4,
    input logic                           late_valid,
    input logic                           late_thread,
    input logic [              ROB_W-1:0] late_rob,
    input logic [           LQ_IDX_W-1:0] late_lq_idx,
    input logic                           flush_valid,
    input logic                           flush_thread,
    input logic [              ROB_W-1:0] flush_rob,
    input logic [              MSHRS-1:0] mshr_valid,
    input logic [       MSHRS*LINE_W-1:0] mshr_line,
    input logic [       FILL_BUFFERS-1:0] fb_valid,
    input logic [FILL_BUFFERS*LINE_W-1:0] fb_line,
    input logic [                    3:0] mshr_floor,
    input logic [   2*(MSHR_IDX_W+1)-1:0] occ,
    input logic [   2*(MSHR_IDX_W+1)-1:0] dem,
    input logic [              MSHRS-1:0] mshr_free,
    input logic [              MSHRS-1:0] mshr_pf,
    input logic [                    1:0] acq_op,
    input logic [         MSHR_IDX_W-1:0] acq_mshr,
    input logic                           pf_req_valid,
    input logic [             LINE_W-1:0] pf_req_line,
    input logic                           pf_req_grant,
    input logic                           acq_valid,
    input logic [               PA_W-1:0] acq_addr,
    input logic                           acq_ready,
    input logic [        WBB_ENTRIES-1:0] wbb_valid,
    input logic [ WBB_ENTRIES*LINE_W-1:0] wbb_line,
    input logic                           gnt_valid,
    input logic                           gnt_ready,
    input logic                           inst_valid,
    input logic [              SET_W-1:0] inst_set,
    input logic [              TAG_W-1:0] inst_tag,
    input logic                           gack_valid,
    input logic                           gack_ready,
    input logic [               PA_W-1:0] gack_addr,
    input logic                           vic_req_valid,
    input logic [         MSHR_IDX_W-1:0] vic_req_mshr,
    input logic                           fb_hold         [FILL_BUFFERS],
    input logic [         MSHR_IDX_W-1:0] fb_src          [FILL_BUFFERS],
    input logic [     2*FILL_BUFFERS-1:0] fb_present,
    input logic [       FILL_BUFFERS-1:0] fb_nodata,
    input logic [              MSHRS-1:0] mshr_open,
    input logic [      MSHRS*TARGETS-1:0] mshr_tlive,
    input logic [              TGT_W-1:0] mshr_tdata      [MSHRS*TARGETS],
    input logic [            TARGETS-1:0] fb_tlive        [FILL_BUFFERS],
    input logic [              TGT_W-1:0] fb_tdata        [FILL_BUFFERS*TARGETS],
    input logic                           late_hold,
    input logic                           sm_req_valid,
    input logic                           sm_req_thread,
    input logic [             LINE_W-1:0] sm_req_line,
    input logic                           sm_req_ready,
    input logic [                    1:0] al_valid,
    input logic [                    1:0] al_thread
);

  localparam MK_TARGET = 2'd1;
  localparam MK_REFUSED = 2'd2;
  localparam CNT_W = MSHR_IDX_W + 1;

  function automatic logic younger_or_same(logic [ROB_W-1:0] rob, logic [ROB_W-1:0] from);
    if (rob[ROB_W-1] == from[ROB_W-1]) return rob[ROB_W-2:0] >= from[ROB_W-2:0];
    return rob[ROB_W-2:0] < from[ROB_W-2:0];
  endfunction

  // UNIQUE LINES
  // MSHRs are checked by a_twin_unique below.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < FILL_BUFFERS; a++) begin
        for (int b = a + 1; b < FILL_BUFFERS; b++) begin
          assert (!(fb_valid[a] && fb_valid[b] &&
                    fb_line[a*LINE_W+:LINE_W] == fb_line[b*LINE_W+:LINE_W]))
          else $error("lw_mshr: fill buffers %0d and %0d hold one line", a, b);
        end
      end
    end
  end

  // TARGETS ANSWERED ONCE OR CANCELLED
  // A target is also answered within ANSWER_BOUND cycles of its fill completing, which is
  // when its fill buffer holds both beats or a Grant without data. A flush that cancels it
  // clears its slot at that edge, so every live slot belongs to an open target. An MSHR in
  // its fill keeps a stale copy of the targets it handed to the fill buffer, so only open
  // MSHRs are checked.
  localparam int ROB_LSB = TGT_W - ROB_W - 9;

  logic   [           1:0] s4_thread;
  logic   [2*LQ_IDX_W-1:0] s4_lq;
  logic   [   2*ROB_W-1:0] s4_rob;
  logic   [  2*LINE_W-1:0] s4_line;
  logic   [    LINE_W-1:0] open_line       [2][1<<LQ_IDX_W];
  int                      open_wait       [2][1<<LQ_IDX_W];
  logic                    s4_flush;
  logic                    s4_flush_thread;
  logic   [     ROB_W-1:0] s4_flush_rob;
  bit                      open_tgt        [2][1<<LQ_IDX_W];
  logic   [     ROB_W-1:0] open_rob        [2][1<<LQ_IDX_W];
  longint                  open_age        [2][1<<LQ_IDX_W];
  longint                  cycle;

  function automatic logic line_filled(logic [LINE_W-1:0] line);
    for (int f = 0; f < FILL_BUFFERS; f++)
      if (fb_valid[f] && fb_line[f*LINE_W+:LINE_W] == line && (fb_present[2*f+:2] == 2'b11 || fb_nodata[f]))
        return 1'b1;
    return 1'b0;
  endfunction

  // A slot written in S3 is live one cycle before its S4 answer opens the target.
  function automatic logic slot_owned(logic [TGT_W-1:0] tgt);
    logic             t;
    logic [LQ_IDX_W-1:0] i;
    t = tgt[0];
    i = tgt[1+:LQ_IDX_W];
    if (open_tgt[t][i] && open_rob[t][i] == tgt[ROB_LSB+:ROB_W]) return 1'b1;
    for (int p = 0; p < 2; p++)
      if (rsp_valid_s4[p] && s4_thread[p] == t && s4_lq[p*LQ_IDX_W+:LQ_IDX_W] == i) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      s4_flush <= 1'b0;
      foreach (open_tgt[t, i]) open_tgt[t][i] = 1'b0;
    end else begin
      cycle <= cycle + 1;
      s4_thread <= req_thread_s3;
      s4_lq <= req_lq_idx_s3;
      s4_rob <= req_rob_s3;
      s4_line <= {req_pa_s3[PA_W+6+:LINE_W], req_pa_s3[6+:LINE_W]};
      s4_flush <= flush_valid;
      s4_flush_thread <= flush_thread;
      s4_flush_rob <= flush_rob;

      foreach (open_tgt[t, i]) begin
        if (open_tgt[t][i]) begin
          assert (open_wait[t][i] <= ANSWER_BOUND)
          else
            $error(
                "lw_mshr: target thread %0d lq %0d waits %0d cycles after its fill",
                t,
                i,
                open_wait[t][i]
            );
          if (line_filled(open_line[t][i])) open_wait[t][i] = open_wait[t][i] + 1;
        end
      end
      for (int m = 0; m < MSHRS * TARGETS; m++) begin
        if (mshr_open[m/TARGETS] && mshr_tlive[m]) begin
          assert (slot_owned(mshr_tdata[m]))
          else
            $error(
                "lw_mshr: MSHR %0d slot %0d holds target %h (thread %0d lq %0d), answered or flushed",
                m / TARGETS,
                m % TARGETS,
                mshr_tdata[m],
                mshr_tdata[m][0],
                mshr_tdata[m][1+:LQ_IDX_W]
            );
        end
      end
      for (int f = 0; f < FILL_BUFFERS * TARGETS; f++) begin
        if (fb_valid[f/TARGETS] && fb_tlive[f/TARGETS][f%TARGETS]) begin
          assert (slot_owned(fb_tdata[f]))
          else
            $error(
                "lw_mshr: fill buffer %0d slot %0d holds target %h (thread %0d lq %0d), answered or flushed",
                f / TARGETS,
                f % TARGETS,
                fb_tdata[f],
                fb_tdata[f][0],
                fb_tdata[f][1+:LQ_IDX_W]
            );
        end
      end

      if (late_valid) begin
        assert (open_tgt[late_thread][late_lq_idx] && open_rob[late_thread][late_lq_idx] == late_rob)
        else
          $error(
              "lw_mshr: late answer for thread %0d lq %0d with no open target",
              late_thread,
              late_lq_idx
          );
        open_tgt[late_thread][late_lq_idx] = 1'b0;
      end
      for (int p = 0; p < 2; p++) begin
        if (rsp_valid_s4[p] && rsp_kind_s4[p*2+:2] == MK_TARGET &&
            !(s4_flush && s4_flush_thread == s4_thread[p] &&
              younger_or_same(
                s4_rob[p*ROB_W+:ROB_W], s4_flush_rob
            ))) begin
          assert (!open_tgt[s4_thread[p]][s4_lq[p*LQ_IDX_W+:LQ_IDX_W]])
          else
            $error(
                "lw_mshr: second target for thread %0d lq %0d",
                s4_thread[p],
                s4_lq[p*LQ_IDX_W+:LQ_IDX_W]
            );
          open_tgt[s4_thread[p]][s4_lq[p*LQ_IDX_W+:LQ_IDX_W]] = 1'b1;
          open_rob[s4_thread[p]][s4_lq[p*LQ_IDX_W+:LQ_IDX_W]] = s4_rob[p*ROB_W+:ROB_W];
          open_age[s4_thread[p]][s4_lq[p*LQ_IDX_W+:LQ_IDX_W]] = cycle;
          open_line[s4_thread[p]][s4_lq[p*LQ_IDX_W+:LQ_IDX_W]] = s4_line[p*LINE_W+:LINE_W];
          open_wait[s4_thread[p]][s4_lq[p*LQ_IDX_W+:LQ_IDX_W]] = 0;
        end
      end
      if (flush_valid) begin
        for (int i = 0; i < (1 << LQ_IDX_W); i++) begin
          if (open_tgt[flush_thread][i] && younger_or_same(open_rob[flush_thread][i], flush_rob))
            open_tgt[flush_thread][i] = 1'b0;
        end
      end
      foreach (open_tgt[t, i]) begin
        assert (!open_tgt[t][i] || cycle - open_age[t][i] < TARGET_AGE_MAX)
        else $error("lw_mshr: target thread %0d lq %0d never answered", t, i);
      end
    end
  end

  // FLOOR
  logic [CNT_W-1:0] floor_eff;
  logic             floor_moved;
  logic [      3:0] floor_seen;
  logic [      1:0] floor_check;
  always_comb begin
    floor_eff = (mshr_floor > 4'd8) ? CNT_W'(8) : CNT_W'(mshr_floor);
    if (floor_eff > CNT_W'(MSHRS / 2)) floor_eff = CNT_W'(MSHRS / 2);
    for (int p = 0; p < 2; p++) begin
      logic held_line;
      logic [CNT_W:0] mine;
      held_line = 1'b0;
      for (int m = 0; m < MSHRS; m++)
      if (mshr_valid[m] && mshr_line[m*LINE_W+:LINE_W] == req_pa_s3[p*PA_W+6+:LINE_W])
        held_line = 1'b1;
      for (int f = 0; f < FILL_BUFFERS; f++)
      if (fb_valid[f] && fb_line[f*LINE_W+:LINE_W] == req_pa_s3[p*PA_W+6+:LINE_W]) held_line = 1'b1;
      mine = {1'b0, dem[req_thread_s3[p]*CNT_W+:CNT_W]};
      if (p == 1 && req_valid_s3[0] && req_alloc_s3[0] && req_thread_s3[0] == req_thread_s3[1])
        mine = mine + 1'b1;
      // a claim allocation of this cycle comes first
      if (u_alloc.cl_go && u_alloc.cl_thr == req_thread_s3[p]) mine = mine + 1'b1;
      floor_check[p] = rst_n && !floor_moved && req_valid_s3[p] && req_alloc_s3[p] && !held_line &&
                       mine < {1'b0, floor_eff} &&
                       !(p == 1 && req_pa_s3[PA_W+6+:LINE_W] == req_pa_s3[6+:LINE_W]);
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_moved <= 1'b0;
      floor_seen  <= 4'd0;
    end else begin
      floor_seen <= mshr_floor;
      if (cycle > 0 && mshr_floor != floor_seen) floor_moved <= 1'b1;
    end
  end
  for (genvar p = 0; p < 2; p++) begin : g_floor
    a_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        floor_check[p] |=> rsp_kind_s4[p*2+:2] != MK_REFUSED)
    else $error("lw_mshr: port %0d refused below its floor", p);
  end

  // FLOOR RESERVES
  // Every grant leaves the free MSHRs covering both floor reserves, and every free adds as much
  // to the free count as to a reserve, so the reserves stay covered in every cycle until the
  // floor register is written.
  logic [CNT_W:0] free_total;
  logic [CNT_W:0] reserve_sum;

  always_comb begin
    free_total  = '0;
    reserve_sum = '0;
    for (int m = 0; m < MSHRS; m++) free_total = free_total + (CNT_W + 1)'(mshr_free[m]);
    for (int t = 0; t < 2; t++)
      if (dem[t*CNT_W+:CNT_W] < floor_eff)
        reserve_sum = reserve_sum + {1'b0, floor_eff - dem[t*CNT_W+:CNT_W]};
  end

  a_floor_reserves_free :
  assert property (@(posedge clk) disable iff (!rst_n) !floor_moved |-> free_total >= reserve_sum)
  else $error("lw_mshr: %0d free MSHRs below the floor reserves of %0d", free_total, reserve_sum);

  // PREFETCH MSHRS
  a_prefetch_gets_only :
  assert property (@(posedge clk) disable iff (!rst_n) acq_valid && mshr_pf[acq_mshr] |-> acq_op == 2'd0)
  else $error("lw_mshr: prefetch MSHR %0d sends acquire op %0d", acq_mshr, acq_op);

  logic pf_line_held;

  always_comb begin
    pf_line_held = 1'b0;
    for (int m = 0; m < MSHRS; m++)
      if (mshr_valid[m] && mshr_line[m*LINE_W+:LINE_W] == pf_req_line) pf_line_held = 1'b1;
    for (int f = 0; f < FILL_BUFFERS; f++)
      if (fb_valid[f] && fb_line[f*LINE_W+:LINE_W] == pf_req_line) pf_line_held = 1'b1;
    for (int p = 0; p < 2; p++)
      if (al_valid[p] && req_pa_s3[p*PA_W+6+:LINE_W] == pf_req_line) pf_line_held = 1'b1;
  end

  a_prefetch_grant_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_req_grant |-> pf_req_valid && !sm_req_valid && !pf_line_held)
  else $error("lw_mshr: prefetch for line %h granted beside a store miss or a holder", pf_req_line);

  // ACQUIRE AGAINST THE WRITE-BACK BUFFER
  logic acq_in_wbb;

  always_comb begin
    acq_in_wbb = 1'b0;
    for (int w = 0; w < WBB_ENTRIES; w++)
      if (wbb_valid[w] && wbb_line[w*LINE_W+:LINE_W] == acq_addr[PA_W-1:6]) acq_in_wbb = 1'b1;
  end

  a_acq_not_in_wbb :
  assert property (@(posedge clk) disable iff (!rst_n) acq_valid |-> !acq_in_wbb)
  else $error("lw_mshr: acquire for line %h while a write-back entry holds it", $sampled(acq_addr[PA_W-1:6]));

  // The entry of a dirty victim is written at the edge after the victim is chosen. An acquire
  // taken in the cycle of the choice is therefore checked one cycle later, against the entries
  // written at that edge. An acquire still presented then is left to the check above.
  logic                   acq_taken_q;
  logic [     LINE_W-1:0] acq_taken_line_q;
  logic [WBB_ENTRIES-1:0] wbb_valid_q;
  logic                   acq_taken_in_new_wbb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_taken_q      <= 1'b0;
      acq_taken_line_q <= '0;
      wbb_valid_q      <= '0;
    end else begin
      acq_taken_q      <= acq_valid && acq_ready;
      acq_taken_line_q <= acq_addr[PA_W-1:6];
      wbb_valid_q      <= wbb_valid;
    end
  end

  always_comb begin
    acq_taken_in_new_wbb = 1'b0;
    for (int w = 0; w < WBB_ENTRIES; w++)
      if (wbb_valid[w] && !wbb_valid_q[w] && wbb_line[w*LINE_W+:LINE_W] == acq_taken_line_q)
        acq_taken_in_new_wbb = 1'b1;
  end

  a_acq_not_in_new_wbb :
  assert property (@(posedge clk) disable iff (!rst_n) acq_taken_q |-> !acq_taken_in_new_wbb)
  else
    $error(
        "lw_mshr: acquire for line %h taken in the cycle its line was chosen as a dirty victim",
        $sampled(acq_taken_line_q)
    );

  // GRANT BEATS SUNK
  int gnt_wait;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gnt_wait <= 0;
    else gnt_wait <= (gnt_valid && !gnt_ready) ? gnt_wait + 1 : 0;
  end
  a_gnt_sunk :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_wait < GNT_WAIT_MAX)
  else $error("lw_mshr: grant beat waited %0d cycles", gnt_wait);

  // GRANTACK AFTER INSTALL
  bit installed[longint];
  always @(posedge clk) begin
    if (rst_n) begin
      if (gack_valid && gack_ready) begin
        assert (installed.exists(longint'(gack_addr[PA_W-1:6])))
        else $error("lw_mshr: GrantAck for line %h before its install", gack_addr[PA_W-1:6]);
        installed.delete(longint'(gack_addr[PA_W-1:6]));
      end
      if (inst_valid) installed[longint'({inst_tag, inst_set})] = 1'b1;
    end
  end

  // FILL BUFFER FREED BY ITS GRANTACK
  // A fill buffer is busy until the GrantAck of its line is taken and free in the next cycle.
  // The agent's checker ties this handshake to the GrantAck taken on the release channel.
  logic [FILL_BUFFERS-1:0] fb_gack_now;
  logic [FILL_BUFFERS-1:0] fb_gack_seen;

  always_comb begin
    for (int f = 0; f < FILL_BUFFERS; f++)
      fb_gack_now[f] = fb_valid[f] && gack_valid && gack_ready &&
                       gack_addr[PA_W-1:6] == fb_line[f*LINE_W+:LINE_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fb_gack_seen <= '0;
    else fb_gack_seen <= (fb_gack_seen | fb_gack_now) & fb_valid;
  end

  for (genvar f = 0; f < FILL_BUFFERS; f++) begin : g_fb_free
    a_fb_busy_until_gack :
    assert property (@(posedge clk) disable iff (!rst_n)
        fb_valid[f] && !fb_gack_now[f] && !fb_gack_seen[f] |=>
        fb_valid[f] && fb_line[f*LINE_W+:LINE_W] == $past(fb_line[f*LINE_W+:LINE_W]))
    else $error("lw_mshr: fill buffer %0d freed before the GrantAck of its line was taken", f);

    a_fb_free_after_gack :
    assert property (@(posedge clk) disable iff (!rst_n) fb_gack_now[f] |=> !fb_valid[f])
    else $error("lw_mshr: fill buffer %0d still busy in the cycle after its GrantAck was taken", f);
  end

  // SLOT HELD BY A FILL BUFFER
  // An MSHR asks for a victim only once the buffer that came from its slot stops holding
  // the slot's reservation, at the latest in the same cycle.
  for (genvar f = 0; f < FILL_BUFFERS; f++) begin : g_slot_hold
    a_victim_after_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        vic_req_valid && fb_hold[f] && fb_src[f] == vic_req_mshr |=> !fb_hold[f]);
  end

  // RESET VALUES
  // A flop behind the synchronizer can miss the reset edge in simulation and clear only at
  // the first clock of reset, so the reset values are checked from the second one.
  a_reset_clears_fair_window :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> u_alloc.refused_recent == 2'b00)
  else $error("lw_mshr: a fair-share window is open during reset");

  // FORMAL TWINS
  // The properties of the MSHR proofs, for every target and line at the bound size.
  logic twin_dup_line;

  always_comb begin
    twin_dup_line = 1'b0;
    for (int a = 0; a < MSHRS; a++)
      for (int b = a + 1; b < MSHRS; b++)
        if (mshr_valid[a] && mshr_valid[b] && mshr_line[a*LINE_W+:LINE_W] == mshr_line[b*LINE_W+:LINE_W])
          twin_dup_line = 1'b1;
  end

  a_twin_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_dup_line)
  else $error("lw_mshr: two valid MSHRs hold one line");

  // Targets, by thread and LQ index
  localparam int TWIN_TAGS = 2 << LQ_IDX_W;

  logic [           1:0] twin_s4_valid;
  logic [           1:0] twin_s4_dead;
  logic [           1:0] twin_s4_thread;
  logic [2*LQ_IDX_W-1:0] twin_s4_lq;
  logic [   2*ROB_W-1:0] twin_s4_rob;
  logic [  2*LINE_W-1:0] twin_s4_line;
  logic [ TWIN_TAGS-1:0] twin_pending;
  logic [ TWIN_TAGS-1:0] twin_seen;
  int                    twin_credit          [TWIN_TAGS];
  logic [FILL_BUFFERS-1:0] twin_fb_done;
  logic [FILL_BUFFERS-1:0] twin_fb_done_q;
  logic                  twin_hold_q;
  logic [     ROB_W-1:0] twin_rob             [TWIN_TAGS];
  logic [    LINE_W-1:0] twin_line            [TWIN_TAGS];
  int                    twin_wait            [TWIN_TAGS];
  logic [ TWIN_TAGS-1:0] twin_filled;
  logic [ TWIN_TAGS-1:0] twin_in_s4;
  logic                  twin_gack_early;
  logic                  twin_late_ok;
  logic                  twin_over_bound;
  logic                  twin_stale_slot;

  function automatic int twin_tag(logic thread, logic [LQ_IDX_W-1:0] lq);
    return int'({thread, lq});
  endfunction

  // A fill completes in this cycle when its buffer shows both beats, or a Grant, for the first time.
  function automatic logic twin_first(logic [LINE_W-1:0] line);
    for (int f = 0; f < FILL_BUFFERS; f++)
      if (twin_fb_done[f] && !twin_fb_done_q[f] && fb_line[f*LINE_W+:LINE_W] == line) return 1'b1;
    return 1'b0;
  endfunction

  always_comb begin
    twin_gack_early = 1'b0;
    twin_over_bound = 1'b0;
    twin_stale_slot = 1'b0;
    twin_in_s4 = '0;
    for (int f = 0; f < FILL_BUFFERS; f++) twin_fb_done[f] = fb_valid[f] && (fb_present[2*f+:2] == 2'b11 || fb_nodata[f]);
    for (int p = 0; p < 2; p++)
      if (twin_s4_valid[p]) twin_in_s4[twin_tag(twin_s4_thread[p], twin_s4_lq[p*LQ_IDX_W+:LQ_IDX_W])] = 1'b1;
    for (int g = 0; g < TWIN_TAGS; g++) begin
      twin_filled[g] = twin_pending[g] && line_filled(twin_line[g]);
      if (twin_pending[g] && gack_valid && gack_addr[PA_W-1:6] == twin_line[g]) twin_gack_early = 1'b1;
      if (twin_seen[g] && twin_wait[g] > ANSWER_BOUND + twin_credit[g]) twin_over_bound = 1'b1;
    end
    for (int m = 0; m < MSHRS * TARGETS; m++)
      if (mshr_open[m/TARGETS] && mshr_tlive[m] &&
          !twin_pending[twin_tag(mshr_tdata[m][0], mshr_tdata[m][1+:LQ_IDX_W])] &&
          !twin_in_s4[twin_tag(mshr_tdata[m][0], mshr_tdata[m][1+:LQ_IDX_W])])
        twin_stale_slot = 1'b1;
    for (int f = 0; f < FILL_BUFFERS * TARGETS; f++)
      if (fb_valid[f/TARGETS] && fb_tlive[f/TARGETS][f%TARGETS] &&
          !twin_pending[twin_tag(fb_tdata[f][0], fb_tdata[f][1+:LQ_IDX_W])] &&
          !twin_in_s4[twin_tag(fb_tdata[f][0], fb_tdata[f][1+:LQ_IDX_W])])
        twin_stale_slot = 1'b1;
    twin_late_ok = twin_pending[twin_tag(late_thread, late_lq_idx)] &&
                   twin_rob[twin_tag(late_thread, late_lq_idx)] == late_rob;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_s4_valid  <= 2'b00;
      twin_pending   <= '0;
      twin_seen      <= '0;
      twin_fb_done_q <= '0;
      twin_hold_q    <= 1'b0;
    end else begin
      twin_fb_done_q <= twin_fb_done;
      twin_hold_q    <= late_hold;
      twin_s4_valid  <= req_valid_s3;
      twin_s4_thread <= req_thread_s3;
      twin_s4_lq     <= req_lq_idx_s3;
      twin_s4_rob    <= req_rob_s3;
      twin_s4_line   <= {req_pa_s3[PA_W+6+:LINE_W], req_pa_s3[6+:LINE_W]};
      for (int p = 0; p < 2; p++)
        twin_s4_dead[p] <= flush_valid && flush_thread == req_thread_s3[p] &&
                           younger_or_same(req_rob_s3[p*ROB_W+:ROB_W], flush_rob);
      // A cycle in which late_hold gives the next port cycle to an atomic is not counted. The
      // bound runs from the cycle of the last beat, one before the buffer shows the fill
      // complete, and the slot is live in the target's S4 cycle. A hold in either cycle lies
      // before the count starts, so it adds one.
      for (int g = 0; g < TWIN_TAGS; g++) begin
        if (twin_filled[g] && !late_hold) twin_wait[g] <= twin_wait[g] + 1;
        if (twin_pending[g] && twin_hold_q && twin_first(twin_line[g])) twin_credit[g] <= twin_credit[g] + 1;
      end
      if (late_valid) twin_pending[twin_tag(late_thread, late_lq_idx)] <= 1'b0;
      if (flush_valid)
        for (int i = 0; i < (1 << LQ_IDX_W); i++)
          if (younger_or_same(twin_rob[twin_tag(flush_thread, LQ_IDX_W'(i))], flush_rob))
            twin_pending[twin_tag(flush_thread, LQ_IDX_W'(i))] <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        automatic int g = twin_tag(twin_s4_thread[p], twin_s4_lq[p*LQ_IDX_W+:LQ_IDX_W]);
        if (twin_s4_valid[p] && rsp_valid_s4[p] && rsp_kind_s4[p*2+:2] == MK_TARGET && !twin_s4_dead[p] &&
            !(flush_valid && flush_thread == twin_s4_thread[p] &&
              younger_or_same(twin_s4_rob[p*ROB_W+:ROB_W], flush_rob))) begin
          twin_pending[g] <= 1'b1;
          twin_seen[g]    <= 1'b1;
          twin_credit[g]  <= int'(late_hold && line_filled(twin_s4_line[p*LINE_W+:LINE_W])) +
                             int'(twin_hold_q && twin_first(twin_s4_line[p*LINE_W+:LINE_W]));
          twin_rob[g]     <= twin_s4_rob[p*ROB_W+:ROB_W];
          twin_line[g]    <= twin_s4_line[p*LINE_W+:LINE_W];
          twin_wait[g]    <= 0;
        end
      end
    end
  end

  a_twin_target_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n) late_valid |-> twin_late_ok)
  else
    $error(
        "lw_mshr: late answer for thread %0d lq %0d that no target waits for",
        $sampled(late_thread),
        $sampled(late_lq_idx)
    );

  a_twin_target_before_gack :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_gack_early)
  else $error("lw_mshr: GrantAck for line %h while a target of it waits", $sampled(gack_addr[PA_W-1:6]));

  a_twin_target_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_over_bound)
  else $error("lw_mshr: a target waits more than %0d cycles after its fill", ANSWER_BOUND);

  a_twin_slot_freed :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_stale_slot)
  else $error("lw_mshr: a live target slot holds an answered or flushed target");

  // Store misses below the floor
  logic twin_sm_below;
  logic sm_line_held;

  always_comb begin
    logic [CNT_W:0] mine;
    mine = {1'b0, dem[sm_req_thread*CNT_W+:CNT_W]};
    for (int p = 0; p < 2; p++)
      if (al_valid[p] && al_thread[p] == sm_req_thread) mine = mine + 1'b1;
    if (u_alloc.cl_go && u_alloc.cl_thr == sm_req_thread) mine = mine + 1'b1;
    sm_line_held = u_alloc.cl_go && u_alloc.cl_line == sm_req_line;
    for (int m = 0; m < MSHRS; m++)
      if (mshr_valid[m] && mshr_line[m*LINE_W+:LINE_W] == sm_req_line) sm_line_held = 1'b1;
    for (int f = 0; f < FILL_BUFFERS; f++)
      if (fb_valid[f] && fb_line[f*LINE_W+:LINE_W] == sm_req_line) sm_line_held = 1'b1;
    for (int p = 0; p < 2; p++)
      if (al_valid[p] && req_pa_s3[p*PA_W+6+:LINE_W] == sm_req_line) sm_line_held = 1'b1;
    twin_sm_below = !floor_moved && sm_req_valid && !sm_line_held && mine < {1'b0, floor_eff};
  end

  a_twin_floor_store :
  assert property (@(posedge clk) disable iff (!rst_n) twin_sm_below |-> sm_req_ready)
  else $error("lw_mshr: store miss of thread %0d refused below its floor", $sampled(sm_req_thread));

  // Store-miss hold
  // The twin hold starts when the port gets no MSHR with its line not held, and ends with an
  // allocation or a held line of the thread's port, or 16 cycles after the refusal.
  logic [4:0] twin_hold_age[2];
  logic [1:0] twin_hold;
  logic [1:0] twin_hold_take;
  logic [1:0] cov_hold_serve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_hold_age[0] <= 5'd0;
      twin_hold_age[1] <= 5'd0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (sm_req_valid && sm_req_thread == t[0]) twin_hold_age[t] <= (sm_line_held || sm_req_ready) ? 5'd0 : 5'd16;
        else if (twin_hold_age[t] != 5'd0) twin_hold_age[t] <= twin_hold_age[t] - 5'd1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      twin_hold[t] = twin_hold_age[t] != 5'd0;
      twin_hold_take[t] = 1'b0;
      if (twin_hold[t] && !floor_moved && dem[t*CNT_W+:CNT_W] >= floor_eff) begin
        for (int p = 0; p < 2; p++)
          if (al_valid[p] && al_thread[p] == t[0]) twin_hold_take[t] = 1'b1;
        if (u_alloc.la_valid && !u_alloc.la_pf && u_alloc.la_thread == t[0]) twin_hold_take[t] = 1'b1;
      end
      if (twin_hold[t] && u_alloc.la_valid && u_alloc.la_pf && u_alloc.la_thread == t[0]) twin_hold_take[t] = 1'b1;
      cov_hold_serve[t] = twin_hold[t] && sm_req_valid && sm_req_ready && sm_req_thread == t[0];
    end
  end

  a_store_hold :
  assert property (@(posedge clk) disable iff (!rst_n) twin_hold_take == 2'b00)
  else $error("lw_mshr: a load or claim above the floor, or a prefetch, took an MSHR during a store-miss hold");

  store_hold_serve_t0 : cover property (@(posedge clk) disable iff (!rst_n) cov_hold_serve[0]);
  store_hold_serve_t1 : cover property (@(posedge clk) disable iff (!rst_n) cov_hold_serve[1]);

  // Claim counts
  // The claim's registered view of the counts must equal the popcounts of the MSHR states.
  a_claim_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_alloc.held_c[0] == occ[0+:CNT_W] && u_alloc.held_c[1] == occ[CNT_W+:CNT_W] &&
      u_alloc.dem_c[0] == dem[0+:CNT_W] && u_alloc.dem_c[1] == dem[CNT_W+:CNT_W] &&
      u_alloc.free_c == CNT_W'(MSHRS) - occ[0+:CNT_W] - occ[CNT_W+:CNT_W])
  else $error("lw_mshr: the claim's counts differ from the MSHR states");

  // COVER POINTS
  // The refusal reasons repeat the allocation policy, and port 1 counts port 0's allocation of
  // the same cycle as the policy does. Because every MSHR that is not free is held by a thread,
  // the free entries left to a thread at its cap are exactly the other thread's floor reserve.
  // A refusal at the floor is therefore taken as one of a thread that holds exactly its floor.
  logic [1:0] cov_alloc;
  logic [1:0] cov_merge;
  logic [1:0] cov_targets_full;
  logic [1:0] cov_refuse_floor;
  logic [1:0] cov_refuse_cap;
  logic [1:0] cov_refuse_fair;
  logic       cov_fb_beat_present;
  logic       cov_fb_beat_missing;
  logic       cov_merge_last_beat;
  logic       cov_data_last_write;

  // The last beat reaches the array one cycle after it is taken, and from then on a load of it
  // is answered from the fill buffer. A merge can therefore meet the last beat only in the cycle
  // the beat is taken, and the cycle of its array write is covered by the data answer.
  localparam FB_IDX_W = (FILL_BUFFERS > 1) ? $clog2(FILL_BUFFERS) : 1;

  function automatic logic last_beat_write(logic [FB_IDX_W-1:0] f);
    return u_fill.bg_req && u_fill.bg_sel == f && u_fill.present[f] == 2'b11 &&
           (lw_mshr.bg_gnt & u_fill.bg_mask) != 8'd0;
  endfunction

  always_comb begin
    logic [CNT_W-1:0] free_now;
    logic [CNT_W-1:0] free_left;
    logic [CNT_W-1:0] mine;
    logic [CNT_W-1:0] mine_dem;
    logic [CNT_W-1:0] other;
    logic [CNT_W-1:0] need;
    logic [LINE_W-1:0] line;
    logic             t;
    logic             holder;
    logic             holder_nodata;
    logic             refused;

    cov_alloc = 2'b00;
    cov_merge = 2'b00;
    cov_targets_full = 2'b00;
    cov_refuse_floor = 2'b00;
    cov_refuse_cap = 2'b00;
    cov_refuse_fair = 2'b00;
    cov_fb_beat_present = 1'b0;
    cov_fb_beat_missing = 1'b0;
    cov_merge_last_beat = 1'b0;
    cov_data_last_write = 1'b0;
    free_now = '0;
    for (int m = 0; m < MSHRS; m++) free_now = free_now + CNT_W'(u_alloc.mshr_free[m]);

    for (int p = 0; p < 2; p++) begin
      t = req_thread_s3[p];
      line = req_pa_s3[p*PA_W+6+:LINE_W];
      holder = 1'b0;
      holder_nodata = 1'b0;
      for (int m = 0; m < MSHRS; m++)
        if (mshr_open[m] && mshr_line[m*LINE_W+:LINE_W] == line) holder = 1'b1;
      for (int f = 0; f < FILL_BUFFERS; f++)
        if (fb_valid[f] && fb_line[f*LINE_W+:LINE_W] == line) begin
          holder = 1'b1;
          holder_nodata = fb_nodata[f];
        end
      if (p == 1 && u_alloc.al_valid[0] && req_pa_s3[6+:LINE_W] == line) holder = 1'b1;
      if (u_alloc.cl_go && u_alloc.cl_line == line) holder = 1'b1;

      mine = occ[t*CNT_W+:CNT_W];
      mine_dem = dem[t*CNT_W+:CNT_W];
      other = dem[!t*CNT_W+:CNT_W];
      free_left = free_now;
      if (u_alloc.cl_go) begin
        if (u_alloc.cl_thr == t) begin
          mine = mine + 1'b1;
          mine_dem = mine_dem + 1'b1;
        end else other = other + 1'b1;
        free_left = free_left - 1'b1;
      end
      if (p == 1 && u_alloc.al_valid[0]) begin
        if (u_alloc.al_thread[0] == t) begin
          mine = mine + 1'b1;
          mine_dem = mine_dem + 1'b1;
        end else other = other + 1'b1;
        free_left = free_left - 1'b1;
      end
      need = (floor_eff > other) ? floor_eff - other : '0;
      refused = req_valid_s3[p] && req_alloc_s3[p] && u_alloc.kind[p] == MK_REFUSED;

      if (u_alloc.al_valid[p]) cov_alloc[u_alloc.al_thread[p]] = 1'b1;
      if (u_alloc.tw_valid[p] && !u_alloc.al_valid[p]) cov_merge[t] = 1'b1;
      if (refused && holder && !holder_nodata) cov_targets_full[t] = 1'b1;
      if (refused && !holder) begin
        if (mine_dem == floor_eff) cov_refuse_floor[t] = 1'b1;
        else if (free_left != '0 && mine >= CNT_W'(MSHRS) - floor_eff) cov_refuse_cap[t] = 1'b1;
        else if (free_left > need && u_alloc.refused_recent[!t] && mine >= CNT_W'(MSHRS / 2))
          cov_refuse_fair[t] = 1'b1;
      end

      if (u_alloc.hit_data[p]) cov_fb_beat_present = 1'b1;
      if (u_alloc.tw_valid[p] && u_alloc.tw_fb[p]) cov_fb_beat_missing = 1'b1;
      if (lw_mshr.twf_valid[p] && lw_mshr.bw_valid &&
          lw_mshr.twf_idx[p*FB_IDX_W+:FB_IDX_W] == lw_mshr.bw_fb)
        cov_merge_last_beat = 1'b1;
      for (int f = 0; f < FILL_BUFFERS; f++)
        if (u_alloc.hit_data[p] && fb_valid[f] && fb_line[f*LINE_W+:LINE_W] == line &&
            last_beat_write(FB_IDX_W'(f)))
          cov_data_last_write = 1'b1;
    end
    if (u_alloc.sm_al_valid) cov_alloc[lw_mshr.sm_req_thread] = 1'b1;
  end

  // Lines that lost a thread 1 target to a flush, until their fill installs
  bit   flushed_line[longint];
  logic cov_flush_fill;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_line.delete();
      cov_flush_fill <= 1'b0;
    end else begin
      cov_flush_fill <= inst_valid && flushed_line.exists(longint'({inst_tag, inst_set}));
      if (inst_valid) flushed_line.delete(longint'({inst_tag, inst_set}));
      if (flush_valid && flush_thread) begin
        for (int m = 0; m < MSHRS * TARGETS; m++)
          if (mshr_open[m/TARGETS] && mshr_tlive[m] && mshr_tdata[m][0] &&
              younger_or_same(mshr_tdata[m][ROB_LSB+:ROB_W], flush_rob))
            flushed_line[longint'(mshr_line[(m/TARGETS)*LINE_W+:LINE_W])] = 1'b1;
        for (int f = 0; f < FILL_BUFFERS * TARGETS; f++)
          if (fb_valid[f/TARGETS] && fb_tlive[f/TARGETS][f%TARGETS] && fb_tdata[f][0] &&
              younger_or_same(fb_tdata[f][ROB_LSB+:ROB_W], flush_rob))
            flushed_line[longint'(fb_line[(f/TARGETS)*LINE_W+:LINE_W])] = 1'b1;
      end
    end
  end

  mshr_alloc_t0 : cover property (@(posedge clk) disable iff (!rst_n) cov_alloc[0]);
  mshr_alloc_t1 : cover property (@(posedge clk) disable iff (!rst_n) cov_alloc[1]);
  mshr_merge_t0 : cover property (@(posedge clk) disable iff (!rst_n) cov_merge[0]);
  mshr_merge_t1 : cover property (@(posedge clk) disable iff (!rst_n) cov_merge[1]);
  mshr_targets_full_t0 : cover property (@(posedge clk) disable iff (!rst_n) cov_targets_full[0]);
  mshr_targets_full_t1 : cover property (@(posedge clk) disable iff (!rst_n) cov_targets_full[1]);
  mshr_refuse_floor_t0 : cover property (@(posedge clk) disable iff (!rst_n) cov_refuse_floor[0]);
  mshr_refuse_floor_t1 : cover property (@(posedge clk) disable iff (!rst_n) cov_refuse_floor[1]);
  mshr_refuse_cap_t0 : cover property (@(posedge clk) disable iff (!rst_n) cov_refuse_cap[0]);
  mshr_refuse_cap_t1 : cover property (@(posedge clk) disable iff (!rst_n) cov_refuse_cap[1]);
  mshr_refuse_fair_t0 : cover property (@(posedge clk) disable iff (!rst_n) cov_refuse_fair[0]);
  mshr_refuse_fair_t1 : cover property (@(posedge clk) disable iff (!rst_n) cov_refuse_fair[1]);
  load_fb_beat_present : cover property (@(posedge clk) disable iff (!rst_n) cov_fb_beat_present);
  load_fb_beat_missing : cover property (@(posedge clk) disable iff (!rst_n) cov_fb_beat_missing);
  merge_on_last_beat : cover property (@(posedge clk) disable iff (!rst_n) cov_merge_last_beat);
  data_on_last_write : cover property (@(posedge clk) disable iff (!rst_n) cov_data_last_write);
  flush_t1_fill_done : cover property (@(posedge clk) disable iff (!rst_n) cov_flush_fill);


endmodule

bind lw_mshr lw_mshr_checker #(
    .MSHRS       (MSHRS),
    .TARGETS     (TARGETS),
    .FILL_BUFFERS(FILL_BUFFERS),
    .WBB_ENTRIES (WBB_ENTRIES),
    .LQ_IDX_W    (LQ_IDX_W),
    .MSHR_IDX_W  (MSHR_IDX_W),
    .ROB_W       (ROB_W),
    .PA_W        (PA_W),
    .SET_W       (SET_W),
    .TAG_W       (TAG_W),
    .LINE_W      (LINE_W)
) u_mshr_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid_s3 (req_valid_s3),
    .req_alloc_s3 (req_alloc_s3),
    .req_thread_s3(req_thread_s3),
    .req_lq_idx_s3(req_lq_idx_s3),
    .req_rob_s3   (req_rob_s3),
    .req_pa_s3    (req_pa_s3),
    .rsp_valid_s4 (rsp_valid_s4),
    .rsp_kind_s4  (rsp_kind_s4),
    .late_valid   (late_valid),
    .late_thread  (late_thread),
    .late_rob     (late_rob),
    .late_lq_idx  (late_lq_idx),
    .flush_valid  (flush_valid),
    .flush_thread (flush_thread),
    .flush_rob    (flush_rob),
    .mshr_valid   (mshr_valid),
    .mshr_line    (mshr_line),
    .fb_valid     (fb_valid),
    .fb_line      (fb_line),
    .mshr_floor   (mshr_floor),
    .occ          (occ),
    .dem          (dem),
    .mshr_free    (mshr_free),
    .mshr_pf      (mshr_pf),
    .acq_op       (acq_op),
    .acq_mshr     (acq_mshr),
    .pf_req_valid (pf_req_valid),
    .pf_req_line  (pf_req_line),
    .pf_req_grant (pf_req_grant),
    .acq_valid    (acq_valid),
    .acq_addr     (acq_addr),
    .acq_ready    (acq_ready),
    .wbb_valid    (wbb_valid),
    .wbb_line     (wbb_line),
    .gnt_valid    (gnt_valid),
    .gnt_ready    (gnt_ready),
    .inst_valid   (inst_valid),
    .inst_set     (inst_set),
    .inst_tag     (inst_tag),
    .gack_valid   (gack_valid),
    .gack_ready   (gack_ready),
    .gack_addr    (gack_addr),
    .vic_req_valid(vic_req_valid),
    .vic_req_mshr (vic_req_mshr),
    .fb_hold      (u_fill.hold),
    .fb_src       (u_fill.src),
    .fb_present   (fb_present),
    .fb_nodata    (fb_nodata),
    .mshr_open    (mshr_open),
    .mshr_tlive   (mshr_tlive),
    .mshr_tdata   (u_entry.tdata),
    .fb_tlive     (u_fill.tlive),
    .fb_tdata     (u_fill.tdata),
    .late_hold    (late_hold),
    .sm_req_valid (sm_req_valid),
    .sm_req_thread(sm_req_thread),
    .sm_req_line  (sm_req_line),
    .sm_req_ready (sm_req_ready),
    .al_valid     (u_alloc.al_valid),
    .al_thread    (u_alloc.al_thread)
);
