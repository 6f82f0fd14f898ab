module tb_csr;

  localparam int LQ_IDX_W = 5;
  localparam int SQ_IDX_W = 5;
  localparam int CSB_IDX_W = 4;
  localparam int MSHR_IDX_W = 4;
  localparam int WATCHDOG = 100000;

  // CSR MAP AND ENCODINGS, as the register header gives them
  localparam logic [11:0] A_WAY_MASK_T0 = 12'h000;
  localparam logic [11:0] A_WAY_MASK_T1 = 12'h008;
  localparam logic [11:0] A_MSHR_FLOOR = 12'h010;
  localparam logic [11:0] A_STATUS = 12'h018;
  localparam logic [11:0] A_CNT_T0 = 12'h100;
  localparam logic [11:0] A_CNT_T1 = 12'h180;
  localparam logic [11:0] A_PF_CTRL = 12'h020;
  localparam logic [11:0] A_PF_CNT_T0 = 12'h200;
  localparam logic [11:0] A_PF_CNT_T1 = 12'h220;
  localparam int COUNTERS = 14;
  localparam int PF_COUNTERS = 3;
  localparam logic [1:0] RSP_MISS = 2'd1;
  localparam logic [1:0] RSP_REPLAY = 2'd2;

  logic clk = 1'b0;
  logic rst_n_in = 1'b1;
  logic rst_n;

  // A falling edge at time 1 resets the synchronizer from any initial state.
  initial #1 rst_n_in = 1'b0;

  always #5 clk = ~clk;

  logic                        csr_valid;
  logic                        csr_write;
  logic [                11:0] csr_addr;
  logic [                63:0] csr_wdata;
  logic                        csr_ready;
  logic                        csr_rvalid;
  logic [                63:0] csr_rdata;
  logic [                 7:0] way_mask_t0;
  logic [                 7:0] way_mask_t1;
  logic [                 3:0] mshr_floor;
  logic [                 1:0] pf_enable;
  logic [                 7:0] pf_degree;
  logic [  2*(LQ_IDX_W+1)-1:0] lq_occ;
  logic [  2*(SQ_IDX_W+1)-1:0] sq_occ;
  logic [ 2*(CSB_IDX_W+1)-1:0] csb_occ;
  logic [2*(MSHR_IDX_W+1)-1:0] mshr_occ;
  logic [                 1:0] ld_rsp_valid;
  logic [                 1:0] ld_rsp_thread;
  logic [                 3:0] ld_rsp_kind;
  logic [                 5:0] ld_rsp_cause;
  logic [                 1:0] disp_stall;
  logic [                 1:0] amo_answer;
  logic [                 1:0] sc_fail;
  logic [                 1:0] pf_cnt_sent;
  logic [                 3:0] pf_cnt_useful;
  logic [                 5:0] pf_cnt_drop;
  logic                        err_lsq;
  logic [                 1:0] err_pipe;
  logic                        err_mshr;
  logic                        err_protocol;
  logic                        status_error;

  lw_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n)
  );

  lw_csr #(
      .LQ_IDX_W  (LQ_IDX_W),
      .SQ_IDX_W  (SQ_IDX_W),
      .CSB_IDX_W (CSB_IDX_W),
      .MSHR_IDX_W(MSHR_IDX_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_valid    (csr_valid),
      .csr_write    (csr_write),
      .csr_addr     (csr_addr),
      .csr_wdata    (csr_wdata),
      .csr_ready    (csr_ready),
      .csr_rvalid   (csr_rvalid),
      .csr_rdata    (csr_rdata),
      .way_mask_t0  (way_mask_t0),
      .way_mask_t1  (way_mask_t1),
      .mshr_floor   (mshr_floor),
      .pf_enable    (pf_enable),
      .pf_degree    (pf_degree),
      .lq_occ       (lq_occ),
      .sq_occ       (sq_occ),
      .csb_occ      (csb_occ),
      .mshr_occ     (mshr_occ),
      .ld_rsp_valid (ld_rsp_valid),
      .ld_rsp_thread(ld_rsp_thread),
      .ld_rsp_kind  (ld_rsp_kind),
      .ld_rsp_cause (ld_rsp_cause),
      .disp_stall   (disp_stall),
      .amo_answer   (amo_answer),
      .sc_fail      (sc_fail),
      .pf_cnt_sent  (pf_cnt_sent),
      .pf_cnt_useful(pf_cnt_useful),
      .pf_cnt_drop  (pf_cnt_drop),
      .err_lsq      (err_lsq),
      .err_pipe     (err_pipe),
      .err_mshr     (err_mshr),
      .err_protocol (err_protocol),
      .status_error (status_error)
  );

  // REFERENCE MODEL
  logic [ 7:0] m_mask             [2];
  logic [ 3:0] m_floor;
  logic [ 1:0] m_status;
  logic [63:0] m_cnt              [2] [COUNTERS];
  logic        m_pf_en            [2];
  logic [ 3:0] m_pf_degree        [2];
  logic [63:0] m_pf_cnt           [2] [PF_COUNTERS];

  int          cycle;
  int          n_reads;
  int          n_checked_counters;
  bit          events_on;
  bit          errors_on;
  bit          pf_counts_on;
  bit          pf_counts_max;
  bit          exp_read;
  logic [63:0] exp_data;

  task automatic fail(string msg);
    $fatal(1, "tb_csr: cycle %0d: %s", cycle, msg);
  endtask

  function automatic void model_reset();
    m_mask   = '{8'hFF, 8'hFF};
    m_floor  = 4'd4;
    m_status = 2'b00;
    for (int t = 0; t < 2; t++) for (int c = 0; c < COUNTERS; c++) m_cnt[t][c] = '0;
    m_pf_en     = '{1'b0, 1'b0};
    m_pf_degree = '{4'd4, 4'd4};
    for (int t = 0; t < 2; t++) for (int c = 0; c < PF_COUNTERS; c++) m_pf_cnt[t][c] = '0;
  endfunction

  function automatic logic [3:0] degree_clamp(logic [3:0] value);
    if (value == 0) return 4'd1;
    if (value > 8) return 4'd8;
    return value;
  endfunction

  function automatic logic [63:0] pf_ctrl_value();
    return {48'h0, m_pf_degree[1], 3'b000, m_pf_en[1], m_pf_degree[0], 3'b000, m_pf_en[0]};
  endfunction

  // Thread and index of a prefetch counter at this offset, or -1
  function automatic int pf_counter_at(logic [11:0] addr, output int t);
    for (t = 0; t < 2; t++)
      for (int c = 0; c < PF_COUNTERS; c++)
        if (addr == (t == 0 ? A_PF_CNT_T0 : A_PF_CNT_T1) + 12'(8 * c)) return c;
    t = 0;
    return -1;
  endfunction

  function automatic logic [63:0] occ_value(int t, int c);
    case (c)
      0: return 64'(lq_occ[t*(LQ_IDX_W+1)+:LQ_IDX_W+1]);
      1: return 64'(sq_occ[t*(SQ_IDX_W+1)+:SQ_IDX_W+1]);
      2: return 64'(csb_occ[t*(CSB_IDX_W+1)+:CSB_IDX_W+1]);
      default: return 64'(mshr_occ[t*(MSHR_IDX_W+1)+:MSHR_IDX_W+1]);
    endcase
  endfunction

  function automatic logic [63:0] model_read(logic [11:0] addr);
    int t;
    int c;
    if (addr == A_WAY_MASK_T0) return 64'(m_mask[0]);
    if (addr == A_WAY_MASK_T1) return 64'(m_mask[1]);
    if (addr == A_MSHR_FLOOR) return 64'(m_floor);
    if (addr == A_STATUS) return 64'(m_status);
    if (addr == A_PF_CTRL) return pf_ctrl_value();
    c = pf_counter_at(addr, t);
    if (c >= 0) return m_pf_cnt[t][c];
    if (int'(addr) >= int'(A_CNT_T0) && int'(addr) < int'(A_CNT_T0) + 8 * COUNTERS && addr[2:0] == 0)
      t = 0;
    else if (int'(addr) >= int'(A_CNT_T1) && int'(addr) < int'(A_CNT_T1) + 8 * COUNTERS && addr[2:0] == 0)
      t = 1;
    else return 64'h0;
    c = (int'(addr) - ((t == 0) ? int'(A_CNT_T0) : int'(A_CNT_T1))) / 8;
    if (c < 4) return occ_value(t, c);
    return m_cnt[t][c];
  endfunction

  // Events of this cycle per thread and counter.
  function automatic void model_events(output int inc[2][COUNTERS]);
    for (int t = 0; t < 2; t++) for (int c = 0; c < COUNTERS; c++) inc[t][c] = 0;
    for (int p = 0; p < 2; p++) begin
      if (ld_rsp_valid[p] && ld_rsp_kind[2*p+:2] == RSP_REPLAY && ld_rsp_cause[3*p+:3] <= 3'd5)
        inc[ld_rsp_thread[p]][4+ld_rsp_cause[3*p+:3]]++;
      if (ld_rsp_valid[p] && ld_rsp_kind[2*p+:2] == RSP_MISS) inc[ld_rsp_thread[p]][10]++;
    end
    for (int t = 0; t < 2; t++) if (disp_stall[t]) inc[t][11]++;
    for (int t = 0; t < 2; t++) if (amo_answer[t]) inc[t][12]++;
    for (int t = 0; t < 2; t++) if (sc_fail[t]) inc[t][13]++;
  endfunction

  always @(posedge clk) begin
    int inc[2][COUNTERS];
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");

    if (!rst_n) begin
      if (csr_ready) fail("csr_ready high in reset");
      if (cycle > 0 && (way_mask_t0 != 8'hFF || way_mask_t1 != 8'hFF || mshr_floor != 4'd4 || status_error ||
                        pf_enable != 2'b00 || pf_degree != 8'h44))
        fail("outputs not at reset values in reset");
      exp_read <= 1'b0;
      model_reset();
    end else begin
      if (exp_read) begin
        if (!csr_rvalid) fail("read data not valid in the next cycle");
        if (csr_rdata !== exp_data)
          fail($sformatf("read data %h, expected %h", csr_rdata, exp_data));
        n_reads++;
      end else if (csr_rvalid) fail("csr_rvalid without a read");

      if (way_mask_t0 != m_mask[0] || way_mask_t1 != m_mask[1]) fail("way mask outputs differ");
      if (mshr_floor != m_floor) fail("MSHR floor output differs");
      if (pf_enable != {m_pf_en[1], m_pf_en[0]}) fail("pf_enable output differs");
      if (pf_degree != {m_pf_degree[1], m_pf_degree[0]}) fail("pf_degree output differs");
      if (status_error != (m_status != 0)) fail("status_error differs");

      exp_read <= csr_valid && !csr_write;
      exp_data <= model_read(csr_addr);

      model_events(inc);
      for (int t = 0; t < 2; t++) begin
        for (int c = 4; c < COUNTERS; c++) begin
          if (csr_valid && csr_write && csr_addr == (t == 0 ? A_CNT_T0 : A_CNT_T1) + 12'(8 * c))
            m_cnt[t][c] = 64'(inc[t][c]);
          else m_cnt[t][c] = m_cnt[t][c] + 64'(inc[t][c]);
        end
      end
      for (int t = 0; t < 2; t++) begin
        int pf_inc[PF_COUNTERS];
        int pf_t;
        pf_inc[0] = int'(pf_cnt_sent[t]);
        pf_inc[1] = int'(pf_cnt_useful[2*t+:2]);
        pf_inc[2] = int'(pf_cnt_drop[3*t+:3]);
        for (int c = 0; c < PF_COUNTERS; c++) begin
          if (csr_valid && csr_write && pf_counter_at(csr_addr, pf_t) == c && pf_t == t)
            m_pf_cnt[t][c] = 64'(pf_inc[c]);
          else m_pf_cnt[t][c] = m_pf_cnt[t][c] + 64'(pf_inc[c]);
        end
      end
      if (csr_valid && csr_write) begin
        case (csr_addr)
          A_PF_CTRL: begin
            m_pf_en[0] = csr_wdata[0];
            m_pf_en[1] = csr_wdata[8];
            m_pf_degree[0] = degree_clamp(csr_wdata[7:4]);
            m_pf_degree[1] = degree_clamp(csr_wdata[15:12]);
          end
          A_WAY_MASK_T0: m_mask[0] = (csr_wdata[7:0] == 0) ? 8'hFF : csr_wdata[7:0];
          A_WAY_MASK_T1: m_mask[1] = (csr_wdata[7:0] == 0) ? 8'hFF : csr_wdata[7:0];
          A_MSHR_FLOOR:  m_floor = (csr_wdata > 64'd8) ? 4'd8 : csr_wdata[3:0];
          A_STATUS:      m_status = m_status & ~csr_wdata[1:0];
          default:       ;
        endcase
      end
      if (err_protocol || err_mshr) m_status[0] = 1'b1;
      if (err_lsq || (|err_pipe)) m_status[1] = 1'b1;
    end

    // event and error stimulus
    ld_rsp_valid  <= events_on ? 2'($urandom) : 2'b00;
    ld_rsp_thread <= 2'($urandom);
    ld_rsp_kind   <= 4'($urandom);
    ld_rsp_cause  <= 6'($urandom);
    disp_stall    <= events_on ? 2'($urandom) : 2'b00;
    amo_answer    <= events_on ? 2'($urandom) : 2'b00;
    sc_fail       <= events_on ? 2'($urandom) : 2'b00;
    if (pf_counts_max) begin
      pf_cnt_sent   <= 2'b11;
      pf_cnt_useful <= {2'd2, 2'd2};
      pf_cnt_drop   <= {3'd7, 3'd7};
    end else begin
      pf_cnt_sent   <= (events_on || pf_counts_on) ? 2'($urandom) : 2'b00;
      pf_cnt_useful <= (events_on || pf_counts_on) ? {2'($urandom_range(2)), 2'($urandom_range(2))} : 4'b0000;
      pf_cnt_drop   <= (events_on || pf_counts_on) ? 6'($urandom) : 6'b000000;
    end
    lq_occ        <= 12'($urandom);
    sq_occ        <= 12'($urandom);
    csb_occ       <= 10'($urandom);
    mshr_occ      <= 10'($urandom);
    err_protocol  <= errors_on && ($urandom_range(99) < 2);
    err_mshr      <= errors_on && ($urandom_range(99) < 2);
    err_lsq       <= errors_on && ($urandom_range(99) < 2);
    err_pipe      <= errors_on ? 2'(($urandom_range(99) < 2) ? $urandom_range(1, 3) : 0) : 2'b00;
  end

  // BUS TASKS
  // An access is presented at the falling edge. Presenting it in the cycle where the previous
  // access lowers csr_valid leaves two assignments to one signal in one time step, and the
  // simulator has been seen to keep the older one.
  task automatic bus_write(logic [11:0] addr, logic [63:0] data);
    @(negedge clk);
    csr_valid <= 1'b1;
    csr_write <= 1'b1;
    csr_addr  <= addr;
    csr_wdata <= data;
    @(posedge clk);
    csr_valid <= 1'b0;
  endtask

  task automatic bus_read(logic [11:0] addr, output logic [63:0] data);
    @(negedge clk);
    csr_valid <= 1'b1;
    csr_write <= 1'b0;
    csr_addr  <= addr;
    @(posedge clk);
    csr_valid <= 1'b0;
    @(posedge clk);
    #1;
    data = csr_rdata;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [63:0] value);
    logic [63:0] data;
    bus_read(addr, data);
    if (data !== value) fail($sformatf("register %h read %h, expected %h", addr, data, value));
  endtask

  logic [11:0] addr_list[$];

  initial begin
    logic [63:0] data;
    cycle     = 0;
    n_reads   = 0;
    events_on = 0;
    errors_on = 0;
    pf_counts_on = 0;
    pf_counts_max = 0;
    csr_valid = 0;
    csr_write = 0;
    csr_addr  = '0;
    csr_wdata = '0;
    exp_read  = 0;
    model_reset();

    // Synchronizer: release after two clock edges, assertion at once
    repeat (3) @(posedge clk);
    #2;
    if (rst_n !== 1'b0) fail("synchronized reset not low");
    rst_n_in = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n !== 1'b0) fail("reset released after one edge");
    @(posedge clk);
    #1;
    if (rst_n !== 1'b1) fail("reset not released after two edges");
    if (!csr_ready) fail("csr_ready low in the first cycle after reset");

    // Reset values, with the first access in the first cycle after reset
    expect_read(A_WAY_MASK_T0, 64'hFF);
    expect_read(A_WAY_MASK_T1, 64'hFF);
    expect_read(A_MSHR_FLOOR, 64'd4);
    expect_read(A_STATUS, 64'd0);
    for (int c = 4; c < COUNTERS; c++) begin
      expect_read(A_CNT_T0 + 12'(8 * c), 64'd0);
      expect_read(A_CNT_T1 + 12'(8 * c), 64'd0);
    end
    expect_read(A_PF_CTRL, 64'h4040);
    for (int c = 0; c < PF_COUNTERS; c++) begin
      expect_read(A_PF_CNT_T0 + 12'(8 * c), 64'd0);
      expect_read(A_PF_CNT_T1 + 12'(8 * c), 64'd0);
    end

    // Way masks and the zero rule
    bus_write(A_WAY_MASK_T1, 64'h0F);
    expect_read(A_WAY_MASK_T1, 64'h0F);
    if (way_mask_t1 != 8'h0F) fail("way mask output not updated");
    bus_write(A_WAY_MASK_T0, 64'hF0);
    expect_read(A_WAY_MASK_T0, 64'hF0);
    bus_write(A_WAY_MASK_T0, 64'h0);
    expect_read(A_WAY_MASK_T0, 64'hFF);
    bus_write(A_WAY_MASK_T1, 64'hFFFF_FF00);
    expect_read(A_WAY_MASK_T1, 64'hFF);

    // MSHR floor clamp
    for (int v = 0; v <= 8; v++) begin
      bus_write(A_MSHR_FLOOR, 64'(v));
      expect_read(A_MSHR_FLOOR, 64'(v));
    end
    bus_write(A_MSHR_FLOOR, 64'd9);
    expect_read(A_MSHR_FLOOR, 64'd8);
    bus_write(A_MSHR_FLOOR, 64'd2);
    bus_write(A_MSHR_FLOOR, 64'd16);
    expect_read(A_MSHR_FLOOR, 64'd8);
    bus_write(A_MSHR_FLOOR, 64'h8000_0000_0000_0003);
    expect_read(A_MSHR_FLOOR, 64'd8);

    // PF_CTRL fields and the DEGREE clamp, for every DEGREE value of each thread
    for (int v = 0; v < 16; v++) begin
      logic [3:0] stored;
      stored = (v == 0) ? 4'd1 : (v > 8) ? 4'd8 : 4'(v);
      bus_write(A_PF_CTRL, {48'h0, 4'h4, 4'h0, 4'(v), 4'h1});
      expect_read(A_PF_CTRL, {48'h0, 4'h4, 4'h0, stored, 4'h1});
      bus_write(A_PF_CTRL, {48'h0, 4'(v), 4'h1, 4'h2, 4'h0});
      expect_read(A_PF_CTRL, {48'h0, stored, 4'h1, 4'h2, 4'h0});
    end
    bus_write(A_PF_CTRL, 64'hFFFF_FFFF_FFFF_FFFF);
    expect_read(A_PF_CTRL, 64'h8181);
    bus_write(A_PF_CTRL, 64'hFFFF_FFFF_FFFF_0E0E);
    expect_read(A_PF_CTRL, 64'h1010);
    if (pf_enable != 2'b00 || pf_degree != 8'h11) fail("PF_CTRL outputs after a write of 0x0E0E");

    // PF_CTRL outputs change in the cycle after the write
    @(negedge clk);
    csr_valid = 1'b1;
    csr_write = 1'b1;
    csr_addr  = A_PF_CTRL;
    csr_wdata = 64'h7031;
    @(posedge clk);
    #1;
    csr_valid = 1'b0;
    if (pf_enable != 2'b01 || pf_degree != 8'h73) fail("PF_CTRL write did not apply in the next cycle");
    bus_write(A_PF_CTRL, 64'h4040);
    expect_read(A_PF_CTRL, 64'h4040);

    // Prefetch counters at random and at the largest increments, then a clear
    @(negedge clk);
    pf_counts_on = 1;
    repeat (40) @(posedge clk);
    @(negedge clk);
    pf_counts_max = 1;
    repeat (40) @(posedge clk);
    @(negedge clk);
    pf_counts_max = 0;
    pf_counts_on = 0;
    repeat (3) @(posedge clk);
    for (int t = 0; t < 2; t++)
      for (int c = 0; c < PF_COUNTERS; c++) begin
        logic [63:0] counted;
        counted = m_pf_cnt[t][c];
        if (counted == 0) fail("prefetch counter did not count");
        expect_read((t == 0 ? A_PF_CNT_T0 : A_PF_CNT_T1) + 12'(8 * c), counted);
        bus_write((t == 0 ? A_PF_CNT_T0 : A_PF_CNT_T1) + 12'(8 * c), 64'h1234);
        expect_read((t == 0 ? A_PF_CNT_T0 : A_PF_CNT_T1) + 12'(8 * c), 64'd0);
      end

    // Wrap, from a value loaded into the counter flops while no event is pending
    for (int t = 0; t < 2; t++)
      for (int c = 0; c < PF_COUNTERS; c++) begin
        @(negedge clk);
        dut.pf_cnt_q[(3*t+c)*64+:64] = 64'hFFFF_FFFF_FFFF_FFFC;
        m_pf_cnt[t][c] = 64'hFFFF_FFFF_FFFF_FFFC;
      end
    @(negedge clk);
    pf_counts_on = 1;
    pf_counts_max = 1;
    repeat (10) @(posedge clk);
    @(negedge clk);
    pf_counts_on = 0;
    pf_counts_max = 0;
    repeat (3) @(posedge clk);
    for (int t = 0; t < 2; t++)
      for (int c = 0; c < PF_COUNTERS; c++) begin
        if (m_pf_cnt[t][c] >= 64'hFFFF_FFFF_FFFF_FFFC) fail("counter not taken past its wrap");
        expect_read((t == 0 ? A_PF_CNT_T0 : A_PF_CNT_T1) + 12'(8 * c), m_pf_cnt[t][c]);
        bus_write((t == 0 ? A_PF_CNT_T0 : A_PF_CNT_T1) + 12'(8 * c), 64'h0);
      end

    // STATUS RW1C
    @(negedge clk);
    err_protocol = 1'b1;
    @(posedge clk);
    #1;
    err_protocol = 1'b0;
    @(posedge clk);
    #1;
    if (!status_error) fail("status_error low after a protocol error");
    expect_read(A_STATUS, 64'd1);
    bus_write(A_STATUS, 64'd2);
    expect_read(A_STATUS, 64'd1);
    bus_write(A_STATUS, 64'd1);
    expect_read(A_STATUS, 64'd0);
    if (status_error) fail("status_error high after clear");

    // Unknown addresses
    addr_list = '{12'h004, 12'h021, 12'h028, 12'h0F8, 12'h101, 12'h160, 12'h178, 12'h1F8, 12'h201,
                  12'h218, 12'h238, 12'h240, 12'h2A0, 12'hFF8};
    foreach (addr_list[i]) expect_read(addr_list[i], 64'd0);

    // Random traffic against the model
    events_on = 1;
    errors_on = 1;
    for (int n = 0; n < 6000; n++) begin
      int          kind;
      logic [11:0] a;
      kind = $urandom_range(99);
      case ($urandom_range(
          8
      ))
        0: a = 12'(8 * $urandom_range(4));
        1, 2: a = A_CNT_T0 + 12'(8 * $urandom_range(COUNTERS));
        3, 4: a = A_CNT_T1 + 12'(8 * $urandom_range(COUNTERS));
        5: a = A_PF_CTRL;
        6, 7: a = A_PF_CNT_T0 + 12'(8 * $urandom_range(7));
        default: a = 12'($urandom);
      endcase
      csr_valid <= ($urandom_range(99) < 80);
      csr_write <= (kind < 25);
      csr_addr  <= a;
      csr_wdata <= ($urandom_range(1) != 0) ? 64'($urandom_range(20)) : {$urandom, $urandom};
      @(posedge clk);
      if (n % 1500 == 1499) begin
        csr_valid <= 1'b0;
        events_on = 0;
        @(posedge clk);
        rst_n_in = 1'b0;
        #1;
        if (rst_n !== 1'b0) fail("reset not asserted at once");
        repeat (2) @(posedge clk);
        rst_n_in = 1'b1;
        wait (rst_n === 1'b1);
        events_on = 1;
      end
    end
    csr_valid <= 1'b0;
    events_on = 0;
    errors_on = 0;
    repeat (3) @(posedge clk);

    if (n_reads < 2000) fail($sformatf("only %0d reads checked", n_reads));
    $display("tb_csr: %0d reads checked", n_reads);
    $display("PASS tb_csr");
    $finish;
  end

endmodule
