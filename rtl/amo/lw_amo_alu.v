// AMO and SC arithmetic on one 8-byte word of the line.
module lw_amo_alu (
    input  wire [ 3:0] func,
    input  wire        store,     // SC: the word takes the source data
    input  wire        word,      // W size, D otherwise
    input  wire        upper,     // W in bytes 4 to 7 of the word
    input  wire [63:0] old_word,
    input  wire [63:0] src,
    output reg  [63:0] new_word,
    output wire [63:0] result
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // OPERANDS AT THE OPERATION SIZE
  wire [31:0] old_half = upper ? old_word[63:32] : old_word[31:0];
  wire [63:0] a_signed = word ? {{32{old_half[31]}}, old_half} : old_word;
  wire [63:0] a_unsigned = word ? {32'd0, old_half} : old_word;
  wire [63:0] b_signed = word ? {{32{src[31]}}, src[31:0]} : src;
  wire [63:0] b_unsigned = word ? {32'd0, src[31:0]} : src;

  wire less_signed = $signed(a_signed) < $signed(b_signed);
  wire less_unsigned = a_unsigned < b_unsigned;

  // OPERATION
  reg [63:0] value;

  always @* begin
    case (func)
      LW_AMO_SWAP: value = b_signed;
      LW_AMO_ADD:  value = a_signed + b_signed;
      LW_AMO_XOR:  value = a_signed ^ b_signed;
      LW_AMO_AND:  value = a_signed & b_signed;
      LW_AMO_OR:   value = a_signed | b_signed;
      LW_AMO_MIN:  value = less_signed ? a_signed : b_signed;
      LW_AMO_MAX:  value = less_signed ? b_signed : a_signed;
      LW_AMO_MINU: value = less_unsigned ? a_signed : b_signed;
      LW_AMO_MAXU: value = less_unsigned ? b_signed : a_signed;
      default:     value = b_signed;
    endcase
    if (store) begin
      value = b_signed;
    end
  end

  // WORD WRITTEN BACK
  always @* begin
    new_word = value;
    if (word) begin
      new_word = upper ? {value[31:0], old_word[31:0]} : {old_word[63:32], value[31:0]};
    end
  end

  assign result = a_signed;

endmodule
