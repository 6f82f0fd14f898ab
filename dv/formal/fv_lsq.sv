module fv_lsq #(
    parameter LQ_ENTRIES = 4,
    parameter SQ_ENTRIES = 4,
    parameter LQ_IDX_W = 2,
    parameter SQ_IDX_W = 2,
    parameter ROB_W = 5,
    parameter PA_W = 8,
    parameter LINE_W = PA_W - 6
) (
    input logic clk,
    input logic [1:0] disp_ld_valid,
    input logic [1:0] disp_ld_thread,
    input logic [3:0] disp_ld_size,
    input logic [1:0] disp_ld_signed,
    input logic disp_st_valid,
    input logic disp_st_thread,
    input logic [2:0] disp_st_op,
    input logic [3:0] disp_st_amo_func,
    input logic [1:0] disp_st_size,
    input logic [1:0] disp_st_pos,
    input logic st_iss_valid,
    input logic st_iss_thread,
    input logic [SQ_IDX_W-1:0] st_iss_sq_idx,
    input logic [5:0] st_iss_base,
    input logic [5:0] st_iss_offset,
    input logic [63:0] st_iss_data,
    input logic [1:0] cmt_ld_valid,
    input logic [1:0] cmt_ld_thread,
    input logic [2*LQ_IDX_W-1:0] cmt_ld_lq_idx,
    input logic cmt_st_valid,
    input logic cmt_st_thread,
    input logic [SQ_IDX_W-1:0] cmt_st_sq_idx,
    input logic flush_valid,
    input logic flush_thread,
    input logic [3:0] flush_back,
    input logic [1:0] pipe_rd_thread_s1,
    input logic [2*LQ_IDX_W-1:0] pipe_rd_idx_s1,
    input logic [1:0] pipe_addr_valid_s2,
    input logic [1:0] pipe_addr_thread_s2,
    input logic [2*LQ_IDX_W-1:0] pipe_addr_lq_idx_s2,
    input logic [2*PA_W-1:0] pipe_addr_pa_s2,
    input logic [3:0] pipe_addr_size_s2,
    input logic [1:0] ld_rsp_valid,
    input logic [1:0] ld_rsp_thread,
    input logic [2*LQ_IDX_W-1:0] ld_rsp_lq_idx,
    input logic [3:0] ld_rsp_kind,
    input logic late_valid,
    input logic late_kind,
    input logic late_thread,
    input logic [LQ_IDX_W-1:0] late_lq_idx,
    input logic [SQ_IDX_W-1:0] late_sq_idx,
    input logic st_tlb_hit_s2,
    input logic [PA_W-1:0] st_tlb_pa_s2,
    input logic st_tlb_exc_s2,
    input logic [2:0] st_tlb_exc_cause_s2,
    input logic csb_cmt_ready,
    input logic [1:0] csb_thread_busy,
    input logic [3:0] ntf_valid,
    input logic [4*LINE_W-1:0] ntf_line,
    input logic [7:0] ntf_thread_mask,
    input logic pick_thread,
    input logic [LQ_IDX_W-1:0] pick_lq
);

  localparam [2:0] SOP_STORE = 3'd0;
  localparam [2:0] SOP_AMO = 3'd4;
  localparam [3:0] AMO_MAXU = 4'd8;
  localparam LATE_ATOMIC = 1'b1;

  function automatic logic rob_ge(logic [ROB_W-1:0] a, logic [ROB_W-1:0] b);
    if (a[ROB_W-1] == b[ROB_W-1]) return a[ROB_W-2:0] >= b[ROB_W-2:0];
    return a[ROB_W-2:0] < b[ROB_W-2:0];
  endfunction

  // RESET
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // PROGRAM-ORDER ROB IDS
  logic [ROB_W-1:0] rob_next[2];
  logic [2*ROB_W-1:0] disp_ld_rob;
  logic [ROB_W-1:0] disp_st_rob;
  logic [ROB_W-1:0] flush_rob;
  logic [1:0] ld_rank[2];
  logic [1:0] st_rank;

  always @* begin
    for (int s = 0; s < 2; s++) begin
      ld_rank[s] = 2'd0;
      if (s == 1 && disp_ld_valid[0] && disp_ld_thread[0] == disp_ld_thread[1]) ld_rank[s]++;
      if (disp_st_valid && disp_st_thread == disp_ld_thread[s] &&
          (disp_st_pos == 2'd0 || (s == 1 && disp_st_pos == 2'd1)))
        ld_rank[s]++;
      disp_ld_rob[s*ROB_W+:ROB_W] = rob_next[disp_ld_thread[s]] + ROB_W'(ld_rank[s]);
    end
    st_rank = 2'd0;
    for (int s = 0; s < 2; s++)
      if (disp_ld_valid[s] && disp_ld_thread[s] == disp_st_thread &&
          (disp_st_pos == 2'd2 || (s == 0 && disp_st_pos == 2'd1)))
        st_rank++;
    disp_st_rob = rob_next[disp_st_thread] + ROB_W'(st_rank);
    flush_rob = rob_next[flush_thread] - ROB_W'(flush_back);
  end

  // OUTPUTS
  logic [1:0] disp_ld_ready;
  logic [2*LQ_IDX_W-1:0] disp_ld_lq_idx;
  logic disp_st_ready;
  logic [SQ_IDX_W-1:0] disp_st_sq_idx;
  logic st_iss_ready;
  logic st_rsp_valid;
  logic st_rsp_thread;
  logic [ROB_W-1:0] st_rsp_rob;
  logic [SQ_IDX_W-1:0] st_rsp_sq_idx;
  logic [1:0] st_rsp_kind;
  logic [2:0] st_rsp_cause;
  logic [1:0] cmt_ld_ready;
  logic cmt_st_ready;
  logic ordv_valid;
  logic ordv_thread;
  logic [ROB_W-1:0] ordv_rob;
  logic [1:0] pipe_rd_valid_s1;
  logic [2*ROB_W-1:0] pipe_rd_rob_s1;
  logic [3:0] pipe_rd_size_s1;
  logic [1:0] pipe_rd_signed_s1;
  logic [1:0] pipe_fwd_hit_s3;
  logic [1:0] pipe_fwd_partial_s3;
  logic [127:0] pipe_fwd_data_s3;
  logic [1:0] pipe_order_replay_s3;
  logic st_tlb_req_s1;
  logic st_tlb_thread_s1;
  logic st_tlb_write_s1;
  logic csb_cmt_valid;
  logic csb_cmt_thread;
  logic [PA_W-1:0] csb_cmt_pa;
  logic [1:0] csb_cmt_size;
  logic [63:0] csb_cmt_data;
  logic [1:0] st_drained;
  logic [2*(LQ_IDX_W+1)-1:0] lq_occ;
  logic [2*(SQ_IDX_W+1)-1:0] sq_occ;
  logic [1:0] disp_stall;
  logic err_core_if;
  logic amo_valid;
  logic amo_thread;
  logic [SQ_IDX_W-1:0] amo_sq_idx;
  logic [ROB_W-1:0] amo_rob;
  logic [2:0] amo_op;
  logic [1:0] amo_size;
  logic [PA_W-1:0] amo_pa;
  logic [63:0] amo_data;

  lw_lsq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LQ_IDX_W  (LQ_IDX_W),
      .SQ_IDX_W  (SQ_IDX_W),
      .ROB_W     (ROB_W),
      .PA_W      (PA_W),
      .LINE_W    (LINE_W)
  ) dut (
      .*
  );

  // CORE ENVIRONMENT
  // Store ops, AMO functions and store positions stay inside their encodings. A flush
  // reaches back at most 8 operations, so ROB ids stay well inside half their range.
  always @* begin
    assume (disp_st_op <= SOP_AMO && disp_st_amo_func <= AMO_MAXU && disp_st_pos != 2'd3);
    if (flush_valid) assume (flush_back <= 4'd8);
    for (int p = 0; p < 2; p++)
      assume ({1'b0, pipe_addr_pa_s2[p*PA_W+:6]} + (7'd1 << pipe_addr_size_s2[p*2+:2]) <= 7'd64);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rob_next[0] <= '0;
      rob_next[1] <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        rob_next[t] <= rob_next[t] + ROB_W'((disp_ld_valid[0] && disp_ld_ready[0] && disp_ld_thread[0] == t) +
                                            (disp_ld_valid[1] && disp_ld_ready[1] && disp_ld_thread[1] == t) +
                                            (disp_st_valid && disp_st_ready && disp_st_thread == t));
        if (flush_valid && flush_thread == t) rob_next[t] <= flush_rob;
      end
    end
  end

  // ATOMIC ANSWERS
  // The atomics unit answers only an atomic it was handed, once, and drops it on a flush.
  logic [SQ_ENTRIES-1:0] amo_open[2];
  logic [ROB_W-1:0] amo_open_rob[2][SQ_ENTRIES];
  always @(posedge clk) begin
    if (!rst_n) begin
      amo_open[0] <= '0;
      amo_open[1] <= '0;
    end else begin
      if (late_valid && late_kind == LATE_ATOMIC) amo_open[late_thread][late_sq_idx] <= 1'b0;
      if (flush_valid)
        for (int i = 0; i < SQ_ENTRIES; i++)
          if (rob_ge(amo_open_rob[flush_thread][i], flush_rob)) amo_open[flush_thread][i] <= 1'b0;
      if (amo_valid) begin
        amo_open[amo_thread][amo_sq_idx] <= 1'b1;
        amo_open_rob[amo_thread][amo_sq_idx] <= amo_rob;
      end
    end
  end
  always @* if (rst_n && late_valid && late_kind == LATE_ATOMIC) assume (amo_open[late_thread][late_sq_idx]);

  // GHOST STORE QUEUE OF THE PICKED THREAD
  logic g_thread;
  logic [LQ_IDX_W-1:0] g_lq;
  logic [SQ_ENTRIES-1:0] gv;  // in the SQ
  logic [SQ_ENTRIES-1:0] gk;  // address and data written
  logic [SQ_ENTRIES-1:0] gc;  // committed
  logic [SQ_ENTRIES-1:0] gb;  // FENCE, LR, SC or AMO
  logic [ROB_W-1:0] grob[SQ_ENTRIES];
  logic [PA_W-1:0] gpa[SQ_ENTRIES];
  logic [1:0] gsize[SQ_ENTRIES];
  logic [63:0] gdata[SQ_ENTRIES];
  logic [SQ_ENTRIES-1:0] golder[SQ_ENTRIES];  // golder[i][j]: j is older than i
  logic [SQ_IDX_W-1:0] ghead;
  logic ld_live;
  logic [ROB_W-1:0] ld_rob;
  logic [SQ_ENTRIES-1:0] ld_older;

  always @(posedge clk) begin
    if (!rst_n) begin
      g_thread <= pick_thread;
      g_lq <= pick_lq;
    end
  end

  wire st_take = disp_st_valid && disp_st_ready && disp_st_thread == g_thread;
  wire drain = csb_cmt_valid && csb_cmt_ready && csb_cmt_thread == g_thread;
  wire st_commit = cmt_st_valid && cmt_st_ready && cmt_st_thread == g_thread;
  wire g_flush = flush_valid && flush_thread == g_thread;
  logic [1:0] ld_take;
  always @*
    for (int s = 0; s < 2; s++)
      ld_take[s] = disp_ld_valid[s] && disp_ld_ready[s] && disp_ld_thread[s] == g_thread &&
                   disp_ld_lq_idx[s*LQ_IDX_W+:LQ_IDX_W] == g_lq;

  // The core commits stores in order, and never ahead of the picked load while it is live.
  always @* begin
    if (rst_n && cmt_st_valid && cmt_st_thread == g_thread) begin
      assume (gv[cmt_st_sq_idx] && !gc[cmt_st_sq_idx]);
      if (ld_live && dut.lq_valid[g_thread*LQ_ENTRIES+g_lq]) assume (ld_older[cmt_st_sq_idx]);
      for (int j = 0; j < SQ_ENTRIES; j++)
        if (gv[j] && golder[cmt_st_sq_idx][j]) assume (gc[j]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gv <= '0;
      gk <= '0;
      gc <= '0;
      ghead <= '0;
      ld_live <= 1'b0;
    end else begin
      if (dut.sq_wr_valid && dut.sq_wr_thread == g_thread && gv[dut.sq_wr_idx]) begin
        gk[dut.sq_wr_idx] <= 1'b1;
        gpa[dut.sq_wr_idx] <= dut.sq_wr_pa;
        gdata[dut.sq_wr_idx] <= dut.sq_wr_data;
      end
      if (st_commit) gc[cmt_st_sq_idx] <= 1'b1;
      if (drain) gv[ghead] <= 1'b0;
      // A FENCE or atomic commits at the head of a drained queue and leaves it at once.
      if (st_commit && gb[cmt_st_sq_idx]) gv[cmt_st_sq_idx] <= 1'b0;
      ghead <= ghead + SQ_IDX_W'(drain) + SQ_IDX_W'(st_commit && gb[cmt_st_sq_idx]);
      if (g_flush) begin
        for (int i = 0; i < SQ_ENTRIES; i++)
          if (gv[i] && !gc[i] && rob_ge(grob[i], flush_rob) && !(st_commit && cmt_st_sq_idx == i))
            gv[i] <= 1'b0;
        if (rob_ge(ld_rob, flush_rob)) ld_live <= 1'b0;
      end
      if (st_take) begin
        gv[disp_st_sq_idx] <= 1'b1;
        gk[disp_st_sq_idx] <= 1'b0;
        gc[disp_st_sq_idx] <= 1'b0;
        gb[disp_st_sq_idx] <= disp_st_op != SOP_STORE;
        grob[disp_st_sq_idx] <= disp_st_rob;
        gsize[disp_st_sq_idx] <= disp_st_size;
        golder[disp_st_sq_idx] <= gv;
        for (int i = 0; i < SQ_ENTRIES; i++) golder[i][disp_st_sq_idx] <= 1'b0;
        ld_older[disp_st_sq_idx] <= 1'b0;
      end
      for (int s = 0; s < 2; s++) begin
        if (ld_take[s]) begin
          ld_live <= 1'b1;
          ld_rob <= disp_ld_rob[s*ROB_W+:ROB_W];
          ld_older <= gv;
          if (st_take && (disp_st_pos == 2'd0 || (s == 1 && disp_st_pos == 2'd1)))
            ld_older[disp_st_sq_idx] <= 1'b1;
        end
      end
    end
  end

  // LIVE LOAD ONLY
  always @* begin
    for (int p = 0; p < 2; p++)
      if (rst_n && pipe_addr_valid_s2[p] && pipe_addr_thread_s2[p] == g_thread &&
          pipe_addr_lq_idx_s2[p*LQ_IDX_W+:LQ_IDX_W] == g_lq)
        assume (ld_live && dut.lq_valid[g_thread*LQ_ENTRIES+g_lq]);
  end

  // EXPECTED FORWARDING
  logic [1:0] chk;
  logic [1:0] exp_hit;
  logic [1:0] exp_partial;
  logic [63:0] exp_data[2];
  logic [63:0] exp_mask[2];
  logic [SQ_ENTRIES-1:0] cand;
  logic [SQ_IDX_W-1:0] young;
  logic [6:0] ld_start;
  logic [6:0] ld_end;
  logic [6:0] st_start;
  logic [6:0] st_end;

  always @* begin
    for (int p = 0; p < 2; p++) begin
      chk[p] = rst_n && pipe_addr_valid_s2[p] && pipe_addr_thread_s2[p] == g_thread &&
               pipe_addr_lq_idx_s2[p*LQ_IDX_W+:LQ_IDX_W] == g_lq;
      ld_start = {1'b0, pipe_addr_pa_s2[p*PA_W+:6]};
      ld_end = ld_start + (7'd1 << pipe_addr_size_s2[p*2+:2]);
      for (int i = 0; i < SQ_ENTRIES; i++) begin
        st_start = {1'b0, gpa[i][5:0]};
        st_end = st_start + (7'd1 << gsize[i]);
        cand[i] = gv[i] && gk[i] && ld_older[i] &&
                  gpa[i][PA_W-1:6] == pipe_addr_pa_s2[p*PA_W+6+:LINE_W] &&
                  st_start < ld_end && ld_start < st_end;
      end
      young = '0;
      for (int i = 0; i < SQ_ENTRIES; i++) begin
        if (cand[i]) begin
          logic is_young;
          is_young = 1'b1;
          for (int j = 0; j < SQ_ENTRIES; j++) if (cand[j] && golder[j][i]) is_young = 1'b0;
          if (is_young) young = SQ_IDX_W'(i);
        end
      end
      exp_hit[p] = |cand;
      st_start = {1'b0, gpa[young][5:0]};
      st_end = st_start + (7'd1 << gsize[young]);
      exp_partial[p] = !(st_start <= ld_start && ld_end <= st_end);
      exp_data[p] = '0;
      exp_mask[p] = '0;
      for (int b = 0; b < 8; b++) begin
        if (b < (1 << pipe_addr_size_s2[p*2+:2])) begin
          exp_mask[p][b*8+:8] = 8'hFF;
          exp_data[p][b*8+:8] = gdata[young][(ld_start + b - st_start)*8+:8];
        end
      end
    end
  end

  logic [1:0] chk_s3;
  logic [1:0] hit_s3;
  logic [1:0] partial_s3;
  logic [63:0] data_s3[2];
  logic [63:0] mask_s3[2];
  always @(posedge clk) begin
    if (!rst_n) chk_s3 <= 2'b00;
    else begin
      chk_s3 <= chk;
      hit_s3 <= exp_hit;
      partial_s3 <= exp_partial;
      data_s3 <= exp_data;
      mask_s3 <= exp_mask;
    end
  end

  // YOUNGEST OLDER OVERLAPPING STORE
  always @* begin
    if (rst_n)
      for (int p = 0; p < 2; p++)
        if (chk_s3[p]) begin
          assert (pipe_fwd_hit_s3[p] == hit_s3[p]);
          if (hit_s3[p]) assert (pipe_fwd_partial_s3[p] == partial_s3[p]);
`ifdef FV_VALUE
          if (hit_s3[p] && !partial_s3[p])
            assert ((pipe_fwd_data_s3[p*64+:64] & mask_s3[p]) == data_s3[p]);
`endif
        end
  end

endmodule
