// Address of one DTLB lookup: page offset sum and carries in S1, full virtual address in S2.
module lw_dtlb_addr (
    input wire clk,

    // S1
    input  wire [63:0] base_s1,
    input  wire [11:0] offset_s1,    // signed
    output wire        carry_12_s1,  // true carries of the add into VA bits 12, 21 and 30
    output wire        carry_21_s1,
    output wire        carry_30_s1,

    // S2
    output wire [63:0] va_s2
);

  // The shared encodings cover every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OFFSET_W = LW_IMM_W;
  localparam HIGH_W = 64 - OFFSET_W;  // VA bits above the page offset

  // S1 SUMS
  // Only the page offset is added. The upper base bits plus and minus one come from the
  // base alone, so S2 only has to pick one of three.
  wire              negative_s1 = offset_s1[OFFSET_W-1];
  wire [OFFSET_W:0] low_s1 = {1'b0, base_s1[OFFSET_W-1:0]} + {1'b0, offset_s1};
  wire [HIGH_W-1:0] high_up_s1 = base_s1[63:OFFSET_W] ^ below_all(base_s1[63:OFFSET_W]);
  wire [HIGH_W-1:0] high_down_s1 = base_s1[63:OFFSET_W] ^ below_all(~base_s1[63:OFFSET_W]);

  assign carry_12_s1 = low_s1[OFFSET_W];

  // Above bit 11 the offset is all sign bits. A carry out of the page offset therefore
  // reaches bit 21 or 30 only through all-ones base bits, and a negative offset borrows
  // up to there only through all-zero base bits.
  assign carry_21_s1 = negative_s1 ? (carry_12_s1 | (|base_s1[20:12])) :
                                     (carry_12_s1 & (&base_s1[20:12]));
  assign carry_30_s1 = negative_s1 ? (carry_12_s1 | (|base_s1[29:12])) :
                                     (carry_12_s1 & (&base_s1[29:12]));

  // S2 REGISTERS
  reg [  HIGH_W-1:0] base_high_s2;
  reg [  HIGH_W-1:0] high_up_s2;
  reg [  HIGH_W-1:0] high_down_s2;
  reg [OFFSET_W-1:0] low_s2;
  reg                step_up_s2;  // upper VA is the base's plus one
  reg                step_down_s2;  // upper VA is the base's minus one

  always @(posedge clk) begin
    base_high_s2 <= base_s1[63:OFFSET_W];
    high_up_s2   <= high_up_s1;
    high_down_s2 <= high_down_s1;
    low_s2       <= low_s1[OFFSET_W-1:0];
    step_up_s2   <= carry_12_s1 && !negative_s1;
    step_down_s2 <= !carry_12_s1 && negative_s1;
  end

  // S2 ADDRESS
  wire [HIGH_W-1:0] high_s2 = step_up_s2 ? high_up_s2 : step_down_s2 ? high_down_s2 : base_high_s2;

  assign va_s2 = {high_s2, low_s2};

  // PREFIX
  // Bit i is set when every bit below i is set, in log depth. Synthesis built the plain
  // +1 and -1 of the upper bits as ripple chains that missed the S1 input paths.
  function [HIGH_W-1:0] below_all;
    /* verilator lint_off UNUSEDSIGNAL */  // the top bit has nothing above it
    input [HIGH_W-1:0] bits;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [HIGH_W-1:0] prefix;
    integer span;
    integer n;
    begin
      prefix = {bits[HIGH_W-2:0], 1'b1};
      for (span = 1; span < HIGH_W; span = span * 2) begin
        for (n = HIGH_W - 1; n >= span; n = n - 1) prefix[n] = prefix[n] & prefix[n-span];
      end
      below_all = prefix;
    end
  endfunction

endmodule
