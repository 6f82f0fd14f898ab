module lw_evict_checker #(
    parameter MSHRS          = 16,
    parameter WBB_ENTRIES    = 8,
    parameter WBB_THREAD_MAX = 6,
    parameter WBB_IDX_W      = 3,
    parameter SET_W          = 6,
    parameter PINS           = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            7:0] way_mask_t0,
    input logic [            7:0] way_mask_t1,
    input logic [            3:0] mshr_floor,
    input logic                   vic_req_valid,
    input logic                   vic_req_thread,
    input logic [      SET_W-1:0] vic_req_set,
    input logic                   vic_gnt,
    input logic [            2:0] vic_way,
    input logic [      MSHRS-1:0] rsv_valid,
    input logic [MSHRS*SET_W-1:0] rsv_set,
    input logic [    MSHRS*3-1:0] rsv_way,
    input logic [       PINS-1:0] pin_valid,
    input logic [ PINS*SET_W-1:0] pin_set,
    input logic [     PINS*3-1:0] pin_way,
    input logic                   lock_valid,
    input logic [      SET_W-1:0] lock_set,
    input logic [            2:0] lock_way,
    input logic [           15:0] arr_state_row,
    input logic                   rel_valid,
    input logic                   rel_ready,
    input logic                   rel_beat,
    input logic [  WBB_IDX_W-1:0] rel_source,
    input logic [            1:0] wbb_open,
    input logic [    WBB_IDX_W:0] wbb_cnt_t0,
    input logic [    WBB_IDX_W:0] wbb_cnt_t1,
    input logic [    WBB_IDX_W:0] wbb_free_cnt,
    input logic                   rel_active,
    input logic [WBB_ENTRIES-1:0] rel_cand
);

  // REFERENCE ELIGIBILITY
  logic [7:0] blocked;
  logic [7:0] mask;
  logic [7:0] elig;
  logic       any_invalid;

  always_comb begin
    blocked = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (rsv_valid[m] && rsv_set[m*SET_W+:SET_W] == vic_req_set) blocked[rsv_way[m*3+:3]] = 1'b1;
    end
    for (int p = 0; p < PINS; p++) begin
      if (pin_valid[p] && pin_set[p*SET_W+:SET_W] == vic_req_set) blocked[pin_way[p*3+:3]] = 1'b1;
    end
    if (lock_valid && lock_set == vic_req_set) blocked[lock_way] = 1'b1;
    mask        = vic_req_thread ? way_mask_t1 : way_mask_t0;
    elig        = mask & ~blocked;
    any_invalid = 1'b0;
    for (int w = 0; w < 8; w++) begin
      if (elig[w] && arr_state_row[w*2+:2] == 2'd0) any_invalid = 1'b1;
    end
  end

  // VICTIM CHOICE
  a_gnt_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) vic_gnt |-> vic_req_valid);
  a_vic_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n) vic_gnt |-> mask[vic_way]);
  a_vic_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) vic_gnt |-> !blocked[vic_way]);
  a_vic_invalid_first :
  assert property (@(posedge clk) disable iff (!rst_n) vic_gnt && any_invalid |-> arr_state_row[vic_way*2+:2] == 2'd0);

  // WRITE-BACK BUFFER SHARE
  logic [WBB_IDX_W:0] floor_eff;
  logic [WBB_IDX_W:0] owed_t0;
  logic [WBB_IDX_W:0] owed_t1;
  logic               floor_moved;

  assign floor_eff = (mshr_floor > WBB_ENTRIES / 2) ? (WBB_ENTRIES / 2) : mshr_floor;
  assign owed_t0   = (wbb_cnt_t0 < floor_eff) ? floor_eff - wbb_cnt_t0 : '0;
  assign owed_t1   = (wbb_cnt_t1 < floor_eff) ? floor_eff - wbb_cnt_t1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) floor_moved <= 1'b0;
    else if ($changed(mshr_floor)) floor_moved <= 1'b1;
  end

  a_wbb_cap_t0 :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_cnt_t0 <= WBB_THREAD_MAX);
  a_wbb_cap_t1 :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_cnt_t1 <= WBB_THREAD_MAX);
  a_wbb_floor_t0 :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_cnt_t0 < floor_eff && wbb_free_cnt != 0 |-> wbb_open[0]);
  a_wbb_floor_t1 :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_cnt_t1 < floor_eff && wbb_free_cnt != 0 |-> wbb_open[1]);

  // Entries held are never taken back, so the reserve holds only while the floor is unchanged.
  a_wbb_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) !floor_moved |-> wbb_free_cnt >= owed_t0 + owed_t1);

  // RELEASE BEATS
  a_rel_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && rel_ready && !rel_beat |=> rel_valid && rel_beat && $stable(
      rel_source
  ));
  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready && rel_beat |=> rel_valid && $stable(
      {rel_beat, rel_source}
  ));

  // RELEASE START
  // A ready entry starts its ReleaseData in the next cycle whenever the sender is idle.
  a_release_starts :
  assert property (@(posedge clk) disable iff (!rst_n) !rel_active && (|rel_cand) |=> rel_active);

  // COVER POINTS
  // A way counts as skipped when the thread's mask allows it and a pin, the atomic lock or an
  // MSHR reservation takes it out of the choice.
  logic [7:0] cov_mask;
  logic [7:0] cov_pinned;
  logic [7:0] cov_locked;
  logic [7:0] cov_reserved;
  always_comb begin
    cov_mask = vic_req_thread ? way_mask_t1 : way_mask_t0;
    cov_pinned = 8'd0;
    cov_reserved = 8'd0;
    for (int p = 0; p < PINS; p++)
      if (pin_valid[p] && pin_set[p*SET_W+:SET_W] == vic_req_set) cov_pinned[pin_way[p*3+:3]] = 1'b1;
    cov_locked = (lock_valid && lock_set == vic_req_set) ? 8'd1 << lock_way : 8'd0;
    for (int m = 0; m < MSHRS; m++)
      if (rsv_valid[m] && rsv_set[m*SET_W+:SET_W] == vic_req_set) cov_reserved[rsv_way[m*3+:3]] = 1'b1;
  end

  victim_mask_ff : cover property (@(posedge clk) disable iff (!rst_n) vic_gnt && cov_mask == 8'hFF);
  victim_mask_f0 : cover property (@(posedge clk) disable iff (!rst_n) vic_gnt && cov_mask == 8'hF0);
  victim_mask_0f : cover property (@(posedge clk) disable iff (!rst_n) vic_gnt && cov_mask == 8'h0F);
  victim_mask_3c : cover property (@(posedge clk) disable iff (!rst_n) vic_gnt && cov_mask == 8'h3C);
  victim_mask_c3 : cover property (@(posedge clk) disable iff (!rst_n) vic_gnt && cov_mask == 8'hC3);
  victim_skips_pinned :
  cover property (@(posedge clk) disable iff (!rst_n) vic_gnt && (cov_mask & cov_pinned) != 8'd0);
  victim_skips_locked :
  cover property (@(posedge clk) disable iff (!rst_n) vic_gnt && (cov_mask & cov_locked) != 8'd0);
  victim_skips_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) vic_gnt && (cov_mask & cov_reserved) != 8'd0);
  victim_wbb_full_t0 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  vic_req_valid && !vic_req_thread && lw_evict.evict_dirty && !wbb_open[0] &&
                  lw_evict.evict_elig != 8'd0);
  victim_wbb_full_t1 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  vic_req_valid && vic_req_thread && lw_evict.evict_dirty && !wbb_open[1] &&
                  lw_evict.evict_elig != 8'd0);
  wbb_all_valid : cover property (@(posedge clk) disable iff (!rst_n) &lw_evict.wbb_valid);

endmodule

bind lw_evict lw_evict_checker #(
    .MSHRS         (MSHRS),
    .WBB_ENTRIES   (WBB_ENTRIES),
    .WBB_THREAD_MAX(WBB_THREAD_MAX),
    .WBB_IDX_W     (WBB_IDX_W),
    .SET_W         (SET_W),
    .PINS          (PINS)
) u_evict_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .way_mask_t0   (way_mask_t0),
    .way_mask_t1   (way_mask_t1),
    .mshr_floor    (mshr_floor),
    .vic_req_valid (vic_req_valid),
    .vic_req_thread(vic_req_thread),
    .vic_req_set   (vic_req_set),
    .vic_gnt       (vic_gnt),
    .vic_way       (vic_way),
    .rsv_valid     (rsv_valid),
    .rsv_set       (rsv_set),
    .rsv_way       (rsv_way),
    .pin_valid     (pin_valid),
    .pin_set       (pin_set),
    .pin_way       (pin_way),
    .lock_valid    (lock_valid),
    .lock_set      (lock_set),
    .lock_way      (lock_way),
    .arr_state_row (arr_state_row),
    .rel_valid     (rel_valid),
    .rel_ready     (rel_ready),
    .rel_beat      (rel_beat),
    .rel_source    (rel_source),
    .wbb_open      (evict_wbb_open),
    .wbb_cnt_t0    (u_wbb.wbb_cnt_t0),
    .wbb_cnt_t1    (u_wbb.wbb_cnt_t1),
    .wbb_free_cnt  (u_wbb.wbb_free_cnt),
    .rel_active    (u_wbb.rel_active_q),
    .rel_cand      (u_wbb.rel_cand)
);
