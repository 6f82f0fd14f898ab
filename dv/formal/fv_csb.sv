module fv_csb #(
    parameter CSB_ENTRIES = 4,
    parameter CSB_THREAD_MAX = 3,
    parameter CSB_IDX_W = 2,
    parameter PA_W = 8,
    parameter SET_W = 1,
    parameter TAG_W = PA_W - 6 - SET_W,
    parameter LINE_W = PA_W - 6,
    parameter PINS = 4
) (
    input logic clk,
    input logic cmt_valid,
    input logic cmt_thread,
    input logic [PA_W-1:0] cmt_pa,
    input logic [1:0] cmt_size,
    input logic [63:0] cmt_data,
    input logic [1:0] fwd_valid_s2,
    input logic [1:0] fwd_thread_s2,
    input logic [2*PA_W-1:0] fwd_pa_s2,
    input logic [3:0] fwd_size_s2,
    input logic mnt_gnt,
    input logic mnt_rsp_hit,
    input logic [2:0] mnt_rsp_way,
    input logic [1:0] mnt_rsp_state,
    input logic [7:0] bg_wr_gnt,
    input logic [7:0] bg_rd_gnt,
    input logic [511:0] bg_rd_data,
    input logic probe_pin_valid,
    input logic [SET_W-1:0] probe_pin_set,
    input logic [2:0] probe_pin_way,
    input logic inv_valid,
    input logic [SET_W-1:0] inv_set,
    input logic [2:0] inv_way,
    input logic lock_valid,
    input logic [SET_W-1:0] lock_set,
    input logic [2:0] lock_way,
    input logic sm_req_ready,
    input logic sm_fill_valid,
    input logic [CSB_IDX_W-1:0] sm_fill_idx,
    input logic [2:0] sm_fill_way,
    input logic line_chk_busy,
    input logic pick_thread,
    input logic [PA_W-1:0] pick_pa
);

  // RESET
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // OUTPUTS
  logic cmt_ready;
  logic [1:0] thread_busy;
  logic [15:0] fwd_mask_s3;
  logic [127:0] fwd_data_s3;
  logic mnt_req;
  logic [SET_W-1:0] mnt_set;
  logic [TAG_W-1:0] mnt_tag;
  logic stw_valid;
  logic [SET_W-1:0] stw_set;
  logic [2:0] stw_way;
  logic [1:0] stw_state;
  logic bg_wr_req;
  logic bg_wr_thread;
  logic [7:0] bg_wr_mask;
  logic [SET_W-1:0] bg_wr_set;
  logic [2:0] bg_wr_way;
  logic [511:0] bg_wr_data;
  logic bg_rd_req;
  logic bg_rd_thread;
  logic [7:0] bg_rd_mask;
  logic [SET_W-1:0] bg_rd_set;
  logic [2:0] bg_rd_way;
  logic [PINS-1:0] pin_valid;
  logic [PINS*SET_W-1:0] pin_set;
  logic [PINS*3-1:0] pin_way;
  logic ntf_valid;
  logic [LINE_W-1:0] ntf_line;
  logic [1:0] ntf_thread_mask;
  logic sm_req_valid;
  logic sm_req_thread;
  logic [CSB_IDX_W-1:0] sm_req_idx;
  logic [LINE_W-1:0] sm_req_line;
  logic sm_req_upgrade;
  logic [2:0] sm_req_way;
  logic sm_done_valid;
  logic [CSB_IDX_W-1:0] sm_done_idx;
  logic [LINE_W-1:0] line_chk_line;
  logic [2*(CSB_IDX_W+1)-1:0] occ;
  logic mnt_rsp_valid;

  lw_csb #(
      .CSB_ENTRIES   (CSB_ENTRIES),
      .CSB_THREAD_MAX(CSB_THREAD_MAX),
      .CSB_IDX_W     (CSB_IDX_W),
      .PA_W          (PA_W),
      .SET_W         (SET_W),
      .TAG_W         (TAG_W),
      .LINE_W        (LINE_W),
      .PINS          (PINS)
  ) dut (
      .*
  );

  // ARRAY AND MSHR ENVIRONMENT
  // A lookup answers in the cycle after its grant, and a fill goes only to an entry whose
  // store miss was accepted.
  logic [CSB_ENTRIES-1:0] miss_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      mnt_rsp_valid <= 1'b0;
      miss_open <= '0;
    end else begin
      mnt_rsp_valid <= mnt_req && mnt_gnt;
      if (sm_req_valid && sm_req_ready) miss_open[sm_req_idx] <= 1'b1;
      if (sm_fill_valid) miss_open[sm_fill_idx] <= 1'b0;
    end
  end
  always @* begin
    if (sm_fill_valid) assume (miss_open[sm_fill_idx]);
    assume ({1'b0, cmt_pa[5:0]} + (7'd1 << cmt_size) <= 7'd64);
  end

  // ATOMIC LOCK
  // The atomics unit takes a lock only on a way that no drain pin covers, and keeps its set
  // and way until it lets go.
  logic lock_seen;
  logic [SET_W-1:0] lock_set_seen;
  logic [2:0] lock_way_seen;
  logic lock_pinned;
  always @(posedge clk) begin
    lock_seen <= rst_n && lock_valid;
    lock_set_seen <= lock_set;
    lock_way_seen <= lock_way;
  end
  always @* begin
    lock_pinned = 1'b0;
    for (int p = 0; p < PINS; p++)
      if (pin_valid[p] && pin_set[p*SET_W+:SET_W] == lock_set && pin_way[p*3+:3] == lock_way)
        lock_pinned = 1'b1;
    if (lock_valid && !lock_seen) assume (!lock_pinned);
    if (lock_valid && lock_seen) assume (lock_set == lock_set_seen && lock_way == lock_way_seen);
  end

  // GHOST BYTE
  // The picked thread and byte address are fixed from reset on.
  logic g_thread;
  logic [PA_W-1:0] g_pa;
  logic [7:0] g_value;
  always @(posedge clk) begin
    if (!rst_n) begin
      g_thread <= pick_thread;
      g_pa <= pick_pa;
    end
  end

  logic [7:0] cmt_mask;
  logic covers;
  logic [5:0] g_off;
  logic [6:0] rel;
  always @* begin
    g_off = g_pa[5:0];
    rel = {1'b0, g_off} - {1'b0, cmt_pa[5:0]};
    case (cmt_size)
      2'd0: cmt_mask = 8'h01;
      2'd1: cmt_mask = 8'h03;
      2'd2: cmt_mask = 8'h0F;
      default: cmt_mask = 8'hFF;
    endcase
    covers = cmt_thread == g_thread && cmt_pa[PA_W-1:6] == g_pa[PA_W-1:6] &&
             g_off >= cmt_pa[5:0] && rel < 7'd8 && cmt_mask[rel[2:0]];
  end

  // BYTE WRITE ON THE BANK PORT
  wire [2:0] g_bank = g_off[5:3];
  wire [CSB_IDX_W-1:0] wr_idx = dut.u_drain.d5_idx_q;
  wire wr_hit = bg_wr_req && bg_wr_gnt[g_bank] && bg_wr_mask[g_bank] &&
                dut.u_drain.d5_thread_q == g_thread && dut.u_drain.d5_line_q == g_pa[PA_W-1:6] &&
                dut.ent_mask_q[wr_idx*64+g_off];

  // ENTRIES HOLDING THE BYTE
  // A line and thread have at most two entries, so the byte is owed at most two writes. An entry
  // counts until the word that holds the byte has been written.
  logic [1:0] held_count;
  logic open_held;
  logic [7:0] open_value;
  logic closed_held;
  logic [7:0] closed_value;
  logic [CSB_ENTRIES-1:0] holds;
  always @* begin
    held_count = 2'd0;
    open_held = 1'b0;
    open_value = 8'h00;
    closed_held = 1'b0;
    closed_value = 8'h00;
    for (int e = 0; e < CSB_ENTRIES; e++) begin
      holds[e] = dut.ent_valid_q[e] && dut.ent_thread_q[e] == g_thread &&
                 dut.ent_line_q[e*LINE_W+:LINE_W] == g_pa[PA_W-1:6] && dut.ent_mask_q[e*64+g_off];
      // The write stage's entry stays valid until its last word is granted.
      if (holds[e] && !(dut.u_drain.d5_valid_q && dut.u_drain.d5_idx_q == e && !dut.u_drain.d5_pend_q[g_bank]))
        held_count = held_count + 2'd1;
      if (holds[e]) begin
        if (dut.ent_closed_q[e]) begin
          closed_held = 1'b1;
          closed_value = dut.ent_data_q[e*512+g_off*8+:8];
        end else begin
          open_held = 1'b1;
          open_value = dut.ent_data_q[e*512+g_off*8+:8];
        end
      end
    end
  end

  // OWED WRITES
  // A covering commit owes one more write unless it lands in an entry that already holds the
  // byte. Each write of the byte pays one.
  logic [1:0] owed;
  wire cmt_lands_held = dut.cmt_hit_any && holds[dut.cmt_idx];
  always @(posedge clk) begin
    if (!rst_n) owed <= 2'd0;
    else owed <= owed - {1'b0, wr_hit} + {1'b0, cmt_valid && cmt_ready && covers && !cmt_lands_held};
  end

  always @(posedge clk) begin
    if (rst_n && cmt_valid && cmt_ready && covers) g_value <= cmt_data[rel[2:0]*8+:8];
  end

  // WRITTEN EXACTLY ONCE
  always @* begin
    if (rst_n) begin
`ifdef FV_VALUE
      if (wr_hit) assert (bg_wr_data[g_off*8+:8] == dut.ent_data_q[wr_idx*512+g_off*8+:8]);
      if (open_held) assert (open_value == g_value);
      if (closed_held && !open_held) assert (closed_value == g_value);
`else
      if (wr_hit) assert (owed != 2'd0);
      assert (owed == held_count);
`endif
    end
  end

endmodule
