// Load pipe: address, translation, tag compare, bank read and response in four stages.
module lw_load_pipe #(
    /* verilator lint_off UNUSEDPARAM */  // names the instance only, both pipes are alike
    parameter PIPE_ID  = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter LQ_IDX_W = 5,
    parameter ROB_W    = 8,
    parameter PA_W     = 44,
    parameter SET_W    = 6,
    parameter TAG_W    = PA_W - 6 - SET_W
) (
    input wire clk,
    input wire rst_n,
    input wire port_busy,

    // ISSUE
    input  wire                iss_valid,
    input  wire                iss_thread,
    input  wire [LQ_IDX_W-1:0] iss_lq_idx,
    input  wire [        11:0] iss_base,
    input  wire [        11:0] iss_offset,
    output wire                iss_ready,

    // RESPONSE
    output reg                rsp_valid,
    output reg                rsp_thread,
    output reg [   ROB_W-1:0] rsp_rob,
    output reg [LQ_IDX_W-1:0] rsp_lq_idx,
    output reg [         1:0] rsp_kind,
    output reg [         2:0] rsp_cause,
    output reg [        63:0] rsp_data,

    // FLUSH
    input wire             flush_valid,
    input wire             flush_thread,
    input wire [ROB_W-1:0] flush_rob,

    // LOAD QUEUE READ
    output wire                lq_rd_thread_s1,
    output wire [LQ_IDX_W-1:0] lq_rd_idx_s1,
    input  wire                lq_rd_valid_s1,
    input  wire [   ROB_W-1:0] lq_rd_rob_s1,
    input  wire [         1:0] lq_rd_size_s1,
    input  wire                lq_rd_signed_s1,

    // TRANSLATION
    output wire            tlb_req_s1,
    output wire            tlb_thread_s1,
    input  wire            tlb_hit_s2,
    input  wire [PA_W-1:0] tlb_pa_s2,
    input  wire            tlb_exc_s2,
    input  wire [     2:0] tlb_exc_cause_s2,

    // TAG READ
    output wire               tag_rd_s1,
    output wire [  SET_W-1:0] tag_set_s1,
    input  wire [8*TAG_W-1:0] tag_row_s2,
    input  wire [       15:0] state_row_s2,

    // BANK ACCESS
    output wire             bank_req_s2,
    output wire [      7:0] bank_mask_s2,
    output wire [      2:0] bank_way_s2,
    output wire [SET_W-1:0] bank_set_s2,
    output wire             bank_thread_s2,
    input  wire             bank_gnt_s2,
    input  wire [    511:0] bank_data_s3,

    // ADDRESS BROADCAST
    output wire                addr_valid_s2,
    output wire                addr_thread_s2,
    output wire [LQ_IDX_W-1:0] addr_lq_idx_s2,
    output wire [    PA_W-1:0] addr_pa_s2,
    output wire [         1:0] addr_size_s2,

    // FORWARDING
    input wire        fwd_hit_s3,
    input wire        fwd_partial_s3,
    input wire [63:0] fwd_data_s3,
    input wire        order_replay_s3,
    input wire [ 7:0] csb_mask_s3,
    input wire [63:0] csb_data_s3,

    // MISS REQUEST AND ANSWER
    output wire                miss_valid_s3,
    output wire                miss_alloc_s3,
    output wire                miss_thread_s3,
    output wire [LQ_IDX_W-1:0] miss_lq_idx_s3,
    output wire [   ROB_W-1:0] miss_rob_s3,
    output wire [    PA_W-1:0] miss_pa_s3,
    output wire [         1:0] miss_size_s3,
    output wire                miss_signed_s3,
    input  wire                mshr_valid_s4,
    input  wire [         1:0] mshr_kind_s4,
    input  wire [        63:0] mshr_data_s4,

    // REPLACEMENT TOUCH
    output wire             hit_valid_s3,
    output wire [SET_W-1:0] hit_set_s3,
    output wire [      2:0] hit_way_s3,

    // PREFETCHED MARK USE
    output wire             pfm_use_valid,
    output wire [SET_W-1:0] pfm_use_set,
    output wire [      2:0] pfm_use_way,
    output wire             pfm_use_thread,
    output wire [ PA_W-7:0] pfm_use_line,

    // ATOMIC LOCK
    input wire             lock_valid,
    input wire [SET_W-1:0] lock_set,
    input wire [      2:0] lock_way,

    output reg err_core_if
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // S3 outcomes before the MSHR answer
  localparam OUT_W = 2;
  localparam OUT_FINAL = 2'd0;  // kind and data known in S3
  localparam OUT_LOOKUP = 2'd1;  // lookup-only MSHR request
  localparam OUT_ALLOC = 2'd2;  // allocating MSHR request

  // ROB id a is at or after b in the same thread
  function rob_at_or_after;
    input [ROB_W-1:0] a;
    input [ROB_W-1:0] b;
    begin
      if (a[ROB_W-1] == b[ROB_W-1]) begin
        rob_at_or_after = a[ROB_W-2:0] >= b[ROB_W-2:0];
      end else begin
        rob_at_or_after = a[ROB_W-2:0] < b[ROB_W-2:0];
      end
    end
  endfunction

  // bytes of the access, low bits set
  function [7:0] size_mask;
    input [1:0] size;
    begin
      case (size)
        LW_SIZE_B:   size_mask = 8'h01;
        LW_SIZE_H:   size_mask = 8'h03;
        LW_SIZE_W32: size_mask = 8'h0F;
        default:     size_mask = 8'hFF;
      endcase
    end
  endfunction

  // CSB bytes over other load-aligned bytes
  function [63:0] merge_bytes;
    input [7:0] mask;
    input [63:0] over;
    input [63:0] under;
    integer k;
    begin
      merge_bytes = under;
      for (k = 0; k < 8; k = k + 1) begin
        merge_bytes[8*k+:8] = mask[k] ? over[8*k+:8] : under[8*k+:8];
      end
    end
  endfunction

  // S1 signals
  wire    [        11:0] va_s1;
  wire                   live_s1;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bank and carry bits of the last byte are used
  wire    [         6:0] last_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   cross_s1;
  wire    [         7:0] mask_s1;
  wire                   kill_s1;

  // S2 registers and signals
  reg                    valid_s2;
  reg                    thread_s2;
  reg     [LQ_IDX_W-1:0] lq_idx_s2;
  reg     [   ROB_W-1:0] rob_s2;
  reg     [         1:0] size_s2;
  reg                    signed_s2;
  reg     [   SET_W-1:0] set_s2;
  reg                    cross_s2;
  reg     [         7:0] mask_s2;
  wire    [   TAG_W-1:0] pa_tag_s2;
  reg     [         7:0] hit_vec_s2;
  reg     [         2:0] hit_way_s2;
  wire                   tag_hit_s2;
  wire                   xlat_ok_s2;
  wire                   kill_s2;

  // S3 registers and signals
  reg                    valid_s3;
  reg                    thread_s3;
  reg     [LQ_IDX_W-1:0] lq_idx_s3;
  reg     [   ROB_W-1:0] rob_s3;
  reg     [         1:0] size_s3;
  reg                    signed_s3;
  reg     [    PA_W-1:0] pa_s3;
  reg     [   SET_W-1:0] set_s3;
  reg                    cross_s3;
  reg                    tlb_exc_s3;
  reg     [         2:0] tlb_cause_s3;
  reg                    tlb_hit_s3;
  reg                    tag_hit_s3;
  reg     [         2:0] way_s3;
  reg                    gnt_s3;
  reg                    busy_s3;
  wire                   busy_s2;
  wire    [         7:0] need_s3;
  wire    [         7:0] csb_need_s3;
  wire                   csb_full_s3;
  wire                   csb_some_s3;
  wire    [         2:0] bank_lo_s3;
  wire    [         2:0] bank_hi_s3;
  wire    [       127:0] pair_s3;
  wire    [        63:0] array_s3;
  reg     [   OUT_W-1:0] out_s3;
  reg     [         1:0] kind_s3;
  reg     [         2:0] cause_s3;
  reg     [        63:0] data_s3;
  reg                    touch_s3;
  wire                   kill_s3;

  // S4 registers and signals
  reg                    valid_s4;
  reg                    thread_s4;
  reg     [LQ_IDX_W-1:0] lq_idx_s4;
  reg     [   ROB_W-1:0] rob_s4;
  reg     [         1:0] size_s4;
  reg                    signed_s4;
  reg     [   OUT_W-1:0] out_s4;
  reg     [         1:0] kind_s4;
  reg     [         2:0] cause_s4;
  reg     [        63:0] data_s4;
  reg     [         7:0] csb_mask_s4;
  reg     [        63:0] csb_data_s4;
  reg     [         1:0] fin_kind_s4;
  reg     [         2:0] fin_cause_s4;
  reg     [        63:0] fin_data_s4;
  reg     [        63:0] ext_data_s4;
  wire                   kill_s4;

  integer                w;

  // S1 ADDRESS AND CHECKS
  assign iss_ready = rst_n & ~port_busy;
  assign va_s1 = iss_base + iss_offset;
  assign lq_rd_thread_s1 = iss_thread;
  assign lq_rd_idx_s1 = iss_lq_idx;
  assign live_s1 = iss_valid & iss_ready & lq_rd_valid_s1;
  assign last_s1 = {1'b0, va_s1[5:0]} + {3'b000, 4'd1 << lq_rd_size_s1} - 7'd1;
  assign cross_s1 = last_s1[6];
  assign mask_s1 = (8'd1 << va_s1[5:3]) | (8'd1 << last_s1[5:3]);
  assign kill_s1 = flush_valid & (flush_thread == iss_thread) & rob_at_or_after(
      lq_rd_rob_s1, flush_rob
  );

  assign tlb_req_s1 = live_s1;
  assign tlb_thread_s1 = iss_thread;
  assign tag_rd_s1 = live_s1;
  assign tag_set_s1 = va_s1[6+:SET_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2    <= 1'b0;
      err_core_if <= 1'b0;
    end else begin
      valid_s2    <= live_s1 & ~kill_s1;
      err_core_if <= iss_valid & iss_ready & ~lq_rd_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (live_s1) begin
      thread_s2 <= iss_thread;
      lq_idx_s2 <= iss_lq_idx;
      rob_s2    <= lq_rd_rob_s1;
      size_s2   <= lq_rd_size_s1;
      signed_s2 <= lq_rd_signed_s1;
      set_s2    <= va_s1[6+:SET_W];
      cross_s2  <= cross_s1;
      mask_s2   <= mask_s1;
    end
  end

  // S2 TAG COMPARE
  assign pa_tag_s2  = tlb_pa_s2[PA_W-1-:TAG_W];
  assign xlat_ok_s2 = tlb_hit_s2 & ~tlb_exc_s2;

  always @(*) begin
    hit_way_s2 = 3'd0;
    for (w = 0; w < LW_WAYS; w = w + 1) begin
      hit_vec_s2[w] = (state_row_s2[2*w+:2] != LW_ST_I) && (tag_row_s2[w*TAG_W+:TAG_W] == pa_tag_s2);
    end
    for (w = LW_WAYS - 1; w >= 0; w = w - 1) begin
      if (hit_vec_s2[w]) begin
        hit_way_s2 = w[2:0];
      end
    end
  end

  assign tag_hit_s2 = |hit_vec_s2;
  assign busy_s2 = lock_valid && (lock_set == set_s2) && hit_vec_s2[lock_way];
  assign kill_s2 = flush_valid & (flush_thread == thread_s2) & rob_at_or_after(rob_s2, flush_rob);

  // S2 BANK REQUEST AND BROADCAST
  assign bank_req_s2 = valid_s2 & ~cross_s2 & xlat_ok_s2 & tag_hit_s2;
  assign bank_mask_s2 = mask_s2;
  assign bank_way_s2 = hit_way_s2;
  assign bank_set_s2 = set_s2;
  assign bank_thread_s2 = thread_s2;

  assign addr_valid_s2 = valid_s2 & ~cross_s2 & xlat_ok_s2;
  assign addr_thread_s2 = thread_s2;
  assign addr_lq_idx_s2 = lq_idx_s2;
  assign addr_pa_s2 = tlb_pa_s2;
  assign addr_size_s2 = size_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 & ~kill_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      thread_s3    <= thread_s2;
      lq_idx_s3    <= lq_idx_s2;
      rob_s3       <= rob_s2;
      size_s3      <= size_s2;
      signed_s3    <= signed_s2;
      pa_s3        <= tlb_pa_s2;
      set_s3       <= set_s2;
      cross_s3     <= cross_s2;
      tlb_exc_s3   <= tlb_exc_s2;
      tlb_cause_s3 <= tlb_exc_cause_s2;
      tlb_hit_s3   <= tlb_hit_s2;
      tag_hit_s3   <= tag_hit_s2;
      way_s3       <= hit_way_s2;
      gnt_s3       <= bank_req_s2 & bank_gnt_s2;
      busy_s3      <= busy_s2;
    end
  end

  // S3 ARRAY BYTES
  assign bank_lo_s3  = pa_s3[5:3];
  assign bank_hi_s3  = pa_s3[5:3] + 3'd1;
  assign pair_s3     = {bank_data_s3[64*bank_hi_s3+:64], bank_data_s3[64*bank_lo_s3+:64]};
  assign array_s3    = pair_s3[{1'b0, pa_s3[2:0], 3'b000}+:64];

  // S3 OUTCOME
  assign need_s3     = size_mask(size_s3);
  assign csb_need_s3 = csb_mask_s3 & need_s3;
  assign csb_full_s3 = csb_need_s3 == need_s3;
  assign csb_some_s3 = |csb_need_s3;

  always @(*) begin
    out_s3   = OUT_FINAL;
    kind_s3  = LW_RSP_DATA;
    cause_s3 = 3'd0;
    data_s3  = 64'd0;
    touch_s3 = 1'b0;
    if (cross_s3) begin
      kind_s3  = LW_RSP_EXC;
      cause_s3 = LW_EXC_MISALIGN;
    end else if (tlb_exc_s3) begin
      kind_s3  = LW_RSP_EXC;
      cause_s3 = tlb_cause_s3;
    end else if (!tlb_hit_s3) begin
      kind_s3  = LW_RSP_REPLAY;
      cause_s3 = LW_RPL_TLB_MISS;
    end else if (order_replay_s3) begin
      kind_s3  = LW_RSP_REPLAY;
      cause_s3 = LW_RPL_ORDER;
    end else if (fwd_partial_s3) begin
      kind_s3  = LW_RSP_REPLAY;
      cause_s3 = LW_RPL_FWD;
    end else if (fwd_hit_s3) begin
      data_s3 = fwd_data_s3;
    end else if (tag_hit_s3) begin
      if (busy_s3) begin
        kind_s3  = LW_RSP_REPLAY;
        cause_s3 = LW_RPL_BUSY;
      end else if (gnt_s3) begin
        data_s3  = merge_bytes(csb_mask_s3, csb_data_s3, array_s3);
        touch_s3 = 1'b1;
      end else begin
        kind_s3  = LW_RSP_REPLAY;
        cause_s3 = LW_RPL_BANK;
      end
    end else if (csb_full_s3) begin
      data_s3 = csb_data_s3;
    end else if (csb_some_s3) begin
      out_s3 = OUT_LOOKUP;
    end else begin
      out_s3 = OUT_ALLOC;
    end
  end

  assign kill_s3 = flush_valid & (flush_thread == thread_s3) & rob_at_or_after(rob_s3, flush_rob);

  // S3 MISS REQUEST AND TOUCH
  assign miss_valid_s3 = valid_s3 & (out_s3 != OUT_FINAL);
  assign miss_alloc_s3 = out_s3 == OUT_ALLOC;
  assign miss_thread_s3 = thread_s3;
  assign miss_lq_idx_s3 = lq_idx_s3;
  assign miss_rob_s3 = rob_s3;
  assign miss_pa_s3 = pa_s3;
  assign miss_size_s3 = size_s3;
  assign miss_signed_s3 = signed_s3;

  assign hit_valid_s3 = valid_s3 & touch_s3;
  assign hit_set_s3 = set_s3;
  assign hit_way_s3 = way_s3;

  // A load whose bytes all come from the CSB read the array but takes none of its data.
  assign pfm_use_valid = valid_s3 & touch_s3 & ~csb_full_s3 & ~kill_s3;
  assign pfm_use_set = set_s3;
  assign pfm_use_way = way_s3;
  assign pfm_use_thread = thread_s3;
  assign pfm_use_line = pa_s3[PA_W-1:6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 & ~kill_s3;
    end
  end

  always @(posedge clk) begin
    if (valid_s3) begin
      thread_s4   <= thread_s3;
      lq_idx_s4   <= lq_idx_s3;
      rob_s4      <= rob_s3;
      size_s4     <= size_s3;
      signed_s4   <= signed_s3;
      out_s4      <= out_s3;
      kind_s4     <= kind_s3;
      cause_s4    <= cause_s3;
      data_s4     <= data_s3;
      csb_mask_s4 <= csb_mask_s3;
      csb_data_s4 <= csb_data_s3;
    end
  end

  // S4 MSHR ANSWER
  always @(*) begin
    fin_kind_s4  = kind_s4;
    fin_cause_s4 = cause_s4;
    fin_data_s4  = data_s4;
    if (out_s4 != OUT_FINAL) begin
      fin_cause_s4 = 3'd0;
      fin_data_s4  = 64'd0;
      if (mshr_valid_s4 && mshr_kind_s4 == LW_MK_DATA) begin
        fin_kind_s4 = LW_RSP_DATA;
        fin_data_s4 = merge_bytes(csb_mask_s4, csb_data_s4, mshr_data_s4);
      end else if (out_s4 == OUT_LOOKUP) begin
        fin_kind_s4  = LW_RSP_REPLAY;
        fin_cause_s4 = LW_RPL_FWD;
      end else if (mshr_valid_s4 && mshr_kind_s4 == LW_MK_TARGET) begin
        fin_kind_s4 = LW_RSP_MISS;
      end else begin
        fin_kind_s4  = LW_RSP_REPLAY;
        fin_cause_s4 = LW_RPL_QUOTA;
      end
    end
  end

  // S4 ALIGN AND EXTEND
  always @(*) begin
    case (size_s4)
      LW_SIZE_B:   ext_data_s4 = {{56{signed_s4 & fin_data_s4[7]}}, fin_data_s4[7:0]};
      LW_SIZE_H:   ext_data_s4 = {{48{signed_s4 & fin_data_s4[15]}}, fin_data_s4[15:0]};
      LW_SIZE_W32: ext_data_s4 = {{32{signed_s4 & fin_data_s4[31]}}, fin_data_s4[31:0]};
      default:     ext_data_s4 = fin_data_s4;
    endcase
    if (fin_kind_s4 != LW_RSP_DATA) begin
      ext_data_s4 = 64'd0;
    end
  end

  assign kill_s4 = flush_valid & (flush_thread == thread_s4) & rob_at_or_after(rob_s4, flush_rob);

  // RESPONSE REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= valid_s4 & ~kill_s4;
    end
  end

  always @(posedge clk) begin
    if (valid_s4) begin
      rsp_thread <= thread_s4;
      rsp_rob    <= rob_s4;
      rsp_lq_idx <= lq_idx_s4;
      rsp_kind   <= fin_kind_s4;
      rsp_cause  <= fin_cause_s4;
      rsp_data   <= ext_data_s4;
    end
  end

endmodule
