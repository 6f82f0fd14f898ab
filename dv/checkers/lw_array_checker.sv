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
    input logic [        2:0] mnt_req,
    input logic [        2:0] mnt_gnt,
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
  ) && ((mnt_gnt & ~mnt_req) == 3'b000));

  a_mnt_probe_first :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req[0] |-> mnt_gnt[0]);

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
    .bg_req    (bg_req),
    .bg_mask   (bg_mask),
    .bg_gnt    (bg_gnt)
);
