module tb_pf_port;

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SET_W = 6;
  localparam int TAG_W = 32;
  localparam int LINE_W = 38;
  localparam int WBB_ENTRIES = 8;
  localparam int WATCHDOG = 100000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int STREAMS = 4;  // strided streams per thread

  typedef logic [LINE_W-1:0] line_t;

  // CLOCK, RESET AND CYCLE WATCHDOG
  logic clk;
  logic rst_n = 1'b1;
  int   cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_pf_port: watchdog: %0d cycles", cycle);
  end

  // DUT
  logic [              1:0] pf_enable = 2'b00;
  logic [              7:0] pf_degree = {LW_PF_DEGREE_RESET, LW_PF_DEGREE_RESET};
  logic [              1:0] trn_valid_s3 = 2'b00;
  logic [              1:0] trn_useful_s3 = 2'b00;
  logic [              1:0] trn_thread_s3 = 2'b00;
  logic [     2*LINE_W-1:0] trn_line_s3 = '0;
  logic [              1:0] pfm_use_first = 2'b00;
  logic [              1:0] pfm_use_thread = 2'b00;
  logic [     2*LINE_W-1:0] pfm_use_line = '0;
  logic                     mnt_gnt = 1'b0;
  logic                     mnt_rsp_valid = 1'b0;
  logic                     mnt_rsp_hit = 1'b0;
  logic [  WBB_ENTRIES-1:0] wbb_valid = '0;
  line_t                    wbb_entry     [WBB_ENTRIES];
  logic                     vic_line_valid = 1'b0;
  line_t                    vic_line = '0;
  logic                     inst_valid = 1'b0;
  line_t                    inst_line = '0;
  logic                     pf_req_grant = 1'b0;
  logic [              1:0] pf_sent = 2'b00;
  wire                      mnt_req;
  wire  [        SET_W-1:0] mnt_set;
  wire  [        TAG_W-1:0] mnt_tag;
  wire                      pf_req_valid;
  wire                      pf_req_thread;
  wire  [       LINE_W-1:0] pf_req_line;
  wire  [              1:0] pf_cnt_sent;
  wire  [              3:0] pf_cnt_useful;
  wire  [              5:0] pf_cnt_drop;
  logic [WBB_ENTRIES*LINE_W-1:0] wbb_line;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) wbb_line[e*LINE_W+:LINE_W] = wbb_entry[e];
  end

  lw_pf_port #(
      .SET_W      (SET_W),
      .TAG_W      (TAG_W),
      .LINE_W     (LINE_W),
      .WBB_ENTRIES(WBB_ENTRIES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pf_enable     (pf_enable),
      .pf_degree     (pf_degree),
      .trn_valid_s3  (trn_valid_s3),
      .trn_useful_s3 (trn_useful_s3),
      .trn_thread_s3 (trn_thread_s3),
      .trn_line_s3   (trn_line_s3),
      .pfm_use_first (pfm_use_first),
      .pfm_use_thread(pfm_use_thread),
      .pfm_use_line  (pfm_use_line),
      .mnt_req       (mnt_req),
      .mnt_set       (mnt_set),
      .mnt_tag       (mnt_tag),
      .mnt_gnt       (mnt_gnt),
      .mnt_rsp_valid (mnt_rsp_valid),
      .mnt_rsp_hit   (mnt_rsp_hit),
      .wbb_valid     (wbb_valid),
      .wbb_line      (wbb_line),
      .vic_line_valid(vic_line_valid),
      .vic_line      (vic_line),
      .inst_valid    (inst_valid),
      .inst_set      (inst_line[SET_W-1:0]),
      .inst_tag      (inst_line[LINE_W-1:SET_W]),
      .pf_req_valid  (pf_req_valid),
      .pf_req_thread (pf_req_thread),
      .pf_req_line   (pf_req_line),
      .pf_req_grant  (pf_req_grant),
      .pf_sent       (pf_sent),
      .pf_cnt_sent   (pf_cnt_sent),
      .pf_cnt_useful (pf_cnt_useful),
      .pf_cnt_drop   (pf_cnt_drop)
  );

  // RANDOM STREAM
  // Stimulus draws come from one SplitMix64 stream seeded by +seed, so a run repeats from
  // its seed alone whatever the build options.
  longint unsigned rand_state;

  function automatic longint unsigned mix64(longint unsigned z);
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int unsigned draw();
    longint unsigned value;
    rand_state += 64'h9E37_79B9_7F4A_7C15;
    value = mix64(rand_state);
    return value[63:32];
  endfunction

  function automatic int pick(int n);
    return int'(draw() % n);
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  function automatic line_t random_line();
    return line_t'({draw(), draw()});
  endfunction

  // CHECKS AND COVER COUNTERS
  int    errors = 0;
  string phase = "reset";

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("tb_pf_port: cycle %0d (%s): %s", cycle, phase, what);
    end
  endfunction

  localparam int C_BACK_TO_BACK = 0;
  localparam int C_HIT = 1;
  localparam int C_HELD_LOOKUP_WBB = 2;
  localparam int C_HELD_LOOKUP_VICTIM = 3;
  localparam int C_HELD_RESPONSE_WBB = 4;
  localparam int C_HELD_RESPONSE_VICTIM = 5;
  localparam int C_INSTALL_RESPONSE = 6;
  localparam int C_HELD_ALLOC_WBB = 7;
  localparam int C_HELD_ALLOC_VICTIM = 8;
  localparam int C_REFUSED = 9;
  localparam int C_GRANTED = 10;
  localparam int C_GRANTED_THREAD1 = 11;
  localparam int C_USE_FIRST = 12;
  localparam int C_TWO_DROPS = 13;
  localparam int C_DISABLED_RESPONSE = 14;
  localparam int C_DISABLED_ALLOC = 15;
  localparam int COVERS = 16;

  int    cov_count[COVERS];
  string cov_name [COVERS];

  initial begin
    cov_name[C_BACK_TO_BACK]         = "lookups granted in two cycles running";
    cov_name[C_HIT]                  = "lookup hit";
    cov_name[C_HELD_LOOKUP_WBB]      = "line in a WBB entry at lookup";
    cov_name[C_HELD_LOOKUP_VICTIM]   = "line chosen as victim at lookup";
    cov_name[C_HELD_RESPONSE_WBB]    = "line in a WBB entry at response";
    cov_name[C_HELD_RESPONSE_VICTIM] = "line chosen as victim at response";
    cov_name[C_INSTALL_RESPONSE]     = "line installed at response";
    cov_name[C_HELD_ALLOC_WBB]       = "line in a WBB entry at allocation";
    cov_name[C_HELD_ALLOC_VICTIM]    = "line chosen as victim at allocation";
    cov_name[C_REFUSED]              = "request refused by the MSHRs";
    cov_name[C_GRANTED]              = "request granted";
    cov_name[C_GRANTED_THREAD1]      = "request of thread 1 granted";
    cov_name[C_USE_FIRST]            = "first use trains the prefetcher";
    cov_name[C_TWO_DROPS]            = "two port drops of one thread in one cycle";
    cov_name[C_DISABLED_RESPONSE]    = "enable low at response";
    cov_name[C_DISABLED_ALLOC]       = "enable low at allocation";
    for (int k = 0; k < COVERS; k++) cov_count[k] = 0;
  end

  // REFERENCE PIPELINE
  // A granted lookup is followed through its response and allocation cycles. The model
  // reads the bench's own inputs, never the design's state.
  typedef struct packed {
    logic  valid;
    logic  thread;
    line_t line;
    logic  held;
  } slot_t;

  slot_t rs_slot;
  slot_t al_slot;
  int    drop_last  [2];  // drops of the last cycle, which the counts carry in this one
  int    drops_seen;

  function automatic bit in_wbb(line_t line);
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (wbb_valid[e] && wbb_entry[e] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_victim(line_t line);
    return vic_line_valid && vic_line == line;
  endfunction

  function automatic void clear_model();
    rs_slot = '0;
    al_slot = '0;
    for (int t = 0; t < 2; t++) drop_last[t] = 0;
  endfunction

  always @(posedge clk) begin
    slot_t lk_next;
    slot_t rs_next;
    bit    expect_req;
    int    own [2];

    if (rst_n) begin
      own[0] = 0;
      own[1] = 0;

      // training as lw_pf sees it
      for (int p = 0; p < 2; p++) begin
        logic  use_first;
        logic  exp_thread;
        line_t exp_line;
        use_first  = pfm_use_first[p];
        exp_thread = use_first ? pfm_use_thread[p] : trn_thread_s3[p];
        exp_line   = use_first ? pfm_use_line[p*LINE_W+:LINE_W] : trn_line_s3[p*LINE_W+:LINE_W];
        check(dut.u_pf.trn_valid[p] == (trn_valid_s3[p] || use_first), "training valid");
        if (trn_valid_s3[p] || use_first) begin
          check(dut.u_pf.trn_thread[p] == exp_thread, "training thread");
          check(dut.u_pf.trn_line[p*LINE_W+:LINE_W] == exp_line, "training line");
          check(dut.u_pf.trn_useful[p] == (use_first || trn_useful_s3[p]), "training useful");
        end
        if (use_first) cov_count[C_USE_FIRST]++;
      end
      check(pf_cnt_sent == pf_sent, "sent count");
      check(pf_cnt_useful == dut.u_pf.cnt_useful, "useful count");

      // allocation
      expect_req = al_slot.valid && !al_slot.held && !in_wbb(al_slot.line) && !is_victim(al_slot.line) &&
                   pf_enable[al_slot.thread];
      check(pf_req_valid == expect_req, $sformatf("request valid %0b, expected %0b", pf_req_valid, expect_req));
      if (expect_req && pf_req_valid) begin
        check(pf_req_line == al_slot.line, $sformatf("request line %h, expected %h", pf_req_line, al_slot.line));
        check(pf_req_thread == al_slot.thread, "request thread");
      end
      if (al_slot.valid) begin
        if (!al_slot.held && in_wbb(al_slot.line)) cov_count[C_HELD_ALLOC_WBB]++;
        if (!al_slot.held && is_victim(al_slot.line)) cov_count[C_HELD_ALLOC_VICTIM]++;
        if (!al_slot.held && !pf_enable[al_slot.thread]) cov_count[C_DISABLED_ALLOC]++;
        if (expect_req && pf_req_grant) begin
          cov_count[C_GRANTED]++;
          if (al_slot.thread) cov_count[C_GRANTED_THREAD1]++;
        end else begin
          own[al_slot.thread]++;
          if (expect_req) cov_count[C_REFUSED]++;
        end
      end

      // response
      rs_next = rs_slot;
      if (rs_slot.valid) begin
        check(mnt_rsp_valid, "bench gave no response");
        if (mnt_rsp_hit) cov_count[C_HIT]++;
        if (!rs_slot.held && in_wbb(rs_slot.line)) cov_count[C_HELD_RESPONSE_WBB]++;
        if (!rs_slot.held && is_victim(rs_slot.line)) cov_count[C_HELD_RESPONSE_VICTIM]++;
        if (!rs_slot.held && inst_valid && inst_line == rs_slot.line) cov_count[C_INSTALL_RESPONSE]++;
        if (!rs_slot.held && !pf_enable[rs_slot.thread]) cov_count[C_DISABLED_RESPONSE]++;
        rs_next.held = rs_slot.held || mnt_rsp_hit || in_wbb(rs_slot.line) || is_victim(rs_slot.line) ||
                       (inst_valid && inst_line == rs_slot.line) || !pf_enable[rs_slot.thread];
        if (rs_next.held) own[rs_slot.thread]++;
      end

      // lookup
      lk_next = '0;
      if (mnt_req && mnt_gnt) begin
        lk_next.valid  = 1'b1;
        lk_next.thread = dut.u_pf.req_thread;
        lk_next.line   = {mnt_tag, mnt_set};
        lk_next.held   = in_wbb(lk_next.line) || is_victim(lk_next.line);
        if (in_wbb(lk_next.line)) cov_count[C_HELD_LOOKUP_WBB]++;
        if (is_victim(lk_next.line)) cov_count[C_HELD_LOOKUP_VICTIM]++;
        if (rs_slot.valid) cov_count[C_BACK_TO_BACK]++;
      end

      // drops, one cycle late
      for (int t = 0; t < 2; t++) begin
        if (own[t] == 2) cov_count[C_TWO_DROPS]++;
        check(int'(pf_cnt_drop[3*t+:3]) == drop_last[t],
              $sformatf("thread %0d drop count %0d, expected %0d", t, pf_cnt_drop[3*t+:3], drop_last[t]));
        if (drop_last[t] != 0) drops_seen++;
        drop_last[t] = int'(dut.u_pf.cnt_drop[3*t+:3]) + own[t];
      end

      al_slot = rs_next;
      al_slot.valid = rs_slot.valid && !rs_next.held;
      rs_slot = lk_next;
    end else begin
      rs_slot = '0;
      al_slot = '0;
    end
  end

  // STIMULUS
  int    stream_page  [2][STREAMS];
  int    stream_pos   [2][STREAMS];
  int    stream_stride[2][STREAMS];
  int    pending_rsp;
  int    held_pct;

  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic line_t stream_line(int t);
    int s;
    line_t line;
    s = pick(STREAMS);
    if (stream_page[t][s] < 0 || stream_pos[t][s] + stream_stride[t][s] > 63 ||
        stream_pos[t][s] + stream_stride[t][s] < 0) begin
      stream_page[t][s]   = pick(1 << 20);
      stream_stride[t][s] = pick(2) == 1 ? 1 + pick(3) : -1 - pick(3);
      stream_pos[t][s]    = stream_stride[t][s] > 0 ? pick(8) : 63 - pick(8);
    end else begin
      stream_pos[t][s] += stream_stride[t][s];
    end
    line = line_t'(stream_page[t][s]) << 6 | line_t'(stream_pos[t][s]);
    return line;
  endfunction

  // A line the pipeline holds now, to make the checks meet their own lines.
  function automatic line_t near_line();
    case (pick(4))
      0: return {mnt_tag, mnt_set};
      1: return rs_slot.line;
      2: return al_slot.line;
      default: return random_line();
    endcase
  endfunction

  task automatic drive_cycle();
    // training, at most one event kind per pipe
    for (int p = 0; p < 2; p++) begin
      int t;
      t = pick(2);
      trn_valid_s3[p]   = 1'b0;
      pfm_use_first[p]  = 1'b0;
      trn_thread_s3[p]  = pick(2) == 1;
      pfm_use_thread[p] = pick(2) == 1;
      trn_line_s3[p*LINE_W+:LINE_W]  = random_line();
      pfm_use_line[p*LINE_W+:LINE_W] = random_line();
      trn_useful_s3[p] = chance(30);
      if (chance(60)) begin
        if (chance(25)) begin
          pfm_use_first[p]  = 1'b1;
          pfm_use_thread[p] = t[0];
          pfm_use_line[p*LINE_W+:LINE_W] = stream_line(t);
        end else begin
          trn_valid_s3[p]  = 1'b1;
          trn_thread_s3[p] = t[0];
          trn_line_s3[p*LINE_W+:LINE_W] = stream_line(t);
        end
      end
    end

    // lookup response for the grant of the last cycle
    mnt_rsp_valid = pending_rsp != 0;
    mnt_rsp_hit   = pending_rsp != 0 ? chance(20) : chance(50);

    // write-back entries, victim and install
    if (chance(40)) begin
      int e;
      e = pick(WBB_ENTRIES);
      wbb_valid[e] = chance(50);
      wbb_entry[e] = chance(held_pct) ? near_line() : random_line();
    end
    vic_line_valid = chance(40);
    vic_line       = chance(held_pct) ? near_line() : random_line();
    inst_valid     = chance(30);
    inst_line      = chance(held_pct) ? rs_slot.line : random_line();
    pf_sent        = 2'(pick(4));

    // grants once the requests have settled
    #1;
    mnt_gnt = mnt_req && chance(85);
    pending_rsp = mnt_gnt ? 1 : 0;
    pf_req_grant = pf_req_valid && chance(70);
  endtask

  task automatic run_random(int cycles);
    repeat (cycles) begin
      if (chance(1)) pf_degree = {4'(1 + pick(8)), 4'(1 + pick(8))};
      if (chance(2)) pf_enable = chance(70) ? 2'b11 : 2'(pick(4));
      drive_cycle();
      tick();
    end
  endtask

  task automatic quiet(int cycles);
    trn_valid_s3   = 2'b00;
    pfm_use_first  = 2'b00;
    vic_line_valid = 1'b0;
    inst_valid     = 1'b0;
    wbb_valid      = '0;
    repeat (cycles) begin
      mnt_rsp_valid = pending_rsp != 0;
      mnt_rsp_hit   = 1'b0;
      #1;
      mnt_gnt      = mnt_req;
      pending_rsp  = mnt_gnt ? 1 : 0;
      pf_req_grant = pf_req_valid;
      tick();
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    bit          missed;
    seed = 32'h7066_0001;
    void'($value$plusargs("seed=%d", seed));
    rand_state = mix64({32'(seed), 32'h5050_0000});
    $display("tb_pf_port: seed %0d", seed);
    for (int t = 0; t < 2; t++) begin
      for (int s = 0; s < STREAMS; s++) stream_page[t][s] = -1;
    end
    for (int e = 0; e < WBB_ENTRIES; e++) wbb_entry[e] = '0;
    pending_rsp = 0;
    drops_seen  = 0;
    clear_model();

    #1 rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    pf_enable = 2'b11;
    pf_degree = 8'h88;

    phase    = "random, held lines rare";
    held_pct = 10;
    run_random(RANDOM_CYCLES / 2);
    phase    = "random, held lines common";
    held_pct = 60;
    run_random(RANDOM_CYCLES / 2);
    phase = "quiet";
    pf_enable = 2'b11;
    quiet(64);

    // A reset in the middle of traffic empties the pipeline.
    phase = "reset";
    held_pct = 30;
    run_random(200);
    #1 rst_n = 1'b0;
    pending_rsp = 0;
    tick(2);
    check(!pf_req_valid && !mnt_req && pf_cnt_drop == 6'd0, "outputs during reset");
    clear_model();
    rst_n = 1'b1;
    phase = "after reset";
    run_random(2000);
    quiet(64);
    check(drops_seen > 0, "no drop was counted");

    $display("cover counters:");
    missed = 1'b0;
    for (int k = 0; k < COVERS; k++) begin
      $display("  %-45s %0d", cov_name[k], cov_count[k]);
      if (cov_count[k] == 0) missed = 1'b1;
    end
    check(!missed, "a cover counter is zero");
    if (errors != 0) $fatal(1, "tb_pf_port: %0d errors", errors);
    $display("PASS tb_pf_port");
    $finish;
  end

endmodule
