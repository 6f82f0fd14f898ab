// Store pipe: address add, translation, SQ write and the store response.
module lw_st_pipe #(
    parameter LQ_IDX_W = 5,
    parameter SQ_IDX_W = 5,
    parameter ROB_W    = 8,
    parameter PA_W     = 44
) (
    input wire clk,
    input wire rst_n,

    // ISSUE
    input  wire                st_iss_valid,
    input  wire                st_iss_thread,
    input  wire [SQ_IDX_W-1:0] st_iss_sq_idx,
    input  wire [         5:0] st_iss_base,
    input  wire [         5:0] st_iss_offset,
    input  wire [        63:0] st_iss_data,
    output wire                st_iss_ready,

    // SQ ENTRY READ
    output wire                sq_rd_thread,
    output wire [SQ_IDX_W-1:0] sq_rd_idx,
    input  wire                sq_rd_valid,
    input  wire [         2:0] sq_rd_op,
    input  wire [         1:0] sq_rd_size,
    input  wire [   ROB_W-1:0] sq_rd_rob,
    input  wire [  LQ_IDX_W:0] sq_rd_lq_snap,

    // TRANSLATION
    output wire            st_tlb_req_s1,
    output wire            st_tlb_thread_s1,
    output wire            st_tlb_write_s1,
    input  wire            st_tlb_hit_s2,
    input  wire [PA_W-1:0] st_tlb_pa_s2,
    input  wire            st_tlb_exc_s2,
    input  wire [     2:0] st_tlb_exc_cause_s2,

    // SQ WRITE AND LQ CHECK
    output wire                sq_wr_valid,
    output wire                sq_wr_thread,
    output wire [SQ_IDX_W-1:0] sq_wr_idx,
    output wire [    PA_W-1:0] sq_wr_pa,
    output wire [        63:0] sq_wr_data,
    output wire [         1:0] st_chk_size,
    output wire [  LQ_IDX_W:0] st_chk_lq_snap,

    // RESPONSE
    output reg                st_rsp_valid,
    output reg                st_rsp_thread,
    output reg [   ROB_W-1:0] st_rsp_rob,
    output reg [SQ_IDX_W-1:0] st_rsp_sq_idx,
    output reg [         1:0] st_rsp_kind,
    output reg [         2:0] st_rsp_cause,

    // ATOMIC HAND-OFF
    output wire                amo_valid,
    output wire                amo_thread,
    output wire [SQ_IDX_W-1:0] amo_sq_idx,
    output wire [   ROB_W-1:0] amo_rob,
    output reg  [         2:0] amo_op,
    output reg  [         1:0] amo_size,
    output reg  [    PA_W-1:0] amo_pa,
    output reg  [        63:0] amo_data,

    // FLUSH
    input wire             flush_valid,
    input wire             flush_thread,
    input wire [ROB_W-1:0] flush_rob,

    output wire st_misuse
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  function rob_ge;
    input [ROB_W-1:0] a;
    input [ROB_W-1:0] b;
    begin
      if (a[ROB_W-1] == b[ROB_W-1]) rob_ge = a[ROB_W-2:0] >= b[ROB_W-2:0];
      else rob_ge = a[ROB_W-2:0] < b[ROB_W-2:0];
    end
  endfunction

  // S1
  assign st_iss_ready = rst_n;
  assign sq_rd_thread = st_iss_thread;
  assign sq_rd_idx    = st_iss_sq_idx;

  wire s1_ok = st_iss_valid && rst_n && sq_rd_valid && sq_rd_op != LW_SOP_FENCE;
  wire s1_kill = flush_valid && flush_thread == st_iss_thread && rob_ge(sq_rd_rob, flush_rob);

  assign st_misuse = st_iss_valid && rst_n && ~s1_ok;
  assign st_tlb_req_s1 = s1_ok;
  assign st_tlb_thread_s1 = st_iss_thread;
  assign st_tlb_write_s1 = sq_rd_op != LW_SOP_LR;
  wire [5:0] s1_offset = st_iss_base + st_iss_offset;

  // S2 REGISTERS
  reg                s2_valid;
  reg                s2_thread;
  reg [SQ_IDX_W-1:0] s2_idx;
  reg [   ROB_W-1:0] s2_rob;
  reg                s2_atomic;
  reg [         2:0] s2_op;
  reg [         1:0] s2_size;
  reg [         5:0] s2_offset;
  reg [        63:0] s2_data;
  reg [  LQ_IDX_W:0] s2_lq_snap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_ok && ~s1_kill;
  end

  always @(posedge clk) begin
    s2_thread  <= st_iss_thread;
    s2_idx     <= st_iss_sq_idx;
    s2_rob     <= sq_rd_rob;
    s2_atomic  <= sq_rd_op != LW_SOP_STORE;
    s2_op      <= sq_rd_op;
    s2_size    <= sq_rd_size;
    s2_offset  <= s1_offset;
    s2_data    <= st_iss_data;
    s2_lq_snap <= sq_rd_lq_snap;
  end

  // S2 OUTCOME
  // An atomic must be aligned to its size, and a store only kept inside its line.
  wire s2_live = s2_valid && ~(flush_valid && flush_thread == s2_thread && rob_ge(
      s2_rob, flush_rob
  ));
  wire [6:0] s2_end = {1'b0, s2_offset} + (7'd1 << s2_size);
  wire s2_cross = s2_end > 7'd64;
  wire [5:0] s2_low = (6'd1 << s2_size) - 6'd1;
  wire s2_misaligned = s2_atomic ? ((s2_offset & s2_low) != 6'd0) : s2_cross;
  reg [1:0] s2_kind;
  reg [2:0] s2_cause;

  always @* begin
    s2_kind  = LW_SRSP_DONE;
    s2_cause = LW_EXC_MISALIGN;
    if (s2_misaligned) begin
      s2_kind  = LW_SRSP_EXC;
      s2_cause = LW_EXC_MISALIGN;
    end else if (st_tlb_exc_s2) begin
      s2_kind  = LW_SRSP_EXC;
      s2_cause = st_tlb_exc_cause_s2;
    end else if (~st_tlb_hit_s2) begin
      s2_kind  = LW_SRSP_REPLAY;
      s2_cause = LW_RPL_TLB_MISS;
    end
  end

  assign sq_wr_valid    = s2_live && s2_kind == LW_SRSP_DONE && !s2_atomic;
  assign sq_wr_thread   = s2_thread;
  assign sq_wr_idx      = s2_idx;
  assign sq_wr_pa       = st_tlb_pa_s2;
  assign sq_wr_data     = s2_data;
  assign st_chk_size    = s2_size;
  assign st_chk_lq_snap = s2_lq_snap;

  // S3 AND RESPONSE REGISTERS
  reg s3_valid;
  reg s3_thread;
  reg [SQ_IDX_W-1:0] s3_idx;
  reg [ROB_W-1:0] s3_rob;
  reg [1:0] s3_kind;
  reg [2:0] s3_cause;
  reg s3_atomic;

  wire s3_live = s3_valid && ~(flush_valid && flush_thread == s3_thread && rob_ge(
      s3_rob, flush_rob
  ));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid     <= 1'b0;
      st_rsp_valid <= 1'b0;
    end else begin
      s3_valid     <= s2_live;
      st_rsp_valid <= s3_live;
    end
  end

  always @(posedge clk) begin
    s3_thread     <= s2_thread;
    s3_idx        <= s2_idx;
    s3_rob        <= s2_rob;
    s3_kind       <= s2_kind;
    s3_cause      <= s2_cause;
    s3_atomic     <= s2_atomic;
    amo_op        <= s2_op;
    amo_size      <= s2_size;
    amo_pa        <= st_tlb_pa_s2;
    amo_data      <= s2_data;
    st_rsp_thread <= s3_thread;
    st_rsp_rob    <= s3_rob;
    st_rsp_sq_idx <= s3_idx;
    st_rsp_kind   <= s3_kind;
    st_rsp_cause  <= s3_cause;
  end

  // S3 HAND-OFF TO THE ATOMICS UNIT
  assign amo_valid  = s3_live && s3_atomic && s3_kind == LW_SRSP_DONE;
  assign amo_thread = s3_thread;
  assign amo_sq_idx = s3_idx;
  assign amo_rob    = s3_rob;

endmodule
