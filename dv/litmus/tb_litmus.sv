// Testbench files mix int arithmetic with the sized encodings of the shared include.
/* verilator lint_off WIDTH */

module tb_litmus;
  import tb_pkg::*;
  import lit_pkg::*;

  localparam int N        = PORTS;
  localparam int ROB_W    = 8;
  localparam int LQ_IDX_W = 5;
  localparam int SQ_IDX_W = 5;
  localparam int SRC_W    = 4;
  localparam int PA_W     = 44;

  // ADDRESS MAP
  localparam longint unsigned LIT_BASE  = 64'h0000_0600_0000;
  localparam longint unsigned PAD_BASE  = 64'h0000_1000_0000;   // private lines, 1 MiB per thread
  localparam int PAD_WAYS = 12;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  initial #1 rst_n = 1'b0;

  // The checkers skip the first rising edge. A synchronizer that starts low gives its flops
  // no reset edge, so they clear only at that first edge, and with four instances most seeds
  // start one synchronizer low.
  initial begin
    $assertoff;
    #6 $asserton;
  end

  // CORE SIDE
  logic [1:0]            disp_ld_valid    [N];
  logic [1:0]            disp_ld_thread   [N];
  logic [2*ROB_W-1:0]    disp_ld_rob      [N];
  logic [3:0]            disp_ld_size     [N];
  logic [1:0]            disp_ld_signed   [N];
  wire  [1:0]            disp_ld_ready    [N];
  wire  [2*LQ_IDX_W-1:0] disp_ld_lq_idx   [N];
  logic                  disp_st_valid    [N];
  logic                  disp_st_thread   [N];
  logic [ROB_W-1:0]      disp_st_rob      [N];
  logic [2:0]            disp_st_op       [N];
  logic [3:0]            disp_st_amo_func [N];
  logic [1:0]            disp_st_size     [N];
  logic [1:0]            disp_st_pos      [N];
  wire                   disp_st_ready    [N];
  wire  [SQ_IDX_W-1:0]   disp_st_sq_idx   [N];
  logic [1:0]            iss_ld_valid     [N];
  logic [1:0]            iss_ld_thread    [N];
  logic [2*LQ_IDX_W-1:0] iss_ld_lq_idx    [N];
  logic [127:0]          iss_ld_base      [N];
  logic [23:0]           iss_ld_offset    [N];
  wire  [1:0]            iss_ld_ready     [N];
  wire  [1:0]            ld_rsp_valid     [N];
  wire  [1:0]            ld_rsp_thread    [N];
  wire  [2*ROB_W-1:0]    ld_rsp_rob       [N];
  wire  [2*LQ_IDX_W-1:0] ld_rsp_lq_idx    [N];
  wire  [3:0]            ld_rsp_kind      [N];
  wire  [5:0]            ld_rsp_cause     [N];
  wire  [127:0]          ld_rsp_data      [N];
  logic                  st_iss_valid     [N];
  logic                  st_iss_thread    [N];
  logic [SQ_IDX_W-1:0]   st_iss_sq_idx    [N];
  logic [63:0]           st_iss_base      [N];
  logic [11:0]           st_iss_offset    [N];
  logic [63:0]           st_iss_data      [N];
  wire                   st_iss_ready     [N];
  wire                   st_rsp_valid     [N];
  wire                   st_rsp_thread    [N];
  wire  [ROB_W-1:0]      st_rsp_rob       [N];
  wire  [SQ_IDX_W-1:0]   st_rsp_sq_idx    [N];
  wire  [1:0]            st_rsp_kind      [N];
  wire  [2:0]            st_rsp_cause     [N];
  wire                   late_valid       [N];
  wire                   late_kind        [N];
  wire                   late_thread      [N];
  wire  [ROB_W-1:0]      late_rob         [N];
  wire  [LQ_IDX_W-1:0]   late_lq_idx      [N];
  wire  [SQ_IDX_W-1:0]   late_sq_idx      [N];
  wire  [63:0]           late_data        [N];
  wire                   ordv_valid       [N];
  wire                   ordv_thread      [N];
  wire  [ROB_W-1:0]      ordv_rob         [N];
  logic [1:0]            cmt_ld_valid     [N];
  logic [1:0]            cmt_ld_thread    [N];
  logic [2*LQ_IDX_W-1:0] cmt_ld_lq_idx    [N];
  wire  [1:0]            cmt_ld_ready     [N];
  logic                  cmt_st_valid     [N];
  logic                  cmt_st_thread    [N];
  logic [SQ_IDX_W-1:0]   cmt_st_sq_idx    [N];
  wire                   cmt_st_ready     [N];
  logic                  flush_valid      [N];
  logic                  flush_thread     [N];
  logic [ROB_W-1:0]      flush_rob        [N];
  wire                   status_error     [N];

  // L2 LINK
  wire                   acq_valid        [N];
  logic                  acq_ready        [N];
  wire  [1:0]            acq_op           [N];
  wire  [PA_W-1:0]       acq_addr         [N];
  wire  [SRC_W-1:0]      acq_source       [N];
  logic                  gnt_valid        [N];
  wire                   gnt_ready        [N];
  logic [1:0]            gnt_op           [N];
  logic [1:0]            gnt_param        [N];
  logic [SRC_W-1:0]      gnt_source       [N];
  logic                  gnt_beat         [N];
  logic [255:0]          gnt_data         [N];
  wire                   rel_valid        [N];
  logic                  rel_ready        [N];
  wire  [1:0]            rel_op           [N];
  wire  [1:0]            rel_param        [N];
  wire  [PA_W-1:0]       rel_addr         [N];
  wire  [SRC_W-1:0]      rel_source       [N];
  wire                   rel_beat         [N];
  wire  [255:0]          rel_data         [N];
  logic                  prb_valid        [N];
  wire                   prb_ready        [N];
  logic                  prb_op           [N];
  logic [PA_W-1:0]       prb_addr         [N];

  // UNUSED SIDE PORTS
  wire                   sfence_ready     [N];
  wire                   ptw_req_valid    [N];
  wire                   ptw_req_thread   [N];
  wire  [15:0]           ptw_req_asid     [N];
  wire  [26:0]           ptw_req_vpn      [N];
  wire                   csr_ready        [N];
  wire                   csr_rvalid       [N];
  wire  [63:0]           csr_rdata        [N];

  // DESIGNS UNDER TEST
  for (genvar g = 0; g < N; g++) begin : g_node
    lw_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_ld_valid    (disp_ld_valid[g]),
      .disp_ld_thread   (disp_ld_thread[g]),
      .disp_ld_rob      (disp_ld_rob[g]),
      .disp_ld_size     (disp_ld_size[g]),
      .disp_ld_signed   (disp_ld_signed[g]),
      .disp_ld_ready    (disp_ld_ready[g]),
      .disp_ld_lq_idx   (disp_ld_lq_idx[g]),
      .disp_st_valid    (disp_st_valid[g]),
      .disp_st_thread   (disp_st_thread[g]),
      .disp_st_rob      (disp_st_rob[g]),
      .disp_st_op       (disp_st_op[g]),
      .disp_st_amo_func (disp_st_amo_func[g]),
      .disp_st_size     (disp_st_size[g]),
      .disp_st_pos      (disp_st_pos[g]),
      .disp_st_ready    (disp_st_ready[g]),
      .disp_st_sq_idx   (disp_st_sq_idx[g]),
      .iss_ld_valid     (iss_ld_valid[g]),
      .iss_ld_thread    (iss_ld_thread[g]),
      .iss_ld_lq_idx    (iss_ld_lq_idx[g]),
      .iss_ld_base      (iss_ld_base[g]),
      .iss_ld_offset    (iss_ld_offset[g]),
      .iss_ld_ready     (iss_ld_ready[g]),
      .ld_rsp_valid     (ld_rsp_valid[g]),
      .ld_rsp_thread    (ld_rsp_thread[g]),
      .ld_rsp_rob       (ld_rsp_rob[g]),
      .ld_rsp_lq_idx    (ld_rsp_lq_idx[g]),
      .ld_rsp_kind      (ld_rsp_kind[g]),
      .ld_rsp_cause     (ld_rsp_cause[g]),
      .ld_rsp_data      (ld_rsp_data[g]),
      .st_iss_valid     (st_iss_valid[g]),
      .st_iss_thread    (st_iss_thread[g]),
      .st_iss_sq_idx    (st_iss_sq_idx[g]),
      .st_iss_base      (st_iss_base[g]),
      .st_iss_offset    (st_iss_offset[g]),
      .st_iss_data      (st_iss_data[g]),
      .st_iss_ready     (st_iss_ready[g]),
      .st_rsp_valid     (st_rsp_valid[g]),
      .st_rsp_thread    (st_rsp_thread[g]),
      .st_rsp_rob       (st_rsp_rob[g]),
      .st_rsp_sq_idx    (st_rsp_sq_idx[g]),
      .st_rsp_kind      (st_rsp_kind[g]),
      .st_rsp_cause     (st_rsp_cause[g]),
      .late_valid       (late_valid[g]),
      .late_kind        (late_kind[g]),
      .late_thread      (late_thread[g]),
      .late_rob         (late_rob[g]),
      .late_lq_idx      (late_lq_idx[g]),
      .late_sq_idx      (late_sq_idx[g]),
      .late_data        (late_data[g]),
      .ordv_valid       (ordv_valid[g]),
      .ordv_thread      (ordv_thread[g]),
      .ordv_rob         (ordv_rob[g]),
      .cmt_ld_valid     (cmt_ld_valid[g]),
      .cmt_ld_thread    (cmt_ld_thread[g]),
      .cmt_ld_lq_idx    (cmt_ld_lq_idx[g]),
      .cmt_ld_ready     (cmt_ld_ready[g]),
      .cmt_st_valid     (cmt_st_valid[g]),
      .cmt_st_thread    (cmt_st_thread[g]),
      .cmt_st_sq_idx    (cmt_st_sq_idx[g]),
      .cmt_st_ready     (cmt_st_ready[g]),
      .flush_valid      (flush_valid[g]),
      .flush_thread     (flush_thread[g]),
      .flush_rob        (flush_rob[g]),
      .ctx_satp_mode    (8'h00),
      .ctx_asid         (32'h0),
      .ctx_priv         (4'hf),
      .ctx_sum          (2'b00),
      .ctx_mxr          (2'b00),
      .sfence_valid     (1'b0),
      .sfence_thread    (1'b0),
      .sfence_asid_valid(1'b0),
      .sfence_asid      (16'h0),
      .sfence_va_valid  (1'b0),
      .sfence_va        (64'h0),
      .sfence_ready     (sfence_ready[g]),
      .ptw_req_valid    (ptw_req_valid[g]),
      .ptw_req_ready    (1'b0),
      .ptw_req_thread   (ptw_req_thread[g]),
      .ptw_req_asid     (ptw_req_asid[g]),
      .ptw_req_vpn      (ptw_req_vpn[g]),
      .ptw_rsp_valid    (1'b0),
      .ptw_rsp_thread   (1'b0),
      .ptw_rsp_ppn      (44'h0),
      .ptw_rsp_level    (2'b00),
      .ptw_rsp_perm     (8'h00),
      .ptw_rsp_fault    (2'b00),
      .csr_valid        (1'b0),
      .csr_write        (1'b0),
      .csr_addr         (12'h0),
      .csr_wdata        (64'h0),
      .csr_ready        (csr_ready[g]),
      .csr_rvalid       (csr_rvalid[g]),
      .csr_rdata        (csr_rdata[g]),
      .acq_valid        (acq_valid[g]),
      .acq_ready        (acq_ready[g]),
      .acq_op           (acq_op[g]),
      .acq_addr         (acq_addr[g]),
      .acq_source       (acq_source[g]),
      .gnt_valid        (gnt_valid[g]),
      .gnt_ready        (gnt_ready[g]),
      .gnt_op           (gnt_op[g]),
      .gnt_param        (gnt_param[g]),
      .gnt_source       (gnt_source[g]),
      .gnt_beat         (gnt_beat[g]),
      .gnt_data         (gnt_data[g]),
      .rel_valid        (rel_valid[g]),
      .rel_ready        (rel_ready[g]),
      .rel_op           (rel_op[g]),
      .rel_param        (rel_param[g]),
      .rel_addr         (rel_addr[g]),
      .rel_source       (rel_source[g]),
      .rel_beat         (rel_beat[g]),
      .rel_data         (rel_data[g]),
      .prb_valid        (prb_valid[g]),
      .prb_ready        (prb_ready[g]),
      .prb_op           (prb_op[g]),
      .prb_addr         (prb_addr[g]),
      .status_error     (status_error[g])
    );
  end

  // TESTBENCH OBJECTS
  tb_model models[N];
  tb_core  cores[N];
  lit_l2   l2;
  bit      objects_ready = 0;
  int      cyc = 0;
  int      rst_cnt = 0;
  bit      live = 0;
  int      max_cycles = 20000000;
  int      stall_limit = 40000;
  string   test_name;

  initial begin
    for (int i = 0; i < N; i++) begin
      disp_ld_valid[i] = '0; disp_ld_thread[i] = '0; disp_ld_rob[i] = '0; disp_ld_size[i] = '0; disp_ld_signed[i] = '0;
      disp_st_valid[i] = 1'b0; disp_st_thread[i] = 1'b0; disp_st_rob[i] = '0; disp_st_op[i] = '0;
      disp_st_amo_func[i] = '0; disp_st_size[i] = '0; disp_st_pos[i] = '0;
      iss_ld_valid[i] = '0; iss_ld_thread[i] = '0; iss_ld_lq_idx[i] = '0; iss_ld_base[i] = '0; iss_ld_offset[i] = '0;
      st_iss_valid[i] = 1'b0; st_iss_thread[i] = 1'b0; st_iss_sq_idx[i] = '0; st_iss_base[i] = '0;
      st_iss_offset[i] = '0; st_iss_data[i] = '0;
      cmt_ld_valid[i] = '0; cmt_ld_thread[i] = '0; cmt_ld_lq_idx[i] = '0;
      cmt_st_valid[i] = 1'b0; cmt_st_thread[i] = 1'b0; cmt_st_sq_idx[i] = '0;
      flush_valid[i] = 1'b0; flush_thread[i] = 1'b0; flush_rob[i] = '0;
      acq_ready[i] = 1'b0; gnt_valid[i] = 1'b0; gnt_op[i] = '0; gnt_param[i] = '0; gnt_source[i] = '0;
      gnt_beat[i] = 1'b0; gnt_data[i] = '0; rel_ready[i] = 1'b0; prb_valid[i] = 1'b0; prb_op[i] = 1'b0;
      prb_addr[i] = '0;
    end
  end

  // PER-CYCLE ENGINE
  always @(posedge clk) begin
    if (objects_ready) begin
      cyc++;
      l2.cycle = cyc;
      for (int i = 0; i < N; i++) cores[i].cycle = cyc;
      if (!rst_n) rst_cnt = 0;
      else if (rst_cnt < 8) rst_cnt++;
      sample_pins();
      if (rst_cnt < 3) begin
        for (int i = 0; i < N; i++) cores[i].idle_pins();
        l2.reset_state();
        if (rst_cnt == 2) begin
          live = 1;
          step_drive();
        end
      end else begin
        for (int i = 0; i < N; i++) cores[i].observe();
        l2.observe();
        step_drive();
        for (int i = 0; i < N; i++) begin
          if (status_error[i]) $fatal(1, "node %0d raised status_error (cycle %0d)", i, cyc);
          if (cores[i].busy() && cyc - cores[i].last_progress > stall_limit)
            $fatal(1, "watchdog: node %0d saw no load value, store response or commit for %0d cycles (cycle %0d)", i, stall_limit, cyc);
        end
        if (cyc > max_cycles) $fatal(1, "watchdog: %s ran past %0d cycles", test_name, max_cycles);
      end
      apply_pins();
    end
  end

  function automatic void step_drive();
    for (int i = 0; i < N; i++) cores[i].drive();
    l2.drive();
  endfunction

  function automatic void sample_pins();
    for (int i = 0; i < N; i++) begin
      tb_core c;
      lit_port q;
      c = cores[i];
      q = l2.ports[i];
      c.s_disp_ld_ready = disp_ld_ready[i];
      c.s_disp_ld_lq_idx = disp_ld_lq_idx[i];
      c.s_disp_st_ready = disp_st_ready[i];
      c.s_disp_st_sq_idx = disp_st_sq_idx[i];
      c.s_iss_ld_ready = iss_ld_ready[i];
      c.s_ld_rsp_valid = ld_rsp_valid[i];
      c.s_ld_rsp_thread = ld_rsp_thread[i];
      c.s_ld_rsp_rob = ld_rsp_rob[i];
      c.s_ld_rsp_lq_idx = ld_rsp_lq_idx[i];
      c.s_ld_rsp_kind = ld_rsp_kind[i];
      c.s_ld_rsp_cause = ld_rsp_cause[i];
      c.s_ld_rsp_data = ld_rsp_data[i];
      c.s_st_iss_ready = st_iss_ready[i];
      c.s_st_rsp_valid = st_rsp_valid[i];
      c.s_st_rsp_thread = st_rsp_thread[i];
      c.s_st_rsp_rob = st_rsp_rob[i];
      c.s_st_rsp_sq_idx = st_rsp_sq_idx[i];
      c.s_st_rsp_kind = st_rsp_kind[i];
      c.s_st_rsp_cause = st_rsp_cause[i];
      c.s_late_valid = late_valid[i];
      c.s_late_kind = late_kind[i];
      c.s_late_thread = late_thread[i];
      c.s_late_rob = late_rob[i];
      c.s_late_lq_idx = late_lq_idx[i];
      c.s_late_sq_idx = late_sq_idx[i];
      c.s_late_data = late_data[i];
      c.s_ordv_valid = ordv_valid[i];
      c.s_ordv_thread = ordv_thread[i];
      c.s_ordv_rob = ordv_rob[i];
      c.s_cmt_ld_ready = cmt_ld_ready[i];
      c.s_cmt_st_ready = cmt_st_ready[i];
      c.s_sfence_ready = sfence_ready[i];
      q.s_acq_valid = acq_valid[i];
      q.s_acq_op = acq_op[i];
      q.s_acq_addr = acq_addr[i];
      q.s_acq_source = acq_source[i];
      q.s_gnt_ready = gnt_ready[i];
      q.s_rel_valid = rel_valid[i];
      q.s_rel_op = rel_op[i];
      q.s_rel_param = rel_param[i];
      q.s_rel_addr = rel_addr[i];
      q.s_rel_source = rel_source[i];
      q.s_rel_beat = rel_beat[i];
      q.s_rel_data = rel_data[i];
      q.s_prb_ready = prb_ready[i];
    end
  endfunction

  function automatic void apply_pins();
    for (int i = 0; i < N; i++) begin
      tb_core c;
      lit_port q;
      c = cores[i];
      q = l2.ports[i];
      disp_ld_valid[i] <= c.d_disp_ld_valid;
      disp_ld_thread[i] <= c.d_disp_ld_thread;
      disp_ld_rob[i] <= c.d_disp_ld_rob;
      disp_ld_size[i] <= c.d_disp_ld_size;
      disp_ld_signed[i] <= c.d_disp_ld_signed;
      disp_st_valid[i] <= c.d_disp_st_valid;
      disp_st_thread[i] <= c.d_disp_st_thread;
      disp_st_rob[i] <= c.d_disp_st_rob;
      disp_st_op[i] <= c.d_disp_st_op;
      disp_st_amo_func[i] <= c.d_disp_st_amo_func;
      disp_st_size[i] <= c.d_disp_st_size;
      disp_st_pos[i] <= c.d_disp_st_pos;
      iss_ld_valid[i] <= c.d_iss_ld_valid;
      iss_ld_thread[i] <= c.d_iss_ld_thread;
      iss_ld_lq_idx[i] <= c.d_iss_ld_lq_idx;
      iss_ld_base[i] <= c.d_iss_ld_base;
      iss_ld_offset[i] <= c.d_iss_ld_offset;
      st_iss_valid[i] <= c.d_st_iss_valid;
      st_iss_thread[i] <= c.d_st_iss_thread;
      st_iss_sq_idx[i] <= c.d_st_iss_sq_idx;
      st_iss_base[i] <= c.d_st_iss_base;
      st_iss_offset[i] <= c.d_st_iss_offset;
      st_iss_data[i] <= c.d_st_iss_data;
      cmt_ld_valid[i] <= c.d_cmt_ld_valid;
      cmt_ld_thread[i] <= c.d_cmt_ld_thread;
      cmt_ld_lq_idx[i] <= c.d_cmt_ld_lq_idx;
      cmt_st_valid[i] <= c.d_cmt_st_valid;
      cmt_st_thread[i] <= c.d_cmt_st_thread;
      cmt_st_sq_idx[i] <= c.d_cmt_st_sq_idx;
      flush_valid[i] <= c.d_flush_valid;
      flush_thread[i] <= c.d_flush_thread;
      flush_rob[i] <= c.d_flush_rob;
      acq_ready[i] <= q.d_acq_ready;
      gnt_valid[i] <= q.d_gnt_valid;
      gnt_op[i] <= 2'(q.d_gnt_op);
      gnt_param[i] <= 2'(q.d_gnt_param);
      gnt_source[i] <= SRC_W'(q.d_gnt_source);
      gnt_beat[i] <= q.d_gnt_beat;
      gnt_data[i] <= q.d_gnt_data;
      rel_ready[i] <= q.d_rel_ready;
      prb_valid[i] <= q.d_prb_valid;
      prb_op[i] <= 1'(q.d_prb_op);
      prb_addr[i] <= PA_W'(q.d_prb_addr);
    end
  endfunction

  // WAITS
  function automatic bit cores_busy();
    for (int i = 0; i < N; i++) if (cores[i].busy()) return 1;
    return 0;
  endfunction

  task automatic wait_cores_idle(string what, int limit = 200000);
    int start;
    start = cyc;
    while (cores_busy()) begin
      @(negedge clk);
      if (cyc - start > limit) $fatal(1, "%s: operations still in flight after %0d cycles", what, limit);
    end
  endtask

  task automatic wait_l2_idle(int quiet, int limit = 100000);
    int start, q;
    start = cyc;
    q = 0;
    while (q < quiet) begin
      @(negedge clk);
      if (l2.idle()) q++;
      else q = 0;
      if (cyc - start > limit) $fatal(1, "L2 link still busy after %0d cycles", limit);
    end
  endtask

  // Take the lines back from every L1 and wait until the link is quiet.
  task automatic recall(longint unsigned lines[$]);
    foreach (lines[i]) void'(l2.probe_round(lines[i], LW_PRB_TON));
    wait_l2_idle(4);
    foreach (lines[i])
      for (int p = 0; p < N; p++)
        if (l2.get_dir(lines[i], p) != D_I) $fatal(1, "line %h still held by node %0d after a recall", lines[i] << 6, p);
  endtask

  // OPERATION BUILDERS
  function automatic tb_op push_op(int node, kind_e k, int t, longint unsigned va, longint unsigned data = 0, int func = 0);
    tb_op op;
    op = new(k, t, va, 3, data);
    op.amo = func;
    cores[node].push(op);
    return op;
  endfunction

  function automatic longint unsigned pad_line(int node, int t, int set, int way);
    return PAD_BASE + longint'(node * 2 + t) * 64'h10_0000 + longint'(way) * 4096 + longint'(set) * 64;
  endfunction

  // RUN STATE
  lit_shape shapes[$];
  int hist[string][string];
  string hist_order[$];
  int violations = 0;
  int iter_count = 0;

  function automatic longint unsigned tag_of(int it);
    return 64'hA5 << 56 | longint'(it) << 16;
  endfunction

  // ONE ITERATION
  task automatic run_once(lit_shape s, string mapping, int it, int pct_pad, int pct_bg);
    longint unsigned loc_pa[$];
    longint unsigned lines[$];
    int sets[$];
    int node_of[$], thr_of[$];
    bit used[N][2];
    tb_op reg_op[$];
    int start_at[N][2];
    tb_op prog[N][2][$];
    longint unsigned tag;
    string key, shown;
    int values[$];
    bit bad;
    int set;
    bit same_line;
    int hold_max;   // the core delays the first issue of a litmus operation by up to this

    iter_count++;
    tag = tag_of(iter_count);

    // layout
    set = rnd(64);
    sets.push_back(set);
    same_line = rnd(3) == 0;
    for (int k = 0; k < s.locs; k++) begin
      longint unsigned pa;
      bit seen;
      if (same_line) pa = LIT_BASE + longint'(set) * 64 + longint'(k) * 8 * (1 + rnd(2));
      else pa = LIT_BASE + longint'(k) * 4096 * (1 + rnd(3)) + longint'(set) * 64;
      loc_pa.push_back(pa);
      seen = 0;
      foreach (lines[i]) if (lines[i] == pa >> 6) seen = 1;
      if (!seen) lines.push_back(pa >> 6);
    end

    // initial values
    recall(lines);
    foreach (loc_pa[k]) begin
      l2.wr_word(loc_pa[k], tag);
      for (int i = 0; i < N; i++) models[i].note_writer(2, loc_pa[k], 8);
    end
    l2.watch = lines;

    // thread placement
    for (int i = 0; i < N; i++) begin used[i][0] = 0; used[i][1] = 0; end
    begin
      int perm[$];
      int base_node, first_thr;
      for (int i = 0; i < N; i++) perm.push_back(i);
      for (int i = N - 1; i > 0; i--) begin
        int j, x;
        j = rnd(i + 1);
        x = perm[i];
        perm[i] = perm[j];
        perm[j] = x;
      end
      base_node = rnd(N);
      first_thr = rnd(2);
      for (int k = 0; k < s.threads; k++) begin
        int nd, th;
        if (mapping == "pair") begin
          nd = (base_node + k / 2) % N;
          th = (k % 2) ^ first_thr;
        end else begin
          nd = perm[k % N];
          th = rnd(2);
        end
        node_of.push_back(nd);
        thr_of.push_back(th);
        used[nd][th] = 1;
      end
    end

    // timing
    l2.lat_min = 1 + rnd(20);
    l2.lat_span = rnd(60);
    l2.bp_acq = rnd(30);
    l2.bp_rel = rnd(30);
    l2.gap_gnt = rnd(30);
    l2.gap_prb = rnd(40);
    l2.round_pm = (rnd(3) == 0) ? 0 : rnd(30);
    for (int i = 0; i < N; i++)
      for (int t = 0; t < 2; t++) begin
        cores[i].issue_pct[t] = 20 + rnd(81);
        cores[i].commit_pct[t] = 30 + rnd(71);
        cores[i].disp_pct[t] = 40 + rnd(61);
      end
    hold_max = (rnd(4) == 0) ? 0 : 20 + rnd(100);
    for (int i = 0; i < N; i++) begin
      cores[i].backoff_max = rnd(8);
      cores[i].flush_pm = rnd(3);
    end

    // warm the lines in random states
    if (rnd(2)) begin
      for (int i = 0; i < N; i++)
        for (int t = 0; t < 2; t++)
          if (rnd(2)) begin
            int n;
            n = 1 + rnd(3);
            for (int j = 0; j < n; j++) begin
              longint unsigned pa;
              pa = loc_pa[rnd(loc_pa.size())];
              if (rnd(3) == 0) void'(push_op(i, K_ST, t, pa, tag));
              else void'(push_op(i, K_LD, t, pa));
            end
            void'(push_op(i, K_FENCE, t, 0));
          end
      wait_cores_idle("warm-up");
    end

    // programs
    for (int r = 0; r < s.regs; r++) reg_op.push_back(null);
    for (int k = 0; k < s.threads; k++) begin
      int nd, th;
      nd = node_of[k];
      th = thr_of[k];
      if (rnd(100) < pct_pad) prog[nd][th] = {prog[nd][th], pad_ops(nd, th, rnd(4), sets)};
      foreach (s.ops[j]) begin
        tb_op op;
        lit_op_t o;
        longint unsigned pa;
        o = s.ops[j];
        if (o.thr != k) continue;
        pa = (o.loc >= 0) ? loc_pa[o.loc] : 0;
        case (o.code)
          0: op = new(K_LD, th, pa, 3);
          1: op = new(K_ST, th, pa, 3, tag | longint'(o.value));
          2: op = new(K_FENCE, th, 0, 0);
          3: begin op = new(K_AMO, th, pa, 3, tag | longint'(o.value)); op.amo = LW_AMO_SWAP; end
          4: begin op = new(K_AMO, th, pa, 3, longint'(o.value)); op.amo = LW_AMO_ADD; end
          5: op = new(K_LR, th, pa, 3);
          default: op = new(K_SC, th, pa, 3, tag | longint'(o.value));
        endcase
        if (rnd(2)) op.hold_until = hold_max > 0 ? rnd(hold_max) : 0;
        prog[nd][th].push_back(op);
        if (o.dest >= 0) reg_op[o.dest] = op;
        if (rnd(100) < pct_pad) prog[nd][th] = {prog[nd][th], pad_ops(nd, th, rnd(3), sets)};
      end
      prog[nd][th].push_back(make(K_FENCE, th, 0));
    end
    for (int i = 0; i < N; i++)
      for (int t = 0; t < 2; t++)
        if (!used[i][t] && rnd(100) < pct_bg) begin
          int n;
          n = 4 + rnd(12);
          for (int j = 0; j < n; j++) begin
            if (rnd(3) == 0) prog[i][t].push_back(make(K_LD, t, loc_pa[rnd(loc_pa.size())]));
            else prog[i][t] = {prog[i][t], pad_ops(i, t, 1, sets)};
          end
          prog[i][t].push_back(make(K_FENCE, t, 0));
        end

    // launch with random start delays
    begin
      int last, start;
      last = 0;
      for (int i = 0; i < N; i++)
        for (int t = 0; t < 2; t++) begin
          start_at[i][t] = rnd(40);
          if (start_at[i][t] > last) last = start_at[i][t];
        end
      start = cyc;
      while (cyc - start <= last) begin
        for (int i = 0; i < N; i++)
          for (int t = 0; t < 2; t++)
            if (cyc - start == start_at[i][t])
              foreach (prog[i][t][j]) begin
                prog[i][t][j].hold_until += cyc;
                cores[i].push(prog[i][t][j]);
              end
        @(negedge clk);
      end
    end
    wait_cores_idle($sformatf("%s %s iteration %0d", s.name, mapping, it));
    l2.round_pm = 0;
    wait_l2_idle(2);
    recall(lines);

    // outcome
    bad = 0;
    shown = "";
    for (int r = 0; r < s.regs; r++) begin
      longint unsigned v;
      int dv;
      v = reg_op[r].value;
      if (!reg_op[r].committed) $fatal(1, "%s: register %s has no committed operation", s.name, s.names[r]);
      if (reg_op[r].kind == K_SC) dv = (v == 0) ? 0 : 1;
      else if ((v & ~64'hffff) != tag) begin
        bad = 1;
        dv = -1;
      end else dv = int'(v & 64'hffff);
      values.push_back(dv);
      shown = {shown, $sformatf("%s=%0s ", s.names[r], dv < 0 ? $sformatf("%h", v) : $sformatf("%0d", dv))};
    end
    for (int k = 0; k < s.locs; k++) begin
      longint unsigned v;
      int dv;
      v = l2.rd_word(loc_pa[k]);
      if ((v & ~64'hffff) != tag) begin
        bad = 1;
        dv = -1;
      end else dv = int'(v & 64'hffff);
      values.push_back(dv);
      shown = {shown, $sformatf("%s=%0s ", s.names[s.regs + k], dv < 0 ? $sformatf("%h", v) : $sformatf("%0d", dv))};
    end
    key = "";
    foreach (values[i]) key = {key, $sformatf("%0d ", values[i])};
    begin
      string hk;
      hk = {s.name, " ", mapping};
      if (!hist.exists(hk)) hist_order.push_back(hk);
      hist[hk][shown]++;
    end
    if (bad || !s.allowed.exists(key)) begin
      string why;
      violations++;
      why = bad ? "holds a value no store of this iteration wrote" : "is not allowed by RVWMO";
      $display("VIOLATION %s %s iteration %0d cycle %0d: %s%s", s.name, mapping, it, cyc, shown, why);
      $display("  placement:%s", placement(s, node_of, thr_of, loc_pa));
    end
  endtask

  function automatic tb_op make(kind_e k, int t, longint unsigned va, longint unsigned data = 0);
    tb_op op;
    op = new(k, t, va, 3, data);
    return op;
  endfunction

  typedef tb_op op_q_t[$];

  function automatic op_q_t pad_ops(int node, int t, int n, int sets[$]);
    op_q_t q;
    for (int i = 0; i < n; i++) begin
      longint unsigned a;
      a = pad_line(node, t, sets[rnd(sets.size())], rnd(PAD_WAYS)) + longint'(rnd(8) * 8);
      if (rnd(2)) q.push_back(make(K_LD, t, a));
      else q.push_back(make(K_ST, t, a, rnd64()));
    end
    return q;
  endfunction

  function automatic string placement(lit_shape s, int node_of[$], int thr_of[$], longint unsigned loc_pa[$]);
    string r;
    r = "";
    for (int k = 0; k < s.threads; k++) r = {r, $sformatf(" P%0d on node %0d thread %0d,", k, node_of[k], thr_of[k])};
    for (int k = 0; k < s.locs; k++) r = {r, $sformatf(" %s at %h", s.names[s.regs + k], loc_pa[k])};
    return r;
  endfunction

  // REPORT
  function automatic void report();
    foreach (hist_order[i]) begin
      string hk;
      int total;
      int counts[string];
      hk = hist_order[i];
      total = 0;
      counts = hist[hk];
      foreach (counts[o]) total += counts[o];
      counts = hist[hk];
      $display("histogram %s: %0d runs", hk, total);
      foreach (counts[o]) $display("  %6d  %s", counts[o], o);
    end
    $display("L2: %0d GetS, %0d GetM, %0d Upgrade, %0d GrantData (%0d for a probed Upgrade), %0d Grant, %0d toS, %0d toN, %0d ProbeAckData, %0d ReleaseData, %0d L2 probe rounds",
             l2.n_acq[0], l2.n_acq[1], l2.n_acq[2], l2.n_grant_data, l2.n_upgrade_data, l2.n_grant,
             l2.n_probe[0], l2.n_probe[1], l2.n_probe_data, l2.n_release, l2.n_rounds);
    begin
      int ov, fl;
      ov = 0;
      fl = 0;
      for (int i = 0; i < N; i++) begin
        ov += cores[i].ordv_count[0] + cores[i].ordv_count[1];
        fl += cores[i].flush_count[0] + cores[i].flush_count[1];
      end
      $display("cores: %0d order violations, %0d flushes", ov, fl);
    end
  endfunction

  // TEST SELECTION
  initial begin
    int seed, iters, pct_pad, pct_bg;
    string table_path, list, maps;
    string names[$], map_names[$];
    if (!$value$plusargs("test=%s", test_name)) test_name = "litmus";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("iters=%d", iters)) iters = 20;
    if (!$value$plusargs("table=%s", table_path)) table_path = "dv/litmus/allowed.tbl";
    if (!$value$plusargs("shapes=%s", list)) list = "all";
    if (!$value$plusargs("maps=%s", maps)) maps = "cross,pair";
    if (!$value$plusargs("pad=%d", pct_pad)) pct_pad = 50;
    if (!$value$plusargs("background=%d", pct_bg)) pct_bg = 60;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    rng_seed(seed);
    read_table(table_path, shapes);
    split(list, names);
    split(maps, map_names);
    for (int i = 0; i < N; i++) begin
      models[i] = new();
      cores[i] = new(models[i]);
    end
    l2 = new();
    objects_ready = 1;
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    while (!(live && rst_cnt >= 3)) @(negedge clk);

    foreach (names[n]) begin
      lit_shape s;
      s = null;
      foreach (shapes[i]) if (shapes[i].name == names[n] || names[n] == "all") begin
        s = shapes[i];
        foreach (map_names[m])
          for (int it = 0; it < iters; it++) run_once(s, map_names[m], it, pct_pad, pct_bg);
      end
      if (s == null) $fatal(1, "no shape %s in %s", names[n], table_path);
    end
    report();
    if (violations > 0) $fatal(1, "%0d outcomes not allowed by RVWMO", violations);
    $display("PASS %s", test_name);
    $finish;
  end

  function automatic void split(string text, ref string out[$]);
    string w;
    w = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == ",") begin
        if (w != "") out.push_back(w);
        w = "";
      end else w = {w, string'(text[i])};
    end
    if (w != "") out.push_back(w);
  endfunction
endmodule
