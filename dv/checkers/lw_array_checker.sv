module lw_array_checker #(
    parameter SET_W      = 6,
    parameter BG_CLIENTS = 6,
    parameter REQS       = 2 + BG_CLIENTS
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  16*REQS-1:0] arb_gnt,
    input logic               inv_valid,
    input logic [  SET_W-1:0] inv_set,
    input logic [        2:0] inv_way,
    input logic               inst_valid,
    input logic [  SET_W-1:0] inst_set,
    input logic [        2:0] inst_way,
    input logic [        2:0] stw_valid,
    input logic [3*SET_W-1:0] stw_set,
    input logic [        8:0] stw_way,
    input logic [        3:0] mnt_req,
    input logic [        3:0] mnt_gnt,
    input logic               inst_pf,
    input logic [        5:0] stw_state,
    input logic [        1:0] pfm_use_valid,
    input logic [2*SET_W-1:0] pfm_use_set,
    input logic [        5:0] pfm_use_way,
    input logic [        1:0] pfm_use_first,
    input logic [  BG_CLIENTS-1:0] bg_req,
    input logic [8*BG_CLIENTS-1:0] bg_mask,
    input logic [8*BG_CLIENTS-1:0] bg_gnt
);

  // An aged request waits at most 8 cycles, then at most 10 more while the
  // threads alternate and five others of its own thread go round before it.
  localparam int BG_WAIT_MAX = 18;

  // ONE GRANT PER MACRO
  for (genvar m = 0; m < 16; m++) begin : g_macro
    a_one_gnt :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_gnt[REQS*m+:REQS]))
    else $error("macro %0d granted to more than one requester", m);
  end

  // WRITE PORTS
  logic [            4:0] wr_valid;
  logic [5*(SET_W+3)-1:0] wr_slot;
  logic                   wr_clash;

  assign wr_valid = {stw_valid, inst_valid, inv_valid};
  assign wr_slot = {
    stw_set[2*SET_W+:SET_W],
    stw_way[8:6],
    stw_set[SET_W+:SET_W],
    stw_way[5:3],
    stw_set[0+:SET_W],
    stw_way[2:0],
    inst_set,
    inst_way,
    inv_set,
    inv_way
  };

  always_comb begin
    wr_clash = 1'b0;
    for (int i = 0; i < 5; i++) begin
      for (int j = i + 1; j < 5; j++) begin
        if (wr_valid[i] && wr_valid[j] &&
            wr_slot[i*(SET_W+3)+:SET_W+3] == wr_slot[j*(SET_W+3)+:SET_W+3]) begin
          wr_clash = 1'b1;
        end
      end
    end
  end

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_clash)
  else $error("one way written through two ports in one cycle");

  // MAINTENANCE GRANT
  a_mnt_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      mnt_gnt
  ) && ((mnt_gnt & ~mnt_req) == 4'b0000));

  a_mnt_probe_first :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req[0] |-> mnt_gnt[0]);

  a_mnt_prefetch_last :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_gnt[3] |-> mnt_req == 4'b1000)
  else $error("prefetch lookup granted beside another maintenance request");

  // PREFETCHED MARK
  // The checker keeps its own copy of the marks from the write ports. A first use must
  // name a way whose copy is set, and pipe 1 never repeats pipe 0's first use.
  logic pfm_copy_q[64][8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 64; i++) for (int j = 0; j < 8; j++) pfm_copy_q[i][j] <= 1'b0;
    end else begin
      if (inv_valid) pfm_copy_q[inv_set][inv_way] <= 1'b0;
      for (int p = 0; p < 2; p++)
        if (pfm_use_valid[p]) pfm_copy_q[pfm_use_set[p*SET_W+:SET_W]][pfm_use_way[3*p+:3]] <= 1'b0;
      if (inst_valid) pfm_copy_q[inst_set][inst_way] <= inst_pf;
      for (int c = 0; c < 3; c++)
        if (stw_valid[c] && stw_state[2*c+:2] == 2'b00)
          pfm_copy_q[stw_set[c*SET_W+:SET_W]][stw_way[3*c+:3]] <= 1'b0;
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_pfm
    a_pfm_first_marked :
    assert property (@(posedge clk) disable iff (!rst_n)
        pfm_use_first[p] |-> pfm_use_valid[p] && pfm_copy_q[pfm_use_set[p*SET_W+:SET_W]][pfm_use_way[3*p+:3]])
    else $error("pipe %0d first use of a way whose mark is clear", p);
  end

  a_pfm_first_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pfm_use_first == 2'b11 && pfm_use_set[0+:SET_W] == pfm_use_set[SET_W+:SET_W] &&
        pfm_use_way[2:0] == pfm_use_way[5:3]))
  else $error("both pipes took the first use of one way");

  pfm_first_use : cover property (@(posedge clk) disable iff (!rst_n) |pfm_use_first);

  // BACKGROUND WAIT BOUND
  logic [5:0] bg_wait_q[8*BG_CLIENTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 8 * BG_CLIENTS; i++) bg_wait_q[i] <= '0;
    end else begin
      for (int i = 0; i < 8 * BG_CLIENTS; i++) begin
        if (bg_req[i/8] && bg_mask[i] && !bg_gnt[i]) begin
          bg_wait_q[i] <= (bg_wait_q[i] == 6'h3F) ? bg_wait_q[i] : bg_wait_q[i] + 6'd1;
        end else begin
          bg_wait_q[i] <= '0;
        end
      end
    end
  end

  for (genvar i = 0; i < 8 * BG_CLIENTS; i++) begin : g_bg_wait
    a_bg_wait :
    assert property (@(posedge clk) disable iff (!rst_n) bg_wait_q[i] <= BG_WAIT_MAX)
    else $error("background client %0d waited too long for bank %0d", i / 8, i % 8);
  end

  // COVER POINTS
  // Two clients contend when both ask for one macro in the same cycle. Requesters are pipe 0,
  // pipe 1, then the background clients in their encoding order (refill, drain write, write-back
  // buffer, probe, atomic, drain read).
  logic [REQS-1:0] cov_req [16];
  logic [7:0] cov_pair [8];
  for (genvar b = 0; b < 8; b++) begin : g_cov_bank
    for (genvar h = 0; h < 2; h++) begin : g_cov_half
      assign cov_req[2*b+h] = g_bank[b].g_half[h].req;
    end
  end
  always_comb begin
    for (int i = 0; i < 8; i++) cov_pair[i] = 8'd0;
    for (int m = 0; m < 16; m++)
      for (int i = 0; i < REQS; i++)
        for (int j = i + 1; j < REQS; j++)
          if (cov_req[m][i] && cov_req[m][j]) cov_pair[i][j] = 1'b1;
  end

  bank_pipe0_pipe1 : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[0][1]);
  bank_pipe0_refill : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[0][2]);
  bank_pipe0_drain : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[0][3]);
  bank_pipe0_wbb : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[0][4]);
  bank_pipe0_probe : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[0][5]);
  bank_pipe0_atomic : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[0][6]);
  bank_pipe0_drain_read : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[0][7]);
  bank_pipe1_refill : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[1][2]);
  bank_pipe1_drain : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[1][3]);
  bank_pipe1_wbb : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[1][4]);
  bank_pipe1_probe : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[1][5]);
  bank_pipe1_atomic : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[1][6]);
  bank_pipe1_drain_read : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[1][7]);
  bank_refill_drain : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[2][3]);
  bank_refill_wbb : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[2][4]);
  bank_refill_probe : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[2][5]);
  bank_refill_atomic : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[2][6]);
  bank_refill_drain_read : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[2][7]);
  bank_drain_wbb : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[3][4]);
  bank_drain_probe : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[3][5]);
  bank_drain_atomic : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[3][6]);
  bank_drain_drain_read : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[3][7]);
  bank_wbb_probe : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[4][5]);
  bank_wbb_atomic : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[4][6]);
  bank_wbb_drain_read : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[4][7]);
  bank_probe_atomic : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[5][6]);
  bank_probe_drain_read : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[5][7]);
  bank_atomic_drain_read : cover property (@(posedge clk) disable iff (!rst_n) cov_pair[6][7]);

endmodule

bind lw_array lw_array_checker #(
    .SET_W     (SET_W),
    .BG_CLIENTS(BG_CLIENTS)
) u_array_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_gnt   (arb_gnt),
    .inv_valid (inv_valid),
    .inv_set   (inv_set),
    .inv_way   (inv_way),
    .inst_valid(inst_valid),
    .inst_set  (inst_set),
    .inst_way  (inst_way),
    .stw_valid (stw_valid),
    .stw_set   (stw_set),
    .stw_way   (stw_way),
    .mnt_req   (mnt_req),
    .mnt_gnt   (mnt_gnt),
    .inst_pf   (inst_pf),
    .stw_state (stw_state),
    .pfm_use_valid(pfm_use_valid),
    .pfm_use_set  (pfm_use_set),
    .pfm_use_way  (pfm_use_way),
    .pfm_use_first(pfm_use_first),
    .bg_req    (bg_req),
    .bg_mask   (bg_mask),
    .bg_gnt    (bg_gnt)
);
