module fv_pipe #(
    parameter LQ_IDX_W = 2,
    parameter ROB_W = 4,
    parameter PA_W = 12,
    parameter SET_W = 2,
    parameter TAG_W = PA_W - 6 - SET_W
) (
    input logic clk,
    input logic port_busy,
    input logic iss_valid,
    input logic iss_thread,
    input logic [LQ_IDX_W-1:0] iss_lq_idx,
    input logic [11:0] iss_base,
    input logic [11:0] iss_offset,
    input logic flush_valid,
    input logic flush_thread,
    input logic [ROB_W-1:0] flush_rob,
    input logic lq_rd_valid_s1,
    input logic [ROB_W-1:0] lq_rd_rob_s1,
    input logic [1:0] lq_rd_size_s1,
    input logic lq_rd_signed_s1,
    input logic tlb_hit_s2,
    input logic [PA_W-1:0] tlb_pa_s2,
    input logic tlb_exc_s2,
    input logic [2:0] tlb_exc_cause_s2,
    input logic [8*TAG_W-1:0] tag_row_s2,
    input logic [15:0] state_row_s2,
    input logic bank_gnt_s2,
    input logic [511:0] bank_data_s3,
    input logic fwd_hit_s3,
    input logic fwd_partial_s3,
    input logic [63:0] fwd_data_s3,
    input logic order_replay_s3,
    input logic [7:0] csb_mask_s3,
    input logic [63:0] csb_data_s3,
    input logic [1:0] mshr_kind_s4,
    input logic [63:0] mshr_data_s4,
    input logic lock_valid,
    input logic [SET_W-1:0] lock_set,
    input logic [2:0] lock_way
);

  function automatic logic flushed(logic [ROB_W-1:0] rob, logic [ROB_W-1:0] from);
    if (rob[ROB_W-1] == from[ROB_W-1]) return rob[ROB_W-2:0] >= from[ROB_W-2:0];
    return rob[ROB_W-2:0] < from[ROB_W-2:0];
  endfunction

  // RESET
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // OUTPUTS
  logic iss_ready;
  logic rsp_valid;
  logic rsp_thread;
  logic [ROB_W-1:0] rsp_rob;
  logic [LQ_IDX_W-1:0] rsp_lq_idx;
  logic [1:0] rsp_kind;
  logic [2:0] rsp_cause;
  logic [63:0] rsp_data;
  logic lq_rd_thread_s1;
  logic [LQ_IDX_W-1:0] lq_rd_idx_s1;
  logic tlb_req_s1;
  logic tlb_thread_s1;
  logic tag_rd_s1;
  logic [SET_W-1:0] tag_set_s1;
  logic bank_req_s2;
  logic [7:0] bank_mask_s2;
  logic [2:0] bank_way_s2;
  logic [SET_W-1:0] bank_set_s2;
  logic bank_thread_s2;
  logic addr_valid_s2;
  logic addr_thread_s2;
  logic [LQ_IDX_W-1:0] addr_lq_idx_s2;
  logic [PA_W-1:0] addr_pa_s2;
  logic [1:0] addr_size_s2;
  logic miss_valid_s3;
  logic miss_alloc_s3;
  logic miss_thread_s3;
  logic [LQ_IDX_W-1:0] miss_lq_idx_s3;
  logic [ROB_W-1:0] miss_rob_s3;
  logic [PA_W-1:0] miss_pa_s3;
  logic [1:0] miss_size_s3;
  logic miss_signed_s3;
  logic mshr_valid_s4;
  logic hit_valid_s3;
  logic [SET_W-1:0] hit_set_s3;
  logic [2:0] hit_way_s3;
  logic err_core_if;

  lw_load_pipe #(
      .PIPE_ID (0),
      .LQ_IDX_W(LQ_IDX_W),
      .ROB_W   (ROB_W),
      .PA_W    (PA_W),
      .SET_W   (SET_W),
      .TAG_W   (TAG_W)
  ) dut (
      .*
  );

  // MSHR ENVIRONMENT
  // The MSHR file answers every request in the next cycle.
  always @(posedge clk) begin
    if (!rst_n) mshr_valid_s4 <= 1'b0;
    else mshr_valid_s4 <= miss_valid_s3;
  end

  // GHOST PIPELINE
  // Stage k holds the load issued k cycles ago, cleared when a flush names it.
  logic [4:1] live;
  logic [4:1] g_thread;
  logic [LQ_IDX_W-1:0] g_lq[4:1];
  logic [ROB_W-1:0] g_rob[4:1];
  wire take = iss_valid && iss_ready && lq_rd_valid_s1;

  always @(posedge clk) begin
    if (!rst_n) live <= '0;
    else begin
      live[1] <= take && !(flush_valid && flush_thread == iss_thread && flushed(lq_rd_rob_s1, flush_rob));
      g_thread[1] <= iss_thread;
      g_lq[1] <= iss_lq_idx;
      g_rob[1] <= lq_rd_rob_s1;
      for (int k = 2; k <= 4; k++) begin
        live[k] <= live[k-1] &&
                   !(flush_valid && flush_thread == g_thread[k-1] && flushed(g_rob[k-1], flush_rob));
        g_thread[k] <= g_thread[k-1];
        g_lq[k] <= g_lq[k-1];
        g_rob[k] <= g_rob[k-1];
      end
    end
  end

  // RESPONSE FOUR CYCLES AFTER ISSUE
  always @* begin
    if (rst_n) begin
      assert (rsp_valid == live[4]);
      if (live[4]) assert (rsp_thread == g_thread[4] && rsp_lq_idx == g_lq[4] && rsp_rob == g_rob[4]);
    end
  end

endmodule
