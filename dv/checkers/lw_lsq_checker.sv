module lw_lsq_checker #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 24,
    parameter LQ_IDX_W   = 5,
    parameter SQ_IDX_W   = 5,
    parameter PA_W       = 44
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
    input logic [  2*LQ_ENTRIES-1:0] lq_valid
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

  // CSB HAND-OFF
  a_csb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   csb_cmt_valid && !csb_cmt_ready |=> csb_cmt_valid && $stable(
      csb_cmt_thread
  ) && $stable(
      csb_cmt_pa
  ) && $stable(
      csb_cmt_size
  ) && $stable(
      csb_cmt_data
  ));

  // FORWARDING
  a_partial_needs_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (pipe_fwd_partial_s3 & ~pipe_fwd_hit_s3) == 2'b00);

  // COVER
  cover property (@(posedge clk) disable iff (!rst_n) csb_cmt_valid && !csb_cmt_ready);
  cover property (@(posedge clk) disable iff (!rst_n) ordv_valid);
  cover property (@(posedge clk) disable iff (!rst_n) disp_stall[1] && disp_ld_valid[0] && !disp_ld_thread[0] &&
                  disp_ld_ready[0]);

endmodule

bind lw_lsq lw_lsq_checker #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES),
    .LQ_IDX_W  (LQ_IDX_W),
    .SQ_IDX_W  (SQ_IDX_W),
    .PA_W      (PA_W)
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
    .lq_valid           (lq_valid)
);
