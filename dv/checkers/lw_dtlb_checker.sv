module lw_dtlb_checker #(
    parameter int TLB_ENTRIES = 32,
    parameter int ASID_W      = 16
) (
    input logic clk,
    input logic rst_n,

    // LOOKUP
    input logic [              1:0] valid_s2,
    input logic [              1:0] thread_s2,
    input logic [2*TLB_ENTRIES-1:0] match_s2,
    input logic [  TLB_ENTRIES-1:0] ent_valid,
    input logic [  TLB_ENTRIES-1:0] ent_thread,
    input logic [              2:0] lk_valid_s1,
    input logic [              2:0] lk_hit_s2,
    input logic [              2:0] lk_exc_s2,
    input logic                     port1_busy,

    // STORE MICRO-TLB
    input logic                     micro_valid_s2,
    input logic                     micro_thread_s2,
    input logic [              3:0] micro_match_s2,
    input logic [              3:0] micro_ent_valid,
    input logic [              3:0] micro_ent_thread,
    input logic                     micro_miss_s2,
    input logic                     refill_s1,
    input logic                     refill_s2,
    input logic                     sfence_fire,

    // SFENCE.VMA
    input logic [       1:0] st_drained,
    input logic              sfence_valid,
    input logic              sfence_thread,
    input logic              sfence_asid_valid,
    input logic [ASID_W-1:0] sfence_asid,
    input logic              sfence_va_valid,
    input logic [      63:0] sfence_va,
    input logic              sfence_ready,

    // WALKER
    input logic              ptw_req_valid,
    input logic              ptw_req_ready,
    input logic              ptw_req_thread,
    input logic [ASID_W-1:0] ptw_req_asid,
    input logic [      26:0] ptw_req_vpn,
    input logic              ptw_rsp_valid,
    input logic              ptw_rsp_thread,
    input logic [       1:0] ptw_rsp_level,
    input logic              fill_valid,
    input logic              fill_thread
);

  // WALK TRACKING
  // A walk is stale at level L when an SFENCE.VMA of its thread, accepted while the walk was
  // out, names its ASID (or none) and an address inside the page the walk would map at L.
  logic [       1:0] walk_out;
  logic [ASID_W-1:0] walk_asid  [2];
  logic [      26:0] walk_vpn   [2];
  logic [       2:0] stale_level[2];
  logic [       2:0] stale_now  [2];

  function automatic logic [2:0] sfence_levels(input logic [ASID_W-1:0] asid,
                                               input logic [26:0] vpn);
    logic [26:0] svpn;
    svpn = sfence_va[38:12];
    if (sfence_asid_valid && sfence_asid != asid) return 3'b000;
    if (!sfence_va_valid) return 3'b111;
    return {svpn[26:18] == vpn[26:18], svpn[26:9] == vpn[26:9], svpn == vpn};
  endfunction

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      stale_now[t] = stale_level[t];
      if (sfence_valid && sfence_ready && sfence_thread == t[0] && walk_out[t]) begin
        stale_now[t] |= sfence_levels(walk_asid[t], walk_vpn[t]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_out <= 2'b00;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (walk_out[t]) stale_level[t] <= stale_now[t];
        if (ptw_rsp_valid && ptw_rsp_thread == t[0]) walk_out[t] <= 1'b0;
      end
      if (ptw_req_valid && ptw_req_ready) begin
        walk_out[ptw_req_thread]    <= 1'b1;
        walk_asid[ptw_req_thread]   <= ptw_req_asid;
        walk_vpn[ptw_req_thread]    <= ptw_req_vpn;
        stale_level[ptw_req_thread] <= 3'b000;
      end
    end
  end

  // RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!ptw_req_valid && !sfence_ready)
      else $error("DTLB: walk request or sfence_ready during reset");
    end
  end

  // A flop behind the synchronizer can miss the reset edge in simulation and clear only at
  // the first clock of reset, so the stage valids are checked from the second one.
  a_reset_clears_s2 :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> valid_s2 == 2'b00 && !micro_valid_s2)
  else $error("DTLB: an S2 lookup is valid during reset");

  // WALKER PORT
  a_one_walk_per_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_req_valid && ptw_req_ready |-> !walk_out[ptw_req_thread])
  else $error("DTLB: second walk of thread %0d while one is out", ptw_req_thread);

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ptw_rsp_valid |-> walk_out[ptw_rsp_thread])
  else $error("DTLB checker: walker answered thread %0d with no walk out", ptw_rsp_thread);

  a_rsp_level :
  assert property (@(posedge clk) disable iff (!rst_n) ptw_rsp_valid |-> ptw_rsp_level != 2'd3)
  else $error("DTLB checker: walker answered with level 3");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_req_valid && !ptw_req_ready |=> ptw_req_valid && $stable(
      ptw_req_thread
  ) && $stable(
      ptw_req_asid
  ) && $stable(
      ptw_req_vpn
  ))
  else $error("DTLB: walk request changed before it was accepted");

  a_no_stale_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> fill_thread == ptw_rsp_thread && !stale_now[fill_thread][ptw_rsp_level])
  else $error("DTLB: installed the answer of a stale walk (thread %0d)", fill_thread);

  // SFENCE.VMA
  a_sfence_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfence_ready |-> sfence_valid && st_drained[sfence_thread])
  else $error("DTLB: sfence_ready before the stores of thread %0d drained", sfence_thread);

  // STORE MICRO-TLB
  a_refill_follows_miss :
  assert property (@(posedge clk) disable iff (!rst_n) refill_s1 |-> $past(micro_miss_s2))
  else $error("DTLB: micro-TLB refill without a micro-TLB miss");

  a_refill_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) refill_s1 |=> refill_s2)
  else $error("DTLB: micro-TLB refill did not reach S2");

  a_port1_busy_is_refill :
  assert property (@(posedge clk) disable iff (!rst_n) port1_busy == refill_s1)
  else $error("DTLB: port1_busy without a micro-TLB refill");

  a_pipe1_off_during_refill :
  assert property (@(posedge clk) disable iff (!rst_n) refill_s1 |-> !lk_valid_s1[1])
  else $error("DTLB: pipe 1 looked up while the micro-TLB refill held port 1");

  a_micro_cleared_by_sfence :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfence_fire |=> (micro_ent_valid & ~(micro_ent_thread ^ {4{$past(sfence_thread)}})) == 4'b0000)
  else $error("DTLB: micro-TLB entry of thread %0d kept over its SFENCE.VMA", $past(sfence_thread));

  a_micro_own_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      micro_valid_s2 |-> (micro_match_s2 & ~(micro_ent_valid & ~(micro_ent_thread ^ {4{micro_thread_s2}}))) == 4'b0000)
  else $error("DTLB: micro-TLB matched an entry of the other thread or an invalid one");

  a_micro_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) micro_valid_s2 |-> $onehot0(micro_match_s2))
  else $error("DTLB: micro-TLB matched more than one entry");

  cover property (@(posedge clk) disable iff (!rst_n) refill_s2 && micro_miss_s2);

  // LOOKUPS
  for (genvar p = 0; p < 2; p++) begin : g_port
    wire [TLB_ENTRIES-1:0] port_match = match_s2[p*TLB_ENTRIES+:TLB_ENTRIES];
    wire [TLB_ENTRIES-1:0] own = ent_valid & ~(ent_thread ^{TLB_ENTRIES{thread_s2[p]}});

    a_own_thread_entry :
    assert property (@(posedge clk) disable iff (!rst_n) valid_s2[p] |-> (port_match & ~own) == '0)
    else $error("DTLB: port %0d matched an entry of the other thread or an invalid one", p);

    a_single_match :
    assert property (@(posedge clk) disable iff (!rst_n) valid_s2[p] |-> $onehot0(port_match))
    else $error("DTLB: port %0d matched more than one entry", p);

  end

  for (genvar p = 0; p < 3; p++) begin : g_answer
    a_hit_or_exc :
    assert property (@(posedge clk) disable iff (!rst_n) !(lk_hit_s2[p] && lk_exc_s2[p]))
    else $error("DTLB: port %0d answered hit and exception together", p);
  end

endmodule

bind lw_dtlb lw_dtlb_checker #(
    .TLB_ENTRIES(TLB_ENTRIES),
    .ASID_W     (ASID_W)
) u_lw_dtlb_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .valid_s2         (valid_s2),
    .thread_s2        (thread_s2),
    .match_s2         (match_s2),
    .ent_valid        (ent_valid),
    .ent_thread       (ent_thread),
    .lk_valid_s1      (lk_valid_s1),
    .lk_hit_s2        (lk_hit_s2),
    .lk_exc_s2        (lk_exc_s2),
    .port1_busy       (port1_busy),
    .micro_valid_s2   (u_micro.valid_s2),
    .micro_thread_s2  (u_micro.thread_s2),
    .micro_match_s2   (u_micro.match_s2),
    .micro_ent_valid  (u_micro.ent_valid),
    .micro_ent_thread (u_micro.ent_thread),
    .micro_miss_s2    (u_micro.miss_s2),
    .refill_s1        (refill_s1),
    .refill_s2        (refill_s2),
    .sfence_fire      (sfence_fire),
    .st_drained       (st_drained),
    .sfence_valid     (sfence_valid),
    .sfence_thread    (sfence_thread),
    .sfence_asid_valid(sfence_asid_valid),
    .sfence_asid      (sfence_asid),
    .sfence_va_valid  (sfence_va_valid),
    .sfence_va        (sfence_va),
    .sfence_ready     (sfence_ready),
    .ptw_req_valid    (ptw_req_valid),
    .ptw_req_ready    (ptw_req_ready),
    .ptw_req_thread   (ptw_req_thread),
    .ptw_req_asid     (ptw_req_asid),
    .ptw_req_vpn      (ptw_req_vpn),
    .ptw_rsp_valid    (ptw_rsp_valid),
    .ptw_rsp_thread   (ptw_rsp_thread),
    .ptw_rsp_level    (ptw_rsp_level),
    .fill_valid       (fill_valid),
    .fill_thread      (fill_thread)
);
