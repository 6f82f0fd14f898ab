// LR/SC reservations of both threads and the LR hold against probes.
module lw_amo_resv #(
    parameter LINE_W = 38
) (
    input wire clk,
    input wire rst_n,

    // LR AND SC COMPLETION
    input wire              lr_valid,
    input wire              lr_thread,
    input wire [LINE_W-1:0] lr_line,
    input wire              sc_valid,
    input wire              sc_thread,

    // ORDERING NOTIFICATIONS (evict, probe, drain, atomic)
    input wire [         3:0] ntf_valid,
    input wire [4*LINE_W-1:0] ntf_line,
    input wire [         7:0] ntf_thread_mask,

    // PROBE IN PROGRESS
    input wire              prb_busy_valid,
    input wire [LINE_W-1:0] prb_busy_line,

    // STATE
    output wire [         1:0] resv_valid,
    output wire [2*LINE_W-1:0] resv_line,
    output wire [         1:0] hold_valid
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = 7;
  localparam [CNT_W-1:0] HOLD_LAST = LW_AMO_HOLD - 1;

  reg     [      1:0] resv_valid_q;
  reg     [ LINE_W-1:0] resv_line_q [0:1];
  reg     [      1:0] hold_valid_q;
  reg     [ CNT_W-1:0] hold_cnt_q  [0:1];
  reg     [      1:0] clear_now;

  integer             t;
  integer             n;

  // CLEARS FROM NOTIFICATIONS
  always @* begin
    for (t = 0; t < 2; t = t + 1) begin
      clear_now[t] = 1'b0;
      for (n = 0; n < LW_NTF_SOURCES; n = n + 1) begin
        if (ntf_valid[n] && ntf_thread_mask[2*n+t] && (ntf_line[n*LINE_W+:LINE_W] == resv_line_q[t])) begin
          clear_now[t] = 1'b1;
        end
      end
    end
  end

  // RESERVATION AND HOLD
  // A hold is granted or renewed only while no probe works on the line, so a waiting probe sees
  // at most the hold it found. An LR to a line that a probe waits for keeps the old count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_valid_q <= 2'b00;
      hold_valid_q <= 2'b00;
      for (t = 0; t < 2; t = t + 1) begin
        resv_line_q[t] <= {LINE_W{1'b0}};
        hold_cnt_q[t]  <= {CNT_W{1'b0}};
      end
    end else begin
      for (t = 0; t < 2; t = t + 1) begin
        if (hold_valid_q[t]) begin
          hold_cnt_q[t] <= hold_cnt_q[t] - 1'b1;
          if (hold_cnt_q[t] == {CNT_W{1'b0}}) begin
            hold_valid_q[t] <= 1'b0;
          end
        end

        if (clear_now[t]) begin
          resv_valid_q[t] <= 1'b0;
          hold_valid_q[t] <= 1'b0;
        end

        if (lr_valid && (lr_thread == t[0])) begin
          resv_valid_q[t] <= 1'b1;
          resv_line_q[t]  <= lr_line;
          if (!(prb_busy_valid && (prb_busy_line == lr_line))) begin
            hold_valid_q[t] <= 1'b1;
            hold_cnt_q[t]   <= HOLD_LAST;
          end else if (!(hold_valid_q[t] && (resv_line_q[t] == lr_line))) begin
            hold_valid_q[t] <= 1'b0;
          end
        end

        if (sc_valid && (sc_thread == t[0])) begin
          resv_valid_q[t] <= 1'b0;
          hold_valid_q[t] <= 1'b0;
        end
      end
    end
  end

  // Mask with the clears of this cycle. A drain notification arrives the cycle after the
  // write, when its pin has gone, so an SC that decides in that cycle must already see it.
  assign resv_valid = resv_valid_q & ~clear_now;
  assign resv_line  = {resv_line_q[1], resv_line_q[0]};
  assign hold_valid = hold_valid_q & resv_valid_q;

endmodule
