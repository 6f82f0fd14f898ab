// Stride prefetcher with a training table and a request queue per thread.
module lw_pf #(
    parameter LINE_W = 38
) (
    input wire clk,
    input wire rst_n,

    // CONTROL
    input wire [1:0] pf_enable,
    input wire [7:0] pf_degree,

    // TRAINING
    input wire [         1:0] trn_valid,
    input wire [         1:0] trn_thread,
    input wire [2*LINE_W-1:0] trn_line,
    input wire [         1:0] trn_useful,

    // REQUESTS
    output wire              req_valid,
    output wire              req_thread,
    output wire [LINE_W-1:0] req_line,
    input  wire              req_ready,

    // COUNTS
    output wire [3:0] cnt_useful,
    output wire [5:0] cnt_drop
);

  // EVENT REGISTERS
  reg [         1:0] ev_valid_q;
  reg [         1:0] ev_thread_q;
  reg [2*LINE_W-1:0] ev_line_q;
  reg [         1:0] ev_useful_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q  <= 2'b00;
      ev_thread_q <= 2'b00;
      ev_line_q   <= {2 * LINE_W{1'b0}};
      ev_useful_q <= 2'b00;
    end else begin
      ev_valid_q  <= trn_valid;
      ev_thread_q <= trn_thread;
      ev_line_q   <= trn_line;
      ev_useful_q <= trn_useful;
    end
  end

  // THREADS
  wire [       1:0] offer;
  wire [       1:0] take;
  wire [LINE_W-1:0] head_line[0:1];

  genvar t;
  generate
    for (t = 0; t < 2; t = t + 1) begin : g_thread
      wire [1:0] own = ev_valid_q & (t == 0 ? ~ev_thread_q : ev_thread_q);
      wire issue_valid;
      wire [LINE_W-1:0] issue_line;

      lw_pf_table #(
          .LINE_W(LINE_W)
      ) u_table (
          .clk        (clk),
          .rst_n      (rst_n),
          .enable     (pf_enable[t]),
          .degree     (pf_degree[4*t+:4]),
          .ev_valid   (own),
          .ev_line    (ev_line_q),
          .issue_valid(issue_valid),
          .issue_line (issue_line)
      );

      lw_pf_queue #(
          .LINE_W(LINE_W)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .enable    (pf_enable[t]),
          .push_valid(issue_valid),
          .push_line (issue_line),
          .head_valid(offer[t]),
          .head_line (head_line[t]),
          .take      (take[t]),
          .drop_count(cnt_drop[3*t+:3])
      );

      assign cnt_useful[2*t+:2] = {1'b0, own[0] && ev_useful_q[0]} + {1'b0, own[1] && ev_useful_q[1]};
    end
  endgenerate

  // OUTPUT ARBITER
  // With both heads waiting, the thread not taken last goes first.
  reg  last_q;
  wire pick = (&offer) ? !last_q : offer[1];

  assign req_valid  = |offer;
  assign req_thread = pick;
  assign req_line   = head_line[pick];
  assign take       = {2{req_valid && req_ready}} & {pick, !pick};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_q <= 1'b1;
    else if (req_valid && req_ready) last_q <= pick;
  end

endmodule
