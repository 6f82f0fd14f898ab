// Tag and state arrays, data macros and their bank arbiter.
module lw_array #(
    parameter SETS  = 64,
    parameter SET_W = $clog2(SETS),
    parameter TAG_W = 44 - 6 - SET_W,
    parameter BG_CLIENTS = 6
) (
    input wire clk,
    input wire rst_n,

    // PIPE TAG READS
    input  wire [          1:0] tag_rd_s1,
    input  wire [  2*SET_W-1:0] tag_set_s1,
    output wire [2*8*TAG_W-1:0] tag_row_s2,
    output wire [         31:0] state_row_s2,

    // PIPE BANK ACCESS
    input  wire [        1:0] bank_req_s2,
    input  wire [       15:0] bank_mask_s2,
    input  wire [        5:0] bank_way_s2,
    input  wire [2*SET_W-1:0] bank_set_s2,
    input  wire [        1:0] bank_thread_s2,
    output wire [        1:0] bank_gnt_s2,
    output wire [     1023:0] bank_data_s3,

    // MAINTENANCE LOOKUP
    input  wire [        3:0] mnt_req,
    input  wire [4*SET_W-1:0] mnt_set,
    input  wire [4*TAG_W-1:0] mnt_tag,
    output wire [        3:0] mnt_gnt,
    output wire [        3:0] mnt_rsp_valid,
    output wire [        3:0] mnt_rsp_hit,
    output wire [       11:0] mnt_rsp_way,
    output wire [        7:0] mnt_rsp_state,

    // VICTIM READ
    input  wire [  SET_W-1:0] vic_set,
    output wire [8*TAG_W-1:0] vic_tag_row,
    output wire [       15:0] vic_state_row,

    // TAG AND STATE WRITES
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
    output wire [        1:0] pfm_use_first,

    // BACKGROUND BANK TRAFFIC
    input  wire [     BG_CLIENTS-1:0] bg_req,
    input  wire [     BG_CLIENTS-1:0] bg_write,
    input  wire [     BG_CLIENTS-1:0] bg_thread,
    input  wire [   8*BG_CLIENTS-1:0] bg_mask,
    input  wire [BG_CLIENTS*SET_W-1:0] bg_set,
    input  wire [   3*BG_CLIENTS-1:0] bg_way,
    input  wire [ 512*BG_CLIENTS-1:0] bg_wdata,
    output wire [   8*BG_CLIENTS-1:0] bg_gnt,
    output wire [ 512*BG_CLIENTS-1:0] bg_rdata
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MACROS = 2 * LW_BANKS;
  localparam REQS = 2 + BG_CLIENTS;

  wire [  MACROS*REQS-1:0] arb_gnt;
  wire [       MACROS-1:0] pipe0_pick;
  wire [       MACROS-1:0] pipe1_pick;
  wire [       MACROS-1:0] pipe0_first;
  wire [       MACROS-1:0] pipe1_first;
  wire                     pipe_split;
  wire [       MACROS-1:0] revoke;
  wire [         REQS-1:0] arb_thread;
  wire [    MACROS*64-1:0] macro_rdata;
  wire [   2*LW_BANKS-1:0] pipe_miss_gnt;
  reg  [              1:0] pipe_half_s3;
  reg  [   BG_CLIENTS-1:0] bg_half_q;
  integer                  k_half;

  // TAGS AND STATE
  lw_array_tags #(
      .SETS (SETS),
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .tag_rd_s1    (tag_rd_s1),
      .tag_set_s1   (tag_set_s1),
      .tag_row_s2   (tag_row_s2),
      .state_row_s2 (state_row_s2),
      .mnt_req      (mnt_req),
      .mnt_set      (mnt_set),
      .mnt_tag      (mnt_tag),
      .mnt_gnt      (mnt_gnt),
      .mnt_rsp_valid(mnt_rsp_valid),
      .mnt_rsp_hit  (mnt_rsp_hit),
      .mnt_rsp_way  (mnt_rsp_way),
      .mnt_rsp_state(mnt_rsp_state),
      .vic_set      (vic_set),
      .vic_tag_row  (vic_tag_row),
      .vic_state_row(vic_state_row),
      .inv_valid    (inv_valid),
      .inv_set      (inv_set),
      .inv_way      (inv_way),
      .inst_valid   (inst_valid),
      .inst_set     (inst_set),
      .inst_way     (inst_way),
      .inst_tag     (inst_tag),
      .inst_state   (inst_state),
      .stw_valid    (stw_valid),
      .stw_set      (stw_set),
      .stw_way      (stw_way),
      .stw_state    (stw_state),
      .inst_pf      (inst_pf),
      .pfm_use_valid(pfm_use_valid),
      .pfm_use_set  (pfm_use_set),
      .pfm_use_way  (pfm_use_way),
      .pfm_use_first(pfm_use_first)
  );

  assign arb_thread = {bg_thread, bank_thread_s2};

  // DATA MACROS, index is 2*bank + way[2]
  genvar b;
  genvar h;
  genvar c;
  generate
    for (b = 0; b < LW_BANKS; b = b + 1) begin : g_bank
      for (h = 0; h < 2; h = h + 1) begin : g_half
        localparam M = 2 * b + h;

        wire    [ REQS-1:0] req;
        wire    [ REQS-1:0] pick;
        wire    [ REQS-1:0] gnt;
        reg                 bg_we;
        reg     [     63:0] bg_word;
        reg     [      1:0] way_sel;
        reg     [SET_W-1:0] set_sel;
        reg     [      7:0] addr;
        integer             k;

        assign req[0] = bank_req_s2[0] & bank_mask_s2[b] & (bank_way_s2[2] == h);
        assign req[1] = bank_req_s2[1] & bank_mask_s2[8+b] & (bank_way_s2[5] == h);
        for (c = 0; c < BG_CLIENTS; c = c + 1) begin : g_bg
          assign req[2+c] = bg_req[c] & bg_mask[8*c+b] & (bg_way[3*c+2] == h);
        end

        lw_bank_arb #(
            .REQS(REQS)
        ) u_arb (
            .clk   (clk),
            .rst_n (rst_n),
            .req   (req),
            .thread(arb_thread),
            .revoke(revoke[M]),
            .gnt   (pick)
        );

        assign pipe0_pick[M]         = req[1] & pick[0];
        assign pipe1_pick[M]         = req[0] & pick[1];
        assign gnt                   = revoke[M] ? {REQS{1'b0}} : pick;
        assign arb_gnt[M*REQS+:REQS] = gnt;

        // The grant is one-hot, so the background write lanes are ORed.
        always @(*) begin
          bg_we   = 1'b0;
          bg_word = 64'd0;
          way_sel = bank_way_s2[1:0];
          set_sel = bank_set_s2[0+:SET_W];
          if (gnt[1]) begin
            way_sel = bank_way_s2[4:3];
            set_sel = bank_set_s2[SET_W+:SET_W];
          end
          for (k = 0; k < BG_CLIENTS; k = k + 1) begin
            if (gnt[2+k]) begin
              bg_we   = bg_we | bg_write[k];
              bg_word = bg_word | bg_wdata[512*k+64*b+:64];
              way_sel = bg_way[3*k+:2];
              set_sel = bg_set[k*SET_W+:SET_W];
            end
          end
        end

        // With fewer sets the upper address bits stay zero.
        always @(*) begin
          addr            = 8'd0;
          addr[SET_W+1:0] = {way_sel, set_sel};
        end

        lw_sram_1p u_sram (
            .clk  (clk),
            .ce   (|gnt),
            .we   (bg_we),
            .addr (addr),
            .wdata(bg_word),
            .rdata(macro_rdata[64*M+:64])
        );
      end
    end
  endgenerate

  // SPLIT LOAD GRANTS
  // Two loads on the same two macros can each win one of them when the macros'
  // turn state differs. The pipe that lost the lowest shared macro gives back
  // its other shared macros, and those arbiters keep their state, so the turn
  // states agree at the next conflict. Both loads replay this once.
  assign pipe0_first = pipe0_pick & ~(pipe0_pick - 1'b1);
  assign pipe1_first = pipe1_pick & ~(pipe1_pick - 1'b1);
  assign pipe_split = (|pipe0_pick) & (|pipe1_pick);
  assign revoke      = ~pipe_split ? {MACROS{1'b0}} : (pipe1_first < pipe0_first) ? pipe0_pick : pipe1_pick;

  // LOAD GRANTS
  generate
    for (b = 0; b < LW_BANKS; b = b + 1) begin : g_load_gnt
      assign pipe_miss_gnt[b] = bank_mask_s2[b] & ~arb_gnt[(2*b+bank_way_s2[2])*REQS+0];
      assign pipe_miss_gnt[LW_BANKS+b] = bank_mask_s2[8+b] & ~arb_gnt[(2*b+bank_way_s2[5])*REQS+1];
    end
  endgenerate

  assign bank_gnt_s2[0] = bank_req_s2[0] & ~(|pipe_miss_gnt[7:0]);
  assign bank_gnt_s2[1] = bank_req_s2[1] & ~(|pipe_miss_gnt[15:8]);

  // BACKGROUND GRANTS
  generate
    for (c = 0; c < BG_CLIENTS; c = c + 1) begin : g_bg_gnt
      for (b = 0; b < LW_BANKS; b = b + 1) begin : g_bg_bank
        assign bg_gnt[8*c+b] = arb_gnt[(2*b)*REQS+2+c] | arb_gnt[(2*b+1)*REQS+2+c];
      end
    end
  endgenerate

  // READ DATA
  always @(posedge clk) begin
    pipe_half_s3 <= {bank_way_s2[5], bank_way_s2[2]};
    for (k_half = 0; k_half < BG_CLIENTS; k_half = k_half + 1) begin
      bg_half_q[k_half] <= bg_way[3*k_half+2];
    end
  end

  generate
    for (b = 0; b < LW_BANKS; b = b + 1) begin : g_rdata
      assign bank_data_s3[64*b+:64]     = macro_rdata[64*(2*b+pipe_half_s3[0])+:64];
      assign bank_data_s3[512+64*b+:64] = macro_rdata[64*(2*b+pipe_half_s3[1])+:64];
      for (c = 0; c < BG_CLIENTS; c = c + 1) begin : g_bg
        assign bg_rdata[512*c+64*b+:64] = macro_rdata[64*(2*b+bg_half_q[c])+:64];
      end
    end
  endgenerate

endmodule
