// Small block whose port delays count from a register clock pin of its own tree.
module port_ref (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       in_valid,
    input  wire [7:0] in_data,
    output wire       in_ready,
    output wire [7:0] out_sum
);

  wire rst_n_sync;

  lw_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  port_ref_sum u_sum (
      .clk     (clk),
      .rst_n   (rst_n_sync),
      .in_valid(in_valid),
      .in_data (in_data),
      .out_sum (out_sum)
  );

  // Input to output in the same cycle
  assign in_ready = ~in_valid | rst_n_sync;

endmodule

// Unit kept by synthesis, as the units of lw_top are.
module port_ref_sum (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       in_valid,
    input  wire [7:0] in_data,
    output wire [7:0] out_sum
);

  reg [7:0] data_q;
  reg [7:0] sum_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= 8'd0;
      sum_q  <= 8'd0;
    end else if (in_valid) begin
      data_q <= in_data;
      sum_q  <= sum_q + data_q;
    end
  end

  assign out_sum = sum_q;

endmodule
