// Dispatch and commit acceptance, queue positions for new entries, and the interface error pulse.
module lw_lsq_ctrl #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 24,
    parameter LQ_IDX_W   = 5,
    parameter SQ_IDX_W   = 5
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH
    input  wire [           1:0] disp_ld_valid,
    input  wire [           1:0] disp_ld_thread,
    output wire [           1:0] disp_ld_ready,
    output wire [2*LQ_IDX_W-1:0] disp_ld_lq_idx,
    input  wire                  disp_st_valid,
    input  wire                  disp_st_thread,
    input  wire [           1:0] disp_st_pos,
    output wire                  disp_st_ready,
    output wire [  SQ_IDX_W-1:0] disp_st_sq_idx,
    output wire [           1:0] disp_stall,

    // COMMIT
    input  wire [               1:0] cmt_ld_valid,
    input  wire [               1:0] cmt_ld_thread,
    input  wire [               1:0] cmt_ld_open,
    input  wire [2*(SQ_IDX_W+1)-1:0] cmt_ld_sq_snap,
    output wire [               1:0] cmt_ld_ready,
    input  wire                      cmt_st_valid,
    input  wire                      cmt_st_thread,
    input  wire                      cmt_st_open,
    input  wire [2*(SQ_IDX_W+1)-1:0] sq_cmt_pos,
    output wire                      cmt_st_ready,

    // FLUSH
    input wire flush_valid,
    input wire flush_thread,

    // QUEUE STATE
    input wire [               1:0] lq_one_free,
    input wire [               1:0] lq_two_free,
    input wire [               1:0] sq_free,
    input wire [2*(LQ_IDX_W+1)-1:0] lq_tail,
    input wire [2*(SQ_IDX_W+1)-1:0] sq_tail,

    // NEW ENTRIES
    output wire [               1:0] ld_alloc,
    output wire [2*(LQ_IDX_W+1)-1:0] ld_pos,
    output wire [2*(SQ_IDX_W+1)-1:0] ld_sq_snap,
    output wire                      st_alloc,
    output wire [      SQ_IDX_W-1:0] st_idx,
    output wire [        LQ_IDX_W:0] st_lq_snap,

    // ERRORS
    input  wire lq_misuse,
    input  wire sq_misuse,
    input  wire st_misuse,
    output reg  err_core_if
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = SQ_IDX_W + 1;

  // POINTER STEP
  function [LQ_PTR_W-1:0] lq_step;
    input [LQ_PTR_W-1:0] ptr;
    input [1:0] count;
    reg [LQ_IDX_W+1:0] sum;
    begin
      sum = {2'b00, ptr[LQ_IDX_W-1:0]} + {{LQ_IDX_W{1'b0}}, count};
      if (sum >= LQ_ENTRIES[LQ_IDX_W+1:0])
        lq_step = {~ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0] - LQ_ENTRIES[LQ_IDX_W-1:0]};
      else lq_step = {ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
    end
  endfunction

  function [SQ_PTR_W-1:0] sq_step;
    input [SQ_PTR_W-1:0] ptr;
    input count;
    begin
      if (count && ptr[SQ_IDX_W-1:0] == SQ_ENTRIES[SQ_IDX_W-1:0] - 1'b1)
        sq_step = {~ptr[SQ_IDX_W], {SQ_IDX_W{1'b0}}};
      else sq_step = {ptr[SQ_IDX_W], ptr[SQ_IDX_W-1:0] + {{(SQ_IDX_W - 1) {1'b0}}, count}};
    end
  endfunction

  // SLOT THREADS AND AGE
  wire ld0_thread = disp_ld_thread[0];
  wire ld1_thread = disp_ld_thread[1];
  wire pair_same = disp_ld_valid[0] && ld0_thread == ld1_thread;
  wire st_same0 = disp_st_valid && disp_st_thread == ld0_thread;
  wire st_same1 = disp_st_valid && disp_st_thread == ld1_thread;
  wire st_before0 = st_same0 && disp_st_pos == LW_SPOS_FIRST;
  wire st_before1 = st_same1 && disp_st_pos != LW_SPOS_LAST;
  wire       ld0_before_st = disp_ld_valid[0] && disp_st_thread == ld0_thread && disp_st_pos != LW_SPOS_FIRST;
  wire       ld1_before_st = disp_ld_valid[1] && disp_st_thread == ld1_thread && disp_st_pos == LW_SPOS_LAST;

  // OWN ROOM
  wire open0 = ~(flush_valid && flush_thread == ld0_thread);
  wire open1 = ~(flush_valid && flush_thread == ld1_thread);
  wire open_st = ~(flush_valid && flush_thread == disp_st_thread);
  wire room0 = rst_n && open0 && lq_one_free[ld0_thread];
  wire room1 = rst_n && open1 && (pair_same ? lq_two_free[ld1_thread] : lq_one_free[ld1_thread]);
  wire room_st = rst_n && open_st && sq_free[disp_st_thread];

  // OLDER SLOTS OF THE SAME THREAD
  // Older-than is transitive within a thread, so a slot is accepted when it and every
  // older same-thread slot presented have room. Load slot 1 needs no term for slot 0,
  // because a refused slot 0 of its thread leaves room1 or the store term low.
  assign disp_ld_ready[0] = room0 && (~st_before0 || room_st);
  assign disp_ld_ready[1] = room1 && (~st_before1 || room_st);
  assign disp_st_ready = room_st && (~ld0_before_st || room0) && (~ld1_before_st || room1);

  assign ld_alloc = disp_ld_valid & disp_ld_ready;
  assign st_alloc = disp_st_valid && disp_st_ready;

  assign disp_stall[0] = (disp_ld_valid[0] && ~ld0_thread && ~disp_ld_ready[0]) ||
                         (disp_ld_valid[1] && ~ld1_thread && ~disp_ld_ready[1]) ||
                         (disp_st_valid && ~disp_st_thread && ~disp_st_ready);
  assign disp_stall[1] = (disp_ld_valid[0] && ld0_thread && ~disp_ld_ready[0]) ||
                         (disp_ld_valid[1] && ld1_thread && ~disp_ld_ready[1]) ||
                         (disp_st_valid && disp_st_thread && ~disp_st_ready);

  // POSITIONS
  wire [LQ_PTR_W-1:0] lq_tail0 = lq_tail[ld0_thread*LQ_PTR_W+:LQ_PTR_W];
  wire [LQ_PTR_W-1:0] lq_tail1 = lq_tail[ld1_thread*LQ_PTR_W+:LQ_PTR_W];
  wire [LQ_PTR_W-1:0] lq_tail_st = lq_tail[disp_st_thread*LQ_PTR_W+:LQ_PTR_W];
  wire [SQ_PTR_W-1:0] sq_tail0 = sq_tail[ld0_thread*SQ_PTR_W+:SQ_PTR_W];
  wire [SQ_PTR_W-1:0] sq_tail1 = sq_tail[ld1_thread*SQ_PTR_W+:SQ_PTR_W];
  wire [SQ_IDX_W-1:0] sq_tail_st = sq_tail[disp_st_thread*SQ_PTR_W+:SQ_IDX_W];
  wire [1:0] st_older_loads = {1'b0, ld0_before_st} + {1'b0, ld1_before_st};

  assign ld_pos[0+:LQ_PTR_W]            = lq_tail0;
  assign ld_pos[LQ_PTR_W+:LQ_PTR_W]     = lq_step(lq_tail1, {1'b0, pair_same});
  assign ld_sq_snap[0+:SQ_PTR_W]        = sq_step(sq_tail0, st_before0);
  assign ld_sq_snap[SQ_PTR_W+:SQ_PTR_W] = sq_step(sq_tail1, st_before1);
  assign st_idx                         = sq_tail_st;
  assign st_lq_snap                     = lq_step(lq_tail_st, st_older_loads);

  assign disp_ld_lq_idx                 = {ld_pos[LQ_PTR_W+:LQ_IDX_W], ld_pos[0+:LQ_IDX_W]};
  assign disp_st_sq_idx                 = st_idx;

  // COMMIT ORDER
  // A load recorded the SQ tail at dispatch, and the store slot names the thread's oldest
  // uncommitted SQ entry. The load is older than that store when the two positions are
  // equal, because every store before the load has then committed. The wrap bit tells a
  // full span of SQ_ENTRIES stores from none.
  wire [SQ_PTR_W-1:0] cmt_snap0 = cmt_ld_sq_snap[0+:SQ_PTR_W];
  wire [SQ_PTR_W-1:0] cmt_snap1 = cmt_ld_sq_snap[SQ_PTR_W+:SQ_PTR_W];
  wire [SQ_PTR_W-1:0] cmt_pos0 = sq_cmt_pos[cmt_ld_thread[0]*SQ_PTR_W+:SQ_PTR_W];
  wire [SQ_PTR_W-1:0] cmt_pos1 = sq_cmt_pos[cmt_ld_thread[1]*SQ_PTR_W+:SQ_PTR_W];
  wire cmt_pair = cmt_ld_valid[0] && cmt_ld_thread[0] == cmt_ld_thread[1];
  wire cmt_same0 = cmt_ld_valid[0] && cmt_st_valid && cmt_ld_thread[0] == cmt_st_thread;
  wire cmt_same1 = cmt_ld_valid[1] && cmt_st_valid && cmt_ld_thread[1] == cmt_st_thread;
  wire ld0_before_cmt_st = cmt_same0 && cmt_snap0 == cmt_pos0;
  wire ld1_before_cmt_st = cmt_same1 && cmt_snap1 == cmt_pos1;
  wire cmt_st_before0 = cmt_same0 && cmt_snap0 != cmt_pos0;
  wire cmt_st_before1 = cmt_same1 && cmt_snap1 != cmt_pos1;

  assign cmt_ld_ready[0] = cmt_ld_open[0] && (~cmt_st_before0 || cmt_st_open);
  assign cmt_ld_ready[1] = cmt_ld_open[1] && (~cmt_pair || cmt_ld_open[0]) &&
                           (~cmt_st_before1 || cmt_st_open);
  assign cmt_st_ready = cmt_st_open && (~ld0_before_cmt_st || cmt_ld_open[0]) &&
                        (~ld1_before_cmt_st || cmt_ld_open[1]);

  // INTERFACE ERROR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_core_if <= 1'b0;
    else err_core_if <= lq_misuse || sq_misuse || st_misuse;
  end

endmodule
