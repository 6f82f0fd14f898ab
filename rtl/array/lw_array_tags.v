// Tag and MESI state flops with the pipe, maintenance and victim read ports.
module lw_array_tags #(
    parameter SETS  = 64,
    parameter SET_W = 6,
    parameter TAG_W = 32
) (
    input wire clk,
    input wire rst_n,

    // PIPE READS
    input  wire [          1:0] tag_rd_s1,
    input  wire [  2*SET_W-1:0] tag_set_s1,
    output reg  [2*8*TAG_W-1:0] tag_row_s2,
    output reg  [         31:0] state_row_s2,

    // MAINTENANCE LOOKUP
    input  wire [        3:0] mnt_req,
    input  wire [4*SET_W-1:0] mnt_set,
    input  wire [4*TAG_W-1:0] mnt_tag,
    output wire [        3:0] mnt_gnt,
    output reg  [        3:0] mnt_rsp_valid,
    output wire [        3:0] mnt_rsp_hit,
    output wire [       11:0] mnt_rsp_way,
    output wire [        7:0] mnt_rsp_state,

    // VICTIM READ
    input  wire [  SET_W-1:0] vic_set,
    output reg  [8*TAG_W-1:0] vic_tag_row,
    output wire [       15:0] vic_state_row,

    // WRITES
    input wire               inv_valid,
    input wire [  SET_W-1:0] inv_set,
    input wire [        2:0] inv_way,
    input wire               inst_valid,
    input wire [  SET_W-1:0] inst_set,
    input wire [        2:0] inst_way,
    input wire [  TAG_W-1:0] inst_tag,
    input wire [        1:0] inst_state,
    input wire [        2:0] stw_valid,
    input wire [3*SET_W-1:0] stw_set,
    input wire [        8:0] stw_way,
    input wire [        5:0] stw_state,
    input wire               inst_pf,

    // PREFETCHED MARK
    input  wire [        1:0] pfm_use_valid,
    input  wire [2*SET_W-1:0] pfm_use_set,
    input  wire [        5:0] pfm_use_way,
    output wire [        1:0] pfm_use_first
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MNT_PF = 3;  // prefetch check, after the three write clients

  reg     [    TAG_W-1:0] tag_q        [0:SETS*LW_WAYS-1];
  reg     [2*LW_WAYS-1:0] state_q      [        0:SETS-1];

  wire    [    SET_W-1:0] lk_set;
  wire    [    TAG_W-1:0] lk_tag;
  reg     [2*LW_WAYS-1:0] lk_state;
  reg     [  LW_WAYS-1:0] lk_hit_vec;
  reg                     lk_hit;
  reg     [ LW_WAY_W-1:0] lk_way;
  reg     [  LW_ST_W-1:0] lk_way_state;
  reg     [  LW_WAYS-1:0] rsp_vec_q;
  reg     [2*LW_WAYS-1:0] rsp_row_q;

  integer                 p;
  integer                 w;
  integer                 s;

  // PIPE READS
  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      if (tag_rd_s1[p]) begin
        for (w = 0; w < LW_WAYS; w = w + 1) begin
          tag_row_s2[(p*LW_WAYS+w)*TAG_W+:TAG_W] <= tag_q[tag_set_s1[p*SET_W+:SET_W]*LW_WAYS+w];
        end
        state_row_s2[p*16+:16] <= state_q[tag_set_s1[p*SET_W+:SET_W]];
      end
    end
  end

  // VICTIM READ
  always @(*) begin
    for (w = 0; w < LW_WAYS; w = w + 1) begin
      vic_tag_row[w*TAG_W+:TAG_W] = tag_q[vic_set*LW_WAYS+w];
    end
  end

  assign vic_state_row = state_q[vic_set];

  // MAINTENANCE LOOKUP
  assign mnt_gnt[LW_MNT_PROBE] = mnt_req[LW_MNT_PROBE];
  assign mnt_gnt[LW_MNT_DRAIN] = mnt_req[LW_MNT_DRAIN] & ~mnt_req[LW_MNT_PROBE];
  assign mnt_gnt[LW_MNT_ATOMIC] = mnt_req[LW_MNT_ATOMIC] & ~mnt_req[LW_MNT_PROBE] & ~mnt_req[LW_MNT_DRAIN];
  assign mnt_gnt[MNT_PF] = mnt_req[MNT_PF] & ~mnt_req[LW_MNT_PROBE] & ~mnt_req[LW_MNT_DRAIN] &
                           ~mnt_req[LW_MNT_ATOMIC];
  assign lk_set = mnt_req[LW_MNT_PROBE]  ? mnt_set[0+:SET_W] :
                  mnt_req[LW_MNT_DRAIN]  ? mnt_set[SET_W+:SET_W] :
                  mnt_req[LW_MNT_ATOMIC] ? mnt_set[2*SET_W+:SET_W] : mnt_set[3*SET_W+:SET_W];
  assign lk_tag = mnt_req[LW_MNT_PROBE]  ? mnt_tag[0+:TAG_W] :
                  mnt_req[LW_MNT_DRAIN]  ? mnt_tag[TAG_W+:TAG_W] :
                  mnt_req[LW_MNT_ATOMIC] ? mnt_tag[2*TAG_W+:TAG_W] : mnt_tag[3*TAG_W+:TAG_W];

  // The lookup sees this cycle's writes, so a victim taken now reads as a miss. The
  // install comes late in the cycle, so each way is compared with and without it and
  // the install picks the answer at the end.
  reg [2*LW_WAYS-1:0] lk_base;
  reg [  LW_WAYS-1:0] lk_stw;
  reg [  LW_WAYS-1:0] lk_inst_here;
  reg [  LW_WAYS-1:0] lk_hit_kept;
  reg [  LW_WAYS-1:0] lk_hit_inst;
  reg [   LW_ST_W-1:0] lk_stw_state[0:LW_WAYS-1];

  always @(*) begin
    lk_base = state_q[lk_set];
    if (inv_valid && inv_set == lk_set) begin
      lk_base[2*inv_way+:2] = LW_ST_I;
    end
    for (w = 0; w < LW_WAYS; w = w + 1) begin
      lk_stw[w]       = 1'b0;
      lk_stw_state[w] = LW_ST_I;
      for (p = 0; p < LW_MNT_CLIENTS; p = p + 1) begin
        if (stw_valid[p] && stw_set[p*SET_W+:SET_W] == lk_set &&
            stw_way[3*p+:3] == w[LW_WAY_W-1:0]) begin
          lk_stw[w]       = 1'b1;
          lk_stw_state[w] = stw_state[2*p+:2];
        end
      end
      lk_inst_here[w] = inst_valid && inst_set == lk_set && inst_way == w[LW_WAY_W-1:0];
      lk_hit_kept[w]  = (lk_stw[w] ? lk_stw_state[w] != LW_ST_I : lk_base[2*w+:2] != LW_ST_I) &&
                        (tag_q[lk_set*LW_WAYS+w] == lk_tag);
      lk_hit_inst[w]  = (lk_stw[w] ? lk_stw_state[w] != LW_ST_I : inst_state != LW_ST_I) &&
                        (inst_tag == lk_tag);
    end
  end

  always @(*) begin
    for (w = 0; w < LW_WAYS; w = w + 1) begin
      lk_hit_vec[w] = lk_inst_here[w] ? lk_hit_inst[w] : lk_hit_kept[w];
      lk_state[2*w+:2] = lk_stw[w] ? lk_stw_state[w] : lk_inst_here[w] ? inst_state : lk_base[2*w+:2];
    end
  end

  // The hit vector and the state row are registered, and the way is picked from them in
  // the response cycle, so the pick is off the lookup path.
  always @(*) begin
    lk_hit       = 1'b0;
    lk_way       = {LW_WAY_W{1'b0}};
    lk_way_state = LW_ST_I;
    for (w = LW_WAYS - 1; w >= 0; w = w - 1) begin
      if (rsp_vec_q[w]) begin
        lk_hit       = 1'b1;
        lk_way       = w[LW_WAY_W-1:0];
        lk_way_state = rsp_row_q[2*w+:2];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_rsp_valid <= 4'b0000;
    end else begin
      mnt_rsp_valid <= mnt_gnt;
    end
  end

  always @(posedge clk) begin
    if (|mnt_req) begin
      rsp_vec_q <= lk_hit_vec;
      rsp_row_q <= lk_state;
    end
  end

  assign mnt_rsp_hit   = {4{lk_hit}};
  assign mnt_rsp_way   = {4{lk_way}};
  assign mnt_rsp_state = {4{lk_way_state}};

  // STATE WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SETS; s = s + 1) begin
        state_q[s] <= {LW_WAYS{LW_ST_I}};
      end
    end else begin
      if (inv_valid) begin
        state_q[inv_set][2*inv_way+:2] <= LW_ST_I;
      end
      if (inst_valid) begin
        state_q[inst_set][2*inst_way+:2] <= inst_state;
      end
      for (p = 0; p < LW_MNT_CLIENTS; p = p + 1) begin
        if (stw_valid[p]) begin
          state_q[stw_set[p*SET_W+:SET_W]][2*stw_way[3*p+:3]+:2] <= stw_state[2*p+:2];
        end
      end
    end
  end

  // PREFETCHED MARK
  // Pipe 1 gives way to pipe 0 when both use one way, so a line counts once. An install
  // writes the mark over an invalidation or use of its way in the same cycle, and a state
  // write to I of the way is applied after the install.
  reg     [LW_WAYS-1:0] pfm_q  [0:SETS-1];
  wire                  pfm_same;

  assign pfm_same = pfm_use_valid[0] && pfm_use_set[0+:SET_W] == pfm_use_set[SET_W+:SET_W] &&
                    pfm_use_way[2:0] == pfm_use_way[5:3];
  assign pfm_use_first[0] = pfm_use_valid[0] && pfm_q[pfm_use_set[0+:SET_W]][pfm_use_way[2:0]];
  assign pfm_use_first[1] = pfm_use_valid[1] && !pfm_same &&
                            pfm_q[pfm_use_set[SET_W+:SET_W]][pfm_use_way[5:3]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SETS; s = s + 1) begin
        pfm_q[s] <= {LW_WAYS{1'b0}};
      end
    end else begin
      if (inv_valid) begin
        pfm_q[inv_set][inv_way] <= 1'b0;
      end
      for (p = 0; p < 2; p = p + 1) begin
        if (pfm_use_valid[p]) begin
          pfm_q[pfm_use_set[p*SET_W+:SET_W]][pfm_use_way[3*p+:3]] <= 1'b0;
        end
      end
      if (inst_valid) begin
        pfm_q[inst_set][inst_way] <= inst_pf;
      end
      for (p = 0; p < LW_MNT_CLIENTS; p = p + 1) begin
        if (stw_valid[p] && stw_state[2*p+:2] == LW_ST_I) begin
          pfm_q[stw_set[p*SET_W+:SET_W]][stw_way[3*p+:3]] <= 1'b0;
        end
      end
    end
  end

  // TAG WRITES
  always @(posedge clk) begin
    if (inst_valid) begin
      tag_q[{inst_set, inst_way}] <= inst_tag;
    end
  end

endmodule
