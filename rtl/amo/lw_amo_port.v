// Store-miss and late ports of the MSHR file shared between the drain and the atomics unit.
module lw_amo_port #(
    parameter CSB_IDX_W = 4,
    parameter SQ_IDX_W  = 5,
    parameter LQ_IDX_W  = 5,
    parameter ROB_W     = 8,
    parameter LINE_W    = 38
) (
    // STORE MISS FROM THE DRAIN
    input  wire                 csb_req_valid,
    input  wire                 csb_req_thread,
    input  wire [CSB_IDX_W-1:0] csb_req_idx,
    input  wire [   LINE_W-1:0] csb_req_line,
    input  wire                 csb_req_upgrade,
    input  wire [          2:0] csb_req_way,
    output wire                 csb_req_ready,
    output wire                 csb_fill_valid,
    output wire [CSB_IDX_W-1:0] csb_fill_idx,
    output wire [          2:0] csb_fill_way,
    input  wire                 csb_done_valid,
    input  wire [CSB_IDX_W-1:0] csb_done_idx,

    // STORE MISS FROM THE ATOMICS UNIT
    input  wire              amo_req_valid,
    input  wire              amo_req_thread,
    input  wire [LINE_W-1:0] amo_req_line,
    input  wire              amo_req_upgrade,
    input  wire [       2:0] amo_req_way,
    output wire              amo_req_ready,
    output wire              amo_fill_valid,
    output wire [       2:0] amo_fill_way,
    input  wire              amo_done_valid,
    output wire              amo_done_ready,

    // MSHR FILE STORE-MISS PORT, TARGET INDEX TOP BIT SET FOR THE ATOMIC
    output wire               sm_req_valid,
    output wire               sm_req_thread,
    output wire [CSB_IDX_W:0] sm_req_idx,
    output wire [ LINE_W-1:0] sm_req_line,
    output wire               sm_req_upgrade,
    output wire [        2:0] sm_req_way,
    input  wire               sm_req_ready,
    input  wire               sm_fill_valid,
    input  wire [CSB_IDX_W:0] sm_fill_idx,
    input  wire [        2:0] sm_fill_way,
    output wire               sm_done_valid,
    output wire [CSB_IDX_W:0] sm_done_idx,

    // LATE ANSWERS
    input  wire                mshr_late_valid,
    input  wire                mshr_late_kind,
    input  wire                mshr_late_thread,
    input  wire [   ROB_W-1:0] mshr_late_rob,
    input  wire [LQ_IDX_W-1:0] mshr_late_lq_idx,
    input  wire [SQ_IDX_W-1:0] mshr_late_sq_idx,
    input  wire [        63:0] mshr_late_data,
    input  wire                amo_late_valid,
    input  wire                amo_late_thread,
    input  wire [   ROB_W-1:0] amo_late_rob,
    input  wire [SQ_IDX_W-1:0] amo_late_sq_idx,
    input  wire [        63:0] amo_late_data,
    output wire                late_valid,
    output wire                late_kind,
    output wire                late_thread,
    output wire [   ROB_W-1:0] late_rob,
    output wire [LQ_IDX_W-1:0] late_lq_idx,
    output wire [SQ_IDX_W-1:0] late_sq_idx,
    output wire [        63:0] late_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REQUEST, DRAIN FIRST
  // The drain offers a request for one cycle only, so the atomic, which keeps asking, gets the
  // port within a few cycles.
  assign sm_req_valid   = csb_req_valid || amo_req_valid;
  assign sm_req_thread  = csb_req_valid ? csb_req_thread : amo_req_thread;
  assign sm_req_idx     = csb_req_valid ? {1'b0, csb_req_idx} : {1'b1, {CSB_IDX_W{1'b0}}};
  assign sm_req_line    = csb_req_valid ? csb_req_line : amo_req_line;
  assign sm_req_upgrade = csb_req_valid ? csb_req_upgrade : amo_req_upgrade;
  assign sm_req_way     = csb_req_valid ? csb_req_way : amo_req_way;
  assign csb_req_ready  = sm_req_ready && csb_req_valid;
  assign amo_req_ready  = sm_req_ready && !csb_req_valid;

  // FILL
  assign csb_fill_valid = sm_fill_valid && !sm_fill_idx[CSB_IDX_W];
  assign csb_fill_idx   = sm_fill_idx[CSB_IDX_W-1:0];
  assign csb_fill_way   = sm_fill_way;
  assign amo_fill_valid = sm_fill_valid && sm_fill_idx[CSB_IDX_W];
  assign amo_fill_way   = sm_fill_way;

  // DONE, DRAIN FIRST
  assign sm_done_valid  = csb_done_valid || amo_done_valid;
  assign sm_done_idx    = csb_done_valid ? {1'b0, csb_done_idx} : {1'b1, {CSB_IDX_W{1'b0}}};
  assign amo_done_ready = !csb_done_valid;

  // LATE PORT
  // The MSHR file holds back its answers in the cycle before an atomic answer, so the two never
  // meet.
  assign late_valid     = mshr_late_valid || amo_late_valid;
  assign late_kind      = amo_late_valid ? LW_LATE_ATOMIC : mshr_late_kind;
  assign late_thread    = amo_late_valid ? amo_late_thread : mshr_late_thread;
  assign late_rob       = amo_late_valid ? amo_late_rob : mshr_late_rob;
  assign late_lq_idx    = amo_late_valid ? {LQ_IDX_W{1'b0}} : mshr_late_lq_idx;
  assign late_sq_idx    = amo_late_valid ? amo_late_sq_idx : mshr_late_sq_idx;
  assign late_data      = amo_late_valid ? amo_late_data : mshr_late_data;

endmodule
