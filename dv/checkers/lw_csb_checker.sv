module lw_csb_checker #(
    parameter CSB_ENTRIES    = 16,
    parameter CSB_THREAD_MAX = 12,
    parameter CSB_IDX_W      = 4,
    parameter SET_W          = 6,
    parameter LINE_W         = 38
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [       CSB_ENTRIES-1:0] ent_valid_q,
    input logic [       CSB_ENTRIES-1:0] ent_thread_q,
    input logic [       CSB_ENTRIES-1:0] ent_lock_q,
    input logic [       CSB_ENTRIES-1:0] ent_miss_q,
    input logic [CSB_ENTRIES*LINE_W-1:0] ent_line_q,
    input logic [    CSB_ENTRIES*64-1:0] ent_mask_q,
    input logic                          cmt_valid,
    input logic                          cmt_ready,
    input logic                          cmt_hit_any,
    input logic [         CSB_IDX_W-1:0] cmt_idx,
    input logic [                  63:0] cmt_line_mask,
    input logic                          in_result,
    input logic                          in_write,
    input logic                          dr_done,
    input logic                          dr_turn,
    input logic                          cand_thread,
    input logic [                   1:0] pick_found,
    input logic [         CSB_IDX_W-1:0] dr_idx_q,
    input logic                          dr_thread_q,
    input logic [            LINE_W-1:0] dr_line_q,
    input logic                          mnt_rsp_valid,
    input logic                          bg_req,
    input logic                          bg_write,
    input logic [                   7:0] bg_gnt,
    input logic [                   7:0] bg_mask,
    input logic [             SET_W-1:0] bg_set,
    input logic [                   2:0] bg_way,
    input logic                          pin_valid,
    input logic [             SET_W-1:0] pin_set,
    input logic [                   2:0] pin_way,
    input logic                          stw_valid,
    input logic [             SET_W-1:0] stw_set,
    input logic [                   2:0] stw_way,
    input logic                          sm_fill_valid,
    input logic [         CSB_IDX_W-1:0] sm_fill_idx,
    input logic                          ntf_valid,
    input logic [                   1:0] ntf_thread_mask
);

  // STRUCTURAL INVARIANTS
  logic       dup_line;
  logic [5:0] count_t0;
  logic [5:0] count_t1;

  always_comb begin
    dup_line = 1'b0;
    count_t0 = '0;
    count_t1 = '0;
    for (int i = 0; i < CSB_ENTRIES; i++) begin
      if (ent_valid_q[i]) begin
        if (ent_thread_q[i]) count_t1++;
        else count_t0++;
      end
      for (int j = i + 1; j < CSB_ENTRIES; j++) begin
        if (ent_valid_q[i] && ent_valid_q[j] && (ent_thread_q[i] == ent_thread_q[j]) &&
            (ent_line_q[i*LINE_W+:LINE_W] == ent_line_q[j*LINE_W+:LINE_W])) begin
          dup_line = 1'b1;
        end
      end
    end
  end

  a_one_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_line);

  a_thread_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (count_t0 <= CSB_THREAD_MAX) && (count_t1 <= CSB_THREAD_MAX));

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmt_ready);

  a_no_merge_into_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmt_valid && cmt_ready && cmt_hit_any |-> !ent_lock_q[cmt_idx]);

  // PIN ACROSS THE WRITE
  a_pin_covers_bank_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bg_req |-> pin_valid && (pin_set == bg_set) && (pin_way == bg_way));

  a_pin_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pin_valid && $past(
      pin_valid
  ) |-> $stable(
      pin_set
  ) && $stable(
      pin_way
  ));

  a_pin_through_done :
  assert property (@(posedge clk) disable iff (!rst_n) dr_done |-> pin_valid);

  a_stw_under_pin :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stw_valid |-> pin_valid && (stw_set == pin_set) && (stw_way == pin_way));

  a_lookup_answered :
  assert property (@(posedge clk) disable iff (!rst_n) in_result |-> mnt_rsp_valid);

  a_write_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) in_write |-> bg_mask != 8'h00);

  a_fill_for_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sm_fill_valid |-> ent_valid_q[sm_fill_idx] && ent_miss_q[sm_fill_idx]);

  a_notify_other_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ntf_valid |-> ntf_thread_mask == (dr_thread_q ? 2'b01 : 2'b10));

  // DRAIN FAIRNESS
  logic last_turn_q;
  logic last_turn_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_turn_valid_q <= 1'b0;
      last_turn_q       <= 1'b0;
    end else if (dr_turn) begin
      last_turn_valid_q <= 1'b1;
      last_turn_q       <= cand_thread;
    end
  end

  a_drain_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dr_turn && (&pick_found) && last_turn_valid_q |-> cand_thread != last_turn_q);

  // EXACTLY-ONCE WRITE OF COMMITTED BYTES
  logic [63:0] committed_q[CSB_ENTRIES];
  logic [63:0] written_q[CSB_ENTRIES];
  logic [63:0] grant_bytes;

  always_comb begin
    for (int b = 0; b < 8; b++) grant_bytes[8*b+:8] = {8{bg_gnt[b] & bg_mask[b]}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CSB_ENTRIES; i++) begin
        committed_q[i] <= '0;
        written_q[i]   <= '0;
      end
    end else begin
      if (cmt_valid && cmt_ready) begin
        if (cmt_hit_any) begin
          a_merge_before_write :
          assert (written_q[cmt_idx] == 64'h0)
          else $error("CSB entry %0d took a store after its write started", cmt_idx);
          committed_q[cmt_idx] <= committed_q[cmt_idx] | cmt_line_mask;
        end else begin
          committed_q[cmt_idx] <= cmt_line_mask;
          written_q[cmt_idx]   <= '0;
        end
      end

      if (bg_req && bg_write && (|(bg_gnt & bg_mask))) begin
        a_byte_written_once :
        assert ((written_q[dr_idx_q] & committed_q[dr_idx_q] & grant_bytes) == 64'h0)
        else $error("CSB entry %0d wrote a committed byte twice", dr_idx_q);
        a_write_own_line :
        assert (bg_set == dr_line_q[SET_W-1:0])
        else $error("CSB entry %0d wrote the wrong set", dr_idx_q);
        written_q[dr_idx_q] <= written_q[dr_idx_q] | (committed_q[dr_idx_q] & grant_bytes);
      end

      if (dr_done) begin
        a_every_byte_written :
        assert (written_q[dr_idx_q] == committed_q[dr_idx_q])
        else
          $error(
              "CSB entry %0d freed with bytes %h unwritten",
              dr_idx_q,
              committed_q[dr_idx_q] & ~written_q[dr_idx_q]
          );
        a_mask_matches :
        assert (ent_mask_q[dr_idx_q*64+:64] == committed_q[dr_idx_q])
        else $error("CSB entry %0d mask differs from its commits", dr_idx_q);
        committed_q[dr_idx_q] <= '0;
        written_q[dr_idx_q]   <= '0;
      end
    end
  end

  // COVERAGE
  c_store_miss_fill :
  cover property (@(posedge clk) disable iff (!rst_n) sm_fill_valid);
  c_both_threads_ready :
  cover property (@(posedge clk) disable iff (!rst_n) dr_turn && (&pick_found));
  c_commit_waits :
  cover property (@(posedge clk) disable iff (!rst_n) cmt_valid && !cmt_ready && cmt_hit_any);

endmodule

bind lw_csb lw_csb_checker #(
    .CSB_ENTRIES   (CSB_ENTRIES),
    .CSB_THREAD_MAX(CSB_THREAD_MAX),
    .CSB_IDX_W     (CSB_IDX_W),
    .SET_W         (SET_W),
    .LINE_W        (LINE_W)
) u_lw_csb_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ent_valid_q    (ent_valid_q),
    .ent_thread_q   (ent_thread_q),
    .ent_lock_q     (ent_lock_q),
    .ent_miss_q     (ent_miss_q),
    .ent_line_q     (ent_line_q),
    .ent_mask_q     (ent_mask_q),
    .cmt_valid      (cmt_valid),
    .cmt_ready      (cmt_ready),
    .cmt_hit_any    (cmt_hit_any),
    .cmt_idx        (cmt_idx),
    .cmt_line_mask  (cmt_line_mask),
    .in_result      (u_drain.dr_state_q == u_drain.DR_RESULT),
    .in_write       (u_drain.dr_state_q == u_drain.DR_WRITE),
    .dr_done        (u_drain.dr_done),
    .dr_turn        (u_drain.dr_turn),
    .cand_thread    (u_drain.cand_thread),
    .pick_found     (u_drain.pick_found),
    .dr_idx_q       (u_drain.dr_idx_q),
    .dr_thread_q    (u_drain.dr_thread_q),
    .dr_line_q      (u_drain.dr_line_q),
    .mnt_rsp_valid  (mnt_rsp_valid),
    .bg_req         (bg_req),
    .bg_write       (bg_write),
    .bg_gnt         (bg_gnt),
    .bg_mask        (bg_mask),
    .bg_set         (bg_set),
    .bg_way         (bg_way),
    .pin_valid      (pin_valid),
    .pin_set        (pin_set),
    .pin_way        (pin_way),
    .stw_valid      (stw_valid),
    .stw_set        (stw_set),
    .stw_way        (stw_way),
    .sm_fill_valid  (sm_fill_valid),
    .sm_fill_idx    (sm_fill_idx),
    .ntf_valid      (ntf_valid),
    .ntf_thread_mask(ntf_thread_mask)
);
