module tb_array;

  `include "lw_defs.vh"

  localparam int SETS = 64;
  localparam int SET_W = 6;
  localparam int TAG_W = 32;
  localparam int MAX_CYC = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic [          1:0] tag_rd_s1;
  logic [  2*SET_W-1:0] tag_set_s1;
  logic [2*8*TAG_W-1:0] tag_row_s2;
  logic [         31:0] state_row_s2;
  logic [          1:0] bank_req_s2;
  logic [         15:0] bank_mask_s2;
  logic [          5:0] bank_way_s2;
  logic [  2*SET_W-1:0] bank_set_s2;
  logic [          1:0] bank_thread_s2;
  logic [          1:0] bank_gnt_s2;
  logic [       1023:0] bank_data_s3;
  logic [          3:0] mnt_req;
  logic [  4*SET_W-1:0] mnt_set;
  logic [  4*TAG_W-1:0] mnt_tag;
  logic [          3:0] mnt_gnt;
  logic [          3:0] mnt_rsp_valid;
  logic [          3:0] mnt_rsp_hit;
  logic [         11:0] mnt_rsp_way;
  logic [          7:0] mnt_rsp_state;
  logic [    SET_W-1:0] vic_set;
  logic [  8*TAG_W-1:0] vic_tag_row;
  logic [         15:0] vic_state_row;
  logic                 inv_valid;
  logic [    SET_W-1:0] inv_set;
  logic [          2:0] inv_way;
  logic                 inst_valid;
  logic [    SET_W-1:0] inst_set;
  logic [          2:0] inst_way;
  logic [    TAG_W-1:0] inst_tag;
  logic [          1:0] inst_state;
  logic [          2:0] stw_valid;
  logic [  3*SET_W-1:0] stw_set;
  logic [          8:0] stw_way;
  logic [          5:0] stw_state;
  logic                 inst_pf;
  logic [          1:0] pfm_use_valid;
  logic [  2*SET_W-1:0] pfm_use_set;
  logic [          5:0] pfm_use_way;
  logic [          1:0] pfm_use_first;
  logic [          3:0] bg_req;
  logic [          3:0] bg_write;
  logic [          3:0] bg_thread;
  logic [         31:0] bg_mask;
  logic [  4*SET_W-1:0] bg_set;
  logic [         11:0] bg_way;
  logic [       2047:0] bg_wdata;
  logic [         31:0] bg_gnt;
  logic [       2047:0] bg_rdata;

  lw_array #(
      .SETS      (SETS),
      .SET_W     (SET_W),
      .TAG_W     (TAG_W),
      .BG_CLIENTS(4)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tag_rd_s1     (tag_rd_s1),
      .tag_set_s1    (tag_set_s1),
      .tag_row_s2    (tag_row_s2),
      .state_row_s2  (state_row_s2),
      .bank_req_s2   (bank_req_s2),
      .bank_mask_s2  (bank_mask_s2),
      .bank_way_s2   (bank_way_s2),
      .bank_set_s2   (bank_set_s2),
      .bank_thread_s2(bank_thread_s2),
      .bank_gnt_s2   (bank_gnt_s2),
      .bank_data_s3  (bank_data_s3),
      .mnt_req       (mnt_req),
      .mnt_set       (mnt_set),
      .mnt_tag       (mnt_tag),
      .mnt_gnt       (mnt_gnt),
      .mnt_rsp_valid (mnt_rsp_valid),
      .mnt_rsp_hit   (mnt_rsp_hit),
      .mnt_rsp_way   (mnt_rsp_way),
      .mnt_rsp_state (mnt_rsp_state),
      .vic_set       (vic_set),
      .vic_tag_row   (vic_tag_row),
      .vic_state_row (vic_state_row),
      .inv_valid     (inv_valid),
      .inv_set       (inv_set),
      .inv_way       (inv_way),
      .inst_valid    (inst_valid),
      .inst_set      (inst_set),
      .inst_way      (inst_way),
      .inst_tag      (inst_tag),
      .inst_state    (inst_state),
      .stw_valid     (stw_valid),
      .stw_set       (stw_set),
      .stw_way       (stw_way),
      .stw_state     (stw_state),
      .inst_pf       (inst_pf),
      .pfm_use_valid (pfm_use_valid),
      .pfm_use_set   (pfm_use_set),
      .pfm_use_way   (pfm_use_way),
      .pfm_use_first (pfm_use_first),
      .bg_req        (bg_req),
      .bg_write      (bg_write),
      .bg_thread     (bg_thread),
      .bg_mask       (bg_mask),
      .bg_set        (bg_set),
      .bg_way        (bg_way),
      .bg_wdata      (bg_wdata),
      .bg_gnt        (bg_gnt),
      .bg_rdata      (bg_rdata)
  );

  // REFERENCE STATE
  logic [TAG_W-1:0] ref_tag[SETS][8];
  logic [1:0] ref_state[SETS][8];
  logic ref_tag_known[SETS][8];
  logic ref_pfm[SETS][8];  // prefetched mark
  logic [63:0] ref_data[8][8][SETS];  // bank, way, set
  logic ref_data_known[8][8][SETS];

  // EXPECTED REGISTERED OUTPUTS
  logic [1:0] exp_row_valid;
  logic [1:0] exp_row_tag_known[8];
  logic [TAG_W-1:0] exp_row_tag[2][8];
  logic [1:0] exp_row_state[2][8];
  logic exp_mnt_valid;
  int exp_mnt_client;
  logic exp_mnt_hit;
  logic [2:0] exp_mnt_way;
  logic [1:0] exp_mnt_state;
  logic [7:0] exp_pipe_rd[2];
  logic [63:0] exp_pipe_word[2][8];
  logic [7:0] exp_bg_rd[4];
  logic [63:0] exp_bg_word[4][8];

  // ARBITRATION MODEL
  int bg_wait[4][16];
  int last_two_thread[16];  // -1 until the first two-thread contest
  int max_bg_wait;
  int two_thread_contests;
  int wins[2];

  int cycle;
  int checks;
  int pfm_first_seen;

  task automatic fail(input string msg);
    $fatal(1, "tb_array cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYC) $fatal(1, "tb_array watchdog expired");
  end

  task automatic idle_inputs();
    tag_rd_s1      = '0;
    tag_set_s1     = '0;
    bank_req_s2    = '0;
    bank_mask_s2   = '0;
    bank_way_s2    = '0;
    bank_set_s2    = '0;
    bank_thread_s2 = '0;
    mnt_req        = '0;
    mnt_set        = '0;
    mnt_tag        = '0;
    vic_set        = '0;
    inv_valid      = 1'b0;
    inv_set        = '0;
    inv_way        = '0;
    inst_valid     = 1'b0;
    inst_set       = '0;
    inst_way       = '0;
    inst_tag       = '0;
    inst_state     = '0;
    stw_valid      = '0;
    stw_set        = '0;
    stw_way        = '0;
    stw_state      = '0;
    inst_pf        = 1'b0;
    pfm_use_valid  = '0;
    pfm_use_set    = '0;
    pfm_use_way    = '0;
    bg_req         = '0;
    bg_write       = '0;
    bg_thread      = '0;
    bg_mask        = '0;
    bg_set         = '0;
    bg_way         = '0;
    bg_wdata       = '0;
  endtask

  // CHECK REGISTERED OUTPUTS OF THE LAST CYCLE
  task automatic check_registered();
    for (int p = 0; p < 2; p++) begin
      if (exp_row_valid[p]) begin
        for (int w = 0; w < 8; w++) begin
          if (state_row_s2[16*p+2*w+:2] !== exp_row_state[p][w])
            fail($sformatf("pipe %0d state way %0d", p, w));
          if (exp_row_tag_known[w][p] && tag_row_s2[(8*p+w)*TAG_W+:TAG_W] !== exp_row_tag[p][w])
            fail($sformatf("pipe %0d tag way %0d", p, w));
          checks++;
        end
      end
      for (int b = 0; b < 8; b++) begin
        if (exp_pipe_rd[p][b]) begin
          if (bank_data_s3[512*p+64*b+:64] !== exp_pipe_word[p][b])
            fail($sformatf(
                 "pipe %0d bank %0d data %h exp %h",
                 p,
                 b,
                 bank_data_s3[512*p+64*b+:64],
                 exp_pipe_word[p][b]
                 ));
          checks++;
        end
      end
    end
    for (int c = 0; c < 4; c++) begin
      for (int b = 0; b < 8; b++) begin
        if (exp_bg_rd[c][b]) begin
          if (bg_rdata[512*c+64*b+:64] !== exp_bg_word[c][b])
            fail($sformatf(
                 "background %0d bank %0d data %h exp %h",
                 c,
                 b,
                 bg_rdata[512*c+64*b+:64],
                 exp_bg_word[c][b]
                 ));
          checks++;
        end
      end
    end
    if (mnt_rsp_valid !== (exp_mnt_valid ? (4'b0001 << exp_mnt_client) : 4'b0000))
      fail("mnt_rsp_valid");
    if (exp_mnt_valid) begin
      if (mnt_rsp_hit[exp_mnt_client] !== exp_mnt_hit) fail("maintenance hit");
      if (exp_mnt_hit && mnt_rsp_way[3*exp_mnt_client+:3] !== exp_mnt_way) fail("maintenance way");
      if (exp_mnt_hit && mnt_rsp_state[2*exp_mnt_client+:2] !== exp_mnt_state)
        fail("maintenance state");
      checks++;
    end
  endtask

  // COMBINATIONAL CHECKS, EXPECTATIONS AND REFERENCE UPDATE FOR THIS CYCLE
  task automatic evaluate(input bit check_arb);
    logic [      1:0] lk_state   [ 8];
    logic [TAG_W-1:0] lk_tag     [ 8];
    int               client;
    logic [SET_W-1:0] s;
    logic [TAG_W-1:0] t;
    logic [      5:0] cont       [16];
    logic [      5:0] won        [16];
    logic [      5:0] thr;
    logic [     15:0] load_claim;

    // victim row
    for (int w = 0; w < 8; w++) begin
      if (vic_state_row[2*w+:2] !== ref_state[vic_set][w]) fail("victim state row");
      if (ref_tag_known[vic_set][w] && vic_tag_row[w*TAG_W+:TAG_W] !== ref_tag[vic_set][w])
        fail("victim tag row");
    end

    // pipe rows, read before this cycle's writes
    for (int p = 0; p < 2; p++) begin
      exp_row_valid[p] = tag_rd_s1[p];
      for (int w = 0; w < 8; w++) begin
        exp_row_state[p][w]     = ref_state[tag_set_s1[p*SET_W+:SET_W]][w];
        exp_row_tag[p][w]       = ref_tag[tag_set_s1[p*SET_W+:SET_W]][w];
        exp_row_tag_known[w][p] = ref_tag_known[tag_set_s1[p*SET_W+:SET_W]][w];
      end
    end

    // maintenance grant and result after this cycle's writes, lowest index first
    client = -1;
    for (int c = 3; c >= 0; c--) if (mnt_req[c]) client = c;
    if (mnt_gnt !== (client < 0 ? 4'b0000 : (4'b0001 << client))) fail("mnt_gnt");
    exp_mnt_valid = client >= 0;
    if (client >= 0) begin
      exp_mnt_client = client;
      s = mnt_set[client*SET_W+:SET_W];
      t = mnt_tag[client*TAG_W+:TAG_W];
      for (int w = 0; w < 8; w++) begin
        lk_state[w] = ref_state[s][w];
        lk_tag[w]   = ref_tag[s][w];
      end
      if (inv_valid && inv_set == s) lk_state[inv_way] = LW_ST_I;
      if (inst_valid && inst_set == s) begin
        lk_state[inst_way] = inst_state;
        lk_tag[inst_way]   = inst_tag;
      end
      for (int c = 0; c < 3; c++) begin
        if (stw_valid[c] && stw_set[c*SET_W+:SET_W] == s)
          lk_state[stw_way[3*c+:3]] = stw_state[2*c+:2];
      end
      exp_mnt_hit = 1'b0;
      for (int w = 0; w < 8; w++) begin
        if (lk_state[w] != LW_ST_I && lk_tag[w] == t) begin
          if (exp_mnt_hit) fail("test built two valid ways with one tag");
          exp_mnt_hit   = 1'b1;
          exp_mnt_way   = w[2:0];
          exp_mnt_state = lk_state[w];
        end
      end
    end

    // data grants seen on the ports
    thr = {bg_thread, bank_thread_s2};
    load_claim = '0;
    for (int m = 0; m < 16; m++) begin
      cont[m] = '0;
      won[m]  = '0;
    end
    for (int p = 0; p < 2; p++) begin
      exp_pipe_rd[p] = '0;
      if (bank_req_s2[p]) begin
        for (int b = 0; b < 8; b++) begin
          if (bank_mask_s2[8*p+b]) begin
            cont[2*b+bank_way_s2[3*p+2]][p] = 1'b1;
            load_claim[2*b+bank_way_s2[3*p+2]] = 1'b1;
            if (bank_gnt_s2[p]) begin
              won[2*b+bank_way_s2[3*p+2]][p] = 1'b1;
              exp_pipe_rd[p][b] = 1'b1;
              exp_pipe_word[p][b] = ref_data[b][bank_way_s2[3*p+:3]][bank_set_s2[p*SET_W+:SET_W]];
              if (!ref_data_known[b][bank_way_s2[3*p+:3]][bank_set_s2[p*SET_W+:SET_W]])
                exp_pipe_rd[p][b] = 1'b0;
            end
          end
        end
      end else if (bank_gnt_s2[p]) begin
        fail("load grant without a request");
      end
    end
    for (int c = 0; c < 4; c++) begin
      exp_bg_rd[c] = '0;
      for (int b = 0; b < 8; b++) begin
        int m;
        m = 2 * b + bg_way[3*c+2];
        if (bg_gnt[8*c+b] && !(bg_req[c] && bg_mask[8*c+b]))
          fail("background grant without a request");
        if (bg_req[c] && bg_mask[8*c+b]) begin
          if (!load_claim[m] || bg_wait[c][m] >= 8) cont[m][2+c] = 1'b1;
          if (bg_gnt[8*c+b]) begin
            won[m][2+c] = 1'b1;
            if (bg_write[c]) begin
              ref_data[b][bg_way[3*c+:3]][bg_set[c*SET_W+:SET_W]] = bg_wdata[512*c+64*b+:64];
              ref_data_known[b][bg_way[3*c+:3]][bg_set[c*SET_W+:SET_W]] = 1'b1;
            end else if (ref_data_known[b][bg_way[3*c+:3]][bg_set[c*SET_W+:SET_W]]) begin
              exp_bg_rd[c][b]   = 1'b1;
              exp_bg_word[c][b] = ref_data[b][bg_way[3*c+:3]][bg_set[c*SET_W+:SET_W]];
            end
          end
        end
      end
    end

    // arbitration rules per macro
    if (check_arb) begin
      for (int m = 0; m < 16; m++) begin
        if (!$onehot0(won[m])) fail($sformatf("macro %0d has two winners", m));
        if ((won[m] & ~cont[m]) != 0)
          fail($sformatf("macro %0d granted to a non-contender %b %b", m, won[m], cont[m]));
        if (cont[m] != 0 && won[m] == 0)
          fail($sformatf("macro %0d idle with contenders %b", m, cont[m]));
        if ((cont[m] & thr) != 0 && (cont[m] & ~thr) != 0) begin
          int wt;
          wt = (won[m] & thr) != 0 ? 1 : 0;
          if (wt == last_two_thread[m])
            fail($sformatf("macro %0d won twice in a row by thread %0d", m, wt));
          last_two_thread[m] = wt;
          two_thread_contests++;
          wins[wt]++;
        end
      end
    end
    for (int c = 0; c < 4; c++) begin
      for (int m = 0; m < 16; m++) begin
        if (bg_req[c] && bg_mask[8*c+m/2] && bg_way[3*c+2] == m % 2 && !won[m][2+c])
          bg_wait[c][m]++;
        else bg_wait[c][m] = 0;
        if (bg_wait[c][m] > max_bg_wait) max_bg_wait = bg_wait[c][m];
      end
    end

    // first use of a marked way, pipe 0 first
    for (int p = 0; p < 2; p++) begin
      logic exp_first;
      exp_first = pfm_use_valid[p] && ref_pfm[pfm_use_set[p*SET_W+:SET_W]][pfm_use_way[3*p+:3]];
      if (p == 1 && pfm_use_valid[0] && pfm_use_set[0+:SET_W] == pfm_use_set[SET_W+:SET_W] &&
          pfm_use_way[2:0] == pfm_use_way[5:3])
        exp_first = 1'b0;
      if (pfm_use_first[p] !== exp_first)
        fail($sformatf("pipe %0d pfm_use_first %b exp %b", p, pfm_use_first[p], exp_first));
      if (exp_first) pfm_first_seen++;
      checks++;
    end

    // tag, state and mark writes
    if (inv_valid) begin
      ref_state[inv_set][inv_way] = LW_ST_I;
      ref_pfm[inv_set][inv_way]   = 1'b0;
    end
    for (int p = 0; p < 2; p++) begin
      if (pfm_use_valid[p]) ref_pfm[pfm_use_set[p*SET_W+:SET_W]][pfm_use_way[3*p+:3]] = 1'b0;
    end
    if (inst_valid) begin
      ref_state[inst_set][inst_way]     = inst_state;
      ref_tag[inst_set][inst_way]       = inst_tag;
      ref_tag_known[inst_set][inst_way] = 1'b1;
      ref_pfm[inst_set][inst_way]       = inst_pf;
    end
    for (int c = 0; c < 3; c++) begin
      if (stw_valid[c]) begin
        ref_state[stw_set[c*SET_W+:SET_W]][stw_way[3*c+:3]] = stw_state[2*c+:2];
        if (stw_state[2*c+:2] == LW_ST_I) ref_pfm[stw_set[c*SET_W+:SET_W]][stw_way[3*c+:3]] = 1'b0;
      end
    end
  endtask

  // ONE CYCLE: inputs are set by the caller before the negedge step
  task automatic step(input bit check_arb = 1'b1);
    #1;
    evaluate(check_arb);
    @(negedge clk);
    check_registered();
  endtask

  // unique tag per way, so one tag never sits in two valid ways of a set
  function automatic logic [TAG_W-1:0] make_tag(input logic [2:0] way);
    return {$urandom(), way} & {TAG_W{1'b1}};
  endfunction

  // TAG AND STATE TESTS
  task automatic test_tags_directed();
    logic [TAG_W-1:0] t;
    // reset leaves every state I
    for (int s = 0; s < SETS; s += 2) begin
      idle_inputs();
      tag_rd_s1  = 2'b11;
      tag_set_s1 = {s[SET_W-1:0] + 6'd1, s[SET_W-1:0]};
      vic_set    = s[SET_W-1:0];
      step();
    end

    // install, then read before write in one cycle
    t = make_tag(3'd3);
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd5;
    inst_way   = 3'd3;
    inst_tag   = t;
    inst_state = LW_ST_E;
    tag_rd_s1  = 2'b01;
    tag_set_s1 = {6'd0, 6'd5};
    step();
    if (state_row_s2[7:6] !== LW_ST_I) fail("pipe read saw a write of its own cycle");
    idle_inputs();
    tag_rd_s1  = 2'b10;
    tag_set_s1 = {6'd5, 6'd0};
    step();
    if (state_row_s2[16+6+:2] !== LW_ST_E) fail("install not visible in the next cycle");

    // lookup in the cycle the way is taken away sees a miss
    idle_inputs();
    mnt_req   = 2'b10;
    mnt_set   = {6'd5, 6'd0};
    mnt_tag   = {t, 32'd0};
    inv_valid = 1'b1;
    inv_set   = 6'd5;
    inv_way   = 3'd3;
    step();
    if (mnt_rsp_valid !== 2'b10 || mnt_rsp_hit[1] !== 1'b0)
      fail("lookup missed the same-cycle invalidation");

    // lookup in the install cycle hits, probe wins over drain
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd5;
    inst_way   = 3'd6;
    t          = make_tag(3'd6);
    inst_tag   = t;
    inst_state = LW_ST_S;
    mnt_req    = 2'b11;
    mnt_set    = {6'd5, 6'd5};
    mnt_tag    = {32'd0, t};
    step();
    if (mnt_rsp_valid !== 2'b01 || mnt_rsp_hit[0] !== 1'b1 || mnt_rsp_way[2:0] !== 3'd6 || mnt_rsp_state[1:0] !== LW_ST_S)
      fail("lookup did not see the same-cycle install");

    // state write and drain lookup in one cycle
    idle_inputs();
    stw_valid = 2'b10;
    stw_set   = {6'd5, 6'd0};
    stw_way   = {3'd6, 3'd0};
    stw_state = {LW_ST_M, 2'b00};
    mnt_req   = 2'b10;
    mnt_set   = {6'd5, 6'd0};
    mnt_tag   = {t, 32'd0};
    step();
    if (mnt_rsp_hit[1] !== 1'b1 || mnt_rsp_state[3:2] !== LW_ST_M)
      fail("lookup did not see the same-cycle state write");
  endtask

  // MAINTENANCE REQUESTER 3 AND PREFETCHED MARK
  task automatic test_mnt_prefetch();
    logic [TAG_W-1:0] t;
    t = make_tag(3'd2);
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd9;
    inst_way   = 3'd2;
    inst_tag   = t;
    inst_state = LW_ST_S;
    step();

    // requester 3 is granted only when it asks alone
    for (int r = 1; r < 16; r++) begin
      idle_inputs();
      mnt_req = 4'(r);
      mnt_set = {4{6'd9}};
      mnt_tag = {4{t}};
      #1;
      if (mnt_gnt[3] !== (r == 8)) fail($sformatf("requester 3 grant with requests %b", mnt_req));
      step();
      if (r == 8 && (mnt_rsp_valid !== 4'b1000 || mnt_rsp_hit[3] !== 1'b1 ||
                     mnt_rsp_way[9+:3] !== 3'd2 || mnt_rsp_state[6+:2] !== LW_ST_S))
        fail("requester 3 answer");
    end

    // requester 3 looking up another line misses
    idle_inputs();
    mnt_req = 4'b1000;
    mnt_set = {6'd9, 18'd0};
    mnt_tag = {t ^ 32'h100, 96'd0};
    step();
    if (mnt_rsp_valid !== 4'b1000 || mnt_rsp_hit[3] !== 1'b0) fail("requester 3 miss answer");

    // install with inst_pf marks the way, the first use clears it, a second use does not count
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd9;
    inst_way   = 3'd4;
    inst_tag   = make_tag(3'd4);
    inst_state = LW_ST_E;
    inst_pf    = 1'b1;
    step();
    idle_inputs();
    pfm_use_valid = 2'b10;
    pfm_use_set   = {6'd9, 6'd0};
    pfm_use_way   = {3'd4, 3'd0};
    #1;
    if (pfm_use_first !== 2'b10) fail("first use of a line installed with inst_pf");
    step();
    #1;
    if (pfm_use_first !== 2'b00) fail("second first use of one line");
    step();

    // an install without inst_pf leaves the way unmarked
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd9;
    inst_way   = 3'd5;
    inst_tag   = make_tag(3'd5);
    inst_state = LW_ST_S;
    step();
    idle_inputs();
    pfm_use_valid = 2'b01;
    pfm_use_set   = {6'd0, 6'd9};
    pfm_use_way   = {3'd0, 3'd5};
    #1;
    if (pfm_use_first !== 2'b00) fail("first use of a line installed without inst_pf");
    step();

    // both pipes use one marked way in one cycle, pipe 0 wins
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd9;
    inst_way   = 3'd6;
    inst_tag   = make_tag(3'd6);
    inst_state = LW_ST_S;
    inst_pf    = 1'b1;
    step();
    idle_inputs();
    pfm_use_valid = 2'b11;
    pfm_use_set   = {6'd9, 6'd9};
    pfm_use_way   = {3'd6, 3'd6};
    #1;
    if (pfm_use_first !== 2'b01) fail("pipe 0 must win a first use of one way");
    step();
    #1;
    if (pfm_use_first !== 2'b00) fail("second first use after a shared use");
    step();

    // an invalidation clears the mark
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd9;
    inst_way   = 3'd7;
    inst_tag   = make_tag(3'd7);
    inst_state = LW_ST_S;
    inst_pf    = 1'b1;
    step();
    idle_inputs();
    inv_valid = 1'b1;
    inv_set   = 6'd9;
    inv_way   = 3'd7;
    step();
    idle_inputs();
    pfm_use_valid = 2'b01;
    pfm_use_set   = {6'd0, 6'd9};
    pfm_use_way   = {3'd0, 3'd7};
    #1;
    if (pfm_use_first !== 2'b00) fail("mark survived an invalidation");
    step();

    // a state write to I clears the mark, one to S keeps it
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd9;
    inst_way   = 3'd1;
    inst_tag   = make_tag(3'd1);
    inst_state = LW_ST_E;
    inst_pf    = 1'b1;
    step();
    idle_inputs();
    stw_valid = 3'b100;
    stw_set   = {6'd9, 12'd0};
    stw_way   = {3'd1, 6'd0};
    stw_state = {LW_ST_S, 4'd0};
    step();
    idle_inputs();
    stw_valid = 3'b001;
    stw_set   = {12'd0, 6'd9};
    stw_way   = {6'd0, 3'd1};
    stw_state = {4'd0, LW_ST_I};
    step();
    idle_inputs();
    pfm_use_valid = 2'b10;
    pfm_use_set   = {6'd9, 6'd0};
    pfm_use_way   = {3'd1, 3'd0};
    #1;
    if (pfm_use_first !== 2'b00) fail("mark survived a state write to I");
    step();

    // reinstalling a marked way without inst_pf clears the mark
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd10;
    inst_way   = 3'd0;
    inst_tag   = make_tag(3'd0);
    inst_state = LW_ST_S;
    inst_pf    = 1'b1;
    step();
    idle_inputs();
    inst_valid = 1'b1;
    inst_set   = 6'd10;
    inst_way   = 3'd0;
    inst_tag   = make_tag(3'd0);
    inst_state = LW_ST_S;
    step();
    idle_inputs();
    pfm_use_valid = 2'b01;
    pfm_use_set   = {6'd0, 6'd10};
    pfm_use_way   = {3'd0, 3'd0};
    #1;
    if (pfm_use_first !== 2'b00) fail("install without inst_pf kept the old mark");
    step();
  endtask

  task automatic test_tags_random(input int n);
    // known tags in the sets under test before any state write makes them valid
    for (int s = 0; s < 8; s++) begin
      for (int w = 0; w < 8; w++) begin
        idle_inputs();
        inst_valid = 1'b1;
        inst_set   = 6'(s);
        inst_way   = 3'(w);
        inst_tag   = make_tag(3'(w));
        inst_state = LW_ST_I;
        step();
      end
    end
    for (int i = 0; i < n; i++) begin
      logic [SET_W-1:0] ws [5];
      logic [      2:0] ww [5];
      logic [      4:0] wv;
      idle_inputs();
      tag_rd_s1  = $urandom_range(0, 3);
      tag_set_s1 = {$urandom_range(0, SETS - 1), $urandom_range(0, SETS - 1)};
      vic_set    = $urandom_range(0, SETS - 1);
      for (int k = 0; k < 5; k++) begin
        ws[k] = $urandom_range(0, 7);  // few sets, so reads and writes meet often
        ww[k] = $urandom_range(0, 7);
        wv[k] = ($urandom_range(0, 2) == 0);
        for (int j = 0; j < k; j++) if (wv[j] && ws[j] == ws[k] && ww[j] == ww[k]) wv[k] = 1'b0;
      end
      inv_valid  = wv[0];
      inv_set    = ws[0];
      inv_way    = ww[0];
      inst_valid = wv[1];
      inst_set   = ws[1];
      inst_way   = ww[1];
      inst_tag   = make_tag(ww[1]);
      inst_state = $urandom_range(1, 3);
      inst_pf    = $urandom_range(0, 1);
      stw_valid  = wv[4:2];
      stw_set    = {ws[4], ws[3], ws[2]};
      stw_way    = {ww[4], ww[3], ww[2]};
      stw_state  = {2'($urandom_range(0, 3)), 2'($urandom_range(0, 3)), 2'($urandom_range(0, 3))};
      mnt_req    = $urandom_range(0, 15);
      // Uses never name the way being installed, which held no line a load could hit.
      for (int p = 0; p < 2; p++) begin
        pfm_use_valid[p]            = $urandom_range(0, 2) == 0;
        pfm_use_set[p*SET_W+:SET_W] = (p == 1 && $urandom_range(0, 3) == 0) ? pfm_use_set[0+:SET_W] :
            SET_W'($urandom_range(0, 7));
        pfm_use_way[3*p+:3]         = (p == 1 && $urandom_range(0, 1) == 0) ? pfm_use_way[2:0] :
            3'($urandom_range(0, 7));
        if (inst_valid && pfm_use_set[p*SET_W+:SET_W] == inst_set && pfm_use_way[3*p+:3] == inst_way)
          pfm_use_valid[p] = 1'b0;
      end
      for (int c = 0; c < 4; c++) begin
        logic [SET_W-1:0] s;
        s = $urandom_range(0, 7);
        mnt_set[c*SET_W+:SET_W] = s;
        mnt_tag[c*TAG_W+:TAG_W] = ($urandom_range(0, 3) == 0) ? make_tag(3'($urandom_range(0, 7))) :
            ref_tag[s][$urandom_range(0, 7)];
      end
      step();
    end
  endtask

  // ARBITRATION TESTS
  task automatic test_fairness(input int n);
    int         prev;
    int         won0;
    logic [1:0] gnt;
    prev = -1;
    won0 = 0;
    for (int i = 0; i < n; i++) begin
      idle_inputs();
      bank_req_s2    = 2'b11;
      bank_mask_s2   = 16'h0101;
      bank_way_s2    = {3'd1, 3'd2};
      bank_set_s2    = {6'd9, 6'd4};
      bank_thread_s2 = 2'b10;
      #1;
      gnt = bank_gnt_s2;
      step();
      if (gnt != 2'b01 && gnt != 2'b10) fail("two same-macro loads need exactly one grant");
      if (gnt[0]) won0++;
      if (prev >= 0 && gnt == 2'(prev)) fail("a thread won a contended macro twice in a row");
      prev = gnt;
    end
    if (won0 != n / 2) fail($sformatf("uneven split %0d of %0d", won0, n));
    $display("tb_array: fairness, thread 0 won %0d of %0d contended cycles", won0, n);
  endtask

  task automatic test_bg_bound(input bit same_thread);
    int         waited;
    logic [7:0] gnt;
    waited = -1;
    for (int i = 0; i < 16 && waited < 0; i++) begin
      idle_inputs();
      bank_req_s2    = 2'b01;
      bank_mask_s2   = 16'h0008;
      bank_way_s2    = {3'd0, 3'd5};
      bank_set_s2    = {6'd0, 6'd3};
      bank_thread_s2 = 2'b00;
      bg_req         = 4'b0001;
      bg_write       = 4'b0001;
      bg_thread      = same_thread ? 4'b0000 : 4'b0001;
      bg_mask        = 32'h0000_0018;  // banks 3 and 4, the load holds bank 3
      bg_way         = 12'd6;
      bg_set         = 24'd12;
      for (int b = 0; b < 8; b++) bg_wdata[64*b+:64] = {$urandom(), $urandom()};
      #1;
      gnt = bg_gnt[7:0];
      step();
      if (i == 0 && !gnt[4]) fail("background not granted a free macro at once");
      if (gnt[3]) waited = i;
    end
    if (waited < 8 || waited > 9)
      fail($sformatf("background on a claimed macro granted after %0d cycles", waited));
    $display(
        "tb_array: background behind a load on every cycle granted after %0d cycles (thread %s)",
        waited, same_thread ? "same" : "other");
  endtask

  task automatic test_two_bank_load();
    idle_inputs();
    bank_req_s2    = 2'b11;
    bank_mask_s2   = {8'h08, 8'h0C};  // pipe 0 banks 2 and 3, pipe 1 bank 3
    bank_way_s2    = {3'd1, 3'd2};
    bank_set_s2    = {6'd1, 6'd1};
    bank_thread_s2 = 2'b10;
    #1;
    if (bank_gnt_s2 != 2'b01 && bank_gnt_s2 != 2'b10)
      fail("two-bank load conflict needs exactly one full grant");
    step();
  endtask

  // Two loads on the same two macros: one may see a split grant, the same
  // conflict in the next cycle must then go to exactly one of them.
  task automatic test_split();
    int         splits;
    bit         last_split;
    logic [1:0] gnt;
    splits = 0;
    last_split = 1'b0;
    for (int i = 0; i < 60; i++) begin
      idle_inputs();
      bank_req_s2    = 2'b11;
      bank_way_s2    = {3'd2, 3'd1};
      bank_set_s2    = {6'd7, 6'd8};
      bank_thread_s2 = (i < 30) ? 2'b10 : 2'b00;  // turn by thread, then round robin in one thread
      if (i % 3 == 0) begin
        bank_mask_s2 = {8'h04, 8'h04};  // bank 2 only, moves its turn state alone
        step(1'b0);
        last_split = 1'b0;
      end else begin
        bank_mask_s2 = {8'h0C, 8'h0C};
        #1;
        gnt = bank_gnt_s2;
        step(1'b0);
        if (gnt == 2'b11) fail("two loads granted one macro");
        if (gnt == 2'b00) begin
          if (last_split) fail("split grant repeated on the same conflict");
          splits++;
          last_split = 1'b1;
        end else begin
          last_split = 1'b0;
        end
      end
    end
    if (splits == 0) fail("split grant never exercised");
    for (int m = 0; m < 16; m++) last_two_thread[m] = -1;
    $display("tb_array: %0d split grants on shared two-macro loads, none repeated", splits);
  endtask

  // DATA TESTS
  task automatic fill_all();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < 8; w++) begin
        logic [  7:0] left;
        logic [511:0] line;
        for (int b = 0; b < 8; b++) line[64*b+:64] = {$urandom(), $urandom()};
        left = 8'hFF;
        while (left != 0) begin
          idle_inputs();
          bg_req    = 4'b0001;
          bg_write  = 4'b0001;
          bg_thread = 4'($urandom_range(0, 1));
          bg_mask   = {24'd0, left};
          bg_way    = 12'(w);
          bg_set    = 24'(s);
          bg_wdata  = {1536'd0, line};
          #1;
          left = left & ~bg_gnt[7:0];
          step();
        end
      end
    end
  endtask

  task automatic random_traffic(input int n);
    for (int i = 0; i < n; i++) begin
      logic [15:0] used_bank_pipe;
      idle_inputs();
      for (int p = 0; p < 2; p++) begin
        bank_req_s2[p]              = $urandom_range(0, 3) != 0;
        bank_mask_s2[8*p+:8]        = 8'd1 << $urandom_range(0, 3);  // low banks, to collide often
        bank_way_s2[3*p+:3]         = $urandom_range(0, 7);
        bank_set_s2[p*SET_W+:SET_W] = $urandom_range(0, SETS - 1);
        bank_thread_s2[p]           = $urandom_range(0, 1);
      end
      for (int c = 0; c < 4; c++) begin
        bg_req[c]              = $urandom_range(0, 2) == 0;
        bg_write[c]            = (c < 2) && ($urandom_range(0, 1) == 0);
        bg_thread[c]           = $urandom_range(0, 1);
        bg_mask[8*c+:8]        = $urandom_range(1, 255);
        bg_way[3*c+:3]         = $urandom_range(0, 7);
        bg_set[c*SET_W+:SET_W] = $urandom_range(0, SETS - 1);
        for (int b = 0; b < 8; b++) bg_wdata[512*c+64*b+:64] = {$urandom(), $urandom()};
      end
      step();
    end
  endtask

  // Background clients keep asking for the rest, against loads on every cycle.
  task automatic sustained_traffic(input int n);
    logic [      7:0] left[4];
    logic [      2:0] way [4];
    logic [SET_W-1:0] set [4];
    logic [      3:0] thr;
    for (int c = 0; c < 4; c++) left[c] = 0;
    for (int i = 0; i < n; i++) begin
      idle_inputs();
      for (int c = 0; c < 4; c++) begin
        if (left[c] == 0) begin
          left[c] = $urandom_range(1, 255);
          way[c]  = $urandom_range(0, 7);
          set[c]  = $urandom_range(0, SETS - 1);
          thr[c]  = $urandom_range(0, 1);
        end
        bg_req[c]              = 1'b1;
        bg_write[c]            = (c < 2);
        bg_thread[c]           = thr[c];
        bg_mask[8*c+:8]        = left[c];
        bg_way[3*c+:3]         = way[c];
        bg_set[c*SET_W+:SET_W] = set[c];
        for (int b = 0; b < 8; b++) bg_wdata[512*c+64*b+:64] = {$urandom(), $urandom()};
      end
      for (int p = 0; p < 2; p++) begin
        bank_req_s2[p]              = 1'b1;
        bank_mask_s2[8*p+:8]        = 8'd1 << $urandom_range(0, 7);
        bank_way_s2[3*p+:3]         = $urandom_range(0, 7);
        bank_set_s2[p*SET_W+:SET_W] = $urandom_range(0, SETS - 1);
        bank_thread_s2[p]           = $urandom_range(0, 1);
      end
      #1;
      for (int c = 0; c < 4; c++) left[c] = left[c] & ~bg_gnt[8*c+:8];
      step();
    end
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    pfm_first_seen = 0;
    max_bg_wait = 0;
    two_thread_contests = 0;
    wins[0] = 0;
    wins[1] = 0;
    void'($urandom(32'h1EE0A5D));
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < 8; w++) begin
        ref_state[s][w] = LW_ST_I;
        ref_tag_known[s][w] = 1'b0;
        ref_pfm[s][w] = 1'b0;
        for (int b = 0; b < 8; b++) ref_data_known[b][w][s] = 1'b0;
      end
    end
    for (int m = 0; m < 16; m++) begin
      last_two_thread[m] = -1;
      for (int c = 0; c < 4; c++) bg_wait[c][m] = 0;
    end
    exp_row_valid = '0;
    exp_mnt_valid = 1'b0;
    exp_pipe_rd   = '{default: '0};
    exp_bg_rd     = '{default: '0};
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_tags_directed();
    test_mnt_prefetch();
    test_tags_random(4000);
    test_fairness(100);
    test_bg_bound(1'b0);
    test_bg_bound(1'b1);
    test_two_bank_load();
    test_split();
    fill_all();
    random_traffic(20000);
    sustained_traffic(20000);

    $display(
        "tb_array: %0d checks, %0d two-thread contests (thread 0 %0d, thread 1 %0d), longest background wait %0d",
        checks, two_thread_contests, wins[0], wins[1], max_bg_wait);
    if (pfm_first_seen == 0) fail("no first use of a marked way in the whole run");
    $display("tb_array: %0d first uses of marked ways", pfm_first_seen);
    $display("PASS tb_array");
    $finish;
  end

endmodule
