// Stride prefetcher with its lookup, write-back and victim checks and the MSHR request.
module lw_pf_port #(
    parameter SET_W       = 6,
    parameter TAG_W       = 32,
    parameter LINE_W      = 38,
    parameter WBB_ENTRIES = 8
) (
    input wire clk,
    input wire rst_n,

    // CONTROL
    input wire [1:0] pf_enable,
    input wire [7:0] pf_degree,

    // TRAINING
    input wire [         1:0] trn_valid_s3,
    input wire [         1:0] trn_useful_s3,
    input wire [         1:0] trn_thread_s3,
    input wire [2*LINE_W-1:0] trn_line_s3,
    input wire [         1:0] pfm_use_first,
    input wire [         1:0] pfm_use_thread,
    input wire [2*LINE_W-1:0] pfm_use_line,

    // MAINTENANCE LOOKUP
    output wire             mnt_req,
    output wire [SET_W-1:0] mnt_set,
    output wire [TAG_W-1:0] mnt_tag,
    input  wire             mnt_gnt,
    input  wire             mnt_rsp_valid,
    input  wire             mnt_rsp_hit,

    // LINES IN FLIGHT
    input wire [       WBB_ENTRIES-1:0] wbb_valid,
    input wire [WBB_ENTRIES*LINE_W-1:0] wbb_line,
    input wire                          vic_line_valid,
    input wire [            LINE_W-1:0] vic_line,
    input wire                          inst_valid,
    input wire [             SET_W-1:0] inst_set,
    input wire [             TAG_W-1:0] inst_tag,

    // MSHR REQUEST
    output wire              pf_req_valid,
    output wire              pf_req_thread,
    output wire [LINE_W-1:0] pf_req_line,
    input  wire              pf_req_grant,
    input  wire [       1:0] pf_sent,

    // COUNTS
    output wire [1:0] pf_cnt_sent,
    output wire [3:0] pf_cnt_useful,
    output wire [5:0] pf_cnt_drop
);

  integer e;

  // TRAINING EVENTS
  // A first use from the array and an event from the MSHRs never come from one pipe in
  // one cycle, so the first use takes the pipe's slot when it is there.
  wire [         1:0] trn_valid = trn_valid_s3 | pfm_use_first;
  wire [         1:0] trn_useful = pfm_use_first | (trn_valid_s3 & trn_useful_s3);
  wire [         1:0] trn_thread;
  wire [2*LINE_W-1:0] trn_line;

  assign trn_thread[0] = pfm_use_first[0] ? pfm_use_thread[0] : trn_thread_s3[0];
  assign trn_thread[1] = pfm_use_first[1] ? pfm_use_thread[1] : trn_thread_s3[1];
  assign trn_line[0+:LINE_W] = pfm_use_first[0] ? pfm_use_line[0+:LINE_W] : trn_line_s3[0+:LINE_W];
  assign trn_line[LINE_W+:LINE_W] = pfm_use_first[1] ? pfm_use_line[LINE_W+:LINE_W] :
                                                       trn_line_s3[LINE_W+:LINE_W];

  // PREFETCHER
  wire              lk_valid;
  wire              lk_thread;
  wire [LINE_W-1:0] lk_line;
  wire [       5:0] queue_drop;

  lw_pf #(
      .LINE_W(LINE_W)
  ) u_pf (
      .clk       (clk),
      .rst_n     (rst_n),
      .pf_enable (pf_enable),
      .pf_degree (pf_degree),
      .trn_valid (trn_valid),
      .trn_thread(trn_thread),
      .trn_line  (trn_line),
      .trn_useful(trn_useful),
      .req_valid (lk_valid),
      .req_thread(lk_thread),
      .req_line  (lk_line),
      .req_ready (mnt_gnt),
      .cnt_useful(pf_cnt_useful),
      .cnt_drop  (queue_drop)
  );

  // LOOKUP
  assign mnt_req = lk_valid;
  assign mnt_set = lk_line[SET_W-1:0];
  assign mnt_tag = lk_line[LINE_W-1:SET_W];

  reg lk_held;

  always @(*) begin
    lk_held = vic_line_valid && vic_line == lk_line;
    for (e = 0; e < WBB_ENTRIES; e = e + 1) begin
      if (wbb_valid[e] && wbb_line[e*LINE_W+:LINE_W] == lk_line) lk_held = 1'b1;
    end
  end

  reg              rs_valid_q;
  reg              rs_thread_q;
  reg [LINE_W-1:0] rs_line_q;
  reg              rs_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid_q  <= 1'b0;
      rs_thread_q <= 1'b0;
      rs_line_q   <= {LINE_W{1'b0}};
      rs_held_q   <= 1'b0;
    end else begin
      rs_valid_q <= mnt_gnt;
      if (mnt_gnt) begin
        rs_thread_q <= lk_thread;
        rs_line_q   <= lk_line;
        rs_held_q   <= lk_held;
      end
    end
  end

  // RESPONSE
  // An install in the response cycle came after the lookup, so its line is dropped here
  // rather than found in the cache at allocation.
  reg rs_held;

  always @(*) begin
    rs_held = vic_line_valid && vic_line == rs_line_q;
    if (inst_valid && {inst_tag, inst_set} == rs_line_q) rs_held = 1'b1;
    for (e = 0; e < WBB_ENTRIES; e = e + 1) begin
      if (wbb_valid[e] && wbb_line[e*LINE_W+:LINE_W] == rs_line_q) rs_held = 1'b1;
    end
  end

  wire rs_pass = rs_valid_q && mnt_rsp_valid && !mnt_rsp_hit && !rs_held_q && !rs_held &&
                 pf_enable[rs_thread_q];
  wire rs_drop = rs_valid_q && !rs_pass;

  reg              al_valid_q;
  reg              al_thread_q;
  reg [LINE_W-1:0] al_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_valid_q  <= 1'b0;
      al_thread_q <= 1'b0;
      al_line_q   <= {LINE_W{1'b0}};
    end else begin
      al_valid_q <= rs_pass;
      if (rs_pass) begin
        al_thread_q <= rs_thread_q;
        al_line_q   <= rs_line_q;
      end
    end
  end

  // ALLOCATION
  // The write-back and victim check is made again in the allocation cycle. The request
  // itself comes from flops, and only this check and the enable gate it.
  reg al_held;

  always @(*) begin
    al_held = vic_line_valid && vic_line == al_line_q;
    for (e = 0; e < WBB_ENTRIES; e = e + 1) begin
      if (wbb_valid[e] && wbb_line[e*LINE_W+:LINE_W] == al_line_q) al_held = 1'b1;
    end
  end

  assign pf_req_valid  = al_valid_q && !al_held && pf_enable[al_thread_q];
  assign pf_req_thread = al_thread_q;
  assign pf_req_line   = al_line_q;

  wire al_drop = al_valid_q && !(pf_req_valid && pf_req_grant);

  // COUNTS
  // Drops reach the counters one cycle late, to keep the grant and the queue's drop logic
  // off the counter adders.
  wire [1:0] rs_drop_thread = {rs_drop && rs_thread_q, rs_drop && !rs_thread_q};
  wire [1:0] al_drop_thread = {al_drop && al_thread_q, al_drop && !al_thread_q};
  reg  [5:0] drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 6'd0;
    end else begin
      drop_q[2:0] <= queue_drop[2:0] + {2'b00, rs_drop_thread[0]} + {2'b00, al_drop_thread[0]};
      drop_q[5:3] <= queue_drop[5:3] + {2'b00, rs_drop_thread[1]} + {2'b00, al_drop_thread[1]};
    end
  end

  assign pf_cnt_drop = drop_q;
  assign pf_cnt_sent = pf_sent;

endmodule
