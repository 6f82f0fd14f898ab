// Counts read by the top-level tests.
package lw_csb_counts;
  int unsigned cross_drops[2];  // entries dropped in D1 for the other thread's entry, by thread
endpackage

module lw_csb_checker #(
    parameter CSB_ENTRIES    = 16,
    parameter CSB_THREAD_MAX = 12,
    parameter CSB_IDX_W      = 4,
    parameter SET_W          = 6,
    parameter LINE_W         = 38,
    parameter PINS           = 4,
    parameter HOLD_W         = 3,
    parameter OPEN_HOLD      = 4,
    parameter HOT_BOUND      = 48,
    parameter STATE_W        = 256
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [          CSB_ENTRIES-1:0] ent_valid_q,
    input logic [          CSB_ENTRIES-1:0] ent_thread_q,
    input logic [          CSB_ENTRIES-1:0] ent_lock_q,
    input logic [          CSB_ENTRIES-1:0] ent_closed_q,
    input logic [          CSB_ENTRIES-1:0] ent_wait_q,
    input logic [CSB_ENTRIES*CSB_IDX_W-1:0] ent_pred_q,
    input logic [          CSB_ENTRIES-1:0] ent_miss_q,
    input logic [   CSB_ENTRIES*LINE_W-1:0] ent_line_q,
    input logic [       CSB_ENTRIES*64-1:0] ent_mask_q,
    input logic [          CSB_ENTRIES-1:0] ent_fill_ready,
    input logic [          CSB_ENTRIES-1:0] ent_hold_ready,
    input logic [          CSB_ENTRIES-1:0] take_vec,
    input logic [          CSB_ENTRIES-1:0] close_vec,
    input logic [          CSB_ENTRIES-1:0] free_vec,
    input logic                             cmt_valid,
    input logic                             cmt_ready,
    input logic                             cmt_thread,
    input logic                             cmt_hit_any,
    input logic [            CSB_IDX_W-1:0] cmt_idx,
    input logic [                     63:0] cmt_line_mask,
    input logic                             d0_take,
    input logic                             fill_any,
    input logic                             hold_any,
    input logic                             cand_thread,
    input logic [                      1:0] pick_found,
    input logic                             d2_valid,
    input logic                             d2_fill,
    input logic                             d2_take,
    input logic [                      2:0] d2_way,
    input logic [                SET_W-1:0] d2_set,
    input logic [                      4:0] stage_valid,  // D2, D3, D4, D5, miss
    input logic [               5*LINE_W-1:0] stage_line,
    input logic                             d5_valid,
    input logic [            CSB_IDX_W-1:0] d5_idx,
    input logic                             d5_thread,
    input logic [                      7:0] d5_pend,
    input logic                             mnt_rsp_valid,
    input logic                             bg_wr_req,
    input logic [                      7:0] bg_wr_gnt,
    input logic [                      7:0] bg_wr_mask,
    input logic [                SET_W-1:0] bg_wr_set,
    input logic [                      2:0] bg_wr_way,
    input logic                             bg_rd_req,
    input logic [                      7:0] bg_rd_gnt,
    input logic [                SET_W-1:0] bg_rd_set,
    input logic [                      2:0] bg_rd_way,
    input logic [                 PINS-1:0] pin_valid,
    input logic [           PINS*SET_W-1:0] pin_set,
    input logic [               PINS*3-1:0] pin_way,
    input logic                             stw_valid,
    input logic [                SET_W-1:0] stw_set,
    input logic [                      2:0] stw_way,
    input logic                             inv_valid,
    input logic [                SET_W-1:0] inv_set,
    input logic [                      2:0] inv_way,
    input logic                             lock_valid,
    input logic [                SET_W-1:0] lock_set,
    input logic [                      2:0] lock_way,
    input logic                             sm_fill_valid,
    input logic [            CSB_IDX_W-1:0] sm_fill_idx,
    input logic                             ntf_valid,
    input logic [                      1:0] ntf_thread_mask,
    input logic [            2*HOLD_W-1:0] open_age_q,
    input logic [              STATE_W-1:0] control_state,
    input logic [     CSB_ENTRIES*512-1:0] ent_data_q,
    input logic [             LINE_W+5:0] cmt_pa,
    input logic [                     63:0] cmt_data,
    input logic [                LINE_W-1:0] d5_line,
    input logic [                    511:0] bg_wr_data,
    input logic                             cross_drop,
    input logic [            CSB_IDX_W-1:0] drop_idx,
    input logic                             d1_valid,
    input logic [            CSB_IDX_W-1:0] d1_idx,
    input logic                             line_chk_busy,
    input logic                             ms_valid,
    input logic [            CSB_IDX_W-1:0] ms_idx,
    input logic                             probe_pin_valid,
    input logic [                SET_W-1:0] probe_pin_set,
    input logic [                      2:0] probe_pin_way,
    input logic                             drain_stall,
    input logic                             d1_thread,
    input logic [               LINE_W-1:0] d1_line,
    input logic                             d1_fill,
    input logic [                      4:0] stage_thread,  // D2, D3, D4, D5, miss
    input logic [            CSB_IDX_W-1:0] d2_idx,
    input logic                             mnt_rsp_hit,
    input logic [                      1:0] mnt_rsp_state,
    input logic [      2*(CSB_IDX_W+1)-1:0] occ
);

  function automatic logic [LINE_W-1:0] line_of(int i);
    return ent_line_q[i*LINE_W+:LINE_W];
  endfunction

  function automatic logic pinned(logic [SET_W-1:0] set, logic [2:0] way);
    for (int p = 0; p < PINS; p++) begin
      if (pin_valid[p] && pin_set[p*SET_W+:SET_W] == set && pin_way[p*3+:3] == way) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ENTRIES OF ONE LINE
  logic       two_open;
  logic       two_closed;
  logic       open_not_waiting;
  logic       bad_pred;
  logic       take_behind_closed;
  logic [5:0] count_t0;
  logic [5:0] count_t1;
  logic [5:0] lines_t0;
  logic [5:0] lines_t1;
  logic       first_of_line;

  always_comb begin
    two_open           = 1'b0;
    two_closed         = 1'b0;
    open_not_waiting   = 1'b0;
    bad_pred           = 1'b0;
    take_behind_closed = 1'b0;
    count_t0           = '0;
    count_t1           = '0;
    lines_t0           = '0;
    lines_t1           = '0;
    for (int i = 0; i < CSB_ENTRIES; i++) begin
      if (ent_valid_q[i]) begin
        if (ent_thread_q[i]) count_t1++;
        else count_t0++;
      end
      first_of_line = ent_valid_q[i];
      for (int j = 0; j < i; j++) begin
        if (ent_valid_q[j] && ent_thread_q[j] == ent_thread_q[i] && line_of(j) == line_of(i)) first_of_line = 1'b0;
      end
      if (first_of_line) begin
        if (ent_thread_q[i]) lines_t1++;
        else lines_t0++;
      end
      if (ent_valid_q[i] && ent_wait_q[i]) begin
        automatic int j = int'(ent_pred_q[i*CSB_IDX_W+:CSB_IDX_W]);
        if (!ent_valid_q[j] || !ent_closed_q[j] || ent_thread_q[j] != ent_thread_q[i] ||
            line_of(j) != line_of(i) || ent_closed_q[i])
          bad_pred = 1'b1;
      end
      for (int j = 0; j < CSB_ENTRIES; j++) begin
        if (i != j && ent_valid_q[i] && ent_valid_q[j] && ent_thread_q[i] == ent_thread_q[j] &&
            line_of(i) == line_of(j)) begin
          if (!ent_closed_q[i] && !ent_closed_q[j]) two_open = 1'b1;
          if (ent_closed_q[i] && ent_closed_q[j]) two_closed = 1'b1;
          if (!ent_closed_q[i] && ent_closed_q[j] &&
              !(ent_wait_q[i] && int'(ent_pred_q[i*CSB_IDX_W+:CSB_IDX_W]) == j))
            open_not_waiting = 1'b1;
          if (take_vec[i] && ent_closed_q[j]) take_behind_closed = 1'b1;
        end
      end
    end
  end

  a_one_open_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_open);

  a_one_closed_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_closed);

  a_open_waits_for_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !open_not_waiting);

  a_pred_is_closed_same_line :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pred);

  a_pick_in_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) !take_behind_closed);

  a_close_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (close_vec & ~ent_lock_q) == '0);

  a_closed_stays_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (ent_valid_q & ent_closed_q & ~ent_lock_q) == '0);

  a_no_pick_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (take_vec & ent_wait_q) == '0);

  a_pick_only_free_entries :
  assert property (@(posedge clk) disable iff (!rst_n) (take_vec & (ent_lock_q | ~ent_valid_q)) == '0);

  // THREAD CAP AND SHARE
  // The cap counts the distinct lines of a thread, and occ reports them. A thread passes
  // CSB_THREAD_MAX entries only with second entries, and takes no entry at or beyond that
  // count while the other thread, holding fewer than CSB_ENTRIES - CSB_THREAD_MAX entries,
  // was refused one in the last 64 cycles and has taken none since.
  localparam int SHARE = CSB_ENTRIES - CSB_THREAD_MAX;

  int   share_age_q[2];
  logic share_refused[2];
  logic share_taken[2];

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      share_refused[t] = cmt_valid && !cmt_ready && cmt_thread == t[0] && int'(t ? count_t1 : count_t0) < SHARE;
      share_taken[t]   = cmt_valid && cmt_ready && !cmt_hit_any && cmt_thread == t[0] &&
                         int'(t ? count_t1 : count_t0) >= CSB_THREAD_MAX;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_age_q <= '{0, 0};
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (share_refused[t]) share_age_q[t] <= 64;
        else if (cmt_valid && cmt_ready && !cmt_hit_any && cmt_thread == t[0]) share_age_q[t] <= 0;
        else if (share_age_q[t] > 0) share_age_q[t] <= share_age_q[t] - 1;
      end
    end
  end

  a_thread_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (lines_t0 <= CSB_THREAD_MAX) && (lines_t1 <= CSB_THREAD_MAX))
  else $error("CSB thread holds %0d and %0d lines, above its cap", lines_t0, lines_t1);

  a_thread_share :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(share_taken[0] && share_age_q[1] != 0) && !(share_taken[1] && share_age_q[0] != 0))
  else $error("CSB thread took an entry beyond its cap while the other thread waited below its share");

  // Entries beyond a thread's lines are second entries, one at most for each closed entry,
  // and only D3, D4 and D5 hold closed entries.
  a_second_entries_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (int'(count_t0) + int'(count_t1) - int'(lines_t0) - int'(lines_t1) <= 3) &&
                   ($countones(ent_valid_q & ent_closed_q) <= 3));

  a_occ_counts_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
                   occ == {(CSB_IDX_W + 1)'(lines_t1), (CSB_IDX_W + 1)'(lines_t0)});

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmt_ready);

  // RESET
  // Reset clears every control bit of the entries and the drain stages, also in mid-drain.
  // The first edge is skipped, because with a random start the reset may not have had an edge
  // to act on yet.
  logic in_reset_q;

  always_ff @(posedge clk) in_reset_q <= !rst_n;

  a_reset_clears_control :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> control_state == '0);

  // NEWEST-ENTRY HOLD
  // The hold counter of a thread is the number of cycles since its last commit, up to the
  // hold time.
  for (genvar t = 0; t < 2; t++) begin : g_hold
    logic [HOLD_W-1:0] age;
    logic [HOLD_W-1:0] age_q;
    logic              commit_q;
    logic              up_q;

    assign age = open_age_q[t*HOLD_W+:HOLD_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        up_q     <= 1'b0;
        age_q    <= '0;
        commit_q <= 1'b0;
      end else begin
        up_q     <= 1'b1;
        age_q    <= age;
        commit_q <= cmt_valid && cmt_ready && (cmt_thread == t);
      end
    end

    a_hold_counts_idle_cycles :
    assert property (@(posedge clk) disable iff (!rst_n) up_q |->
        age == (commit_q ? HOLD_W'(0) : (age_q == HOLD_W'(OPEN_HOLD)) ? HOLD_W'(OPEN_HOLD) : age_q + HOLD_W'(1)));
  end

  a_no_merge_into_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmt_valid && cmt_ready && cmt_hit_any |-> !ent_closed_q[cmt_idx]);

  // LINES IN FLIGHT
  // Stages D2 to D5 and the miss stage never hold one line twice.
  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int a = 0; a < 5; a++) begin
      for (int b = a + 1; b < 5; b++) begin
        if (stage_valid[a] && stage_valid[b] && stage_line[a*LINE_W+:LINE_W] == stage_line[b*LINE_W+:LINE_W])
          line_twice = 1'b1;
      end
    end
  end

  a_line_once_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice);

  // PINS, VICTIMS AND LOCKS
  // The pin lookups are signals, not calls in the property, because a function that reads
  // module variables sees their values after the edge in the four-state simulator.
  logic wr_pinned;
  logic rd_pinned;
  logic stw_pinned;

  assign wr_pinned  = pinned(bg_wr_set, bg_wr_way);
  assign rd_pinned  = pinned(bg_rd_set, bg_rd_way);
  assign stw_pinned = pinned(stw_set, stw_way);

  a_write_under_pin :
  assert property (@(posedge clk) disable iff (!rst_n) bg_wr_req |-> wr_pinned);

  a_read_under_pin :
  assert property (@(posedge clk) disable iff (!rst_n) bg_rd_req |-> rd_pinned);

  a_stw_under_pin :
  assert property (@(posedge clk) disable iff (!rst_n) stw_valid |-> stw_pinned);

  a_take_not_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d2_take |-> !(inv_valid && inv_set == d2_set && inv_way == d2_way));

  a_take_not_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d2_take |-> !(lock_valid && lock_set == d2_set && lock_way == d2_way));

  a_write_not_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bg_wr_req |-> !(lock_valid && lock_set == bg_wr_set && lock_way == bg_wr_way));

  a_read_not_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bg_rd_req |-> !(lock_valid && lock_set == bg_rd_set && lock_way == bg_rd_way));

  // HANDSHAKES
  a_lookup_answered :
  assert property (@(posedge clk) disable iff (!rst_n) d2_valid && !d2_fill |-> mnt_rsp_valid);

  a_write_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) d5_valid |-> d5_pend != 8'h00);

  a_write_mask_is_pending :
  assert property (@(posedge clk) disable iff (!rst_n) bg_wr_req |-> bg_wr_mask == d5_pend);

  a_fill_for_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sm_fill_valid |-> ent_valid_q[sm_fill_idx] && ent_miss_q[sm_fill_idx]);

  a_notify_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) ntf_valid |-> $past(|free_vec));

  a_notify_other_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ntf_valid |-> ntf_thread_mask == ($past(d5_thread) ? 2'b01 : 2'b10));

  a_free_from_write_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
                   |free_vec |-> d5_valid && free_vec == (CSB_ENTRIES'(1) << d5_idx));

  // DRAIN FAIRNESS
  logic last_turn_q;
  logic last_turn_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_turn_valid_q <= 1'b0;
      last_turn_q       <= 1'b0;
    end else if (d0_take && !fill_any && !hold_any) begin
      last_turn_valid_q <= 1'b1;
      last_turn_q       <= cand_thread;
    end
  end

  a_drain_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d0_take && !fill_any && !hold_any && (&pick_found) && last_turn_valid_q |->
                   cand_thread != last_turn_q);

  // The alternation above reads the turn, so the taken entry must belong to the thread
  // whose turn it is.
  a_drain_turn_owns_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d0_take && !fill_any && !hold_any |->
                   (take_vec & (cand_thread ? ent_thread_q : ~ent_thread_q)) == take_vec);

  // A filled store miss goes ahead of a holding entry, and both go ahead of the round robin.
  // Among several, the lowest-numbered one is taken.
  logic [CSB_ENTRIES-1:0] fill_first;
  logic [CSB_ENTRIES-1:0] hold_first;

  assign fill_first = ent_fill_ready & (~ent_fill_ready + 1'b1);
  assign hold_first = ent_hold_ready & (~ent_hold_ready + 1'b1);

  a_drain_fill_then_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|take_vec) && (|ent_fill_ready) |-> take_vec == fill_first)
  else $error("CSB D0 passed over the lowest filled store miss");

  a_drain_hold_before_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|take_vec) && !(|ent_fill_ready) && (|ent_hold_ready) |-> take_vec == hold_first)
  else $error("CSB D0 passed over the lowest holding entry");

  // EXACTLY-ONCE WRITE OF COMMITTED BYTES
  logic [63:0] committed_q[CSB_ENTRIES];
  logic [63:0] written_q[CSB_ENTRIES];
  logic [63:0] grant_bytes;

  always_comb begin
    for (int b = 0; b < 8; b++) grant_bytes[8*b+:8] = {8{bg_wr_gnt[b] & bg_wr_mask[b]}};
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

      if (bg_wr_req && (|(bg_wr_gnt & bg_wr_mask))) begin
        a_byte_written_once :
        assert ((written_q[d5_idx] & committed_q[d5_idx] & grant_bytes) == 64'h0)
        else $error("CSB entry %0d wrote a committed byte twice", d5_idx);
        a_write_own_line :
        assert (bg_wr_set == line_of(int'(d5_idx))[SET_W-1:0])
        else $error("CSB entry %0d wrote the wrong set", d5_idx);
        written_q[d5_idx] <= written_q[d5_idx] | (committed_q[d5_idx] & grant_bytes);
      end

      for (int i = 0; i < CSB_ENTRIES; i++) begin
        if (free_vec[i]) begin
          a_every_byte_written :
          assert ((written_q[i] | (committed_q[i] & grant_bytes)) == committed_q[i])
          else $error("CSB entry %0d freed with bytes %h unwritten", i, committed_q[i] & ~written_q[i]);
          a_mask_matches :
          assert (ent_mask_q[i*64+:64] == committed_q[i])
          else $error("CSB entry %0d mask differs from its commits", i);
          committed_q[i] <= '0;
          written_q[i]   <= '0;
        end
      end
    end
  end

  // COVERAGE
  logic line_pair;

  always_comb begin
    line_pair = 1'b0;
    for (int i = 0; i < CSB_ENTRIES; i++) line_pair |= ent_valid_q[i] && ent_wait_q[i];
  end

  c_store_miss_fill :
  cover property (@(posedge clk) disable iff (!rst_n) sm_fill_valid);
  c_both_threads_ready :
  cover property (@(posedge clk) disable iff (!rst_n) d0_take && (&pick_found));
  c_two_entries_one_line :
  cover property (@(posedge clk) disable iff (!rst_n) line_pair);
  c_read_beside_write :
  cover property (@(posedge clk) disable iff (!rst_n) bg_rd_req && bg_wr_req && (|bg_rd_gnt) && (|bg_wr_gnt));
  c_parked_while_draining :
  cover property (@(posedge clk) disable iff (!rst_n) (|ent_miss_q) && d5_valid);
  c_merge_at_close :
  cover property (@(posedge clk) disable iff (!rst_n) cmt_valid && cmt_ready && cmt_hit_any && close_vec[cmt_idx]);
  c_victim_drops_result :
  cover property (@(posedge clk) disable iff (!rst_n)
                  d2_valid && inv_valid && inv_set == d2_set && inv_way == d2_way);

  // FORMAL TWINS
  // The csb_once and csb_value proofs for every byte. A byte is named by thread, line and
  // offset. Each commit that covers it owes one write unless it merges into an entry that
  // already holds it, and each write of it pays one. The number owed must equal the number
  // of valid entries that hold it and have not written its word.
  typedef logic [LINE_W+6:0] twin_key_t;

  int          twin_owed      [twin_key_t];
  logic [ 7:0] twin_value     [twin_key_t];
  logic        twin_paid_unowed_q;
  logic        twin_owed_wrong_q;
  logic        twin_value_wrong_q;
  logic        twin_data_wrong;

  function automatic twin_key_t twin_key(logic thread, logic [LINE_W-1:0] line, int offset);
    return {thread, line, 6'(offset)};
  endfunction

  // Written bytes come from the write stage's entry
  always_comb begin
    twin_data_wrong = 1'b0;
    for (int b = 0; b < 64; b++)
      if (bg_wr_req && bg_wr_gnt[b/8] && bg_wr_mask[b/8] && ent_mask_q[int'(d5_idx)*64+b] &&
          bg_wr_data[b*8+:8] != ent_data_q[int'(d5_idx)*512+b*8+:8])
        twin_data_wrong = 1'b1;
  end

  // The comparison of entries against the twins reads only the inputs below and the two
  // maps, so a cycle where none of them changed gives the last cycle's verdicts again and
  // the comparison is skipped. A stalled buffer then costs the simulation little.
  localparam int TWIN_SEEN_W = 3*CSB_ENTRIES + CSB_ENTRIES*LINE_W + CSB_ENTRIES*64 + CSB_ENTRIES*512 +
                               1 + CSB_IDX_W + 8;
  logic [TWIN_SEEN_W-1:0] twin_seen;
  logic [TWIN_SEEN_W-1:0] twin_seen_q;
  logic                   twin_maps_changed_q;

  assign twin_seen = {ent_valid_q, ent_thread_q, ent_closed_q, ent_line_q, ent_mask_q, ent_data_q,
                      d5_valid, d5_idx, d5_pend};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_owed.delete();
      twin_value.delete();
      twin_paid_unowed_q  <= 1'b0;
      twin_owed_wrong_q   <= 1'b0;
      twin_value_wrong_q  <= 1'b0;
      twin_seen_q         <= '0;
      twin_maps_changed_q <= 1'b1;
    end else begin
      automatic int        held [twin_key_t];
      automatic logic      open_held [twin_key_t];
      automatic logic      paid_unowed = 1'b0;
      automatic logic      owed_wrong = 1'b0;
      automatic logic      value_wrong = 1'b0;
      automatic logic      compare = twin_maps_changed_q || twin_seen != twin_seen_q;

      // Entries holding each byte, against the writes owed and the last committed value
      if (compare) for (int e = 0; e < CSB_ENTRIES; e++) begin
        if (ent_valid_q[e]) begin
          for (int b = 0; b < 64; b++) begin
            if (ent_mask_q[e*64+b]) begin
              automatic twin_key_t key = twin_key(ent_thread_q[e], line_of(e), b);
              if (!(d5_valid && int'(d5_idx) == e && !d5_pend[b/8]))
                held[key] = held.exists(key) ? held[key] + 1 : 1;
              if (!ent_closed_q[e]) begin
                open_held[key] = 1'b1;
                if (!twin_value.exists(key) || ent_data_q[e*512+b*8+:8] != twin_value[key]) value_wrong = 1'b1;
              end
            end
          end
        end
      end
      if (compare) for (int e = 0; e < CSB_ENTRIES; e++) begin
        if (ent_valid_q[e] && ent_closed_q[e]) begin
          for (int b = 0; b < 64; b++) begin
            automatic twin_key_t key = twin_key(ent_thread_q[e], line_of(e), b);
            if (ent_mask_q[e*64+b] && !open_held.exists(key) &&
                (!twin_value.exists(key) || ent_data_q[e*512+b*8+:8] != twin_value[key]))
              value_wrong = 1'b1;
          end
        end
      end
      if (compare) begin
        foreach (held[key]) if (!twin_owed.exists(key) || twin_owed[key] != held[key]) owed_wrong = 1'b1;
        foreach (twin_owed[key]) if (!held.exists(key)) owed_wrong = 1'b1;
      end

      // Writes pay, commits owe
      if (bg_wr_req) begin
        for (int b = 0; b < 64; b++) begin
          if (bg_wr_gnt[b/8] && bg_wr_mask[b/8] && ent_mask_q[int'(d5_idx)*64+b]) begin
            automatic twin_key_t key = twin_key(d5_thread, d5_line, b);
            if (!twin_owed.exists(key) || twin_owed[key] == 0) paid_unowed = 1'b1;
            else if (twin_owed[key] == 1) twin_owed.delete(key);
            else twin_owed[key] = twin_owed[key] - 1;
          end
        end
      end
      if (cmt_valid && cmt_ready) begin
        for (int b = 0; b < 64; b++) begin
          if (cmt_line_mask[b]) begin
            automatic twin_key_t key = twin_key(cmt_thread, cmt_pa[LINE_W+5:6], b);
            if (!(cmt_hit_any && ent_valid_q[cmt_idx] && ent_mask_q[int'(cmt_idx)*64+b]))
              twin_owed[key] = twin_owed.exists(key) ? twin_owed[key] + 1 : 1;
            twin_value[key] = cmt_data[(b-int'(cmt_pa[5:0]))*8+:8];
          end
        end
      end

      twin_paid_unowed_q  <= paid_unowed;
      twin_seen_q         <= twin_seen;
      twin_maps_changed_q <= bg_wr_req || (cmt_valid && cmt_ready);
      if (compare) begin
        twin_owed_wrong_q  <= owed_wrong;
        twin_value_wrong_q <= value_wrong;
      end
    end
  end

  // The model compares on the clock edge, so its findings show one cycle later.
  a_twin_write_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_paid_unowed_q)
  else $error("CSB wrote a byte that no commit owed");

  a_twin_owed_held :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_owed_wrong_q)
  else $error("CSB writes owed differ from the entries that still hold the bytes");

  a_twin_write_value :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_data_wrong)
  else $error("CSB wrote data that its entry does not hold");

  a_twin_held_value :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_value_wrong_q)
  else $error("CSB entry holds a byte other than the last committed value");

  // HOT LINE BOUND
  // An entry that D1 drops for the other thread's entry on its line is written within HOT_BOUND
  // counted cycles of the drop. Cycles in which a drain stage waits for a lookup grant, a bank
  // grant or a lock on its own way are not counted, because their arbiters bound them and the
  // unit bench grants at random. The count is abandoned when a probe pin, a victim choice or a
  // lock meets the entry's set, when an MSHR holds its line at D1, or when it turns into a store
  // miss, because the wait then depends on the L2 or the lock. A later drop starts a new count.
  logic [CSB_ENTRIES-1:0] hot_run_q;
  int                     hot_age_q [CSB_ENTRIES];
  logic [CSB_ENTRIES-1:0] hot_met;
  logic [CSB_ENTRIES-1:0] hot_late;

  always_comb begin
    for (int e = 0; e < CSB_ENTRIES; e++) begin
      automatic logic [SET_W-1:0] set = line_of(e)[SET_W-1:0];
      hot_met[e]  = (probe_pin_valid && probe_pin_set == set) || (inv_valid && inv_set == set) ||
                    (lock_valid && lock_set == set) || (d1_valid && d1_idx == CSB_IDX_W'(e) && line_chk_busy) ||
                    (ms_valid && ms_idx == CSB_IDX_W'(e)) || ent_miss_q[e];
      hot_late[e] = hot_run_q[e] && hot_age_q[e] >= HOT_BOUND && !free_vec[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_run_q <= '0;
      for (int e = 0; e < CSB_ENTRIES; e++) hot_age_q[e] <= 0;
    end else begin
      for (int e = 0; e < CSB_ENTRIES; e++) begin
        if (free_vec[e] || hot_met[e]) begin
          hot_run_q[e] <= 1'b0;
        end else if (cross_drop && drop_idx == CSB_IDX_W'(e) && !hot_run_q[e]) begin
          hot_run_q[e] <= 1'b1;
          hot_age_q[e] <= 1;
        end else if (hot_run_q[e] && !drain_stall) begin
          hot_age_q[e] <= hot_age_q[e] + 1;
        end
      end
    end
  end

  a_hot_line_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hot_late == '0)
  else $error("CSB entry dropped for the other thread's entry on its line not written in %0d cycles", HOT_BOUND);

  // HOT LINE HOLD
  // An entry that D1 drops for the other thread's entry on its line holds the line, unless its
  // thread holds a line already or the other thread holds this one. Until the holding entry is
  // written, D0 takes no entry of the other thread for that line other than a filled store miss.
  // Any other D1 drop of the holding entry, and a D2 result that is blocked or a miss, end the
  // hold from registers one cycle late. The check stops in the cycle of that drop or result,
  // because the other thread may go ahead from the cycle after.
  localparam logic [1:0] STATE_S = 2'd1;

  logic [            4:0] d1_same_line;
  logic                   d1_cross_line;
  logic                   d1_dropped;
  logic                   d2_blocked;
  logic                   d2_lost;
  logic [            1:0] hold_start;
  logic [            1:0] hold_early;
  logic [            1:0] hold_stop;
  logic [            1:0] hold_passed;
  logic [            1:0] hold_on_q;
  logic [            1:0] hold_late_q;
  logic [  CSB_IDX_W-1:0] hold_entry_q [2];
  logic [     LINE_W-1:0] hold_line_q  [2];

  always_comb begin
    for (int s = 0; s < 5; s++) d1_same_line[s] = stage_valid[s] && stage_line[s*LINE_W+:LINE_W] == d1_line;
    d1_cross_line = |(d1_same_line & (stage_thread ^ {5{d1_thread}}));
    d1_dropped    = d1_valid && ((|d1_same_line) ||
                                 (!d1_fill && (line_chk_busy || (probe_pin_valid && probe_pin_set == d1_line[SET_W-1:0]))));
    d2_blocked    = (probe_pin_valid && probe_pin_set == d2_set && probe_pin_way == d2_way) ||
                    (inv_valid && inv_set == d2_set && inv_way == d2_way) ||
                    (lock_valid && lock_set == d2_set && lock_way == d2_way);
    d2_lost       = d2_valid && (d2_blocked || (!d2_fill && !(mnt_rsp_valid && mnt_rsp_hit)) ||
                                 (!d2_fill && mnt_rsp_valid && mnt_rsp_hit && mnt_rsp_state == STATE_S));

    for (int t = 0; t < 2; t++) begin
      hold_start[t]  = d1_valid && d1_cross_line && d1_thread == t[0] && !hold_on_q[t] &&
                       !(hold_on_q[1-t] && hold_line_q[1-t] == d1_line);
      hold_early[t]  = hold_on_q[t] && ((d1_dropped && !d1_cross_line && d1_idx == hold_entry_q[t]) ||
                                        (d2_lost && d2_idx == hold_entry_q[t]));
      hold_stop[t]   = hold_on_q[t] && (free_vec[hold_entry_q[t]] || hold_late_q[t]);
      hold_passed[t] = 1'b0;
      for (int e = 0; e < CSB_ENTRIES; e++) begin
        if (hold_on_q[t] && !hold_late_q[t] && take_vec[e] && ent_thread_q[e] != t[0] && !ent_miss_q[e] &&
            line_of(e) == hold_line_q[t])
          hold_passed[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_on_q   <= '0;
      hold_late_q <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        hold_on_q[t]   <= (hold_on_q[t] && !hold_stop[t]) || hold_start[t];
        hold_late_q[t] <= hold_early[t];
        if (hold_start[t]) begin
          hold_entry_q[t] <= d1_idx;
          hold_line_q[t]  <= d1_line;
        end
      end
    end
  end

  a_hold_keeps_other_thread_back :
  assert property (@(posedge clk) disable iff (!rst_n) hold_passed == 2'b00)
  else $error("CSB took the other thread's entry for a held line before the holding entry was written");

  // COVER POINTS
  drain_cross_drop : cover property (@(posedge clk) disable iff (!rst_n) cross_drop);
  drain_parked_miss : cover property (@(posedge clk) disable iff (!rst_n) u_drain.park_vec != '0);
  drain_second_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmt_valid && cmt_ready && !cmt_hit_any && lw_csb.cmt_hit_closed);
  drain_read_modify_write :
  cover property (@(posedge clk) disable iff (!rst_n)
                  u_drain.d2_take && (u_drain.d2_touch & ~u_drain.d2_full) != 8'd0);

  // DROP COUNT
  logic dropped_thread;
  assign dropped_thread = ent_thread_q[drop_idx];

  always_ff @(posedge clk) begin
    if (rst_n && cross_drop) lw_csb_counts::cross_drops[dropped_thread] <= lw_csb_counts::cross_drops[dropped_thread] + 1;
  end

endmodule

bind lw_csb lw_csb_checker #(
    .CSB_ENTRIES   (CSB_ENTRIES),
    .CSB_THREAD_MAX(CSB_THREAD_MAX),
    .CSB_IDX_W     (CSB_IDX_W),
    .SET_W         (SET_W),
    .LINE_W        (LINE_W),
    .PINS          (PINS),
    .HOLD_W        (HOLD_W),
    .OPEN_HOLD     (OPEN_HOLD)
) u_lw_csb_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ent_valid_q    (ent_valid_q),
    .ent_thread_q   (ent_thread_q),
    .ent_lock_q     (ent_lock_q),
    .ent_closed_q   (ent_closed_q),
    .ent_wait_q     (ent_wait_q),
    .ent_pred_q     (ent_pred_q),
    .ent_miss_q     (ent_miss_q),
    .ent_line_q     (ent_line_q),
    .ent_mask_q     (ent_mask_q),
    .ent_fill_ready (ent_fill_ready),
    .ent_hold_ready (ent_hold_ready),
    .take_vec       (take_vec),
    .close_vec      (close_vec),
    .free_vec       (free_vec),
    .cmt_valid      (cmt_valid),
    .cmt_ready      (cmt_ready),
    .cmt_thread     (cmt_thread),
    .cmt_hit_any    (cmt_hit_any),
    .cmt_idx        (cmt_idx),
    .cmt_line_mask  (cmt_line_mask),
    .d0_take        (u_drain.d0_take),
    .fill_any       (u_drain.fill_any),
    .hold_any       (u_drain.hold_any),
    .cand_thread    (u_drain.cand_thread),
    .pick_found     (u_drain.pick_found),
    .d2_valid       (u_drain.d2_valid_q),
    .d2_fill        (u_drain.d2_fill_q),
    .d2_take        (u_drain.d2_take),
    .d2_way         (u_drain.d2_way),
    .d2_set         (u_drain.d2_set),
    .stage_valid    ({u_drain.ms_valid_q, u_drain.d5_valid_q, u_drain.d4_valid_q, u_drain.d3_valid_q,
                      u_drain.d2_valid_q}),
    .stage_line     ({u_drain.ms_line_q, u_drain.d5_line_q, u_drain.d4_line_q, u_drain.d3_line_q,
                      u_drain.d2_line_q}),
    .d5_valid       (u_drain.d5_valid_q),
    .d5_idx         (u_drain.d5_idx_q),
    .d5_thread      (u_drain.d5_thread_q),
    .d5_pend        (u_drain.d5_pend_q),
    .mnt_rsp_valid  (mnt_rsp_valid),
    .bg_wr_req      (bg_wr_req),
    .bg_wr_gnt      (bg_wr_gnt),
    .bg_wr_mask     (bg_wr_mask),
    .bg_wr_set      (bg_wr_set),
    .bg_wr_way      (bg_wr_way),
    .bg_rd_req      (bg_rd_req),
    .bg_rd_gnt      (bg_rd_gnt),
    .bg_rd_set      (bg_rd_set),
    .bg_rd_way      (bg_rd_way),
    .pin_valid      (pin_valid),
    .pin_set        (pin_set),
    .pin_way        (pin_way),
    .stw_valid      (stw_valid),
    .stw_set        (stw_set),
    .stw_way        (stw_way),
    .inv_valid      (inv_valid),
    .inv_set        (inv_set),
    .inv_way        (inv_way),
    .lock_valid     (lock_valid),
    .lock_set       (lock_set),
    .lock_way       (lock_way),
    .sm_fill_valid  (sm_fill_valid),
    .sm_fill_idx    (sm_fill_idx),
    .ntf_valid      (ntf_valid),
    .ntf_thread_mask(ntf_thread_mask),
    .open_age_q     (open_age_q),
    .control_state  (256'({ent_valid_q, ent_lock_q, ent_closed_q, ent_wait_q, ent_miss_q, ent_filled_q,
                           open_valid_q, open_age_q, open_life_q, u_drain.d1_valid_q, u_drain.d2_valid_q,
                           u_drain.d3_valid_q, u_drain.d3_first_q, u_drain.d3_pend_q, u_drain.d3_wait_q,
                           u_drain.d4_valid_q, u_drain.d4_wait_q, u_drain.d5_valid_q, u_drain.d5_pend_q,
                           u_drain.ms_valid_q, u_drain.ntf_valid, u_drain.sm_done_valid, fwd_mask_s3,
                           hold_valid_q, ent_held_q, plain_drop_q, result_lost_q, refused_age_t0,
                           refused_age_t1})),
    .ent_data_q     (ent_data_q),
    .cmt_pa         (cmt_pa),
    .cmt_data       (cmt_data),
    .d5_line        (u_drain.d5_line_q),
    .bg_wr_data     (bg_wr_data),
    .cross_drop     (cross_drop),
    .drop_idx       (drop_idx),
    .d1_valid       (u_drain.d1_valid_q),
    .d1_idx         (u_drain.d1_idx_q),
    .line_chk_busy  (line_chk_busy),
    .ms_valid       (u_drain.ms_valid_q),
    .ms_idx         (u_drain.ms_idx_q),
    .probe_pin_valid(probe_pin_valid),
    .probe_pin_set  (probe_pin_set),
    .probe_pin_way  (probe_pin_way),
    .drain_stall    ((u_drain.mnt_req && !u_drain.mnt_gnt) || (u_drain.d3_valid_q && !u_drain.d3_done) ||
                     (u_drain.d5_valid_q && !u_drain.d5_done)),
    .d1_thread      (u_drain.d1_thread_q),
    .d1_line        (u_drain.d1_line_q),
    .d1_fill        (u_drain.d1_fill_q),
    .stage_thread   ({u_drain.ms_thread_q, u_drain.d5_thread_q, u_drain.d4_thread_q, u_drain.d3_thread_q,
                      u_drain.d2_thread_q}),
    .d2_idx         (u_drain.d2_idx_q),
    .mnt_rsp_hit    (mnt_rsp_hit),
    .mnt_rsp_state  (mnt_rsp_state),
    .occ            (occ)
);
