// Load queue of both threads: entries, load state, commit, flush and order violation report.
module lw_lq #(
    parameter LQ_ENTRIES = 32,
    parameter LQ_IDX_W   = 5,
    parameter SQ_IDX_W   = 5,
    parameter ROB_W      = 8,
    parameter PA_W       = 44
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION
    input  wire [               1:0] ld_alloc,
    input  wire [               1:0] disp_ld_thread,
    input  wire [       2*ROB_W-1:0] disp_ld_rob,
    input  wire [               3:0] disp_ld_size,
    input  wire [               1:0] disp_ld_signed,
    input  wire [2*(LQ_IDX_W+1)-1:0] ld_pos,
    input  wire [2*(SQ_IDX_W+1)-1:0] ld_sq_snap,
    output wire [               1:0] lq_one_free,
    output wire [               1:0] lq_two_free,
    output wire [2*(LQ_IDX_W+1)-1:0] lq_tail,
    output wire [2*(LQ_IDX_W+1)-1:0] lq_head,

    // PIPE S1 READ
    input  wire [           1:0] pipe_rd_thread_s1,
    input  wire [2*LQ_IDX_W-1:0] pipe_rd_idx_s1,
    output reg  [           1:0] pipe_rd_valid_s1,
    output reg  [   2*ROB_W-1:0] pipe_rd_rob_s1,
    output reg  [           3:0] pipe_rd_size_s1,
    output reg  [           1:0] pipe_rd_signed_s1,

    // PIPE S2 ADDRESS
    input  wire [               1:0] pipe_addr_valid_s2,
    input  wire [               1:0] pipe_addr_thread_s2,
    input  wire [    2*LQ_IDX_W-1:0] pipe_addr_lq_idx_s2,
    input  wire [        2*PA_W-1:0] pipe_addr_pa_s2,
    input  wire [               3:0] pipe_addr_size_s2,
    output reg  [2*(SQ_IDX_W+1)-1:0] fwd_sq_snap_s2,

    // LOAD OUTCOMES
    input wire [           1:0] ld_rsp_valid,
    input wire [           1:0] ld_rsp_thread,
    input wire [2*LQ_IDX_W-1:0] ld_rsp_lq_idx,
    input wire [           3:0] ld_rsp_kind,
    input wire                  late_valid,
    input wire                  late_kind,
    input wire                  late_thread,
    input wire [  LQ_IDX_W-1:0] late_lq_idx,

    // ENTRY STATE FOR THE ORDERING SEARCH
    output reg  [     2*LQ_ENTRIES-1:0] lq_valid,
    output reg  [     4*LQ_ENTRIES-1:0] lq_state,
    output reg  [2*LQ_ENTRIES*PA_W-1:0] lq_pa,
    output reg  [     4*LQ_ENTRIES-1:0] lq_size,
    input  wire [     2*LQ_ENTRIES-1:0] flag_set,
    input  wire [     2*LQ_ENTRIES-1:0] hazard_set,
    input  wire [     2*LQ_ENTRIES-1:0] hazard_write,

    // COMMIT
    input  wire [           1:0] cmt_ld_valid,
    input  wire [           1:0] cmt_ld_thread,
    input  wire [    2*LQ_IDX_W-1:0] cmt_ld_lq_idx,
    input  wire [               1:0] cmt_ld_ready,
    output wire [               1:0] cmt_ld_open,
    output wire [2*(SQ_IDX_W+1)-1:0] cmt_ld_sq_snap,

    // FLUSH
    input wire             flush_valid,
    input wire             flush_thread,
    input wire [ROB_W-1:0] flush_rob,

    // ORDER VIOLATION
    output reg             ordv_valid,
    output reg             ordv_thread,
    output reg [ROB_W-1:0] ordv_rob,

    output wire [2*(LQ_IDX_W+1)-1:0] lq_occ,
    output wire                      lq_misuse
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam ENTRIES = 2 * LQ_ENTRIES;

  // LOAD STATES
  // Address held (ISSUED, DONE) and performed (DONE, FAULT) are one state bit each, so the
  // searches decode them from a single flop. A load that takes an exception records no
  // address, and FAULT keeps the entry's last address out of both searches.
  localparam LQ_ST_W = 2;
  localparam LQ_IDLE = 2'd0;  // not issued, or replayed
  localparam LQ_ISSUED = 2'd1;  // address recorded, value to come
  localparam LQ_FAULT = 2'd2;  // exception, no address
  localparam LQ_DONE = 2'd3;  // performed with a value

  // POINTER ARITHMETIC
  function [LQ_PTR_W-1:0] ptr_add;
    input [LQ_PTR_W-1:0] ptr;
    input [LQ_IDX_W:0] count;
    reg [LQ_IDX_W+1:0] sum;
    begin
      sum = {2'b00, ptr[LQ_IDX_W-1:0]} + {1'b0, count};
      if (sum >= LQ_ENTRIES[LQ_IDX_W+1:0])
        ptr_add = {~ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0] - LQ_ENTRIES[LQ_IDX_W-1:0]};
      else ptr_add = {ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
    end
  endfunction

  function [LQ_PTR_W-1:0] ptr_sub;
    input [LQ_PTR_W-1:0] ptr;
    input [LQ_IDX_W:0] count;
    begin
      // the true result is below LQ_ENTRIES, so the index arithmetic may wrap
      if ({1'b0, ptr[LQ_IDX_W-1:0]} >= count)
        ptr_sub = {ptr[LQ_IDX_W], ptr[LQ_IDX_W-1:0] - count[LQ_IDX_W-1:0]};
      else
        ptr_sub = {
          ~ptr[LQ_IDX_W], ptr[LQ_IDX_W-1:0] + LQ_ENTRIES[LQ_IDX_W-1:0] - count[LQ_IDX_W-1:0]
        };
    end
  endfunction

  function [LQ_IDX_W-1:0] idx_add;
    input [LQ_IDX_W-1:0] idx;
    input [LQ_IDX_W-1:0] count;
    reg [LQ_IDX_W:0] sum;
    begin
      sum = {1'b0, idx} + {1'b0, count};
      if (sum >= LQ_ENTRIES[LQ_IDX_W:0]) idx_add = sum[LQ_IDX_W-1:0] - LQ_ENTRIES[LQ_IDX_W-1:0];
      else idx_add = sum[LQ_IDX_W-1:0];
    end
  endfunction

  function [LQ_IDX_W:0] ent_of;
    input thread;
    input [LQ_IDX_W-1:0] idx;
    begin
      ent_of = thread ? LQ_ENTRIES[LQ_IDX_W:0] + {1'b0, idx} : {1'b0, idx};
    end
  endfunction

  // a at or after b in ROB order
  function rob_ge;
    input [ROB_W-1:0] a;
    input [ROB_W-1:0] b;
    begin
      if (a[ROB_W-1] == b[ROB_W-1]) rob_ge = a[ROB_W-2:0] >= b[ROB_W-2:0];
      else rob_ge = a[ROB_W-2:0] < b[ROB_W-2:0];
    end
  endfunction

  // ENTRY STORAGE
  reg                 ent_valid   [0:ENTRIES-1];
  reg [    ROB_W-1:0] ent_rob     [0:ENTRIES-1];
  reg [LW_SIZE_W-1:0] ent_size    [0:ENTRIES-1];
  reg                 ent_signed  [0:ENTRIES-1];
  reg [ SQ_PTR_W-1:0] ent_sq_snap [0:ENTRIES-1];
  reg [  LQ_ST_W-1:0] ent_state   [0:ENTRIES-1];
  reg [     PA_W-1:0] ent_pa      [0:ENTRIES-1];
  reg                 ent_flag    [0:ENTRIES-1];
  reg                 ent_reported[0:ENTRIES-1];
  reg                 ent_hazard  [0:ENTRIES-1];  // ordering hazard held for the answer
  reg                 ent_wait    [0:ENTRIES-1];  // answered miss, late answer to come

  reg [ LQ_PTR_W-1:0] head_q      [        0:1];
  reg [ LQ_PTR_W-1:0] tail_q      [        0:1];
  reg [   LQ_IDX_W:0] count_q     [        0:1];

  // ENTRY SELECTS
  reg [   LQ_IDX_W:0] alloc_ent   [        0:1];
  reg [   LQ_IDX_W:0] rsp_ent     [        0:1];
  reg [   LQ_IDX_W:0] addr_ent    [        0:1];
  reg [   LQ_IDX_W:0] cmt_ent     [        0:1];
  reg [   LQ_IDX_W:0] late_ent;
  reg [   LQ_IDX_W:0] ordv_ent;
  reg [   LQ_IDX_W:0] alloc_count [        0:1];
  reg [   LQ_IDX_W:0] free_count  [        0:1];
  reg [   LQ_IDX_W:0] count_next  [        0:1];

  // ROOM FLAGS
  assign lq_one_free[0] = count_q[0] < LQ_ENTRIES[LQ_IDX_W:0];
  assign lq_one_free[1] = count_q[1] < LQ_ENTRIES[LQ_IDX_W:0];
  assign lq_two_free[0] = count_q[0] + 1'b1 < LQ_ENTRIES[LQ_IDX_W:0];
  assign lq_two_free[1] = count_q[1] + 1'b1 < LQ_ENTRIES[LQ_IDX_W:0];

  assign lq_tail = {tail_q[1], tail_q[0]};
  assign lq_head = {head_q[1], head_q[0]};
  assign lq_occ  = {count_q[1], count_q[0]};

  integer e;
  integer p;
  integer t;
  integer k;

  // STATE VIEW
  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      lq_valid[e]         = ent_valid[e];
      lq_state[2*e+:2]    = ent_state[e];
      lq_pa[e*PA_W+:PA_W] = ent_pa[e];
      lq_size[2*e+:2]     = ent_size[e];
    end
  end

  // PIPE READS
  reg [LQ_IDX_W-1:0] rd_idx;
  reg [LQ_IDX_W-1:0] addr_idx;

  always @* begin
    for (p = 0; p < 2; p = p + 1) begin
      rd_idx                               = pipe_rd_idx_s1[p*LQ_IDX_W+:LQ_IDX_W];
      pipe_rd_valid_s1[p]                  = ent_valid[ent_of(pipe_rd_thread_s1[p], rd_idx)];
      pipe_rd_rob_s1[p*ROB_W+:ROB_W]       = ent_rob[ent_of(pipe_rd_thread_s1[p], rd_idx)];
      pipe_rd_size_s1[2*p+:2]              = ent_size[ent_of(pipe_rd_thread_s1[p], rd_idx)];
      pipe_rd_signed_s1[p]                 = ent_signed[ent_of(pipe_rd_thread_s1[p], rd_idx)];
      addr_idx                             = pipe_addr_lq_idx_s2[p*LQ_IDX_W+:LQ_IDX_W];
      fwd_sq_snap_s2[p*SQ_PTR_W+:SQ_PTR_W] = ent_sq_snap[ent_of(pipe_addr_thread_s2[p], addr_idx)];
    end
  end

  // COMMIT CHECK
  wire [LQ_IDX_W-1:0] cmt_idx0 = cmt_ld_lq_idx[0+:LQ_IDX_W];
  wire [LQ_IDX_W-1:0] cmt_idx1 = cmt_ld_lq_idx[LQ_IDX_W+:LQ_IDX_W];
  wire cmt_pair = cmt_ld_valid[0] && cmt_ld_thread[0] == cmt_ld_thread[1];
  wire [LQ_IDX_W-1:0] cmt_head0 = head_q[cmt_ld_thread[0]][LQ_IDX_W-1:0];
  wire [LQ_IDX_W-1:0] cmt_head1 = cmt_pair ? idx_add(
      cmt_head0, {{(LQ_IDX_W - 1) {1'b0}}, 1'b1}
  ) : head_q[cmt_ld_thread[1]][LQ_IDX_W-1:0];
  wire cmt_flag0 = ent_flag[ent_of(cmt_ld_thread[0], cmt_idx0)];
  wire cmt_flag1 = ent_flag[ent_of(cmt_ld_thread[1], cmt_idx1)];
  wire cmt_ok0 = cmt_idx0 == cmt_head0 && ent_valid[ent_of(cmt_ld_thread[0], cmt_idx0)];
  wire cmt_ok1 = cmt_idx1 == cmt_head1 && ent_valid[ent_of(
      cmt_ld_thread[1], cmt_idx1
  )] && (~cmt_pair || cmt_ok0);

  // A flagged load is refused so the core flushes it instead. A commit that names the
  // wrong entry is taken and dropped, so it cannot hang the commit port.
  assign cmt_ld_open = {rst_n && ~cmt_flag1, rst_n && ~cmt_flag0};
  assign cmt_ld_sq_snap = {
    ent_sq_snap[ent_of(cmt_ld_thread[1], cmt_idx1)], ent_sq_snap[ent_of(cmt_ld_thread[0], cmt_idx0)]
  };

  wire [1:0] cmt_take = cmt_ld_valid & cmt_ld_ready & {cmt_ok1, cmt_ok0};
  wire [1:0] cmt_bad = cmt_ld_valid & cmt_ld_ready & ~{cmt_ok1, cmt_ok0};
  assign lq_misuse = |cmt_bad;

  // FLUSH SQUASH
  // A load committed in the flush cycle is kept, so the commit wins over a flush that
  // names it. Entries are counted before the commit is known, and the kept commits are
  // taken off the count, so the count does not wait for the commit check.
  reg [ENTRIES-1:0] flush_hit;
  reg [ENTRIES-1:0] squash;
  reg [ LQ_IDX_W:0] flush_count;
  reg [ LQ_IDX_W:0] kept_count;
  reg [ LQ_IDX_W:0] squash_count[0:1];

  always @* begin
    flush_count = {(LQ_IDX_W + 1) {1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      flush_hit[e] = flush_valid && ent_valid[e] && (e >= LQ_ENTRIES) == flush_thread &&
          rob_ge(ent_rob[e], flush_rob);
      squash[e] = flush_hit[e] && ~(cmt_take[0] && cmt_ent[0] == e[LQ_IDX_W:0]) &&
          ~(cmt_take[1] && cmt_ent[1] == e[LQ_IDX_W:0]);
      if (flush_hit[e]) flush_count = flush_count + 1'b1;
    end
    kept_count = {(LQ_IDX_W + 1) {1'b0}};
    for (p = 0; p < 2; p = p + 1) begin
      if (cmt_take[p] && flush_valid && cmt_ld_thread[p] == flush_thread &&
          rob_ge(ent_rob[cmt_ent[p]], flush_rob))
        kept_count = kept_count + 1'b1;
    end
    squash_count[0] = {(LQ_IDX_W + 1) {1'b0}};
    squash_count[1] = {(LQ_IDX_W + 1) {1'b0}};
    squash_count[flush_thread] = flush_count - kept_count;
  end

  // ORDER VIOLATION PICK
  reg [         1:0] pend;
  reg [LQ_IDX_W-1:0] pend_idx    [0:1];
  reg                last_thread;
  reg [LQ_IDX_W-1:0] scan_idx;

  always @* begin
    for (t = 0; t < 2; t = t + 1) begin
      pend[t]     = 1'b0;
      pend_idx[t] = {LQ_IDX_W{1'b0}};
      for (k = LQ_ENTRIES - 1; k >= 0; k = k - 1) begin
        scan_idx = idx_add(head_q[t][LQ_IDX_W-1:0], k[LQ_IDX_W-1:0]);
        if (ent_valid[ent_of(
                t[0], scan_idx
            )] && ent_flag[ent_of(
                t[0], scan_idx
            )] && ~ent_reported[ent_of(
                t[0], scan_idx
            )]) begin
          pend[t]     = 1'b1;
          pend_idx[t] = scan_idx;
        end
      end
    end
    ordv_valid  = |pend;
    ordv_thread = pend[1] && (~pend[0] || ~last_thread);
    ordv_rob    = ent_rob[ent_of(ordv_thread, pend_idx[ordv_thread])];
  end

  // ENTRY UPDATE

  always @* begin
    for (p = 0; p < 2; p = p + 1) begin
      alloc_ent[p] = ent_of(disp_ld_thread[p], ld_pos[p*LQ_PTR_W+:LQ_IDX_W]);
      rsp_ent[p]   = ent_of(ld_rsp_thread[p], ld_rsp_lq_idx[p*LQ_IDX_W+:LQ_IDX_W]);
      addr_ent[p]  = ent_of(pipe_addr_thread_s2[p], pipe_addr_lq_idx_s2[p*LQ_IDX_W+:LQ_IDX_W]);
      cmt_ent[p]   = ent_of(cmt_ld_thread[p], cmt_ld_lq_idx[p*LQ_IDX_W+:LQ_IDX_W]);
    end
    late_ent = ent_of(late_thread, late_lq_idx);
    ordv_ent = ent_of(ordv_thread, pend_idx[ordv_thread]);
    for (t = 0; t < 2; t = t + 1) begin
      alloc_count[t] = {(LQ_IDX_W + 1) {1'b0}};
      free_count[t]  = {(LQ_IDX_W + 1) {1'b0}};
      for (p = 0; p < 2; p = p + 1) begin
        if (ld_alloc[p] && disp_ld_thread[p] == t[0]) alloc_count[t] = alloc_count[t] + 1'b1;
        if (cmt_take[p] && cmt_ld_thread[p] == t[0]) free_count[t] = free_count[t] + 1'b1;
      end
      count_next[t] = count_q[t] + alloc_count[t] - free_count[t] - squash_count[t];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        ent_valid[e]    <= 1'b0;
        ent_state[e]    <= LQ_IDLE;
        ent_flag[e]     <= 1'b0;
        ent_reported[e] <= 1'b0;
        ent_hazard[e]   <= 1'b0;
        ent_wait[e]     <= 1'b0;
      end
      for (t = 0; t < 2; t = t + 1) begin
        head_q[t]  <= {LQ_PTR_W{1'b0}};
        tail_q[t]  <= {LQ_PTR_W{1'b0}};
        count_q[t] <= {(LQ_IDX_W + 1) {1'b0}};
      end
      last_thread <= 1'b0;
    end else begin
      // outcomes from the pipes and the late port
      for (p = 0; p < 2; p = p + 1) begin
        if (ld_rsp_valid[p] && ent_valid[rsp_ent[p]]) begin
          case (ld_rsp_kind[2*p+:2])
            LW_RSP_REPLAY: ent_state[rsp_ent[p]] <= LQ_IDLE;
            LW_RSP_MISS:   ent_state[rsp_ent[p]] <= LQ_ISSUED;
            LW_RSP_EXC:    ent_state[rsp_ent[p]] <= LQ_FAULT;
            default:       ent_state[rsp_ent[p]] <= LQ_DONE;
          endcase
        end
      end
      if (late_valid && late_kind == LW_LATE_LOAD && ent_valid[late_ent])
        ent_state[late_ent] <= LQ_DONE;

      // S2 address record
      for (p = 0; p < 2; p = p + 1) begin
        if (pipe_addr_valid_s2[p] && ent_valid[addr_ent[p]]) begin
          ent_state[addr_ent[p]] <= LQ_ISSUED;
          ent_pa[addr_ent[p]]    <= pipe_addr_pa_s2[p*PA_W+:PA_W];
          ent_size[addr_ent[p]]  <= pipe_addr_size_s2[2*p+:2];
        end
      end

      // ordering flags
      // A hazard on a load without a value waits for the load's answer. Data or a late answer
      // turns it into a report. Replay, miss and exception answers drop it, because such a load
      // read nothing and its next issue or its refill sees the line after the change. While a
      // load waits for its refill, only a write by the other thread counts, into a fill that
      // has installed. The L2 probes no line between its grant and the GrantAck, and the line
      // is not evicted while its fill buffer can still answer.
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (flag_set[e] && ent_valid[e]) ent_flag[e] <= 1'b1;
        if ((ent_wait[e] ? hazard_write[e] : hazard_set[e]) && ent_valid[e]) begin
          if (ent_state[e] == LQ_DONE) ent_flag[e] <= 1'b1;
          else ent_hazard[e] <= 1'b1;
        end
      end
      for (p = 0; p < 2; p = p + 1) begin
        if (ld_rsp_valid[p] && ent_valid[rsp_ent[p]]) begin
          if (ld_rsp_kind[2*p+:2] == LW_RSP_DATA && (ent_hazard[rsp_ent[p]] || hazard_set[rsp_ent[p]]))
            ent_flag[rsp_ent[p]] <= 1'b1;
          ent_hazard[rsp_ent[p]] <= 1'b0;
          ent_wait[rsp_ent[p]]   <= ld_rsp_kind[2*p+:2] == LW_RSP_MISS;
        end
      end
      if (late_valid && late_kind == LW_LATE_LOAD && ent_valid[late_ent]) begin
        if (ent_hazard[late_ent] || hazard_write[late_ent]) ent_flag[late_ent] <= 1'b1;
        ent_hazard[late_ent] <= 1'b0;
        ent_wait[late_ent]   <= 1'b0;
      end
      if (ordv_valid) begin
        ent_reported[ordv_ent] <= 1'b1;
        last_thread            <= ordv_thread;
      end

      // commit and flush
      for (p = 0; p < 2; p = p + 1) begin
        if (cmt_take[p]) begin
          ent_valid[cmt_ent[p]] <= 1'b0;
          ent_flag[cmt_ent[p]]  <= 1'b0;
        end
      end
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (squash[e]) begin
          ent_valid[e] <= 1'b0;
          ent_flag[e]  <= 1'b0;
        end
      end

      // allocation
      for (p = 0; p < 2; p = p + 1) begin
        if (ld_alloc[p]) begin
          ent_valid[alloc_ent[p]]    <= 1'b1;
          ent_rob[alloc_ent[p]]      <= disp_ld_rob[p*ROB_W+:ROB_W];
          ent_size[alloc_ent[p]]     <= disp_ld_size[2*p+:2];
          ent_signed[alloc_ent[p]]   <= disp_ld_signed[p];
          ent_sq_snap[alloc_ent[p]]  <= ld_sq_snap[p*SQ_PTR_W+:SQ_PTR_W];
          ent_state[alloc_ent[p]]    <= LQ_IDLE;
          ent_flag[alloc_ent[p]]     <= 1'b0;
          ent_reported[alloc_ent[p]] <= 1'b0;
          ent_hazard[alloc_ent[p]]   <= 1'b0;
          ent_wait[alloc_ent[p]]     <= 1'b0;
        end
      end

      // pointers and room flags
      for (t = 0; t < 2; t = t + 1) begin
        head_q[t]      <= ptr_add(head_q[t], free_count[t]);
        tail_q[t]      <= ptr_sub(ptr_add(tail_q[t], alloc_count[t]), squash_count[t]);
        count_q[t]     <= count_next[t];
      end
    end
  end

endmodule
