module lw_lsq_checker #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 24,
    parameter LQ_IDX_W   = 5,
    parameter SQ_IDX_W   = 5,
    parameter PA_W       = 44,
    parameter ROB_W      = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               1:0] disp_ld_valid,
    input logic [               1:0] disp_ld_thread,
    input logic [               1:0] disp_ld_ready,
    input logic                      disp_st_valid,
    input logic                      disp_st_thread,
    input logic                      disp_st_ready,
    input logic [               1:0] disp_stall,
    input logic                      st_iss_ready,
    input logic [               1:0] disp_st_pos,
    input logic [    SQ_IDX_W-1:0] disp_st_sq_idx,
    input logic [               1:0] cmt_ld_valid,
    input logic [               1:0] cmt_ld_thread,
    input logic [  2*LQ_IDX_W-1:0] cmt_ld_lq_idx,
    input logic [               1:0] cmt_ld_open,
    input logic [               1:0] cmt_ld_ready,
    input logic                      cmt_st_valid,
    input logic                      cmt_st_thread,
    input logic [    SQ_IDX_W-1:0] cmt_st_sq_idx,
    input logic                      cmt_st_open,
    input logic                      cmt_st_ready,
    input logic [2*(LQ_IDX_W+1)-1:0] lq_head,
    input logic [2*(LQ_IDX_W+1)-1:0] lq_tail,
    input logic                      csb_cmt_valid,
    input logic                      csb_cmt_ready,
    input logic                      csb_cmt_thread,
    input logic [          PA_W-1:0] csb_cmt_pa,
    input logic [               1:0] csb_cmt_size,
    input logic [              63:0] csb_cmt_data,
    input logic [               1:0] csb_thread_busy,
    input logic [               1:0] st_drained,
    input logic [               1:0] pipe_fwd_hit_s3,
    input logic [               1:0] pipe_fwd_partial_s3,
    input logic                      ordv_valid,
    input logic [2*(LQ_IDX_W+1)-1:0] lq_occ,
    input logic [2*(SQ_IDX_W+1)-1:0] sq_occ,
    input logic [  2*LQ_ENTRIES-1:0] lq_valid,
    input logic [  2*LQ_IDX_W-1:0] disp_ld_lq_idx,
    input logic [     2*ROB_W-1:0] disp_ld_rob,
    input logic [       ROB_W-1:0] disp_st_rob,
    input logic [               2:0] disp_st_op,
    input logic [               1:0] disp_st_size,
    input logic                      flush_valid,
    input logic                      flush_thread,
    input logic [       ROB_W-1:0] flush_rob,
    input logic                      sq_wr_valid,
    input logic                      sq_wr_thread,
    input logic [    SQ_IDX_W-1:0] sq_wr_idx,
    input logic [          PA_W-1:0] sq_wr_pa,
    input logic [              63:0] sq_wr_data,
    input logic [               1:0] pipe_addr_valid_s2,
    input logic [               1:0] pipe_addr_thread_s2,
    input logic [  2*LQ_IDX_W-1:0] pipe_addr_lq_idx_s2,
    input logic [        2*PA_W-1:0] pipe_addr_pa_s2,
    input logic [               3:0] pipe_addr_size_s2,
    input logic [             127:0] pipe_fwd_data_s3
);

  // OCCUPANCY
  logic [LQ_IDX_W:0] lq_count[2];
  logic [SQ_IDX_W:0] sq_count[2];
  logic [LQ_IDX_W:0] lq_valid_count[2];

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      lq_count[t]       = lq_occ[t*(LQ_IDX_W+1)+:LQ_IDX_W+1];
      sq_count[t]       = sq_occ[t*(SQ_IDX_W+1)+:SQ_IDX_W+1];
      lq_valid_count[t] = '0;
      for (int i = 0; i < LQ_ENTRIES; i++)
      lq_valid_count[t] += (LQ_IDX_W + 1)'(lq_valid[t*LQ_ENTRIES+i]);
    end
  end

  a_lq_occ_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lq_count[0] <= LQ_ENTRIES && lq_count[1] <= LQ_ENTRIES);

  a_sq_occ_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sq_count[0] <= SQ_ENTRIES && sq_count[1] <= SQ_ENTRIES);

  a_lq_occ_matches_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lq_count[0] == lq_valid_count[0] && lq_count[1] == lq_valid_count[1]);

  // READY IN RESET
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> disp_ld_ready == 2'b00 && !disp_st_ready && !st_iss_ready &&
                   cmt_ld_ready == 2'b00 && !cmt_st_ready);

  // DISPATCH
  a_load0_alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_ld_valid[0] && disp_ld_ready[0] |-> lq_count[disp_ld_thread[0]] < LQ_ENTRIES);

  a_load1_alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_ld_valid[1] && disp_ld_ready[1] |-> lq_count[disp_ld_thread[1]] < LQ_ENTRIES);

  a_store_alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_st_valid && disp_st_ready |-> sq_count[disp_st_thread] < SQ_ENTRIES);

  a_load_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_ld_valid == 2'b11 && disp_ld_thread[0] == disp_ld_thread[1] && !disp_ld_ready[0] |->
                   !disp_ld_ready[1]);

  for (genvar t = 0; t < 2; t++) begin : g_stall
    a_stall_means_refusal :
    assert property (@(posedge clk) disable iff (!rst_n)
                     disp_stall[t] == ((disp_ld_valid[0] && disp_ld_thread[0] == t && !disp_ld_ready[0]) ||
                                       (disp_ld_valid[1] && disp_ld_thread[1] == t && !disp_ld_ready[1]) ||
                                       (disp_st_valid && disp_st_thread == t && !disp_st_ready)));

    a_drained_needs_idle_csb :
    assert property (@(posedge clk) disable iff (!rst_n) st_drained[t] |-> !csb_thread_busy[t]);
  end

  // COMMIT ORDER
  // The checker keeps its own copy of each store's LQ position at dispatch and orders the
  // commit slots from it and the LQ head, the reverse of the SQ position the LSQ uses.
  localparam int LQ_SPAN = 2 * LQ_ENTRIES;

  logic [LQ_IDX_W:0] st_lq_pos[2][SQ_ENTRIES];

  function automatic int lq_lin(logic [LQ_IDX_W:0] ptr);
    return int'(ptr[LQ_IDX_W]) * LQ_ENTRIES + int'(ptr[LQ_IDX_W-1:0]);
  endfunction

  function automatic int lq_dist(logic [LQ_IDX_W:0] to, logic [LQ_IDX_W:0] from);
    return (lq_lin(to) - lq_lin(from) + LQ_SPAN) % LQ_SPAN;
  endfunction

  function automatic logic [LQ_IDX_W:0] lq_ptr(int lin);
    return {1'(lin / LQ_ENTRIES), LQ_IDX_W'(lin % LQ_ENTRIES)};
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && disp_st_valid && disp_st_ready) begin
      automatic logic [LQ_IDX_W:0] tail = lq_tail[disp_st_thread*(LQ_IDX_W+1)+:LQ_IDX_W+1];
      automatic int older = 0;
      if (disp_ld_valid[0] && disp_ld_thread[0] == disp_st_thread && disp_st_pos != 2'd0) older++;
      if (disp_ld_valid[1] && disp_ld_thread[1] == disp_st_thread && disp_st_pos == 2'd2) older++;
      st_lq_pos[disp_st_thread][disp_st_sq_idx] <= lq_ptr((lq_lin(tail) + older) % LQ_SPAN);
    end
  end

  logic [1:0] cmt_load_before_store;
  logic [1:0] cmt_store_before_load;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      automatic logic              t = cmt_ld_thread[s];
      automatic logic [LQ_IDX_W:0] head = lq_head[t*(LQ_IDX_W+1)+:LQ_IDX_W+1];
      automatic int                rank = (s == 1 && cmt_ld_valid[0] && cmt_ld_thread[0] == t) ? 1 : 0;
      automatic bit                same = cmt_ld_valid[s] && cmt_st_valid && cmt_st_thread == t &&
                                          int'(cmt_ld_lq_idx[s*LQ_IDX_W+:LQ_IDX_W]) == (lq_lin(head) + rank) % LQ_ENTRIES;
      automatic int                older_loads = lq_dist(st_lq_pos[t][cmt_st_sq_idx], head);
      cmt_load_before_store[s] = same && older_loads > rank;
      cmt_store_before_load[s] = same && older_loads <= rank;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_cmt_order
    a_cmt_store_waits_for_older_load :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cmt_st_valid && cmt_st_ready && cmt_load_before_store[s] |-> cmt_ld_open[s]);

    a_cmt_load_waits_for_older_store :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cmt_ld_valid[s] && cmt_ld_ready[s] && cmt_store_before_load[s] |-> cmt_st_open);

    cover property (@(posedge clk) disable iff (!rst_n)
                    cmt_st_valid && !cmt_st_ready && cmt_load_before_store[s] && !cmt_ld_open[s]);
  end

  // FORWARDING
  a_partial_needs_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (pipe_fwd_partial_s3 & ~pipe_fwd_hit_s3) == 2'b00);

  // COVER
  cover property (@(posedge clk) disable iff (!rst_n) ordv_valid);
  cover property (@(posedge clk) disable iff (!rst_n) disp_stall[1] && disp_ld_valid[0] && !disp_ld_thread[0] &&
                  disp_ld_ready[0]);

  // FORMAL TWINS
  // The lsq_forward and lsq_value proofs for every load. The model keeps each SQ entry with
  // its age order and the address and data of its SQ write, and each load's older stores,
  // taken at dispatch.
  localparam logic [2:0] TWIN_SOP_STORE = 3'd0;

  function automatic logic twin_rob_ge(logic [ROB_W-1:0] a, logic [ROB_W-1:0] b);
    if (a[ROB_W-1] == b[ROB_W-1]) return a[ROB_W-2:0] >= b[ROB_W-2:0];
    return a[ROB_W-2:0] < b[ROB_W-2:0];
  endfunction

  logic [SQ_ENTRIES-1:0] twin_sv        [2];  // in the SQ
  logic [SQ_ENTRIES-1:0] twin_sk        [2];  // address and data written
  logic [SQ_ENTRIES-1:0] twin_sc        [2];  // committed
  logic [SQ_ENTRIES-1:0] twin_sb        [2];  // FENCE, LR, SC or AMO
  logic [SQ_ENTRIES-1:0] twin_older     [2][SQ_ENTRIES];
  logic [     ROB_W-1:0] twin_srob      [2][SQ_ENTRIES];
  logic [      PA_W-1:0] twin_spa       [2][SQ_ENTRIES];
  logic [           1:0] twin_ssize     [2][SQ_ENTRIES];
  logic [          63:0] twin_sdata     [2][SQ_ENTRIES];
  logic [  SQ_IDX_W-1:0] twin_head      [2];
  logic [LQ_ENTRIES-1:0] twin_ld_live   [2];
  logic [     ROB_W-1:0] twin_ld_rob    [2][LQ_ENTRIES];
  logic [SQ_ENTRIES-1:0] twin_ld_older  [2][LQ_ENTRIES];

  logic [           1:0] twin_chk;
  logic [           1:0] twin_hit;
  logic [           1:0] twin_partial;
  logic [          63:0] twin_data      [2];
  logic [          63:0] twin_mask      [2];
  logic [           1:0] twin_chk_s3;
  logic [           1:0] twin_hit_s3;
  logic [           1:0] twin_partial_s3;
  logic [          63:0] twin_data_s3   [2];
  logic [          63:0] twin_mask_s3   [2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      automatic logic                t = pipe_addr_thread_s2[p];
      automatic logic [LQ_IDX_W-1:0] l = pipe_addr_lq_idx_s2[p*LQ_IDX_W+:LQ_IDX_W];
      automatic logic [PA_W-1:0]     pa = pipe_addr_pa_s2[p*PA_W+:PA_W];
      automatic int                  ld_start = int'(pa[5:0]);
      automatic int                  ld_end = ld_start + (1 << pipe_addr_size_s2[p*2+:2]);
      automatic logic [SQ_ENTRIES-1:0] cand = '0;
      automatic int                  young = 0;
      automatic int                  st_start;
      automatic int                  st_end;
      twin_chk[p] = pipe_addr_valid_s2[p] && int'(l) < LQ_ENTRIES && twin_ld_live[t][l] &&
                    lq_valid[t*LQ_ENTRIES+int'(l)];
      for (int i = 0; i < SQ_ENTRIES; i++) begin
        st_start = int'(twin_spa[t][i][5:0]);
        st_end = st_start + (1 << twin_ssize[t][i]);
        cand[i] = twin_sv[t][i] && twin_sk[t][i] && twin_ld_older[t][l][i] &&
                  twin_spa[t][i][PA_W-1:6] == pa[PA_W-1:6] && st_start < ld_end && ld_start < st_end;
      end
      for (int i = 0; i < SQ_ENTRIES; i++) begin
        automatic logic is_young = cand[i];
        for (int j = 0; j < SQ_ENTRIES; j++) if (cand[j] && twin_older[t][j][i]) is_young = 1'b0;
        if (is_young) young = i;
      end
      st_start = int'(twin_spa[t][young][5:0]);
      st_end = st_start + (1 << twin_ssize[t][young]);
      twin_hit[p] = |cand;
      twin_partial[p] = !(st_start <= ld_start && ld_end <= st_end);
      twin_data[p] = '0;
      twin_mask[p] = '0;
      for (int b = 0; b < 8; b++) begin
        if (b < (1 << pipe_addr_size_s2[p*2+:2]) && ld_start + b >= st_start && ld_start + b < st_end) begin
          twin_mask[p][b*8+:8] = 8'hFF;
          twin_data[p][b*8+:8] = twin_sdata[t][young][(ld_start+b-st_start)*8+:8];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < 2; t++) begin
        twin_sv[t]      <= '0;
        twin_sk[t]      <= '0;
        twin_sc[t]      <= '0;
        twin_head[t]    <= '0;
        twin_ld_live[t] <= '0;
      end
      twin_chk_s3 <= 2'b00;
    end else begin
      twin_chk_s3     <= twin_chk;
      twin_hit_s3     <= twin_hit;
      twin_partial_s3 <= twin_partial;
      twin_data_s3    <= twin_data;
      twin_mask_s3    <= twin_mask;

      if (sq_wr_valid && twin_sv[sq_wr_thread][sq_wr_idx]) begin
        twin_sk[sq_wr_thread][sq_wr_idx]    <= 1'b1;
        twin_spa[sq_wr_thread][sq_wr_idx]   <= sq_wr_pa;
        twin_sdata[sq_wr_thread][sq_wr_idx] <= sq_wr_data;
      end

      // A FENCE or atomic commits at the head of a drained queue and leaves it at once.
      for (int t = 0; t < 2; t++) begin
        automatic logic drain = csb_cmt_valid && csb_cmt_ready && csb_cmt_thread == t;
        automatic logic commit = cmt_st_valid && cmt_st_ready && cmt_st_thread == t;
        automatic logic leave = commit && twin_sb[t][cmt_st_sq_idx];
        if (commit) twin_sc[t][cmt_st_sq_idx] <= 1'b1;
        if (drain) twin_sv[t][twin_head[t]] <= 1'b0;
        if (leave) twin_sv[t][cmt_st_sq_idx] <= 1'b0;
        twin_head[t] <= twin_head[t] + SQ_IDX_W'(drain) + SQ_IDX_W'(leave);
        if (int'(twin_head[t] + SQ_IDX_W'(drain) + SQ_IDX_W'(leave)) >= SQ_ENTRIES)
          twin_head[t] <= twin_head[t] + SQ_IDX_W'(drain) + SQ_IDX_W'(leave) - SQ_IDX_W'(SQ_ENTRIES);
        if (flush_valid && flush_thread == t) begin
          for (int i = 0; i < SQ_ENTRIES; i++)
            if (twin_sv[t][i] && !twin_sc[t][i] && twin_rob_ge(twin_srob[t][i], flush_rob) &&
                !(commit && cmt_st_sq_idx == i))
              twin_sv[t][i] <= 1'b0;
          for (int l = 0; l < LQ_ENTRIES; l++)
            if (twin_rob_ge(twin_ld_rob[t][l], flush_rob)) twin_ld_live[t][l] <= 1'b0;
        end
      end

      if (disp_st_valid && disp_st_ready) begin
        automatic logic t = disp_st_thread;
        automatic logic [SQ_IDX_W-1:0] i = disp_st_sq_idx;
        twin_sv[t][i]    <= 1'b1;
        twin_sk[t][i]    <= 1'b0;
        twin_sc[t][i]    <= 1'b0;
        twin_sb[t][i]    <= disp_st_op != TWIN_SOP_STORE;
        twin_srob[t][i]  <= disp_st_rob;
        twin_ssize[t][i] <= disp_st_size;
        twin_older[t][i] <= twin_sv[t];
        for (int j = 0; j < SQ_ENTRIES; j++) twin_older[t][j][i] <= 1'b0;
        for (int l = 0; l < LQ_ENTRIES; l++) twin_ld_older[t][l][i] <= 1'b0;
      end
      for (int s = 0; s < 2; s++) begin
        if (disp_ld_valid[s] && disp_ld_ready[s]) begin
          automatic logic t = disp_ld_thread[s];
          automatic logic [LQ_IDX_W-1:0] l = disp_ld_lq_idx[s*LQ_IDX_W+:LQ_IDX_W];
          automatic logic [SQ_ENTRIES-1:0] older = twin_sv[t];
          if (disp_st_valid && disp_st_ready && disp_st_thread == t &&
              (disp_st_pos == 2'd0 || (s == 1 && disp_st_pos == 2'd1)))
            older[disp_st_sq_idx] = 1'b1;
          twin_ld_live[t][l]  <= 1'b1;
          twin_ld_rob[t][l]   <= disp_ld_rob[s*ROB_W+:ROB_W];
          twin_ld_older[t][l] <= older;
        end
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_twin_forward
    a_twin_forward_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     twin_chk_s3[p] |-> pipe_fwd_hit_s3[p] == twin_hit_s3[p])
    else $error("pipe %0d forwarding hit %0b, the youngest older store says %0b", p, $sampled(pipe_fwd_hit_s3[p]),
                $sampled(twin_hit_s3[p]));

    a_twin_forward_partial :
    assert property (@(posedge clk) disable iff (!rst_n)
                     twin_chk_s3[p] && twin_hit_s3[p] |-> pipe_fwd_partial_s3[p] == twin_partial_s3[p])
    else $error("pipe %0d partial match %0b, the youngest older store says %0b", p,
                $sampled(pipe_fwd_partial_s3[p]), $sampled(twin_partial_s3[p]));

    a_twin_forward_value :
    assert property (@(posedge clk) disable iff (!rst_n)
                     twin_chk_s3[p] && twin_hit_s3[p] && !twin_partial_s3[p] |->
                     (pipe_fwd_data_s3[p*64+:64] & twin_mask_s3[p]) == twin_data_s3[p])
    else $error("pipe %0d forwarded %h, the youngest older store holds %h", p,
                $sampled(pipe_fwd_data_s3[p*64+:64]), $sampled(twin_data_s3[p]));
  end

  // CSB HAND-OFF
  // A refused store stays the offer of its thread until it is taken, while the other
  // thread's head may be offered meanwhile. A thread with a refused store is offered again
  // within 8 cycles, and a thread with a committed head and no refused store is passed over
  // in no two cycles in a row. The heads come from the twin's view of the SQ.
  logic [           1:0] csb_head;
  logic [           1:0] csb_pass;
  logic [           1:0] csb_refused_q;
  logic [           1:0] csb_pass_q;
  logic [      PA_W-1:0] csb_refused_pa   [2];
  logic [           1:0] csb_refused_size [2];
  logic [          63:0] csb_refused_data [2];
  logic [           3:0] csb_skipped_q    [2];  // cycles in a row a refused thread was not offered

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      csb_head[t] = twin_sv[t][twin_head[t]] && twin_sc[t][twin_head[t]];
      csb_pass[t] = csb_head[t] && csb_cmt_valid && csb_cmt_thread != t;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csb_refused_q <= 2'b00;
      csb_pass_q    <= 2'b00;
      for (int t = 0; t < 2; t++) csb_skipped_q[t] <= '0;
    end else begin
      csb_pass_q <= csb_pass;
      for (int t = 0; t < 2; t++) begin
        if (csb_cmt_valid && csb_cmt_thread == t) begin
          csb_refused_q[t]    <= !csb_cmt_ready;
          csb_refused_pa[t]   <= csb_cmt_pa;
          csb_refused_size[t] <= csb_cmt_size;
          csb_refused_data[t] <= csb_cmt_data;
          csb_skipped_q[t]    <= '0;
        end else if (csb_refused_q[t] && csb_skipped_q[t] != 4'hF) begin
          csb_skipped_q[t] <= csb_skipped_q[t] + 4'd1;
        end
      end
    end
  end

  a_csb_offer_kept :
  assert property (@(posedge clk) disable iff (!rst_n) csb_cmt_valid && !csb_cmt_ready |=> csb_cmt_valid);

  a_csb_offer_when_committed :
  assert property (@(posedge clk) disable iff (!rst_n) csb_cmt_valid == |csb_head);

  a_csb_offer_is_head :
  assert property (@(posedge clk) disable iff (!rst_n) csb_cmt_valid |-> csb_head[csb_cmt_thread]);

  for (genvar t = 0; t < 2; t++) begin : g_csb_offer
    a_csb_refused_store_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
                     csb_cmt_valid && csb_cmt_thread == t && csb_refused_q[t] |->
                     csb_cmt_pa == csb_refused_pa[t] && csb_cmt_size == csb_refused_size[t] &&
                     csb_cmt_data == csb_refused_data[t]);

    a_csb_refused_retried :
    assert property (@(posedge clk) disable iff (!rst_n)
                     csb_refused_q[t] && !(csb_cmt_valid && csb_cmt_thread == t) |-> csb_skipped_q[t] < 4'd7);

    a_csb_turn_after_pass :
    assert property (@(posedge clk) disable iff (!rst_n) csb_pass_q[t] && !csb_refused_q[t] |-> !csb_pass[t]);
  end

  cover property (@(posedge clk) disable iff (!rst_n) csb_cmt_valid && !csb_cmt_ready);
  cover property (@(posedge clk) disable iff (!rst_n)
                  csb_cmt_valid && csb_cmt_ready && csb_refused_q[!csb_cmt_thread]);
  cover property (@(posedge clk) disable iff (!rst_n)
                  csb_cmt_valid && csb_head == 2'b11 && csb_refused_q[csb_cmt_thread] && !csb_refused_q[!csb_cmt_thread]);

endmodule

bind lw_lsq lw_lsq_checker #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES),
    .LQ_IDX_W  (LQ_IDX_W),
    .SQ_IDX_W  (SQ_IDX_W),
    .PA_W      (PA_W),
    .ROB_W     (ROB_W)
) u_lw_lsq_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .disp_ld_valid      (disp_ld_valid),
    .disp_ld_thread     (disp_ld_thread),
    .disp_ld_ready      (disp_ld_ready),
    .disp_st_valid      (disp_st_valid),
    .disp_st_thread     (disp_st_thread),
    .disp_st_ready      (disp_st_ready),
    .disp_stall         (disp_stall),
    .st_iss_ready       (st_iss_ready),
    .disp_st_pos        (disp_st_pos),
    .disp_st_sq_idx     (disp_st_sq_idx),
    .cmt_ld_valid       (cmt_ld_valid),
    .cmt_ld_thread      (cmt_ld_thread),
    .cmt_ld_lq_idx      (cmt_ld_lq_idx),
    .cmt_ld_open        (cmt_ld_open),
    .cmt_ld_ready       (cmt_ld_ready),
    .cmt_st_valid       (cmt_st_valid),
    .cmt_st_thread      (cmt_st_thread),
    .cmt_st_sq_idx      (cmt_st_sq_idx),
    .cmt_st_open        (cmt_st_open),
    .cmt_st_ready       (cmt_st_ready),
    .lq_head            (lq_head),
    .lq_tail            (lq_tail),
    .csb_cmt_valid      (csb_cmt_valid),
    .csb_cmt_ready      (csb_cmt_ready),
    .csb_cmt_thread     (csb_cmt_thread),
    .csb_cmt_pa         (csb_cmt_pa),
    .csb_cmt_size       (csb_cmt_size),
    .csb_cmt_data       (csb_cmt_data),
    .csb_thread_busy    (csb_thread_busy),
    .st_drained         (st_drained),
    .pipe_fwd_hit_s3    (pipe_fwd_hit_s3),
    .pipe_fwd_partial_s3(pipe_fwd_partial_s3),
    .ordv_valid         (ordv_valid),
    .lq_occ             (lq_occ),
    .sq_occ             (sq_occ),
    .lq_valid           (lq_valid),
    .disp_ld_lq_idx     (disp_ld_lq_idx),
    .disp_ld_rob        (disp_ld_rob),
    .disp_st_rob        (disp_st_rob),
    .disp_st_op         (disp_st_op),
    .disp_st_size       (disp_st_size),
    .flush_valid        (flush_valid),
    .flush_thread       (flush_thread),
    .flush_rob          (flush_rob),
    .sq_wr_valid        (sq_wr_valid),
    .sq_wr_thread       (sq_wr_thread),
    .sq_wr_idx          (sq_wr_idx),
    .sq_wr_pa           (sq_wr_pa),
    .sq_wr_data         (sq_wr_data),
    .pipe_addr_valid_s2 (pipe_addr_valid_s2),
    .pipe_addr_thread_s2(pipe_addr_thread_s2),
    .pipe_addr_lq_idx_s2(pipe_addr_lq_idx_s2),
    .pipe_addr_pa_s2    (pipe_addr_pa_s2),
    .pipe_addr_size_s2  (pipe_addr_size_s2),
    .pipe_fwd_data_s3   (pipe_fwd_data_s3)
);
