module tb_evict;

  `include "lw_defs.vh"

  localparam int MSHRS = 16;
  localparam int MSHR_IDX_W = 4;
  localparam int WBB_ENTRIES = 8;
  localparam int WBB_THREAD_MAX = 6;
  localparam int WBB_IDX_W = 3;
  localparam int SETS = 64;
  localparam int SET_W = 6;
  localparam int PA_W = 44;
  localparam int TAG_W = 32;
  localparam int LINE_W = 38;
  localparam int SRC_W = 4;
  localparam int WATCHDOG = 400000;
  localparam int RANDOM_CYCLES = 30000;
  localparam int RECORDS = 256;

  // CLOCK, RESET AND CYCLE WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  // the agent takes transfers from the first edge after reset
  logic up_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_q <= 1'b0;
    else up_q <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // RANDOM STREAMS
  // Each process that draws stimulus has a stream of its own, seeded from +seed and the
  // stream number. The simulator's shared generator is not used, because the order in which
  // processes take from it at one edge changes with build options such as coverage.
  localparam int STREAM_SEQUENCE = 0;  // test sequence
  localparam int STREAM_BANKS = 1;  // bank grants
  localparam int STREAM_MONITOR = 2;  // ReleaseAck delays
  localparam int STREAM_L2 = 3;  // L2 ready and ReleaseAck data
  localparam int STREAM_MSHR = 4;  // MSHR stand-in and its grants
  localparam int STREAM_PROBES = 5;
  localparam int STREAM_PINS = 6;
  localparam int STREAMS = 7;

  longint unsigned stream_state[STREAMS];
  longint unsigned stream_sum  [STREAMS];
  int              stream_draws[STREAMS];

  // SplitMix64 output mix
  function automatic longint unsigned mix64(longint unsigned z);
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic void seed_streams(int unsigned seed);
    for (int k = 0; k < STREAMS; k++) begin
      stream_state[k] = mix64({32'(seed), 32'(k)});
      stream_sum[k]   = 64'hCBF2_9CE4_8422_2325;
      stream_draws[k] = 0;
    end
  endfunction

  function automatic int unsigned draw(int stream);
    longint unsigned value;
    stream_state[stream] += 64'h9E37_79B9_7F4A_7C15;
    value = mix64(stream_state[stream]);
    stream_sum[stream] = (stream_sum[stream] ^ value) * 64'h0000_0100_0000_01B3;
    stream_draws[stream]++;
    return value[63:32];
  endfunction

  // CONFIGURATION
  logic [                   7:0] way_mask_t0 = 8'hFF;
  logic [                   7:0] way_mask_t1 = 8'hFF;
  logic [                   3:0] mshr_floor = 4'd4;

  // VICTIM REQUESTS (directed or MSHR stand-in)
  logic                          sm_on = 1'b0;
  logic                          d_vic_valid = 1'b0;
  logic [        MSHR_IDX_W-1:0] d_vic_mshr = '0;
  logic                          d_vic_thread = 1'b0;
  logic [             SET_W-1:0] d_vic_set = '0;
  logic                          sm_vic_valid;
  logic [        MSHR_IDX_W-1:0] sm_vic_mshr;
  logic                          sm_vic_thread;
  logic [             SET_W-1:0] sm_vic_set;

  wire                           vic_req_valid = sm_on ? sm_vic_valid : d_vic_valid;
  wire  [        MSHR_IDX_W-1:0] vic_req_mshr = sm_on ? sm_vic_mshr : d_vic_mshr;
  wire                           vic_req_thread = sm_on ? sm_vic_thread : d_vic_thread;
  wire  [             SET_W-1:0] vic_req_set = sm_on ? sm_vic_set : d_vic_set;
  wire                           vic_gnt;
  wire  [                   2:0] vic_way;
  wire                           vic_settled_valid;
  wire  [        MSHR_IDX_W-1:0] vic_settled_mshr;
  wire                           vic_line_valid;
  wire  [            LINE_W-1:0] vic_line;

  // RESERVATIONS
  logic [             MSHRS-1:0] d_rsv_valid = '0;
  logic [       MSHRS*SET_W-1:0] d_rsv_set = '0;
  logic [           MSHRS*3-1:0] d_rsv_way = '0;
  logic [             MSHRS-1:0] sm_rsv_valid = '0;
  logic [       MSHRS*SET_W-1:0] sm_rsv_set = '0;
  logic [           MSHRS*3-1:0] sm_rsv_way = '0;

  wire  [             MSHRS-1:0] rsv_valid = sm_on ? sm_rsv_valid : d_rsv_valid;
  wire  [       MSHRS*SET_W-1:0] rsv_set = sm_on ? sm_rsv_set : d_rsv_set;
  wire  [           MSHRS*3-1:0] rsv_way = sm_on ? sm_rsv_way : d_rsv_way;

  // PINS
  logic                          d_pin_valid = 1'b0;
  logic [             SET_W-1:0] d_pin_set = '0;
  logic [                   2:0] d_pin_way = '0;
  logic                          r_pin_valid = 1'b0;
  logic [             SET_W-1:0] r_pin_set = '0;
  logic [                   2:0] r_pin_way = '0;
  bit                            dpin_on = 1'b0;
  wire                           drain_pin_valid = dpin_on ? r_pin_valid : d_pin_valid;
  wire  [             SET_W-1:0] drain_pin_set = dpin_on ? r_pin_set : d_pin_set;
  wire  [                   2:0] drain_pin_way = dpin_on ? r_pin_way : d_pin_way;
  wire                           probe_pin_valid;
  wire  [             SET_W-1:0] probe_pin_set;
  wire  [                   2:0] probe_pin_way;

  // TOUCHES
  logic [                   1:0] d_touch_valid = '0;
  logic [           2*SET_W-1:0] d_touch_set = '0;
  logic [                   5:0] d_touch_way = '0;
  logic [                   2:0] sm_touch_valid = '0;
  logic [           3*SET_W-1:0] sm_touch_set = '0;
  logic [                   8:0] sm_touch_way = '0;
  wire  [                   2:0] touch_valid = sm_on ? sm_touch_valid : {1'b0, d_touch_valid};
  wire  [           3*SET_W-1:0] touch_set = sm_on ? sm_touch_set : {{SET_W{1'b0}}, d_touch_set};
  wire  [                   8:0] touch_way = sm_on ? sm_touch_way : {3'b000, d_touch_way};

  // ARRAY PORTS
  wire  [             SET_W-1:0] arr_set;
  logic [           8*TAG_W-1:0] arr_tag_row;
  logic [                  15:0] arr_state_row;
  wire                           inv_valid;
  wire  [             SET_W-1:0] inv_set;
  wire  [                   2:0] inv_way;

  wire                           e_bg_req;
  wire                           e_bg_write;
  wire                           e_bg_thread;
  wire  [                   7:0] e_bg_mask;
  wire  [             SET_W-1:0] e_bg_set;
  wire  [                   2:0] e_bg_way;
  wire  [                 511:0] e_bg_wdata;
  wire  [                   7:0] e_bg_gnt;
  logic [                 511:0] e_bg_rdata = '0;
  wire                           p_bg_req;
  wire                           p_bg_write;
  wire                           p_bg_thread;
  wire  [                   7:0] p_bg_mask;
  wire  [             SET_W-1:0] p_bg_set;
  wire  [                   2:0] p_bg_way;
  wire  [                 511:0] p_bg_wdata;
  wire  [                   7:0] p_bg_gnt;
  logic [                 511:0] p_bg_rdata = '0;

  wire                           mnt_req;
  wire  [             SET_W-1:0] mnt_set;
  wire  [             TAG_W-1:0] mnt_tag;
  logic                          mnt_rsp_valid = 1'b0;
  logic                          mnt_rsp_hit = 1'b0;
  logic [                   2:0] mnt_rsp_way = '0;
  logic [                   1:0] mnt_rsp_state = '0;
  wire                           c_stw_valid;
  wire  [             SET_W-1:0] c_stw_set;
  wire  [                   2:0] c_stw_way;
  wire  [                   1:0] c_stw_state;

  // BETWEEN THE TWO UNITS
  wire  [       WBB_ENTRIES-1:0] wbb_valid;
  wire  [WBB_ENTRIES*LINE_W-1:0] wbb_line;
  wire                           w_rel_valid;
  wire                           w_rel_beat;
  wire  [            LINE_W-1:0] w_rel_line;
  wire  [         WBB_IDX_W-1:0] w_rel_source;
  wire  [                 255:0] w_rel_data;
  wire                           w_rel_ready;
  wire                           w_rack_valid;
  wire  [         WBB_IDX_W-1:0] w_rack_source;
  wire  [            LINE_W-1:0] prb_chk_line;
  wire                           prb_wbb_hit;
  wire  [         WBB_IDX_W-1:0] prb_wbb_idx;
  wire                           prb_wbb_ready;
  wire                           prb_wbb_sent;
  wire  [                 511:0] prb_wbb_data;
  wire                           prb_wbb_drop;
  wire  [         WBB_IDX_W-1:0] prb_wbb_drop_idx;

  // NOTIFICATIONS AND ERROR
  wire                           e_ntf_valid;
  wire  [            LINE_W-1:0] e_ntf_line;
  wire  [                   1:0] e_ntf_mask;
  wire                           c_ntf_valid;
  wire  [            LINE_W-1:0] c_ntf_line;
  wire  [                   1:0] c_ntf_mask;
  wire                           err_protocol;

  // L2 CHANNELS
  wire                           acq_valid;
  logic                          acq_ready = 1'b0;
  wire  [                   1:0] acq_op;
  wire  [              PA_W-1:0] acq_addr;
  wire  [             SRC_W-1:0] acq_source;
  logic                          gnt_valid = 1'b0;
  wire                           gnt_ready;
  logic [                   1:0] gnt_op = '0;
  logic [                   1:0] gnt_param = '0;
  logic [             SRC_W-1:0] gnt_source = '0;
  logic                          gnt_beat = 1'b0;
  logic [                 255:0] gnt_data = '0;
  wire                           rel_valid;
  logic                          rel_ready = 1'b0;
  wire  [                   1:0] rel_op;
  wire  [                   1:0] rel_param;
  wire  [              PA_W-1:0] rel_addr;
  wire  [             SRC_W-1:0] rel_source;
  wire                           rel_beat;
  wire  [                 255:0] rel_data;
  logic                          d_prb_valid = 1'b0;
  logic                          d_prb_op = 1'b0;
  logic [              PA_W-1:0] d_prb_addr = '0;
  logic                          r_prb_on = 1'b0;
  logic                          r_prb_valid = 1'b0;
  logic                          r_prb_op = 1'b0;
  logic [              PA_W-1:0] r_prb_addr = '0;
  wire                           prb_valid = r_prb_on ? r_prb_valid : d_prb_valid;
  wire                           prb_op = r_prb_on ? r_prb_op : d_prb_op;
  wire  [              PA_W-1:0] prb_addr = r_prb_on ? r_prb_addr : d_prb_addr;
  wire                           prb_ready;

  // MSHR SIDE OF THE AGENT
  logic                          m_acq_valid = 1'b0;
  logic [                   1:0] m_acq_op = '0;
  logic [              PA_W-1:0] m_acq_addr = '0;
  logic [             SRC_W-1:0] m_acq_source = '0;
  wire                           m_acq_ready;
  wire                           m_gnt_valid;
  wire  [                   1:0] m_gnt_op;
  wire  [                   1:0] m_gnt_param;
  wire  [             SRC_W-1:0] m_gnt_source;
  wire                           m_gnt_beat;
  wire  [                 255:0] m_gnt_data;
  logic                          m_gnt_ready = 1'b0;
  logic                          m_gack_valid = 1'b0;
  logic [              PA_W-1:0] m_gack_addr = '0;
  logic [             SRC_W-1:0] m_gack_source = '0;
  wire                           m_gack_ready;

  // UNITS UNDER TEST
  lw_evict #(
      .MSHRS         (MSHRS),
      .MSHR_IDX_W    (MSHR_IDX_W),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .WBB_THREAD_MAX(WBB_THREAD_MAX),
      .WBB_IDX_W     (WBB_IDX_W),
      .SETS          (SETS),
      .SET_W         (SET_W),
      .TAG_W         (TAG_W),
      .LINE_W        (LINE_W)
  ) u_evict (
      .clk              (clk),
      .rst_n            (rst_n),
      .way_mask_t0      (way_mask_t0),
      .way_mask_t1      (way_mask_t1),
      .mshr_floor       (mshr_floor),
      .vic_req_valid    (vic_req_valid),
      .vic_req_mshr     (vic_req_mshr),
      .vic_req_thread   (vic_req_thread),
      .vic_req_set      (vic_req_set),
      .vic_gnt          (vic_gnt),
      .vic_way          (vic_way),
      .vic_settled_valid(vic_settled_valid),
      .vic_settled_mshr (vic_settled_mshr),
      .vic_line_valid   (vic_line_valid),
      .vic_line         (vic_line),
      .rsv_valid        (rsv_valid),
      .rsv_set          (rsv_set),
      .rsv_way          (rsv_way),
      .pin_valid        ({probe_pin_valid, drain_pin_valid}),
      .pin_set          ({probe_pin_set, drain_pin_set}),
      .pin_way          ({probe_pin_way, drain_pin_way}),
      .lock_valid       (1'b0),
      .lock_set         ('0),
      .lock_way         (3'd0),
      .arr_set          (arr_set),
      .arr_tag_row      (arr_tag_row),
      .arr_state_row    (arr_state_row),
      .inv_valid        (inv_valid),
      .inv_set          (inv_set),
      .inv_way          (inv_way),
      .touch_valid      (touch_valid),
      .touch_set        (touch_set),
      .touch_way        (touch_way),
      .bg_req           (e_bg_req),
      .bg_write         (e_bg_write),
      .bg_thread        (e_bg_thread),
      .bg_mask          (e_bg_mask),
      .bg_set           (e_bg_set),
      .bg_way           (e_bg_way),
      .bg_wdata         (e_bg_wdata),
      .bg_gnt           (e_bg_gnt),
      .bg_rdata         (e_bg_rdata),
      .wbb_valid        (wbb_valid),
      .wbb_line         (wbb_line),
      .rel_valid        (w_rel_valid),
      .rel_beat         (w_rel_beat),
      .rel_line         (w_rel_line),
      .rel_source       (w_rel_source),
      .rel_data         (w_rel_data),
      .rel_ready        (w_rel_ready),
      .rack_valid       (w_rack_valid),
      .rack_source      (w_rack_source),
      .prb_chk_line     (prb_chk_line),
      .prb_wbb_hit      (prb_wbb_hit),
      .prb_wbb_idx      (prb_wbb_idx),
      .prb_wbb_ready    (prb_wbb_ready),
      .prb_wbb_sent     (prb_wbb_sent),
      .prb_wbb_data     (prb_wbb_data),
      .prb_wbb_drop     (prb_wbb_drop),
      .prb_wbb_drop_idx (prb_wbb_drop_idx),
      .ntf_valid        (e_ntf_valid),
      .ntf_line         (e_ntf_line),
      .ntf_thread_mask  (e_ntf_mask)
  );

  lw_coh #(
      .PA_W     (PA_W),
      .SET_W    (SET_W),
      .TAG_W    (TAG_W),
      .LINE_W   (LINE_W),
      .SRC_W    (SRC_W),
      .WBB_IDX_W(WBB_IDX_W)
  ) u_coh (
      .clk             (clk),
      .rst_n           (rst_n),
      .acq_valid       (acq_valid),
      .acq_ready       (acq_ready),
      .acq_op          (acq_op),
      .acq_addr        (acq_addr),
      .acq_source      (acq_source),
      .gnt_valid       (gnt_valid),
      .gnt_ready       (gnt_ready),
      .gnt_op          (gnt_op),
      .gnt_param       (gnt_param),
      .gnt_source      (gnt_source),
      .gnt_beat        (gnt_beat),
      .gnt_data        (gnt_data),
      .rel_valid       (rel_valid),
      .rel_ready       (rel_ready),
      .rel_op          (rel_op),
      .rel_param       (rel_param),
      .rel_addr        (rel_addr),
      .rel_source      (rel_source),
      .rel_beat        (rel_beat),
      .rel_data        (rel_data),
      .prb_valid       (prb_valid),
      .prb_ready       (prb_ready),
      .prb_op          (prb_op),
      .prb_addr        (prb_addr),
      .mshr_acq_valid  (m_acq_valid),
      .mshr_acq_op     (m_acq_op),
      .mshr_acq_addr   (m_acq_addr),
      .mshr_acq_source (m_acq_source),
      .mshr_acq_ready  (m_acq_ready),
      .mshr_gnt_valid  (m_gnt_valid),
      .mshr_gnt_op     (m_gnt_op),
      .mshr_gnt_param  (m_gnt_param),
      .mshr_gnt_source (m_gnt_source),
      .mshr_gnt_beat   (m_gnt_beat),
      .mshr_gnt_data   (m_gnt_data),
      .mshr_gnt_ready  (m_gnt_ready),
      .mshr_gack_valid (m_gack_valid),
      .mshr_gack_addr  (m_gack_addr),
      .mshr_gack_source(m_gack_source),
      .mshr_gack_ready (m_gack_ready),
      .wbb_rel_valid   (w_rel_valid),
      .wbb_rel_beat    (w_rel_beat),
      .wbb_rel_line    (w_rel_line),
      .wbb_rel_source  (w_rel_source),
      .wbb_rel_data    (w_rel_data),
      .wbb_rel_ready   (w_rel_ready),
      .wbb_rack_valid  (w_rack_valid),
      .wbb_rack_source (w_rack_source),
      .prb_chk_line    (prb_chk_line),
      .prb_wbb_hit     (prb_wbb_hit),
      .prb_wbb_idx     (prb_wbb_idx),
      .prb_wbb_ready   (prb_wbb_ready),
      .prb_wbb_sent    (prb_wbb_sent),
      .prb_wbb_data    (prb_wbb_data),
      .prb_wbb_drop    (prb_wbb_drop),
      .prb_wbb_drop_idx(prb_wbb_drop_idx),
      .mnt_req         (mnt_req),
      .mnt_set         (mnt_set),
      .mnt_tag         (mnt_tag),
      .mnt_gnt         (mnt_req),
      .mnt_rsp_valid   (mnt_rsp_valid),
      .mnt_rsp_hit     (mnt_rsp_hit),
      .mnt_rsp_way     (mnt_rsp_way),
      .mnt_rsp_state   (mnt_rsp_state),
      .stw_valid       (c_stw_valid),
      .stw_set         (c_stw_set),
      .stw_way         (c_stw_way),
      .stw_state       (c_stw_state),
      .bg_req          (p_bg_req),
      .bg_write        (p_bg_write),
      .bg_thread       (p_bg_thread),
      .bg_mask         (p_bg_mask),
      .bg_set          (p_bg_set),
      .bg_way          (p_bg_way),
      .bg_wdata        (p_bg_wdata),
      .bg_gnt          (p_bg_gnt),
      .bg_rdata        (p_bg_rdata),
      .pin_valid       (probe_pin_valid),
      .pin_set         (probe_pin_set),
      .pin_way         (probe_pin_way),
      .drain_pin_valid (drain_pin_valid),
      .drain_pin_set   (drain_pin_set),
      .drain_pin_way   (drain_pin_way),
      .lock_valid      (1'b0),
      .lock_set        ('0),
      .lock_way        (3'd0),
      .resv_hold_valid (2'b00),
      .resv_hold_line  ('0),
      .prb_busy_valid  (),
      .prb_busy_line   (),
      .ntf_valid       (c_ntf_valid),
      .ntf_line        (c_ntf_line),
      .ntf_thread_mask (c_ntf_mask),
      .err_protocol    (err_protocol)
  );

  // ==========================================================================
  // ARRAY STAND-IN
  // ==========================================================================
  logic [TAG_W-1:0] a_tag                [SETS][8];
  logic [      1:0] a_state              [SETS][8];
  logic [    511:0] a_data               [SETS][8];

  // install and drain writes from the testbench
  logic             sm_inst_valid = 1'b0;
  logic [SET_W-1:0] sm_inst_set = '0;
  logic [      2:0] sm_inst_way = '0;
  logic [TAG_W-1:0] sm_inst_tag = '0;
  logic [      1:0] sm_inst_state = '0;
  logic [    511:0] sm_inst_data = '0;
  logic             d_inst_valid = 1'b0;
  logic [SET_W-1:0] d_inst_set = '0;
  logic [      2:0] d_inst_way = '0;
  logic [TAG_W-1:0] d_inst_tag = '0;
  logic [      1:0] d_inst_state = '0;
  logic [    511:0] d_inst_data = '0;

  // bank grants, drawn each cycle
  logic [      7:0] bg_avail2 = '0;
  logic [      7:0] bg_avail3 = '0;
  bit               bg_hold2 = 1'b0;

  assign e_bg_gnt = e_bg_req ? (e_bg_mask & bg_avail2) : 8'h00;
  assign p_bg_gnt = p_bg_req ? (p_bg_mask & bg_avail3) : 8'h00;

  always_comb begin
    for (int w = 0; w < 8; w++) begin
      arr_tag_row[w*TAG_W+:TAG_W] = a_tag[arr_set][w];
      arr_state_row[w*2+:2]       = a_state[arr_set][w];
    end
  end

  function automatic logic [1:0] post_state(int s, int w);
    post_state = a_state[s][w];
    if (inv_valid && inv_set == s && inv_way == w) post_state = LW_ST_I;
    if (c_stw_valid && c_stw_set == s && c_stw_way == w) post_state = c_stw_state;
    if (sm_inst_valid && sm_inst_set == s && sm_inst_way == w) post_state = sm_inst_state;
    if (d_inst_valid && d_inst_set == s && d_inst_way == w) post_state = d_inst_state;
  endfunction

  function automatic logic [TAG_W-1:0] post_tag(int s, int w);
    post_tag = a_tag[s][w];
    if (sm_inst_valid && sm_inst_set == s && sm_inst_way == w) post_tag = sm_inst_tag;
    if (d_inst_valid && d_inst_set == s && d_inst_way == w) post_tag = d_inst_tag;
  endfunction

  always @(posedge clk) begin
    // one writer per way and cycle
    if (inv_valid && c_stw_valid && inv_set == c_stw_set && inv_way == c_stw_way)
      $fatal(1, "inv and probe stw on one way in one cycle");
    if (inv_valid && sm_inst_valid && inv_set == sm_inst_set && inv_way == sm_inst_way)
      $fatal(1, "inv and install on one way in one cycle");

    // maintenance lookup sees this cycle's writes
    mnt_rsp_valid <= mnt_req;
    mnt_rsp_hit   <= 1'b0;
    mnt_rsp_way   <= '0;
    mnt_rsp_state <= LW_ST_I;
    if (mnt_req) begin
      for (int w = 0; w < 8; w++) begin
        if (post_state(mnt_set, w) != LW_ST_I && post_tag(mnt_set, w) == mnt_tag) begin
          mnt_rsp_hit   <= 1'b1;
          mnt_rsp_way   <= w[2:0];
          mnt_rsp_state <= post_state(mnt_set, w);
        end
      end
    end

    // bank reads
    for (int b = 0; b < 8; b++) begin
      if (e_bg_gnt[b]) e_bg_rdata[b*64+:64] <= a_data[e_bg_set][e_bg_way][b*64+:64];
      if (p_bg_gnt[b]) p_bg_rdata[b*64+:64] <= a_data[p_bg_set][p_bg_way][b*64+:64];
    end
    if (e_bg_write || p_bg_write) $fatal(1, "read-out client wrote the banks");
    bg_avail2 <= bg_hold2 ? 8'h00 : 8'(draw(STREAM_BANKS));
    bg_avail3 <= 8'(draw(STREAM_BANKS));

    // writes
    if (inv_valid) a_state[inv_set][inv_way] <= LW_ST_I;
    if (c_stw_valid) a_state[c_stw_set][c_stw_way] <= c_stw_state;
    if (sm_inst_valid) begin
      a_tag[sm_inst_set][sm_inst_way]   <= sm_inst_tag;
      a_state[sm_inst_set][sm_inst_way] <= sm_inst_state;
      a_data[sm_inst_set][sm_inst_way]  <= sm_inst_data;
    end
    if (d_inst_valid) begin
      a_tag[d_inst_set][d_inst_way]   <= d_inst_tag;
      a_state[d_inst_set][d_inst_way] <= d_inst_state;
      a_data[d_inst_set][d_inst_way]  <= d_inst_data;
    end
  end

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  logic [6:0] r_plru[SETS];

  // PLRU update: each node on the path points to the half the touch did not use
  function automatic void ref_touch(int s, int w);
    int node = 0;
    int lo = 0;
    int size = 8;
    for (int level = 0; level < 3; level++) begin
      int half = size / 2;
      if (w >= lo + half) begin
        r_plru[s][node] = 1'b0;
        node = 2 * node + 2;
        lo = lo + half;
      end else begin
        r_plru[s][node] = 1'b1;
        node = 2 * node + 1;
      end
      size = half;
    end
  endfunction

  // write-back buffer records
  typedef struct {
    bit           used;
    bit           thread;
    logic [37:0]  line;
    int           set;
    int           way;
    int           mshr;
    logic [511:0] snap;
    logic [7:0]   banks;
    bit           settled;
    bit           started;
    bit           released;
    int           source;
    bit           freed;
    bit           dropped;
    int           born;
  } wbb_rec_t;

  wbb_rec_t rec[RECORDS];

  function automatic int ref_held(bit t);
    int n = 0;
    for (int i = 0; i < RECORDS; i++) begin
      if (rec[i].used && rec[i].thread == t && (!rec[i].freed || !rec[i].settled)) n++;
    end
    return n;
  endfunction

  function automatic bit ref_open(bit t);
    int floor_eff = (mshr_floor > 4) ? 4 : int'(mshr_floor);
    int mine = ref_held(t);
    int other = ref_held(!t);
    int free = WBB_ENTRIES - mine - other;
    int owed = (other < floor_eff) ? floor_eff - other : 0;
    if (free <= 0) return 1'b0;
    if (mine >= WBB_THREAD_MAX) return 1'b0;
    return (mine < floor_eff) || (free > owed);
  endfunction

  function automatic int ref_free_slot();
    for (int i = 0; i < RECORDS; i++)
    if (!rec[i].used || (rec[i].freed && rec[i].settled)) return i;
    return -1;
  endfunction

  // victim choice from the rules
  function automatic void ref_victim(input bit t, input int s, output bit any, output int way);
    logic [7:0] mask;
    logic [7:0] blocked;
    logic [7:0] elig;
    int node;
    int lo;
    int size;
    mask    = t ? way_mask_t1 : way_mask_t0;
    blocked = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (rsv_valid[m] && rsv_set[m*SET_W+:SET_W] == s) blocked[rsv_way[m*3+:3]] = 1'b1;
    end
    if (drain_pin_valid && drain_pin_set == s) blocked[drain_pin_way] = 1'b1;
    if (probe_pin_valid && probe_pin_set == s) blocked[probe_pin_way] = 1'b1;
    elig = mask & ~blocked;
    any  = |elig;
    way  = -1;
    for (int w = 0; w < 8; w++) begin
      if (way < 0 && elig[w] && a_state[s][w] == LW_ST_I) way = w;
    end
    if (way < 0) begin
      node = 0;
      lo   = 0;
      size = 8;
      for (int level = 0; level < 3; level++) begin
        int half = size / 2;
        bit left_any = 1'b0;
        bit right_any = 1'b0;
        bit right;
        for (int w = lo; w < lo + half; w++) left_any |= elig[w];
        for (int w = lo + half; w < lo + size; w++) right_any |= elig[w];
        right = r_plru[s][node] ? right_any : !left_any;
        if (right) begin
          lo   = lo + half;
          node = 2 * node + 2;
        end else begin
          node = 2 * node + 1;
        end
        size = half;
      end
      way = lo;
    end
  endfunction

  // source tracking for the grant channel
  int           r_src_st         [16];  // 0 idle, 1 acquired, 2 granted
  logic [  1:0] r_src_op         [16];
  logic [ 37:0] r_src_line       [16];
  bit           r_src_half       [16];
  bit           r_src_beat       [16];
  bit           r_rel_out        [ 8];

  // grant holding register: a message taken while the MSHR side cannot take a grant, or
  // behind a held one, waits there with its check result (0 to the MSHR file, 1 ReleaseAck,
  // 2 unexpected)
  bit           h_valid = 1'b0;
  int           h_kind;
  logic [  1:0] h_op;
  logic [  1:0] h_param;
  logic [  3:0] h_source;
  bit           h_beat;
  logic [255:0] h_data;

  // expectations carried to the next cycle
  bit           exp_ntf = 1'b0;
  logic [ 37:0] exp_ntf_line;
  bit           exp_clean = 1'b0;
  int           exp_clean_mshr;
  bit           exp_err = 1'b0;

  // observed traffic for the directed tests
  int           n_err = 0;
  int           n_coh_ntf = 0;
  int           n_coh_stw = 0;
  int           n_answers = 0;
  int           n_drops = 0;
  int           n_late = 0;
  int           n_array_data = 0;
  logic [  1:0] last_ans_op;
  logic [  1:0] last_ans_param;
  logic [ 37:0] last_ans_line;
  logic [511:0] last_ans_data;
  int           n_reldata = 0;
  int           n_vic_lines = 0;
  int           n_gnt_grants = 0;
  logic [ 37:0] last_rel_line;
  int           last_rel_source;
  int           order_log        [ $];  // 0 ReleaseData done, 1 probe answer, 2 GrantAck

  // release channel reassembly
  bit           mid_msg = 1'b0;
  logic [  1:0] mid_op;
  logic [ 43:0] mid_addr;
  logic [  3:0] mid_source;
  logic [255:0] mid_beat0;

  // L2 stand-in queues
  typedef struct {
    logic [1:0]   op;
    logic [1:0]   param;
    logic [3:0]   source;
    bit           beat;
    logic [255:0] data;
    int           due;
  } gnt_msg_t;

  gnt_msg_t gnt_q               [$];
  bit       rack_hold = 1'b0;
  bit       l2_auto = 1'b1;
  int       rack_due            [$];
  int       rack_src            [$];
  int       rel_ready_pct = 100;

  function automatic int find_rec_line(logic [37:0] line);
    for (int i = 0; i < RECORDS; i++)
    if (rec[i].used && !rec[i].freed && rec[i].line == line) return i;
    return -1;
  endfunction

  function automatic void push_grant_data(int stream, int src, logic [1:0] param, int delay,
                                          logic [511:0] line_data);
    gnt_msg_t msg;
    bit first = 1'(draw(stream));
    msg.op     = LW_GNT_DATA;
    msg.param  = param;
    msg.source = src[3:0];
    msg.due    = cycle + delay;
    msg.beat   = first;
    msg.data   = first ? line_data[511:256] : line_data[255:0];
    gnt_q.push_back(msg);
    msg.beat = !first;
    msg.data = first ? line_data[255:0] : line_data[511:256];
    gnt_q.push_back(msg);
  endfunction

  function automatic void push_msg(int stream, logic [1:0] op, logic [1:0] param, int src, bit beat);
    gnt_msg_t msg;
    msg.op     = op;
    msg.param  = param;
    msg.source = src[3:0];
    msg.beat   = beat;
    msg.data   = {8{draw(stream)}};
    msg.due    = cycle;
    gnt_q.push_back(msg);
  endfunction

  bit cur_prb_op;

  // A probe answer for a line not in the buffer is checked against the array, which the pin
  // keeps unchanged until the last beat.
  function automatic void check_array_answer(logic [37:0] line, logic [1:0] op, logic [1:0] param,
                                             logic [511:0] data);
    int         s = line[5:0];
    int         valid_way = -1;
    int         tag_way = -1;
    logic [1:0] keep;
    for (int w = 0; w < 8; w++) begin
      if (a_tag[s][w] == line[37:6]) tag_way = w;
      if (a_tag[s][w] == line[37:6] && a_state[s][w] != LW_ST_I) valid_way = w;
    end
    if (cur_prb_op == LW_PRB_TON && valid_way >= 0)
      $fatal(1, "cycle %0d: line valid after toN", cycle);
    if (valid_way >= 0 && a_state[s][valid_way] != LW_ST_S)
      $fatal(1, "cycle %0d: line not S after toS", cycle);
    keep = (cur_prb_op == LW_PRB_TOS && valid_way >= 0) ? LW_ST_S : LW_ST_I;
    if (param != keep)
      $fatal(1, "cycle %0d: probe answer keeps %0d, expected %0d", cycle, param, keep);
    if (op == LW_REL_PACKD && (tag_way < 0 || a_data[s][tag_way] != data))
      $fatal(1, "cycle %0d: ProbeAckData does not match the array line", cycle);
  endfunction

  // ==========================================================================
  // MONITOR AND REFERENCE CHECKS
  // ==========================================================================
  // The first edge is skipped, because flops that start from random values with reset
  // already low see no reset edge and clear only at that edge.
  always @(posedge clk) begin
    if (cycle == 0) begin
    end else if (!rst_n) begin
      if (prb_ready || m_acq_ready || gnt_ready || rel_valid || vic_gnt || inv_valid || e_bg_req || p_bg_req ||
          vic_settled_valid || e_ntf_valid || c_ntf_valid || c_stw_valid || mnt_req || wbb_valid != 0)
        $fatal(
            1,
            "a port is live during reset: %b",
            {
              prb_ready, m_acq_ready, gnt_ready, rel_valid, vic_gnt
            }
        );
    end else begin
      mon_step();
    end
  end

  function automatic int grant_kind();
    int src = gnt_source;
    if ((gnt_op == LW_GNT_DATA && r_src_st[src] == 1 && gnt_param != LW_ST_I &&
         (r_src_op[src] == LW_ACQ_GETS || gnt_param == LW_ST_M) &&
         (!r_src_half[src] || gnt_beat != r_src_beat[src])) ||
        (gnt_op == LW_GNT_GRANT && r_src_st[src] == 1 && r_src_op[src] == LW_ACQ_UPGRADE &&
         !r_src_half[src] && gnt_param == LW_ST_M))
      return 0;
    if (gnt_op == LW_GNT_RACK && src < 8 && r_rel_out[src]) return 1;
    return 2;
  endfunction

  int n_gnt_held = 0;

  task automatic mon_step();
    begin
      bit any;
      int way;
      bit dirty;
      bit exp_gnt;
      bit next_ntf = 1'b0;
      bit next_clean = 1'b0;
      bit next_err = 1'b0;
      logic [37:0] next_ntf_line = '0;
      int next_clean_mshr = 0;

      // write-back buffer list against the records
      begin
        int n_dut = 0;
        int n_ref = 0;
        for (int e = 0; e < WBB_ENTRIES; e++) begin
          if (wbb_valid[e]) begin
            n_dut++;
            if (find_rec_line(wbb_line[e*LINE_W+:LINE_W]) < 0)
              $fatal(
                  1,
                  "cycle %0d: wbb entry %0d line %h not expected",
                  cycle,
                  e,
                  wbb_line[e*LINE_W+:LINE_W]
              );
          end
        end
        for (int i = 0; i < RECORDS; i++) if (rec[i].used && !rec[i].freed) n_ref++;
        if (n_dut != n_ref)
          $fatal(1, "cycle %0d: %0d wbb entries, expected %0d", cycle, n_dut, n_ref);
      end

      // victim choice
      if (vic_req_valid) begin
        ref_victim(vic_req_thread, vic_req_set, any, way);
        dirty   = any && a_state[vic_req_set][way] == LW_ST_M;
        exp_gnt = up_q && any && (!dirty || ref_open(vic_req_thread));
        if (vic_gnt !== exp_gnt)
          $fatal(
              1,
              "cycle %0d: vic_gnt %0b, expected %0b (thread %0d set %0d)",
              cycle,
              vic_gnt,
              exp_gnt,
              vic_req_thread,
              vic_req_set
          );
        if (exp_gnt && vic_way != way)
          $fatal(1, "cycle %0d: victim way %0d, expected %0d", cycle, vic_way, way);
        if (inv_valid !== exp_gnt || (exp_gnt && (inv_set != vic_req_set || inv_way != way)))
          $fatal(1, "cycle %0d: inv does not follow the choice", cycle);
        if (vic_line_valid !== (exp_gnt && a_state[vic_req_set][way] != LW_ST_I))
          $fatal(1, "cycle %0d: vic_line_valid %0b, expected %0b", cycle, vic_line_valid,
                 exp_gnt && a_state[vic_req_set][way] != LW_ST_I);
        if (vic_line_valid) begin
          if (vic_line !== {a_tag[vic_req_set][way], vic_req_set})
            $fatal(1, "cycle %0d: vic_line %h, expected %h", cycle, vic_line,
                   {a_tag[vic_req_set][way], vic_req_set});
          n_vic_lines++;
        end
        if (exp_gnt) begin
          if (a_state[vic_req_set][way] != LW_ST_I) begin
            next_ntf      = 1'b1;
            next_ntf_line = {a_tag[vic_req_set][way], vic_req_set};
          end
          if (dirty) begin
            int slot = ref_free_slot();
            if (slot < 0) $fatal(1, "reference record pool exhausted");
            rec[slot]        = '{default: 0};
            rec[slot].used   = 1'b1;
            rec[slot].thread = vic_req_thread;
            rec[slot].line   = {a_tag[vic_req_set][way], vic_req_set};
            rec[slot].set    = vic_req_set;
            rec[slot].way    = way;
            rec[slot].mshr   = vic_req_mshr;
            rec[slot].snap   = a_data[vic_req_set][way];
            rec[slot].born   = cycle;
          end else begin
            next_clean      = 1'b1;
            next_clean_mshr = vic_req_mshr;
          end
        end
      end else if (vic_gnt || inv_valid || vic_line_valid) begin
        $fatal(1, "cycle %0d: grant without a request", cycle);
      end

      // eviction notification, one cycle after the choice
      if (e_ntf_valid !== exp_ntf)
        $fatal(1, "cycle %0d: evict ntf %0b, expected %0b", cycle, e_ntf_valid, exp_ntf);
      if (exp_ntf && (e_ntf_line != exp_ntf_line || e_ntf_mask != 2'b11))
        $fatal(1, "cycle %0d: evict ntf line %h, expected %h", cycle, e_ntf_line, exp_ntf_line);

      // read-out grants
      for (int i = 0; i < RECORDS; i++) begin
        if (rec[i].used && !rec[i].settled && e_bg_req && rec[i].set == e_bg_set && rec[i].way == e_bg_way)
          rec[i].banks |= e_bg_gnt;
      end

      // settles
      if (exp_clean) begin
        if (!vic_settled_valid || vic_settled_mshr != exp_clean_mshr)
          $fatal(1, "cycle %0d: clean settle for MSHR %0d missing", cycle, exp_clean_mshr);
      end else if (vic_settled_valid) begin
        int hit = -1;
        for (int i = 0; i < RECORDS; i++) begin
          if (rec[i].used && !rec[i].settled && rec[i].mshr == vic_settled_mshr) hit = i;
        end
        if (hit < 0)
          $fatal(1, "cycle %0d: settle for MSHR %0d with no dirty victim", cycle, vic_settled_mshr);
        if (rec[hit].banks != 8'hFF)
          $fatal(1, "cycle %0d: settle before all banks were read", cycle);
        rec[hit].settled = 1'b1;
      end

      // grant channel
      // gnt_ready follows registered state alone. A held grant keeps it low, and any other
      // held message leaves in this cycle.
      if (gnt_ready !== !(h_valid && h_kind == 0))
        $fatal(1, "cycle %0d: gnt_ready is %b with %0s held", cycle, gnt_ready,
               h_valid ? $sformatf("kind %0d", h_kind) : "nothing");
      begin
        bit take = gnt_valid && gnt_ready;
        bit have = 1'b0;
        bit from_hold = 1'b0;
        int kind;
        logic [1:0] op;
        logic [1:0] param;
        logic [3:0] source;
        bit beat;
        logic [255:0] data;

        // the handled message: the held one, else a message taken straight on
        if (h_valid && (h_kind != 0 || m_gnt_ready)) begin
          have = 1'b1;
          from_hold = 1'b1;
          {kind, op, param, source, beat, data} = {h_kind, h_op, h_param, h_source, h_beat, h_data};
        end else if (!h_valid && take && m_gnt_ready) begin
          have = 1'b1;
          {kind, op, param, source, beat, data} = {grant_kind(), gnt_op, gnt_param, gnt_source, gnt_beat, gnt_data};
        end

        if (have && kind == 0) begin
          if (!m_gnt_valid || !m_gnt_ready || m_gnt_op != op || m_gnt_param != param ||
              m_gnt_source != source || m_gnt_beat != beat || m_gnt_data != data || w_rack_valid)
            $fatal(1, "cycle %0d: grant not passed to the MSHR file", cycle);
          if (op == LW_GNT_GRANT || r_src_half[source]) begin
            r_src_st[source]   = 2;
            r_src_half[source] = 1'b0;
            n_gnt_grants++;
          end else begin
            r_src_half[source] = 1'b1;
            r_src_beat[source] = beat;
          end
        end else if (have && kind == 1) begin
          if (!w_rack_valid || w_rack_source != source[2:0] || m_gnt_valid)
            $fatal(1, "cycle %0d: ReleaseAck not passed to the write-back buffer", cycle);
          r_rel_out[source[2:0]] = 1'b0;
          for (int i = 0; i < RECORDS; i++) begin
            if (rec[i].used && !rec[i].freed && rec[i].released && rec[i].source == source[2:0])
              rec[i].freed = 1'b1;
          end
        end else begin
          if (m_gnt_valid || w_rack_valid)
            $fatal(1, "cycle %0d: %0s was passed on", cycle, have ? "an unexpected message" : "nothing taken");
          if (have) next_err = 1'b1;
        end

        // a message taken and not handled goes into the register, checked after the
        // handled one has taken effect
        if (take && !(have && !from_hold)) begin
          h_valid  = 1'b1;
          h_kind   = grant_kind();
          h_op     = gnt_op;
          h_param  = gnt_param;
          h_source = gnt_source;
          h_beat   = gnt_beat;
          h_data   = gnt_data;
          n_gnt_held++;
        end else if (from_hold) begin
          h_valid = 1'b0;
        end
      end

      // acquire pass-through
      if (acq_valid !== (m_acq_valid && up_q) || m_acq_ready !== (acq_ready && up_q) || acq_op != m_acq_op ||
          acq_addr != m_acq_addr || acq_source != m_acq_source)
        $fatal(1, "cycle %0d: acquire not passed through", cycle);
      if (acq_valid && acq_ready) begin
        r_src_st[acq_source]   = 1;
        r_src_op[acq_source]   = acq_op;
        r_src_line[acq_source] = acq_addr[43:6];
        r_src_half[acq_source] = 1'b0;
      end

      // probe acceptance
      if (prb_valid && prb_ready) begin
        cur_prb_op = prb_op;
        for (int s = 0; s < 16; s++) begin
          if (r_src_st[s] == 2 && r_src_line[s] == prb_addr[43:6]) next_err = 1'b1;
        end
      end

      // release channel
      if (rel_valid && rel_ready) begin
        bit two = rel_op == LW_REL_DATA || rel_op == LW_REL_PACKD;
        if (rel_addr[5:0] != 0) $fatal(1, "release address not line aligned");
        if (mid_msg) begin
          if (!rel_beat || rel_op != mid_op || rel_addr != mid_addr || rel_source != mid_source)
            $fatal(1, "cycle %0d: release channel interleaved", cycle);
        end else if (rel_beat) begin
          $fatal(1, "cycle %0d: second beat with no first", cycle);
        end
        if (rel_op == LW_REL_DATA) begin
          int r = find_rec_line(rel_addr[43:6]);
          if (r < 0)
            $fatal(
                1, "cycle %0d: ReleaseData for line %h not in the buffer", cycle, rel_addr[43:6]
            );
          if (rec[r].dropped || rec[r].released)
            $fatal(1, "ReleaseData sent twice or after a drop");
          if (rec[r].banks != 8'hFF) $fatal(1, "ReleaseData before read-out");
          if (rel_param != LW_ST_I) $fatal(1, "ReleaseData param %0d", rel_param);
          if (rel_data != (rel_beat ? rec[r].snap[511:256] : rec[r].snap[255:0]))
            $fatal(1, "cycle %0d: ReleaseData beat %0d data mismatch", cycle, rel_beat);
          rec[r].started = 1'b1;
          rec[r].source  = rel_source;
          if (rel_beat) begin
            rec[r].released = 1'b1;
            r_rel_out[rel_source] = 1'b1;
            n_reldata++;
            last_rel_line   = rel_addr[43:6];
            last_rel_source = rel_source;
            order_log.push_back(0);
            rack_due.push_back(cycle + 1 + (draw(STREAM_MONITOR) % 8));
            rack_src.push_back(rel_source);
          end
        end else if (rel_op == LW_REL_PACK || rel_op == LW_REL_PACKD) begin
          if (rel_source != 0) $fatal(1, "probe answer with a source");
          if (rel_param != LW_ST_S && rel_param != LW_ST_I)
            $fatal(1, "probe answer param %0d", rel_param);
          if (!two || rel_beat) begin
            int r = find_rec_line(rel_addr[43:6]);
            n_answers++;
            last_ans_op    = rel_op;
            last_ans_param = rel_param;
            last_ans_line  = rel_addr[43:6];
            last_ans_data  = two ? {rel_data, mid_beat0} : '0;
            order_log.push_back(1);
            if (rel_addr[43] && (rel_op != LW_REL_PACK || rel_param != LW_ST_I))
              $fatal(
                  1, "cycle %0d: probe of an absent line answered %0d/%0d", cycle, rel_op, rel_param
              );
            if (r < 0 && !rel_addr[43]) begin
              check_array_answer(rel_addr[43:6], rel_op, rel_param, {rel_data, mid_beat0});
              if (rel_op == LW_REL_PACKD) n_array_data++;
            end
            if (r >= 0) begin
              if (rel_param != LW_ST_I)
                $fatal(1, "probe of a buffered line keeps state %0d", rel_param);
              if (rel_op == LW_REL_PACKD) begin
                if (rec[r].started) $fatal(1, "ProbeAckData for a release already started");
                if ({rel_data, mid_beat0} != rec[r].snap)
                  $fatal(1, "ProbeAckData from buffer data mismatch");
                rec[r].dropped = 1'b1;
                rec[r].freed   = 1'b1;
                n_drops++;
              end else if (!rec[r].started) begin
                $fatal(1, "cycle %0d: ProbeAck for a release not started", cycle);
              end else begin
                n_late++;
              end
            end
          end
        end else begin
          if (rel_param != 0) $fatal(1, "GrantAck param %0d", rel_param);
          if (r_src_st[rel_source] != 2)
            $fatal(1, "GrantAck for source %0d not granted", rel_source);
          r_src_st[rel_source] = 0;
          order_log.push_back(2);
        end
        mid_msg = two && !rel_beat;
        if (mid_msg) begin
          mid_op     = rel_op;
          mid_addr   = rel_addr;
          mid_source = rel_source;
          mid_beat0  = rel_data;
        end
      end

      // probe side effects
      if (c_stw_valid) n_coh_stw++;
      if (c_ntf_valid) begin
        n_coh_ntf++;
        if (c_ntf_mask != 2'b11) $fatal(1, "probe ntf mask %b", c_ntf_mask);
      end

      // protocol error pulse
      if (err_protocol !== exp_err)
        $fatal(1, "cycle %0d: err_protocol %0b, expected %0b", cycle, err_protocol, exp_err);
      if (err_protocol) n_err++;

      // touches land at the edge, in port order
      for (int k = 0; k < 3; k++) begin
        if (touch_valid[k]) ref_touch(touch_set[k*SET_W+:SET_W], touch_way[k*3+:3]);
      end

      exp_ntf        = next_ntf;
      exp_ntf_line   = next_ntf_line;
      exp_clean      = next_clean;
      exp_clean_mshr = next_clean_mshr;
      exp_err        = next_err;
    end
  endtask

  // ==========================================================================
  // L2 STAND-IN
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && gnt_valid && gnt_ready) void'(gnt_q.pop_front());
  end

  // ReleaseAcks are queued one time unit after the edge, behind any grant the MSHR stand-in
  // queued at the edge, so their order does not depend on the order of the processes. The
  // cycle count has moved on by then, so the due test is one cycle later.
  bit l2_up = 1'b0;

  always @(posedge clk) begin
    l2_up = rst_n;
    #1;
    if (l2_up && !rack_hold && rack_due.size() > 0 && rack_due[0] < cycle) begin
      push_msg(STREAM_L2, LW_GNT_RACK, 2'd0, rack_src[0], 1'b0);
      void'(rack_due.pop_front());
      void'(rack_src.pop_front());
    end
    if (gnt_q.size() > 0 && gnt_q[0].due <= cycle) begin
      gnt_valid  <= 1'b1;
      gnt_op     <= gnt_q[0].op;
      gnt_param  <= gnt_q[0].param;
      gnt_source <= gnt_q[0].source;
      gnt_beat   <= gnt_q[0].beat;
      gnt_data   <= gnt_q[0].data;
    end else begin
      gnt_valid <= 1'b0;
    end
    rel_ready <= (draw(STREAM_L2) % 100) < rel_ready_pct;
    acq_ready <= (draw(STREAM_L2) % 100) < 70;
  end

  // ==========================================================================
  // MSHR STAND-IN
  // ==========================================================================
  // Slots ask for a victim, hold its way until settled, then install a new line.
  int sm_st[MSHRS];  // 0 free, 1 asking, 2 waiting for settle, 3 installing, 4 freeing
  bit sm_thr[MSHRS];
  int sm_set[MSHRS];
  int sm_way[MSHRS];
  int sm_wait[MSHRS];
  int sm_next = 0;
  int sm_sets = 4;
  int sm_base_set = 8;
  int sm_m_pct = 40;
  bit sm_new = 1'b1;

  // acquire traffic on its own sources
  int aq_st[16];  // 0 idle, 1 acquire due, 2 waiting, 3 GrantAck due
  logic [37:0] aq_line[16];
  logic [1:0] aq_op[16];
  bit aq_on = 1'b0;
  bit gack_hold = 1'b0;
  int aq_drive = -1;
  int gk_drive = -1;

  always @(posedge clk) sm_step();

  task automatic sm_step();
    if (!rst_n) begin
      for (int m = 0; m < MSHRS; m++) sm_st[m] = 0;
      for (int s = 0; s < 16; s++) aq_st[s] = 0;
      sm_vic_valid <= 1'b0;
      sm_vic_mshr <= '0;
      sm_vic_thread <= 1'b0;
      sm_vic_set <= '0;
      sm_rsv_valid <= '0;
      m_acq_valid <= 1'b0;
      m_gack_valid <= 1'b0;
    end else begin
      int pick;
      bit inst_done = 1'b0;

      // victim answers
      if (sm_on && sm_vic_valid && vic_gnt) begin
        sm_st[sm_vic_mshr]  = 2;
        sm_way[sm_vic_mshr] = vic_way;
      end
      if (vic_settled_valid && sm_on) begin
        if (sm_st[vic_settled_mshr] != 2)
          $fatal(1, "settle for MSHR %0d not waiting", vic_settled_mshr);
        sm_st[vic_settled_mshr]   = 3;
        sm_wait[vic_settled_mshr] = draw(STREAM_MSHR) % 6;
      end

      // an MSHR keeps its way until it frees, after the install
      for (int m = 0; m < MSHRS; m++) if (sm_st[m] == 4) sm_st[m] = 0;

      // installs, one a cycle
      sm_inst_valid <= 1'b0;
      sm_touch_valid[2] <= 1'b0;
      pick = -1;
      for (int m = 0; m < MSHRS; m++) begin
        if (sm_on && sm_st[m] == 3) begin
          if (sm_wait[m] > 0) sm_wait[m]--;
          else if (!inst_done) begin
            logic [1:0] st;
            inst_done = 1'b1;
            st = ((draw(STREAM_MSHR) % 100) < sm_m_pct) ? LW_ST_M :
                 ((draw(STREAM_MSHR) % 2) ? LW_ST_E : LW_ST_S);
            sm_inst_valid <= 1'b1;
            sm_inst_set <= sm_set[m];
            sm_inst_way <= sm_way[m];
            sm_inst_tag <= {1'b0, 31'(draw(STREAM_MSHR))};
            sm_inst_state <= st;
            sm_inst_data <= {16{draw(STREAM_MSHR)}};
            sm_touch_valid[2] <= 1'b1;
            sm_touch_set[2*SET_W+:SET_W] <= sm_set[m];
            sm_touch_way[6+:3] <= sm_way[m];
            sm_st[m] = 4;
          end
        end
      end

      // new misses
      if (sm_on && sm_new) begin
        for (int m = 0; m < MSHRS; m++) begin
          if (sm_st[m] == 0 && (draw(STREAM_MSHR) % 100) < 10) begin
            sm_st[m]  = 1;
            sm_thr[m] = 1'(draw(STREAM_MSHR));
            sm_set[m] = sm_base_set + (draw(STREAM_MSHR) % sm_sets);
          end
        end
      end

      // reservations
      for (int m = 0; m < MSHRS; m++) begin
        sm_rsv_valid[m]            <= sm_st[m] >= 2;
        sm_rsv_set[m*SET_W+:SET_W] <= sm_set[m];
        sm_rsv_way[m*3+:3]         <= sm_way[m];
      end

      // one victim request a cycle, round-robin
      for (int k = 0; k < MSHRS; k++) begin
        if (pick < 0 && sm_st[(sm_next+k)%MSHRS] == 1) pick = (sm_next + k) % MSHRS;
      end
      sm_vic_valid <= sm_on && pick >= 0;
      if (pick >= 0) begin
        sm_vic_mshr   <= pick[3:0];
        sm_vic_thread <= sm_thr[pick];
        sm_vic_set    <= sm_set[pick];
        sm_next = (pick + 1) % MSHRS;
      end

      // pipe touches
      if (sm_on) begin
        sm_touch_valid[1:0] <= '0;
        for (int k = 0; k < 2; k++) begin
          if ((draw(STREAM_MSHR) % 100) < 40) begin
            sm_touch_valid[k] <= 1'b1;
            sm_touch_set[k*SET_W+:SET_W] <= sm_base_set + (draw(STREAM_MSHR) % sm_sets);
            sm_touch_way[k*3+:3] <= 3'(draw(STREAM_MSHR));
          end
        end
      end

      // acquires and GrantAcks
      if (m_acq_valid && m_acq_ready) aq_st[m_acq_source] = 2;
      if (m_acq_valid && m_acq_ready && l2_auto) begin
        if (m_acq_op == LW_ACQ_UPGRADE) push_msg(STREAM_MSHR, LW_GNT_GRANT, LW_ST_M, m_acq_source, 1'b0);
        else
          push_grant_data(STREAM_MSHR, m_acq_source,
                          (m_acq_op == LW_ACQ_GETM) ? LW_ST_M : ((cycle % 2) ? LW_ST_S : LW_ST_E),
                          1 + (draw(STREAM_MSHR) % 12), {16{draw(STREAM_MSHR)}});
      end
      if (m_gnt_valid && m_gnt_ready && (m_gnt_op == LW_GNT_GRANT || aq_st[m_gnt_source] == 4)) begin
        aq_st[m_gnt_source] = 3;
      end else if (m_gnt_valid && m_gnt_ready) begin
        aq_st[m_gnt_source] = 4;
      end
      if (m_gack_valid && m_gack_ready) aq_st[m_gack_source] = 0;
      if (aq_on) begin
        for (int s = 8; s < 16; s++) begin
          if (aq_st[s] == 0 && (draw(STREAM_MSHR) % 100) < 5) begin
            aq_st[s]   = 1;
            aq_line[s] = {2'b11, 36'(draw(STREAM_MSHR))};
            aq_op[s]   = 2'(draw(STREAM_MSHR) % 3);
          end
        end
      end

      // hold a request until it is taken
      if (!(m_acq_valid && !m_acq_ready)) begin
        aq_drive = -1;
        for (int s = 0; s < 16; s++) if (aq_drive < 0 && aq_st[s] == 1) aq_drive = s;
        m_acq_valid <= aq_drive >= 0;
        if (aq_drive >= 0) begin
          m_acq_op     <= aq_op[aq_drive];
          m_acq_addr   <= {aq_line[aq_drive], 6'h15};
          m_acq_source <= aq_drive[3:0];
          aq_st[aq_drive] = 5;
        end
      end
      if (!(m_gack_valid && !m_gack_ready)) begin
        gk_drive = -1;
        if (!gack_hold)
          for (int s = 0; s < 16; s++) if (gk_drive < 0 && aq_st[s] == 3) gk_drive = s;
        m_gack_valid <= gk_drive >= 0;
        if (gk_drive >= 0) begin
          m_gack_addr   <= {aq_line[gk_drive], 6'h2A};
          m_gack_source <= gk_drive[3:0];
          aq_st[gk_drive] = 6;
        end
      end
      m_gnt_ready <= (draw(STREAM_MSHR) % 100) < 70;
    end
  endtask

  function automatic bit sm_busy();
    for (int m = 0; m < MSHRS; m++) if (sm_st[m] != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit aq_busy();
    for (int s = 0; s < 16; s++) if (aq_st[s] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // random probes to lines that are never installed
  always @(posedge clk) begin
    if (!rst_n) r_prb_valid <= 1'b0;
    else if (r_prb_valid && prb_ready) r_prb_valid <= 1'b0;
    else if (r_prb_on && !r_prb_valid && (draw(STREAM_PROBES) % 100) < 3) begin
      r_prb_valid <= 1'b1;
      r_prb_op    <= 1'(draw(STREAM_PROBES));
      r_prb_addr  <= pick_probe_line();
    end
  end

  // The drain never starts on a way that the probe engine already holds.

  always @(posedge clk) begin
    if (dpin_on && cycle % 7 == 0) begin
      automatic logic [5:0] s = 6'(sm_base_set + draw(STREAM_PINS) % sm_sets);
      automatic logic [2:0] w = 3'(draw(STREAM_PINS));
      automatic bit on = (draw(STREAM_PINS) % 3) == 0;
      r_pin_valid <= on && !(probe_pin_valid && probe_pin_set == s && probe_pin_way == w);
      r_pin_set   <= s;
      r_pin_way   <= w;
    end
  end

  // Absent lines, lines of the busy sets, and lines waiting in the buffer. The waiting lines
  // are read from the unit's buffer list, which the monitor holds equal to the reference
  // records, because the records change in the monitor's process at the same edge.
  function automatic logic [43:0] pick_probe_line();
    int dice = draw(STREAM_PROBES) % 10;
    int s = sm_base_set + (draw(STREAM_PROBES) % sm_sets);
    int w = draw(STREAM_PROBES) % 8;
    int r = draw(STREAM_PROBES) % WBB_ENTRIES;
    if (dice < 4) return {1'b1, 37'(draw(STREAM_PROBES)), 6'h0};
    if (dice < 8) return {a_tag[s][w], 6'(s), 6'h0};
    for (int k = 0; k < WBB_ENTRIES; k++) begin
      int e = (r + k) % WBB_ENTRIES;
      if (wbb_valid[e]) return {wbb_line[e*LINE_W+:LINE_W], 6'h0};
    end
    return {a_tag[s][w], 6'(s), 6'h0};
  endfunction

  // Reset in mid-traffic: the units and the stand-ins restart, the PLRU and the array keep
  // their contents, and the reference forgets everything the units dropped.
  task automatic reset_mid_traffic();
    rst_n <= 1'b0;
    tick();
    for (int i = 0; i < RECORDS; i++) rec[i].used = 1'b0;
    for (int k = 0; k < 16; k++) begin
      r_src_st[k]   = 0;
      r_src_half[k] = 1'b0;
    end
    for (int k = 0; k < 8; k++) r_rel_out[k] = 1'b0;
    h_valid = 1'b0;
    exp_ntf   = 1'b0;
    exp_clean = 1'b0;
    exp_err   = 1'b0;
    mid_msg   = 1'b0;
    gnt_q.delete();
    rack_due.delete();
    rack_src.delete();
    tick(3);
    rst_n <= 1'b1;
  endtask

  // ==========================================================================
  // DIRECTED STEPS
  // ==========================================================================
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // Directed installs go through a queue that the port block drains, one a cycle.
  typedef struct {
    int           set;
    int           way;
    logic [31:0]  tag;
    logic [1:0]   state;
    logic [511:0] data;
  } inst_req_t;

  inst_req_t inst_q[$];

  always @(posedge clk) begin
    if (inst_q.size() > 0) begin
      d_inst_valid <= 1'b1;
      d_inst_set   <= inst_q[0].set[5:0];
      d_inst_way   <= inst_q[0].way[2:0];
      d_inst_tag   <= inst_q[0].tag;
      d_inst_state <= inst_q[0].state;
      d_inst_data  <= inst_q[0].data;
      void'(inst_q.pop_front());
    end else begin
      d_inst_valid <= 1'b0;
    end
  end

  task automatic install(int s, int w, logic [31:0] tag, logic [1:0] st, logic [511:0] data);
    inst_req_t req;
    req.set   = s;
    req.way   = w;
    req.tag   = tag;
    req.state = st;
    req.data  = data;
    inst_q.push_back(req);
    while (inst_q.size() > 0 || d_inst_valid) tick();
  endtask

  task automatic touch_set_all(int s);
    for (int w = 0; w < 8; w += 2) begin
      d_touch_valid <= 2'b11;
      d_touch_set[5:0] <= s[5:0];
      d_touch_set[11:6] <= s[5:0];
      d_touch_way[2:0] <= w[2:0];
      d_touch_way[5:3] <= 3'(w + 1);
      tick();
    end
    d_touch_valid <= 2'b00;
  endtask

  // one request, answer checked by the reference
  logic        asked_line_valid;
  logic [37:0] asked_line;

  task automatic ask_victim(bit t, int s, int m, output bit got, output int way);
    d_vic_valid  <= 1'b1;
    d_vic_thread <= t;
    d_vic_set    <= s[5:0];
    d_vic_mshr   <= m[3:0];
    @(negedge clk);
    got = vic_gnt;
    way = vic_way;
    asked_line_valid = vic_line_valid;
    asked_line       = vic_line;
    @(posedge clk);
    d_vic_valid <= 1'b0;
  endtask

  // inputs settle by the falling edge, so the handshake is read there
  task automatic send_probe(logic [37:0] line, bit ton);
    d_prb_valid <= 1'b1;
    d_prb_op    <= ton;
    d_prb_addr  <= {line, 6'h00};
    do @(negedge clk); while (!prb_ready);
    @(posedge clk);
    d_prb_valid <= 1'b0;
  endtask

  task automatic wait_answer(int prior, int limit);
    int t = 0;
    while (n_answers == prior) begin
      tick();
      t++;
      if (t > limit) $fatal(1, "probe not answered");
    end
  endtask

  task automatic wait_drained(int limit);
    int t = 0;
    bit busy = 1'b1;
    while (busy) begin
      busy = gnt_q.size() > 0 || rack_due.size() > 0 || wbb_valid != 0;
      for (int i = 0; i < RECORDS; i++)
      if (rec[i].used && (!rec[i].freed || !rec[i].settled)) busy = 1'b1;
      tick();
      t++;
      if (t > limit) $fatal(1, "buffer did not drain");
    end
  endtask

  // probe of a line held in the array
  task automatic probe_array_case(logic [1:0] st, bit ton);
    logic [511:0] data = {16{draw(STREAM_SEQUENCE)}};
    logic [ 31:0] tag = {1'b0, 31'(draw(STREAM_SEQUENCE))};
    int           s = 40;
    int           w = draw(STREAM_SEQUENCE) % 8;
    int           prior = n_answers;
    int           ntf0 = n_coh_ntf;
    int           stw0 = n_coh_stw;
    logic [  1:0] keep = ton ? LW_ST_I : LW_ST_S;
    install(s, w, tag, st, data);
    tick();
    send_probe({tag, 6'(s)}, ton);
    wait_answer(prior, 200);
    tick(2);
    if (last_ans_line != {tag, 6'(s)}) $fatal(1, "probe answer for the wrong line");
    if (st == LW_ST_I) begin
      if (last_ans_op != LW_REL_PACK || last_ans_param != LW_ST_I)
        $fatal(1, "probe of absent line: wrong answer");
      if (n_coh_stw != stw0 || n_coh_ntf != ntf0) $fatal(1, "probe of absent line wrote state");
    end else begin
      if (last_ans_op != ((st == LW_ST_M) ? LW_REL_PACKD : LW_REL_PACK))
        $fatal(1, "probe state %0d op %0d: answer op %0d", st, ton, last_ans_op);
      if (last_ans_param != keep)
        $fatal(1, "probe state %0d op %0d: param %0d", st, ton, last_ans_param);
      if (st == LW_ST_M && last_ans_data != data) $fatal(1, "ProbeAckData data mismatch");
      if (a_state[s][w] != keep)
        $fatal(1, "probe left state %0d, expected %0d", a_state[s][w], keep);
      if (n_coh_stw != stw0 + 1) $fatal(1, "probe made %0d state writes", n_coh_stw - stw0);
      if (n_coh_ntf != ntf0 + ((keep != st) ? 1 : 0)) $fatal(1, "probe notification count wrong");
    end
    install(s, w, 32'h0, LW_ST_I, '0);
  endtask

  // evict a dirty line through a one-way mask
  task automatic evict_dirty(int s, int w, int m, output logic [37:0] line,
                             output logic [511:0] data);
    logic [31:0] tag = {1'b0, 31'(draw(STREAM_SEQUENCE))};
    bit          got;
    int          way;
    data = {16{draw(STREAM_SEQUENCE)}};
    line = {tag, 6'(s)};
    install(s, w, tag, LW_ST_M, data);
    way_mask_t0 <= 8'(1 << w);
    tick();
    ask_victim(1'b0, s, m, got, way);
    if (!got || way != w) $fatal(1, "directed dirty eviction refused");
    if (!asked_line_valid || asked_line !== line)
      $fatal(1, "directed dirty eviction names line %h, expected %h", asked_line, line);
    way_mask_t0 <= 8'hFF;
  endtask

  // ==========================================================================
  // PORT TRACE
  // ==========================================================================
  // Every input the testbench drives into the two units is folded into a checksum at each
  // falling edge out of reset. Two builds that print the same sum and cycle count drove the
  // same traffic.
  longint unsigned trace_sum = 64'hCBF2_9CE4_8422_2325;
  int              trace_cycles = 0;

  function automatic longint unsigned fold(longint unsigned sum, logic [63:0] value);
    return (sum ^ value) * 64'h0000_0100_0000_01B3;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      logic [2047:0] ports;
      ports = 2048'({
        way_mask_t0, way_mask_t1, mshr_floor,
        vic_req_valid, vic_req_mshr, vic_req_thread, vic_req_set,
        rsv_valid, rsv_set, rsv_way,
        drain_pin_valid, drain_pin_set, drain_pin_way,
        touch_valid, touch_set, touch_way,
        arr_tag_row, arr_state_row,
        e_bg_gnt, e_bg_rdata, p_bg_gnt, p_bg_rdata,
        mnt_rsp_valid, mnt_rsp_hit, mnt_rsp_way, mnt_rsp_state,
        acq_ready, gnt_valid, gnt_op, gnt_param, gnt_source, gnt_beat, gnt_data,
        rel_ready, prb_valid, prb_op, prb_addr,
        m_acq_valid, m_acq_op, m_acq_addr, m_acq_source, m_gnt_ready,
        m_gack_valid, m_gack_addr, m_gack_source
      });
      for (int k = 0; k < 32; k++) trace_sum = fold(trace_sum, ports[k*64+:64]);
      trace_cycles++;
    end
  end

  // ==========================================================================
  // TEST SEQUENCE
  // ==========================================================================
  bit flag;

  initial begin
    logic        [ 37:0] line;
    logic        [511:0] data;
    bit                  got;
    int                  way;
    int                  prior;
    int                  prior_err;
    int                  resets;

    int unsigned         seed;
    resets = 0;
    seed   = 32'h1EE3A7D;
    void'($value$plusargs("seed=%d", seed));
    seed_streams(seed);
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < 8; w++) begin
        a_tag[s][w]   = {1'b0, 31'(draw(STREAM_SEQUENCE))};
        a_state[s][w] = LW_ST_I;
        a_data[s][w]  = {16{draw(STREAM_SEQUENCE)}};
      end
    end
    for (int s = 0; s < 16; s++) begin
      r_src_st[s]   = 0;
      r_src_half[s] = 1'b0;
    end
    for (int s = 0; s < 8; s++) r_rel_out[s] = 1'b0;
    h_valid = 1'b0;

    tick(4);
    rst_n <= 1'b1;
    tick(2);

    // PLRU starts unknown, so touch every way of every set
    for (int s = 0; s < SETS; s++) touch_set_all(s);
    tick();

    // VICTIM CHOICE UNDER MASKS, PINS AND RESERVATIONS
    for (int w = 0; w < 8; w++)
    install(3, w, {1'b0, 31'(draw(STREAM_SEQUENCE))}, (w % 2) ? LW_ST_E : LW_ST_S, '1);
    way_mask_t0 <= 8'h0F;
    way_mask_t1 <= 8'hF0;
    d_rsv_valid[0] <= 1'b1;
    d_rsv_set[5:0] <= 6'd3;
    d_rsv_way[2:0] <= 3'd1;
    d_pin_valid <= 1'b1;
    d_pin_set <= 6'd3;
    d_pin_way <= 3'd2;
    tick();
    for (int k = 0; k < 6; k++) begin
      ask_victim(k % 2, 3, k, got, way);
      tick();
    end
    for (int w = 0; w < 8; w++) install(3, w, {1'b0, 31'(draw(STREAM_SEQUENCE))}, LW_ST_S, '1);
    way_mask_t0 <= 8'h06;  // both ways blocked
    tick();
    ask_victim(1'b0, 3, 7, got, way);
    if (got) $fatal(1, "granted a way that is reserved or pinned");
    d_rsv_valid <= '0;
    d_pin_valid <= 1'b0;
    way_mask_t0 <= 8'hFF;
    way_mask_t1 <= 8'hFF;
    tick(3);
    $display("victim choice: done");

    // DIRTY VICTIM, READ-OUT, RELEASEDATA AND RELEASEACK
    prior = n_reldata;
    evict_dirty(12, 5, 2, line, data);
    while (n_reldata == prior) tick();
    if (last_rel_line != line) $fatal(1, "ReleaseData for the wrong line");
    wait_drained(500);
    $display("dirty victim: done");

    // RELEASE ORDER WRAP: three releases move the round-robin start past entry 0, then a
    // lone dirty victim must still be released.
    evict_dirty(40, 1, 2, line, data);
    evict_dirty(41, 2, 3, line, data);
    evict_dirty(42, 3, 4, line, data);
    wait_drained(2000);
    prior = n_reldata;
    evict_dirty(43, 4, 5, line, data);
    for (int c = 0; c < 500 && n_reldata == prior; c++) tick();
    if (n_reldata == prior) $fatal(1, "lone dirty victim not released after the release order wrapped");
    if (last_rel_line != line) $fatal(1, "ReleaseData for the wrong line after the wrap");
    wait_drained(500);
    $display("release order wrap: done");

    // WRITE-BACK BUFFER SHARE, floor 4 then floor 2
    for (int f = 0; f < 2; f++) begin
      int grants_t0;
      int grants_t1;
      grants_t0 = 0;
      grants_t1 = 0;
      mshr_floor <= (f == 0) ? 4'd4 : 4'd2;
      rack_hold = 1'b1;
      tick(2);
      for (int k = 0; k < 8; k++) begin
        install(16 + k, 0, {1'b0, 31'(draw(STREAM_SEQUENCE))}, LW_ST_M, {16{draw(STREAM_SEQUENCE)}});
        way_mask_t1 <= 8'h01;
        tick();
        ask_victim(1'b1, 16 + k, k, got, way);
        if (got) grants_t1++;
      end
      for (int k = 0; k < 8; k++) begin
        install(32 + k, 0, {1'b0, 31'(draw(STREAM_SEQUENCE))}, LW_ST_M, {16{draw(STREAM_SEQUENCE)}});
        way_mask_t0 <= 8'h01;
        tick();
        ask_victim(1'b0, 32 + k, 8 + k, got, way);
        if (got) grants_t0++;
      end
      $display("share with floor %0d: thread 1 got %0d, thread 0 got %0d", mshr_floor, grants_t1,
               grants_t0);
      way_mask_t0 <= 8'hFF;
      way_mask_t1 <= 8'hFF;
      tick(60);
      rack_hold = 1'b0;
      wait_drained(2000);
      for (int k = 0; k < 8; k++) begin
        install(16 + k, 0, 32'h0, LW_ST_I, '0);
        install(32 + k, 0, 32'h0, LW_ST_I, '0);
      end
    end
    mshr_floor <= 4'd4;
    tick(2);

    // PROBE OF ARRAY LINES
    for (int st = 0; st < 4; st++) begin
      probe_array_case(2'(st), 1'b0);
      probe_array_case(2'(st), 1'b1);
    end
    $display("probe toS and toN on M, E, S and I: done");

    // PROBE ON A QUEUED RELEASE, dropped
    bg_hold2 = 1'b1;
    evict_dirty(20, 3, 4, line, data);
    tick(2);
    prior = n_answers;
    send_probe(line, 1'b1);
    tick(20);
    if (n_answers != prior) $fatal(1, "probe answered before the read-out");
    bg_hold2 = 1'b0;
    wait_answer(prior, 200);
    if (last_ans_op != LW_REL_PACKD || last_ans_param != LW_ST_I || last_ans_data != data)
      $fatal(1, "probe on queued release: wrong answer");
    wait_drained(500);
    $display("probe on a queued release: done");

    // PROBE ON A SENT RELEASE
    rack_hold = 1'b1;
    prior = n_reldata;
    evict_dirty(21, 6, 5, line, data);
    while (n_reldata == prior) tick();
    prior = n_answers;
    send_probe(line, 1'b0);
    wait_answer(prior, 200);
    if (last_ans_op != LW_REL_PACK || last_ans_param != LW_ST_I)
      $fatal(1, "probe on sent release: wrong answer");
    rack_hold = 1'b0;
    wait_drained(500);

    // PROBE ON A RELEASE HELD ON THE CHANNEL
    rel_ready_pct = 0;
    evict_dirty(22, 1, 6, line, data);
    while (!(rel_valid && rel_op == LW_REL_DATA)) tick();
    prior = n_answers;
    order_log.delete();
    send_probe(line, 1'b1);
    tick(10);
    rel_ready_pct = 100;
    wait_answer(prior, 200);
    if (last_ans_op != LW_REL_PACK || last_ans_param != LW_ST_I)
      $fatal(1, "probe on presented release: wrong answer");
    if (order_log.size() < 2 || order_log[0] != 0 || order_log[1] != 1)
      $fatal(1, "ReleaseData must leave before the ProbeAck");
    wait_drained(500);
    $display("probe on a sent release: done");

    // PROBE WAITS ON A DRAIN PIN
    begin
      automatic logic [ 31:0] tag = {1'b0, 31'(draw(STREAM_SEQUENCE))};
      automatic logic [511:0] newer = {16{draw(STREAM_SEQUENCE)}};
      int                     stw0;
      install(44, 4, tag, LW_ST_E, {16{draw(STREAM_SEQUENCE)}});
      d_pin_valid <= 1'b1;
      d_pin_set   <= 6'd44;
      d_pin_way   <= 3'd4;
      tick();
      stw0  = n_coh_stw;
      prior = n_answers;
      send_probe({tag, 6'd44}, 1'b1);
      tick(30);
      if (n_answers != prior || n_coh_stw != stw0) $fatal(1, "probe went ahead of a drain pin");
      install(44, 4, tag, LW_ST_M, newer);  // the drain writes and sets M
      d_pin_valid <= 1'b0;
      wait_answer(prior, 200);
      if (last_ans_op != LW_REL_PACKD || last_ans_data != newer || a_state[44][4] != LW_ST_I)
        $fatal(1, "probe after the drain: wrong answer");
      install(44, 4, 32'h0, LW_ST_I, '0);
    end
    $display("probe waits on the drain pin: done");

    // UNEXPECTED MESSAGES
    u_coh.u_coh_checker.allow_protocol_error = 1'b1;
    prior_err = n_err;
    push_msg(STREAM_SEQUENCE, LW_GNT_DATA, LW_ST_E, 3, 1'b0);  // no acquire
    push_msg(STREAM_SEQUENCE, LW_GNT_RACK, 2'd0, 5, 1'b0);  // no ReleaseData
    push_msg(STREAM_SEQUENCE, LW_GNT_GRANT, LW_ST_M, 9, 1'b0);  // no acquire
    push_msg(STREAM_SEQUENCE, 2'd3, 2'd0, 1, 1'b0);  // not a grant opcode
    rack_hold = 1'b1;
    prior = n_reldata;
    evict_dirty(23, 2, 7, line, data);
    while (n_reldata == prior) tick();
    push_msg(STREAM_SEQUENCE, LW_GNT_RACK, 2'd0, 8 + last_rel_source, 1'b0);  // source beyond the buffer
    tick(10);
    rack_hold = 1'b0;
    wait_drained(500);
    tick(30);
    if (n_err - prior_err != 5) $fatal(1, "expected 5 protocol errors, saw %0d", n_err - prior_err);
    l2_auto    = 1'b0;
    gack_hold  = 1'b1;
    aq_line[4] = 38'h3A_BCDE_F012;
    aq_op[4]   = LW_ACQ_GETS;
    aq_st[4]   = 1;
    while (aq_st[4] != 2) tick();
    push_msg(STREAM_SEQUENCE, LW_GNT_GRANT, LW_ST_M, 4, 1'b0);  // Grant answers only an Upgrade
    push_msg(STREAM_SEQUENCE, LW_GNT_DATA, LW_ST_E, 4, 1'b1);
    push_msg(STREAM_SEQUENCE, LW_GNT_DATA, LW_ST_E, 4, 1'b1);  // same beat twice
    push_msg(STREAM_SEQUENCE, LW_GNT_DATA, LW_ST_E, 4, 1'b0);
    while (aq_st[4] != 3) tick();
    prior = n_answers;
    send_probe(aq_line[4], 1'b1);  // probe between grant and GrantAck
    wait_answer(prior, 200);
    if (last_ans_op != LW_REL_PACK || last_ans_param != LW_ST_I)
      $fatal(1, "probe of a granted line: wrong answer");
    gack_hold = 1'b0;
    while (aq_st[4] != 0) tick();
    tick(5);
    if (n_err - prior_err != 8) $fatal(1, "expected 8 protocol errors, saw %0d", n_err - prior_err);
    l2_auto = 1'b1;
    u_coh.u_coh_checker.allow_protocol_error = 1'b0;
    $display("unexpected messages: done");

    // RANDOM TRAFFIC UNDER BACK-PRESSURE
    rel_ready_pct = 60;
    dpin_on = 1'b1;
    r_prb_on = 1'b1;
    sm_on = 1'b1;
    aq_on = 1'b1;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if (c == RANDOM_CYCLES / 2) begin
        reset_mid_traffic();
        resets++;
      end
      if (c % 2000 == 0) begin
        way_mask_t0 <= 8'(draw(STREAM_SEQUENCE)) | 8'h01;
        way_mask_t1 <= 8'(draw(STREAM_SEQUENCE)) | 8'h80;
        sm_m_pct = 20 + draw(STREAM_SEQUENCE) % 60;
      end
      tick();
    end
    r_prb_on = 1'b0;
    dpin_on  = 1'b0;
    d_pin_valid <= 1'b0;
    aq_on  = 1'b0;
    sm_new = 1'b0;
    while (sm_vic_valid || sm_busy()) begin
      for (int m = 0; m < MSHRS; m++) if (sm_st[m] == 1) sm_st[m] = 0;
      tick();
    end
    sm_on = 1'b0;
    rel_ready_pct = 100;
    wait_drained(5000);
    while (aq_busy()) tick();
    tick(20);
    $display("random traffic: %0d ReleaseData, %0d grants, %0d probe answers, %0d reset",
             n_reldata, n_gnt_grants, n_answers, resets);
    if (n_gnt_held == 0) $fatal(1, "no grant-channel message was held");
    $display("grant channel: %0d messages held", n_gnt_held);
    $display(
        "probe answers: %0d dropped releases, %0d after a started release, %0d with array data",
        n_drops, n_late, n_array_data);

    begin
      longint unsigned sum;
      int              draws;
      sum   = 64'hCBF2_9CE4_8422_2325;
      draws = 0;
      for (int k = 0; k < STREAMS; k++) begin
        sum = fold(sum, stream_sum[k]);
        draws += stream_draws[k];
      end
      $display("stimulus: %0d draws, checksum %016h", draws, sum);
    end
    $display("port trace: %0d cycles, checksum %016h", trace_cycles, trace_sum);

    if (n_vic_lines == 0) $fatal(1, "no valid victim line seen");
    $display("victim lines: %0d checked", n_vic_lines);
    $display("PASS tb_evict");
    $finish;
  end

endmodule
