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
    output wire [               1:0] sq_free,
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

    // ATOMIC ANSWERS
    input wire                late_valid,
    input wire                late_kind,
    input wire                late_thread,
    input wire [SQ_IDX_W-1:0] late_sq_idx,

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
  localparam RETRY_W = 3;
  localparam [RETRY_W-1:0] RETRY_LAST = 3'd7;  // offers passing a parked head before its retry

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
  reg                 ent_answered [0:ENTRIES-1];  // LR, SC or AMO result given
  reg [     PA_W-1:0] ent_pa       [0:ENTRIES-1];
  reg [         63:0] ent_data     [0:ENTRIES-1];

  reg [ SQ_PTR_W-1:0] head_q       [        0:1];
  reg [ SQ_PTR_W-1:0] cmt_q        [        0:1];  // oldest uncommitted
  reg [ SQ_PTR_W-1:0] tail_q       [        0:1];
  reg [   SQ_IDX_W:0] count_q      [        0:1];
  reg                 last_thread;  // thread last taken by the CSB
  reg                 last_offer;

  assign sq_tail = {tail_q[1], tail_q[0]};
  assign sq_head = {head_q[1], head_q[0]};
  assign sq_occ  = {count_q[1], count_q[0]};

  integer e;
  integer t;

  // STATE VIEW
  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      sq_store_known[e]   = ent_valid[e] && ent_op[e] == LW_SOP_STORE && ent_known[e];
      sq_barrier[e]       = ent_valid[e] && ent_op[e] != LW_SOP_STORE && ~ent_committed[e] && ~ent_answered[e];
      sq_pa[e*PA_W+:PA_W] = ent_pa[e];
      sq_size[2*e+:2]     = ent_size[e];
      sq_data[64*e+:64]   = ent_data[e];
    end
  end

  // ENTRY READS
  // Reads compare the entry number, so an index past the thread's half reads zeros
  // instead of running past the array or into the other thread's half.
  wire [SQ_IDX_W:0] rd_ent = ent_of(sq_rd_thread, sq_rd_idx);
  wire rd_in_half = {1'b0, sq_rd_idx} < SQ_ENTRIES[SQ_IDX_W:0];

  reg                 rd_valid;
  reg [ LW_SOP_W-1:0] rd_op;
  reg [LW_SIZE_W-1:0] rd_size;
  reg [    ROB_W-1:0] rd_rob;
  reg [ LQ_PTR_W-1:0] rd_lq_snap;
  reg                 cmt_valid;
  reg [ LW_SOP_W-1:0] cmt_op;
  reg                 cmt_committed;
  reg                 cmt_answered;
  reg [    ROB_W-1:0] cmt_rob;
  reg                 head0_valid;
  reg                 head0_committed;
  reg                 head1_valid;
  reg                 head1_committed;
  reg [     PA_W-1:0] head0_pa;
  reg [LW_SIZE_W-1:0] head0_size;
  reg [         63:0] head0_data;
  reg [     PA_W-1:0] head1_pa;
  reg [LW_SIZE_W-1:0] head1_size;
  reg [         63:0] head1_data;

  wire [SQ_IDX_W:0] cmt_ent;
  wire cmt_in_half = {1'b0, cmt_st_sq_idx} < SQ_ENTRIES[SQ_IDX_W:0];
  wire [SQ_IDX_W:0] head_ent0;
  wire [SQ_IDX_W:0] head_ent1;
  wire [SQ_IDX_W:0] csb_ent;

  reg     cmt_sel;
  integer r;

  always @* begin
    rd_valid        = 1'b0;
    rd_op           = {LW_SOP_W{1'b0}};
    rd_size         = {LW_SIZE_W{1'b0}};
    rd_rob          = {ROB_W{1'b0}};
    rd_lq_snap      = {LQ_PTR_W{1'b0}};
    cmt_valid       = 1'b0;
    cmt_op          = {LW_SOP_W{1'b0}};
    cmt_committed   = 1'b0;
    cmt_answered    = 1'b0;
    cmt_rob         = {ROB_W{1'b0}};
    head0_valid     = 1'b0;
    head0_committed = 1'b0;
    head1_valid     = 1'b0;
    head1_committed = 1'b0;
    head0_pa        = {PA_W{1'b0}};
    head0_size      = {LW_SIZE_W{1'b0}};
    head0_data      = 64'd0;
    head1_pa        = {PA_W{1'b0}};
    head1_size      = {LW_SIZE_W{1'b0}};
    head1_data      = 64'd0;
    for (r = 0; r < ENTRIES; r = r + 1) begin
      if (rd_in_half && rd_ent == r[SQ_IDX_W:0]) begin
        rd_valid   = ent_valid[r];
        rd_op      = ent_op[r];
        rd_size    = ent_size[r];
        rd_rob     = ent_rob[r];
        rd_lq_snap = ent_lq_snap[r];
      end
      // The commit slot comes late from the core and selects one entry at most, so its read is
      // an OR of the selected entry rather than a chain of priority tests.
      cmt_sel       = cmt_in_half && cmt_ent == r[SQ_IDX_W:0];
      cmt_valid     = cmt_valid | (cmt_sel & ent_valid[r]);
      cmt_op        = cmt_op | ({LW_SOP_W{cmt_sel}} & ent_op[r]);
      cmt_committed = cmt_committed | (cmt_sel & ent_committed[r]);
      cmt_answered  = cmt_answered | (cmt_sel & ent_answered[r]);
      cmt_rob       = cmt_rob | ({ROB_W{cmt_sel}} & ent_rob[r]);
      if (head_ent0 == r[SQ_IDX_W:0]) begin
        head0_valid     = ent_valid[r];
        head0_committed = ent_committed[r];
        head0_pa        = ent_pa[r];
        head0_size      = ent_size[r];
        head0_data      = ent_data[r];
      end
      if (head_ent1 == r[SQ_IDX_W:0]) begin
        head1_valid     = ent_valid[r];
        head1_committed = ent_committed[r];
        head1_pa        = ent_pa[r];
        head1_size      = ent_size[r];
        head1_data      = ent_data[r];
      end
    end
  end

  // STORE PIPE READ
  assign sq_rd_valid   = rd_valid;
  assign sq_rd_op      = rd_op;
  assign sq_rd_size    = rd_size;
  assign sq_rd_rob     = rd_rob;
  assign sq_rd_lq_snap = rd_lq_snap;

  // DRAIN STATE
  assign st_drained[0] = head_q[0] == cmt_q[0] && ~csb_thread_busy[0];
  assign st_drained[1] = head_q[1] == cmt_q[1] && ~csb_thread_busy[1];

  // COMMIT
  // FENCE, LR, SC and AMO commit only on a drained thread. They are then at the head,
  // so they free in the commit cycle. LR, SC and AMO also wait for their answer.
  assign cmt_ent = ent_of(cmt_st_thread, cmt_st_sq_idx);
  wire cmt_barrier = cmt_valid && cmt_op != LW_SOP_STORE;
  wire cmt_unanswered = cmt_barrier && cmt_op != LW_SOP_FENCE && ~cmt_answered;
  wire cmt_ok = cmt_valid && ~cmt_committed &&
                cmt_st_sq_idx == cmt_q[cmt_st_thread][SQ_IDX_W-1:0];

  assign cmt_st_open = rst_n && (~cmt_barrier || (st_drained[cmt_st_thread] && ~cmt_unanswered));
  assign sq_cmt_pos  = {cmt_q[1], cmt_q[0]};

  wire cmt_take = cmt_st_valid && cmt_st_ready && cmt_ok;
  assign sq_misuse = cmt_st_valid && cmt_st_ready && ~cmt_ok;

  // HAND-OFF TO THE CSB
  assign head_ent0 = {1'b0, head_q[0][SQ_IDX_W-1:0]};
  assign head_ent1 = ent_of(1'b1, head_q[1][SQ_IDX_W-1:0]);
  wire [1:0] csb_cand = {head1_valid && head1_committed, head0_valid && head0_committed};
  // With both heads committed, the thread not taken last goes first. A head that the CSB
  // refused is parked, and a parked first thread yields to an unparked other thread, so a
  // thread held at its CSB cap does not stop the other. A parked head passed over for 7
  // offers in a row is offered next. The choice uses registers and the two candidate bits
  // only, because the CSB's ready depends on the offered thread.
  reg  [        1:0] csb_park;
  reg  [RETRY_W-1:0] csb_wait;  // offers in a row that passed a parked head
  wire               csb_retry = csb_wait == RETRY_LAST;
  wire               csb_first = ~last_thread;
  wire               csb_base = csb_first ^ (csb_park[csb_first] & ~csb_park[~csb_first]);
  wire               csb_turn = csb_retry ? ~last_offer : csb_base;
  wire               csb_sel = (csb_cand[0] && csb_cand[1]) ? csb_turn : csb_cand[1];
  assign csb_ent = csb_sel ? head_ent1 : head_ent0;
  wire csb_take = csb_cmt_valid && csb_cmt_ready;
  wire csb_pass = csb_cmt_valid && csb_park[~csb_sel];

  assign csb_cmt_valid  = |csb_cand;
  assign csb_cmt_thread = csb_sel;
  // Both heads are read from their own registers and the thread is chosen last, so the
  // choice is off the path from the head pointers to the store buffer's line search.
  assign csb_cmt_pa     = csb_sel ? head1_pa : head0_pa;
  assign csb_cmt_size   = csb_sel ? head1_size : head0_size;
  assign csb_cmt_data   = csb_sel ? head1_data : head0_data;

  // ROOM FLAGS
  assign sq_free[0] = count_q[0] < SQ_ENTRIES[SQ_IDX_W:0];
  assign sq_free[1] = count_q[1] < SQ_ENTRIES[SQ_IDX_W:0];

  // FLUSH SQUASH
  // An entry committed in the flush cycle is kept, so the commit wins over a flush that
  // names it. Entries are counted before the commit is known, and a kept commit is taken
  // off the count, so the count does not wait for the commit check.
  reg [ENTRIES-1:0] flush_hit;
  reg [ENTRIES-1:0] squash;
  reg [ SQ_IDX_W:0] flush_count;
  reg [ SQ_IDX_W:0] squash_count;

  always @* begin
    flush_count = {(SQ_IDX_W + 1) {1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      flush_hit[e] = flush_valid && ent_valid[e] && ~ent_committed[e] && (e >= SQ_ENTRIES) == flush_thread &&
                     rob_ge(ent_rob[e], flush_rob);
      squash[e] = flush_hit[e] && ~(cmt_take && cmt_ent == e[SQ_IDX_W:0]);
      if (flush_hit[e]) flush_count = flush_count + 1'b1;
    end
    squash_count = flush_count - {{SQ_IDX_W{1'b0}}, cmt_take && flush_valid &&
                                  cmt_st_thread == flush_thread && rob_ge(cmt_rob, flush_rob)};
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
        ent_answered[e]  <= 1'b0;
      end
      for (t = 0; t < 2; t = t + 1) begin
        head_q[t]  <= {SQ_PTR_W{1'b0}};
        cmt_q[t]   <= {SQ_PTR_W{1'b0}};
        tail_q[t]  <= {SQ_PTR_W{1'b0}};
        count_q[t] <= {(SQ_IDX_W + 1) {1'b0}};
      end
      last_thread <= 1'b0;
      last_offer  <= 1'b0;
      csb_park    <= 2'b00;
      csb_wait    <= {RETRY_W{1'b0}};
    end else begin
      if (csb_cmt_valid) begin
        last_offer        <= csb_sel;
        csb_park[csb_sel] <= ~csb_cmt_ready;
      end
      if (csb_take) last_thread <= csb_sel;
      if (!csb_pass) csb_wait <= {RETRY_W{1'b0}};
      else if (csb_sel == last_offer) csb_wait <= csb_wait + 1'b1;
      else csb_wait <= {{(RETRY_W - 1) {1'b0}}, 1'b1};

      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (sq_wr_valid && ent_valid[e] && ent_of(sq_wr_thread, sq_wr_idx) == e[SQ_IDX_W:0]) begin
          ent_known[e] <= 1'b1;
          ent_pa[e]    <= sq_wr_pa;
          ent_data[e]  <= sq_wr_data;
        end
      end

      if (late_valid && late_kind == LW_LATE_ATOMIC) begin
        ent_answered[ent_of(late_thread, late_sq_idx)] <= 1'b1;
      end

      if (cmt_take) begin
        ent_committed[cmt_ent] <= 1'b1;
        cmt_q[cmt_st_thread]   <= ptr_inc(cmt_q[cmt_st_thread]);
        if (cmt_barrier) ent_valid[cmt_ent] <= 1'b0;
      end

      if (csb_take) ent_valid[csb_ent] <= 1'b0;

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
        ent_answered[ent_of(disp_st_thread, st_idx)]  <= 1'b0;
      end

      for (t = 0; t < 2; t = t + 1) begin
        if (head_step[t]) head_q[t] <= ptr_inc(head_q[t]);
        if (st_alloc && disp_st_thread == t[0]) tail_q[t] <= ptr_inc(tail_q[t]);
        else tail_q[t] <= ptr_sub(tail_q[t], squash_of[t]);
        count_q[t] <= count_next[t];
      end
    end
  end

endmodule
