// Store queue of both threads: entries, commit, hand-off to the CSB and flush.
module lw_sq #(
    parameter SQ_ENTRIES = 24,
    parameter LQ_IDX_W   = 5,
    parameter SQ_IDX_W   = 5,
    parameter ROB_W      = 8,
    parameter PA_W       = 44
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION
    input  wire                      st_alloc,
    input  wire                      disp_st_thread,
    input  wire [         ROB_W-1:0] disp_st_rob,
    input  wire [               2:0] disp_st_op,
    input  wire [               1:0] disp_st_size,
    input  wire [      SQ_IDX_W-1:0] st_idx,
    input  wire [        LQ_IDX_W:0] st_lq_snap,
    output reg  [               1:0] sq_free,
    output wire [2*(SQ_IDX_W+1)-1:0] sq_tail,
    output wire [2*(SQ_IDX_W+1)-1:0] sq_head,

    // STORE PIPE READ AND WRITE
    input  wire                sq_rd_thread,
    input  wire [SQ_IDX_W-1:0] sq_rd_idx,
    output wire                sq_rd_valid,
    output wire [         2:0] sq_rd_op,
    output wire [         1:0] sq_rd_size,
    output wire [   ROB_W-1:0] sq_rd_rob,
    output wire [  LQ_IDX_W:0] sq_rd_lq_snap,
    input  wire                sq_wr_valid,
    input  wire                sq_wr_thread,
    input  wire [SQ_IDX_W-1:0] sq_wr_idx,
    input  wire [    PA_W-1:0] sq_wr_pa,
    input  wire [        63:0] sq_wr_data,

    // ENTRY STATE FOR FORWARDING
    output reg [     2*SQ_ENTRIES-1:0] sq_store_known,
    output reg [     2*SQ_ENTRIES-1:0] sq_barrier,
    output reg [2*SQ_ENTRIES*PA_W-1:0] sq_pa,
    output reg [     4*SQ_ENTRIES-1:0] sq_size,
    output reg [   128*SQ_ENTRIES-1:0] sq_data,

    // COMMIT
    input  wire                cmt_st_valid,
    input  wire                cmt_st_thread,
    input  wire [      SQ_IDX_W-1:0] cmt_st_sq_idx,
    input  wire                      cmt_st_ready,
    output wire                      cmt_st_open,
    output wire [2*(SQ_IDX_W+1)-1:0] sq_cmt_pos,

    // COMMITTED STORES
    output wire            csb_cmt_valid,
    output wire            csb_cmt_thread,
    output wire [PA_W-1:0] csb_cmt_pa,
    output wire [     1:0] csb_cmt_size,
    output wire [    63:0] csb_cmt_data,
    input  wire            csb_cmt_ready,
    input  wire [     1:0] csb_thread_busy,
    output wire [     1:0] st_drained,

    // FLUSH
    input wire             flush_valid,
    input wire             flush_thread,
    input wire [ROB_W-1:0] flush_rob,

    output wire [2*(SQ_IDX_W+1)-1:0] sq_occ,
    output wire                      sq_misuse
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam ENTRIES = 2 * SQ_ENTRIES;

  function [SQ_PTR_W-1:0] ptr_inc;
    input [SQ_PTR_W-1:0] ptr;
    begin
      if (ptr[SQ_IDX_W-1:0] == SQ_ENTRIES[SQ_IDX_W-1:0] - 1'b1)
        ptr_inc = {~ptr[SQ_IDX_W], {SQ_IDX_W{1'b0}}};
      else ptr_inc = {ptr[SQ_IDX_W], ptr[SQ_IDX_W-1:0] + 1'b1};
    end
  endfunction

  function [SQ_PTR_W-1:0] ptr_sub;
    input [SQ_PTR_W-1:0] ptr;
    input [SQ_IDX_W:0] count;
    begin
      // the true result is below SQ_ENTRIES, so the index arithmetic may wrap
      if ({1'b0, ptr[SQ_IDX_W-1:0]} >= count)
        ptr_sub = {ptr[SQ_IDX_W], ptr[SQ_IDX_W-1:0] - count[SQ_IDX_W-1:0]};
      else
        ptr_sub = {
          ~ptr[SQ_IDX_W], ptr[SQ_IDX_W-1:0] + SQ_ENTRIES[SQ_IDX_W-1:0] - count[SQ_IDX_W-1:0]
        };
    end
  endfunction

  function [SQ_IDX_W:0] ent_of;
    input thread;
    input [SQ_IDX_W-1:0] idx;
    begin
      ent_of = thread ? SQ_ENTRIES[SQ_IDX_W:0] + {1'b0, idx} : {1'b0, idx};
    end
  endfunction

  function rob_ge;
    input [ROB_W-1:0] a;
    input [ROB_W-1:0] b;
    begin
      if (a[ROB_W-1] == b[ROB_W-1]) rob_ge = a[ROB_W-2:0] >= b[ROB_W-2:0];
      else rob_ge = a[ROB_W-2:0] < b[ROB_W-2:0];
    end
  endfunction

  // ENTRY STORAGE
  reg                 ent_valid    [0:ENTRIES-1];
  reg [    ROB_W-1:0] ent_rob      [0:ENTRIES-1];
  reg [ LW_SOP_W-1:0] ent_op       [0:ENTRIES-1];
  reg [LW_SIZE_W-1:0] ent_size     [0:ENTRIES-1];
  reg [ LQ_PTR_W-1:0] ent_lq_snap  [0:ENTRIES-1];
  reg                 ent_known    [0:ENTRIES-1];  // address and data written
  reg                 ent_committed[0:ENTRIES-1];
  reg [     PA_W-1:0] ent_pa       [0:ENTRIES-1];
  reg [         63:0] ent_data     [0:ENTRIES-1];

  reg [ SQ_PTR_W-1:0] head_q       [        0:1];
  reg [ SQ_PTR_W-1:0] cmt_q        [        0:1];  // oldest uncommitted
  reg [ SQ_PTR_W-1:0] tail_q       [        0:1];
  reg [   SQ_IDX_W:0] count_q      [        0:1];
  reg                 last_thread;

  assign sq_tail = {tail_q[1], tail_q[0]};
  assign sq_head = {head_q[1], head_q[0]};
  assign sq_occ  = {count_q[1], count_q[0]};

  integer e;
  integer t;

  // STATE VIEW
  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      sq_store_known[e]   = ent_valid[e] && ent_op[e] == LW_SOP_STORE && ent_known[e];
      sq_barrier[e]       = ent_valid[e] && ent_op[e] != LW_SOP_STORE && ~ent_committed[e];
      sq_pa[e*PA_W+:PA_W] = ent_pa[e];
      sq_size[2*e+:2]     = ent_size[e];
      sq_data[64*e+:64]   = ent_data[e];
    end
  end

  // STORE PIPE READ
  wire [SQ_IDX_W:0] rd_ent = ent_of(sq_rd_thread, sq_rd_idx);

  assign sq_rd_valid   = ent_valid[rd_ent];
  assign sq_rd_op      = ent_op[rd_ent];
  assign sq_rd_size    = ent_size[rd_ent];
  assign sq_rd_rob     = ent_rob[rd_ent];
  assign sq_rd_lq_snap = ent_lq_snap[rd_ent];

  // DRAIN STATE
  assign st_drained[0] = head_q[0] == cmt_q[0] && ~csb_thread_busy[0];
  assign st_drained[1] = head_q[1] == cmt_q[1] && ~csb_thread_busy[1];

  // COMMIT
  // FENCE, LR, SC and AMO commit only on a drained thread. They are then at the head,
  // so they free in the commit cycle.
  wire [SQ_IDX_W:0] cmt_ent = ent_of(cmt_st_thread, cmt_st_sq_idx);
  wire cmt_barrier = ent_valid[cmt_ent] && ent_op[cmt_ent] != LW_SOP_STORE;
  wire cmt_ok = ent_valid[cmt_ent] && ~ent_committed[cmt_ent] &&
                cmt_st_sq_idx == cmt_q[cmt_st_thread][SQ_IDX_W-1:0];

  assign cmt_st_open = rst_n && (~cmt_barrier || st_drained[cmt_st_thread]);
  assign sq_cmt_pos  = {cmt_q[1], cmt_q[0]};

  wire cmt_take = cmt_st_valid && cmt_st_ready && cmt_ok;
  assign sq_misuse = cmt_st_valid && cmt_st_ready && ~cmt_ok;

  // HAND-OFF TO THE CSB
  wire [SQ_IDX_W:0] head_ent0 = {1'b0, head_q[0][SQ_IDX_W-1:0]};
  wire [SQ_IDX_W:0] head_ent1 = ent_of(1'b1, head_q[1][SQ_IDX_W-1:0]);
  wire [1:0] csb_cand = {
    ent_valid[head_ent1] && ent_committed[head_ent1],
    ent_valid[head_ent0] && ent_committed[head_ent0]
  };
  // The choice is held while the CSB stalls it, so the offered store stays stable.
  reg csb_hold;
  reg csb_hold_thread;
  wire csb_sel = csb_hold ? csb_hold_thread : csb_cand[1] && (~csb_cand[0] || ~last_thread);
  wire [SQ_IDX_W:0] csb_ent = csb_sel ? head_ent1 : head_ent0;
  wire csb_take = csb_cmt_valid && csb_cmt_ready;

  assign csb_cmt_valid  = |csb_cand;
  assign csb_cmt_thread = csb_sel;
  assign csb_cmt_pa     = ent_pa[csb_ent];
  assign csb_cmt_size   = ent_size[csb_ent];
  assign csb_cmt_data   = ent_data[csb_ent];

  // FLUSH SQUASH
  // An entry committed in the flush cycle is kept, so the commit wins over a flush that
  // names it.
  reg [ENTRIES-1:0] squash;
  reg [ SQ_IDX_W:0] squash_count;

  always @* begin
    squash_count = {(SQ_IDX_W + 1) {1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      squash[e] = flush_valid && ent_valid[e] && ~ent_committed[e] && (e >= SQ_ENTRIES) == flush_thread &&
                  rob_ge(ent_rob[e], flush_rob) && ~(cmt_take && cmt_ent == e[SQ_IDX_W:0]);
      if (squash[e]) squash_count = squash_count + 1'b1;
    end
  end

  // COUNTS
  reg [       1:0] head_step;
  reg [SQ_IDX_W:0] count_next[0:1];
  reg [SQ_IDX_W:0] squash_of [0:1];

  always @* begin
    for (t = 0; t < 2; t = t + 1) begin
      head_step[t] = (csb_take && csb_sel == t[0]) || (cmt_take && cmt_barrier && cmt_st_thread == t[0]);
      squash_of[t] = (flush_thread == t[0]) ? squash_count : {(SQ_IDX_W + 1) {1'b0}};
      count_next[t] = count_q[t] + {{SQ_IDX_W{1'b0}}, st_alloc && disp_st_thread == t[0]} - {{SQ_IDX_W{1'b0}}, head_step[t]} - squash_of[t];
    end
  end

  // ENTRY UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        ent_valid[e]     <= 1'b0;
        ent_known[e]     <= 1'b0;
        ent_committed[e] <= 1'b0;
      end
      for (t = 0; t < 2; t = t + 1) begin
        head_q[t]  <= {SQ_PTR_W{1'b0}};
        cmt_q[t]   <= {SQ_PTR_W{1'b0}};
        tail_q[t]  <= {SQ_PTR_W{1'b0}};
        count_q[t] <= {(SQ_IDX_W + 1) {1'b0}};
      end
      sq_free         <= 2'b11;
      last_thread     <= 1'b0;
      csb_hold        <= 1'b0;
      csb_hold_thread <= 1'b0;
    end else begin
      csb_hold        <= csb_cmt_valid && ~csb_cmt_ready;
      csb_hold_thread <= csb_sel;

      if (sq_wr_valid && ent_valid[ent_of(sq_wr_thread, sq_wr_idx)]) begin
        ent_known[ent_of(sq_wr_thread, sq_wr_idx)] <= 1'b1;
        ent_pa[ent_of(sq_wr_thread, sq_wr_idx)]    <= sq_wr_pa;
        ent_data[ent_of(sq_wr_thread, sq_wr_idx)]  <= sq_wr_data;
      end

      if (cmt_take) begin
        ent_committed[cmt_ent] <= 1'b1;
        cmt_q[cmt_st_thread]   <= ptr_inc(cmt_q[cmt_st_thread]);
        if (cmt_barrier) ent_valid[cmt_ent] <= 1'b0;
      end

      if (csb_take) begin
        ent_valid[csb_ent] <= 1'b0;
        last_thread        <= csb_sel;
      end

      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (squash[e]) ent_valid[e] <= 1'b0;
      end

      if (st_alloc) begin
        ent_valid[ent_of(disp_st_thread, st_idx)]     <= 1'b1;
        ent_rob[ent_of(disp_st_thread, st_idx)]       <= disp_st_rob;
        ent_op[ent_of(disp_st_thread, st_idx)]        <= disp_st_op;
        ent_size[ent_of(disp_st_thread, st_idx)]      <= disp_st_size;
        ent_lq_snap[ent_of(disp_st_thread, st_idx)]   <= st_lq_snap;
        ent_known[ent_of(disp_st_thread, st_idx)]     <= 1'b0;
        ent_committed[ent_of(disp_st_thread, st_idx)] <= 1'b0;
      end

      for (t = 0; t < 2; t = t + 1) begin
        if (head_step[t]) head_q[t] <= ptr_inc(head_q[t]);
        if (st_alloc && disp_st_thread == t[0]) tail_q[t] <= ptr_inc(tail_q[t]);
        else tail_q[t] <= ptr_sub(tail_q[t], squash_of[t]);
        count_q[t] <= count_next[t];
        sq_free[t] <= count_next[t] < SQ_ENTRIES[SQ_IDX_W:0];
      end
    end
  end

endmodule
