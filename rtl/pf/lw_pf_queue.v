// Prefetch request FIFO of one thread, with the wait limit and the drop count.
module lw_pf_queue #(
    parameter LINE_W = 38
) (
    input wire clk,
    input wire rst_n,
    input wire enable,

    // ISSUE
    input wire              push_valid,
    input wire [LINE_W-1:0] push_line,

    // HEAD
    output wire              head_valid,
    output wire [LINE_W-1:0] head_line,
    input  wire              take,

    output wire [2:0] drop_count
);

  // Only the prefetcher sizes are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = LW_PF_QUEUE;
  localparam AGE_W = $clog2(LW_PF_WAIT);
  localparam WAIT_LAST = LW_PF_WAIT - 1;
  localparam [AGE_W-1:0] AGE_LAST = WAIT_LAST[AGE_W-1:0];

  integer k;

  // SLOTS
  // Slot 0 is the head. Requests fill from slot 0 up and move down one slot when the head
  // leaves.
  reg  [ DEPTH-1:0] full_q;
  reg  [LINE_W-1:0] line_q [0:DEPTH-1];
  reg  [ AGE_W-1:0] age_q  [0:DEPTH-1];  // cycles waited before this one

  // HEAD
  wire              offer = enable && full_q[0];
  wire              taken = offer && take;
  wire              expire = offer && !take && (age_q[0] == AGE_LAST);
  wire              pop = taken || expire;

  // The fill at the start of the cycle decides the drop, even when the head leaves.
  wire              push = enable && push_valid && !full_q[DEPTH-1];
  wire              push_drop = enable && push_valid && full_q[DEPTH-1];

  assign head_valid = offer;
  assign head_line  = line_q[0];

  // DROPS
  reg [2:0] held;

  always @* begin
    held = 3'd0;
    for (k = 0; k < DEPTH; k = k + 1) held = held + {2'b00, full_q[k]};
  end

  assign drop_count = enable ? {2'b00, expire} + {2'b00, push_drop} : held;

  // NEXT SLOTS
  reg  [ DEPTH-1:0] stay_full;
  reg  [LINE_W-1:0] stay_line[0:DEPTH-1];
  reg  [ AGE_W-1:0] stay_age [0:DEPTH-1];
  reg  [ DEPTH-1:0] full_n;
  reg  [LINE_W-1:0] line_n   [0:DEPTH-1];
  reg  [ AGE_W-1:0] age_n    [0:DEPTH-1];
  wire [ DEPTH-1:0] fill = {DEPTH{push}} & ~stay_full & {stay_full[DEPTH-2:0], 1'b1};

  always @* begin
    for (k = 0; k < DEPTH - 1; k = k + 1) begin
      stay_full[k] = pop ? full_q[k+1] : full_q[k];
      stay_line[k] = pop ? line_q[k+1] : line_q[k];
      stay_age[k]  = pop ? age_q[k+1] : age_q[k];
    end
    stay_full[DEPTH-1] = full_q[DEPTH-1] && !pop;
    stay_line[DEPTH-1] = line_q[DEPTH-1];
    stay_age[DEPTH-1]  = age_q[DEPTH-1];
  end

  always @* begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      full_n[k] = enable && (stay_full[k] || fill[k]);
      line_n[k] = fill[k] ? push_line : stay_line[k];
      age_n[k]  = fill[k] ? {AGE_W{1'b0}} : stay_age[k] + {{(AGE_W - 1) {1'b0}}, stay_full[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= {DEPTH{1'b0}};
      for (k = 0; k < DEPTH; k = k + 1) begin
        line_q[k] <= {LINE_W{1'b0}};
        age_q[k]  <= {AGE_W{1'b0}};
      end
    end else begin
      full_q <= full_n;
      for (k = 0; k < DEPTH; k = k + 1) begin
        line_q[k] <= line_n[k];
        age_q[k]  <= age_n[k];
      end
    end
  end

endmodule
