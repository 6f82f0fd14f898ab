// Ordering searches over the load queue: store-load overlap and line notifications.
module lw_lq_search #(
    parameter LQ_ENTRIES = 32,
    parameter LQ_IDX_W   = 5,
    parameter PA_W       = 44,
    parameter LINE_W     = 38
) (
    input wire clk,
    input wire rst_n,

    // ENTRY STATE
    input wire [     2*LQ_ENTRIES-1:0] lq_valid,
    input wire [     4*LQ_ENTRIES-1:0] lq_state,
    input wire [2*LQ_ENTRIES*PA_W-1:0] lq_pa,
    input wire [     4*LQ_ENTRIES-1:0] lq_size,
    input wire [   2*(LQ_IDX_W+1)-1:0] lq_head,

    // LOADS IN S2
    input wire [           1:0] pipe_addr_valid_s2,
    input wire [           1:0] pipe_addr_thread_s2,
    input wire [2*LQ_IDX_W-1:0] pipe_addr_lq_idx_s2,
    input wire [    2*PA_W-1:0] pipe_addr_pa_s2,

    // STORE IN S2
    input wire              st_chk_valid,
    input wire              st_chk_thread,
    input wire [  PA_W-1:0] st_chk_pa,
    input wire [       1:0] st_chk_size,
    input wire [LQ_IDX_W:0] st_chk_lq_snap,

    // NOTIFICATIONS
    input wire [         3:0] ntf_valid,
    input wire [4*LINE_W-1:0] ntf_line,
    input wire [         7:0] ntf_thread_mask,

    output reg [2*LQ_ENTRIES-1:0] flag_set,
    output reg [2*LQ_ENTRIES-1:0] hazard_set,
    output reg [2*LQ_ENTRIES-1:0] hazard_write
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam ENTRIES = 2 * LQ_ENTRIES;
  localparam LQ_ISSUED = 2'd1;
  localparam LQ_FAULT = 2'd2;
  localparam LQ_DONE = 2'd3;

  function [LQ_IDX_W-1:0] age_of;
    input [LQ_IDX_W-1:0] idx;
    input [LQ_IDX_W-1:0] head;
    begin
      if (idx >= head) age_of = idx - head;
      else age_of = idx + LQ_ENTRIES[LQ_IDX_W-1:0] - head;
    end
  endfunction

  function overlap;
    input [PA_W-1:0] pa_a;
    input [1:0] size_a;
    input [PA_W-1:0] pa_b;
    input [1:0] size_b;
    reg [6:0] end_a;
    reg [6:0] end_b;
    begin
      end_a = {1'b0, pa_a[5:0]} + (7'd1 << size_a);
      end_b = {1'b0, pa_b[5:0]} + (7'd1 << size_b);
      overlap = pa_a[PA_W-1:6] == pa_b[PA_W-1:6] && {1'b0, pa_a[5:0]} < end_b && {1'b0, pa_b[5:0]} < end_a;
    end
  endfunction

  // DELAYED NOTIFICATIONS
  reg [         3:0] ntf_valid_q;
  reg [4*LINE_W-1:0] ntf_line_q;
  reg [         7:0] ntf_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ntf_valid_q <= 4'b0000;
      ntf_mask_q  <= 8'b0;
    end else begin
      ntf_valid_q <= ntf_valid;
      ntf_mask_q  <= ntf_thread_mask;
    end
  end

  always @(posedge clk) begin
    ntf_line_q <= ntf_line;
  end

  // EFFECTIVE ADDRESS OF EACH ENTRY
  // A load in S2 writes its entry at the end of the cycle, so its address is taken from
  // the pipe here.
  reg     [ ENTRIES-1:0] in_s2;
  reg     [ ENTRIES-1:0] held;
  reg     [ ENTRIES-1:0] performed;
  reg     [    PA_W-1:0] eff_pa  [0:ENTRIES-1];
  reg     [ ENTRIES-1:0] passed;
  reg     [ ENTRIES-1:0] recorded;
  reg     [ ENTRIES-1:0] unperf;
  reg     [LQ_IDX_W-1:0] age     [0:ENTRIES-1];
  reg     [LQ_IDX_W-1:0] head_idx[        0:1];
  reg     [LQ_IDX_W-1:0] ent_idx [0:ENTRIES-1];

  integer                e;
  integer                p;
  integer                t;
  integer                k;
  integer                n;

  always @* begin
    for (t = 0; t < 2; t = t + 1) begin
      for (k = 0; k < LQ_ENTRIES; k = k + 1) ent_idx[t*LQ_ENTRIES+k] = k[LQ_IDX_W-1:0];
    end
    head_idx[0] = lq_head[0+:LQ_IDX_W];
    head_idx[1] = lq_head[LQ_PTR_W+:LQ_IDX_W];
    for (e = 0; e < ENTRIES; e = e + 1) begin
      in_s2[e]    = 1'b0;
      eff_pa[e]   = lq_pa[e*PA_W+:PA_W];
      for (p = 0; p < 2; p = p + 1) begin
        if (pipe_addr_valid_s2[p] && pipe_addr_thread_s2[p] == (e >= LQ_ENTRIES) &&
            pipe_addr_lq_idx_s2[p*LQ_IDX_W+:LQ_IDX_W] == ent_idx[e]) begin
          in_s2[e]    = 1'b1;
          eff_pa[e]   = pipe_addr_pa_s2[p*PA_W+:PA_W];
        end
      end
      held[e] = lq_state[2*e+:2] == LQ_ISSUED || lq_state[2*e+:2] == LQ_DONE;
      performed[e] = lq_state[2*e+:2] == LQ_DONE || lq_state[2*e+:2] == LQ_FAULT;
      passed[e] = lq_valid[e] && (held[e] || in_s2[e]);
      recorded[e] = lq_valid[e] && held[e] && ~in_s2[e];
      unperf[e] = lq_valid[e] && (~performed[e] || in_s2[e]);
      age[e]    = age_of(ent_idx[e], head_idx[e>=LQ_ENTRIES]);
    end
  end

  // STORE CHECK REGISTER
  // The store's translated address is checked a cycle after its S2, because the DTLB
  // compare and this search do not fit one cycle together. A load that was in S2 with
  // the store has written its entry by then. A load in S2 in the check cycle already
  // sees the store in the SQ, so it is left out.
  reg              chk_valid;
  reg              chk_thread;
  reg [  PA_W-1:0] chk_pa;
  reg [       1:0] chk_size;
  reg [LQ_IDX_W:0] chk_lq_snap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid <= 1'b0;
    end else begin
      chk_valid <= st_chk_valid;
    end
  end

  always @(posedge clk) begin
    chk_thread  <= st_chk_thread;
    chk_pa      <= st_chk_pa;
    chk_size    <= st_chk_size;
    chk_lq_snap <= st_chk_lq_snap;
  end

  // STORE-LOAD OVERLAP
  reg [  LQ_IDX_W-1:0] snap_age;
  reg                  snap_full;
  reg [LQ_ENTRIES-1:0] st_cand;
  reg                  st_hit;
  reg [  LQ_IDX_W-1:0] st_pick;
  reg [  LQ_PTR_W-1:0] st_head;

  always @* begin
    st_head = lq_head[chk_thread*LQ_PTR_W+:LQ_PTR_W];
    snap_full = chk_lq_snap[LQ_IDX_W] != st_head[LQ_IDX_W] &&
                chk_lq_snap[LQ_IDX_W-1:0] == st_head[LQ_IDX_W-1:0];
    snap_age = age_of(chk_lq_snap[LQ_IDX_W-1:0], st_head[LQ_IDX_W-1:0]);
    for (k = 0; k < LQ_ENTRIES; k = k + 1) begin
      st_cand[k] = chk_valid && ~snap_full && recorded[chk_thread*LQ_ENTRIES+k] &&
                   age[chk_thread*LQ_ENTRIES+k] >= snap_age &&
                   overlap(
        lq_pa[(chk_thread*LQ_ENTRIES+k)*PA_W+:PA_W],
        lq_size[2*(chk_thread*LQ_ENTRIES+k)+:2],
        chk_pa,
        chk_size
      );
    end
  end

  // The oldest candidate wins: the lowest slot at or above the head, and otherwise the
  // lowest slot below it.
  reg [LQ_ENTRIES-1:0] st_late;
  reg [LQ_ENTRIES-1:0] st_first;
  reg                  st_seen;

  always @* begin
    for (k = 0; k < LQ_ENTRIES; k = k + 1) begin
      st_late[k] = st_cand[k] && k >= st_head[LQ_IDX_W-1:0];
    end
    st_first = |st_late ? st_late : st_cand;
    st_hit   = |st_cand;
    st_seen  = 1'b0;
    st_pick  = {LQ_IDX_W{1'b0}};
    for (k = 0; k < LQ_ENTRIES; k = k + 1) begin
      if (st_first[k] && ~st_seen) st_pick = k[LQ_IDX_W-1:0];
      st_seen = st_seen || st_first[k];
    end
  end

  // OLDEST UNPERFORMED LOAD
  // Found the same way as the store pick, then turned into an age.
  reg [         1:0] has_unperf;
  reg [LQ_IDX_W-1:0] oldest_unperf[0:1];
  reg [LQ_ENTRIES-1:0] up_all;
  reg [LQ_ENTRIES-1:0] up_late;
  reg [LQ_ENTRIES-1:0] up_first;
  reg                  up_seen;
  reg [  LQ_IDX_W-1:0] up_pick;

  always @* begin
    for (t = 0; t < 2; t = t + 1) begin
      for (k = 0; k < LQ_ENTRIES; k = k + 1) begin
        up_all[k]  = unperf[t*LQ_ENTRIES+k];
        up_late[k] = unperf[t*LQ_ENTRIES+k] && k >= head_idx[t];
      end
      up_first = |up_late ? up_late : up_all;
      up_seen  = 1'b0;
      up_pick  = {LQ_IDX_W{1'b0}};
      for (k = 0; k < LQ_ENTRIES; k = k + 1) begin
        if (up_first[k] && ~up_seen) up_pick = k[LQ_IDX_W-1:0];
        up_seen = up_seen || up_first[k];
      end
      has_unperf[t]    = |up_all;
      oldest_unperf[t] = age_of(up_pick, head_idx[t]);
    end
  end

  // NOTIFICATION MATCH
  // Sources 2 and up are writes by the other thread, 0 and 1 take the line away.
  reg [ENTRIES-1:0] ntf_hit;
  reg [ENTRIES-1:0] ntf_write;

  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      ntf_hit[e]   = 1'b0;
      ntf_write[e] = 1'b0;
      for (n = 0; n < LW_NTF_SOURCES; n = n + 1) begin
        if ((ntf_valid[n] && ntf_thread_mask[2*n+(e>=LQ_ENTRIES)] &&
             ntf_line[n*LINE_W+:LINE_W] == eff_pa[e][PA_W-1:6]) ||
            (ntf_valid_q[n] && ntf_mask_q[2*n+(e>=LQ_ENTRIES)] &&
             ntf_line_q[n*LINE_W+:LINE_W] == eff_pa[e][PA_W-1:6])) begin
          ntf_hit[e] = 1'b1;
          if (n >= 2) ntf_write[e] = 1'b1;
        end
      end
    end
  end

  // FLAGS
  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      hazard_set[e] = passed[e] && ntf_hit[e] && has_unperf[e>=LQ_ENTRIES] &&
                      age[e] > oldest_unperf[e>=LQ_ENTRIES];
      hazard_write[e] = hazard_set[e] && ntf_write[e];
    end
    flag_set = {2 * LQ_ENTRIES{1'b0}};
    if (st_hit)
      flag_set[chk_thread?LQ_ENTRIES[LQ_IDX_W:0]+{1'b0, st_pick} : {1'b0, st_pick}] = 1'b1;
  end

endmodule
