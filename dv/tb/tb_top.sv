// The testbench mixes int arithmetic with the sized encodings of the shared include, so width
// warnings are waived in testbench files.
/* verilator lint_off WIDTH */

module tb_top;
  import tb_pkg::*;

  localparam int ROB_W    = 8;
  localparam int LQ_IDX_W = 5;
  localparam int SQ_IDX_W = 5;
  localparam int SRC_W    = 4;
  localparam int PA_W     = 44;
  localparam int ASID_W   = 16;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // A falling edge at the start makes asynchronous resets act on random initial state.
  initial #1 rst_n = 1'b0;

  // The bound checkers skip the first rising edge. A reset synchronizer whose output starts
  // low gives its flops no reset edge, so on some seeds they clear only at that edge.
  initial begin
    $assertoff;
    #6 if (!$test$plusargs("design_asserts_off")) $asserton;
  end

  // CORE SIDE
  logic [1:0]            disp_ld_valid = '0;
  logic [1:0]            disp_ld_thread = '0;
  logic [2*ROB_W-1:0]    disp_ld_rob = '0;
  logic [3:0]            disp_ld_size = '0;
  logic [1:0]            disp_ld_signed = '0;
  wire  [1:0]            disp_ld_ready;
  wire  [2*LQ_IDX_W-1:0] disp_ld_lq_idx;
  logic                  disp_st_valid = 1'b0;
  logic                  disp_st_thread = 1'b0;
  logic [ROB_W-1:0]      disp_st_rob = '0;
  logic [2:0]            disp_st_op = '0;
  logic [3:0]            disp_st_amo_func = '0;
  logic [1:0]            disp_st_size = '0;
  logic [1:0]            disp_st_pos = '0;
  wire                   disp_st_ready;
  wire  [SQ_IDX_W-1:0]   disp_st_sq_idx;
  logic [1:0]            iss_ld_valid = '0;
  logic [1:0]            iss_ld_thread = '0;
  logic [2*LQ_IDX_W-1:0] iss_ld_lq_idx = '0;
  logic [127:0]          iss_ld_base = '0;
  logic [23:0]           iss_ld_offset = '0;
  wire  [1:0]            iss_ld_ready;
  wire  [1:0]            ld_rsp_valid;
  wire  [1:0]            ld_rsp_thread;
  wire  [2*ROB_W-1:0]    ld_rsp_rob;
  wire  [2*LQ_IDX_W-1:0] ld_rsp_lq_idx;
  wire  [3:0]            ld_rsp_kind;
  wire  [5:0]            ld_rsp_cause;
  wire  [127:0]          ld_rsp_data;
  logic                  st_iss_valid = 1'b0;
  logic                  st_iss_thread = 1'b0;
  logic [SQ_IDX_W-1:0]   st_iss_sq_idx = '0;
  logic [63:0]           st_iss_base = '0;
  logic [11:0]           st_iss_offset = '0;
  logic [63:0]           st_iss_data = '0;
  wire                   st_iss_ready;
  wire                   st_rsp_valid;
  wire                   st_rsp_thread;
  wire  [ROB_W-1:0]      st_rsp_rob;
  wire  [SQ_IDX_W-1:0]   st_rsp_sq_idx;
  wire  [1:0]            st_rsp_kind;
  wire  [2:0]            st_rsp_cause;
  wire                   late_valid;
  wire                   late_kind;
  wire                   late_thread;
  wire  [ROB_W-1:0]      late_rob;
  wire  [LQ_IDX_W-1:0]   late_lq_idx;
  wire  [SQ_IDX_W-1:0]   late_sq_idx;
  wire  [63:0]           late_data;
  wire                   ordv_valid;
  wire                   ordv_thread;
  wire  [ROB_W-1:0]      ordv_rob;
  logic [1:0]            cmt_ld_valid = '0;
  logic [1:0]            cmt_ld_thread = '0;
  logic [2*LQ_IDX_W-1:0] cmt_ld_lq_idx = '0;
  wire  [1:0]            cmt_ld_ready;
  logic                  cmt_st_valid = 1'b0;
  logic                  cmt_st_thread = 1'b0;
  logic [SQ_IDX_W-1:0]   cmt_st_sq_idx = '0;
  wire                   cmt_st_ready;
  logic                  flush_valid = 1'b0;
  logic                  flush_thread = 1'b0;
  logic [ROB_W-1:0]      flush_rob = '0;
  logic [7:0]            ctx_satp_mode = '0;
  logic [2*ASID_W-1:0]   ctx_asid = '0;
  logic [3:0]            ctx_priv = 4'hf;
  logic [1:0]            ctx_sum = '0;
  logic [1:0]            ctx_mxr = '0;
  logic                  sfence_valid = 1'b0;
  logic                  sfence_thread = 1'b0;
  logic                  sfence_asid_valid = 1'b0;
  logic [ASID_W-1:0]     sfence_asid = '0;
  logic                  sfence_va_valid = 1'b0;
  logic [63:0]           sfence_va = '0;
  wire                   sfence_ready;

  // PAGE WALKER
  wire                   ptw_req_valid;
  logic                  ptw_req_ready = 1'b0;
  wire                   ptw_req_thread;
  wire  [ASID_W-1:0]     ptw_req_asid;
  wire  [26:0]           ptw_req_vpn;
  logic                  ptw_rsp_valid = 1'b0;
  logic                  ptw_rsp_thread = 1'b0;
  logic [43:0]           ptw_rsp_ppn = '0;
  logic [1:0]            ptw_rsp_level = '0;
  logic [7:0]            ptw_rsp_perm = '0;
  logic [1:0]            ptw_rsp_fault = '0;

  // CSR BUS
  logic                  csr_valid = 1'b0;
  logic                  csr_we = 1'b0;
  logic [11:0]           csr_addr = '0;
  logic [63:0]           csr_wdata = '0;
  wire                   csr_ready;
  wire                   csr_rvalid;
  wire  [63:0]           csr_rdata;

  // L2 LINK
  wire                   acq_valid;
  logic                  acq_ready = 1'b0;
  wire  [1:0]            acq_op;
  wire  [PA_W-1:0]       acq_addr;
  wire  [SRC_W-1:0]      acq_source;
  logic                  gnt_valid = 1'b0;
  wire                   gnt_ready;
  logic [1:0]            gnt_op = '0;
  logic [1:0]            gnt_param = '0;
  logic [SRC_W-1:0]      gnt_source = '0;
  logic                  gnt_beat = 1'b0;
  logic [255:0]          gnt_data = '0;
  wire                   rel_valid;
  wire                   rel_ready;
  logic                  rel_ready_base = 1'b0;
  logic                  rel_hold_data = 1'b0;
  wire  [1:0]            rel_op;
  wire  [1:0]            rel_param;
  wire  [PA_W-1:0]       rel_addr;
  wire  [SRC_W-1:0]      rel_source;
  wire                   rel_beat;
  wire  [255:0]          rel_data;
  logic                  prb_valid = 1'b0;
  wire                   prb_ready;
  logic                  prb_op = 1'b0;
  logic [PA_W-1:0]       prb_addr = '0;
  wire                   status_error;

  // The L2 may hold ReleaseData alone, which needs ready to follow rel_op in the same cycle.
  assign rel_ready = rel_ready_base && !(rel_hold_data && rel_valid && rel_op == LW_REL_DATA);

  // DESIGN UNDER TEST
  lw_top u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .disp_ld_valid    (disp_ld_valid),
    .disp_ld_thread   (disp_ld_thread),
    .disp_ld_rob      (disp_ld_rob),
    .disp_ld_size     (disp_ld_size),
    .disp_ld_signed   (disp_ld_signed),
    .disp_ld_ready    (disp_ld_ready),
    .disp_ld_lq_idx   (disp_ld_lq_idx),
    .disp_st_valid    (disp_st_valid),
    .disp_st_thread   (disp_st_thread),
    .disp_st_rob      (disp_st_rob),
    .disp_st_op       (disp_st_op),
    .disp_st_amo_func (disp_st_amo_func),
    .disp_st_size     (disp_st_size),
    .disp_st_pos      (disp_st_pos),
    .disp_st_ready    (disp_st_ready),
    .disp_st_sq_idx   (disp_st_sq_idx),
    .iss_ld_valid     (iss_ld_valid),
    .iss_ld_thread    (iss_ld_thread),
    .iss_ld_lq_idx    (iss_ld_lq_idx),
    .iss_ld_base      (iss_ld_base),
    .iss_ld_offset    (iss_ld_offset),
    .iss_ld_ready     (iss_ld_ready),
    .ld_rsp_valid     (ld_rsp_valid),
    .ld_rsp_thread    (ld_rsp_thread),
    .ld_rsp_rob       (ld_rsp_rob),
    .ld_rsp_lq_idx    (ld_rsp_lq_idx),
    .ld_rsp_kind      (ld_rsp_kind),
    .ld_rsp_cause     (ld_rsp_cause),
    .ld_rsp_data      (ld_rsp_data),
    .st_iss_valid     (st_iss_valid),
    .st_iss_thread    (st_iss_thread),
    .st_iss_sq_idx    (st_iss_sq_idx),
    .st_iss_base      (st_iss_base),
    .st_iss_offset    (st_iss_offset),
    .st_iss_data      (st_iss_data),
    .st_iss_ready     (st_iss_ready),
    .st_rsp_valid     (st_rsp_valid),
    .st_rsp_thread    (st_rsp_thread),
    .st_rsp_rob       (st_rsp_rob),
    .st_rsp_sq_idx    (st_rsp_sq_idx),
    .st_rsp_kind      (st_rsp_kind),
    .st_rsp_cause     (st_rsp_cause),
    .late_valid       (late_valid),
    .late_kind        (late_kind),
    .late_thread      (late_thread),
    .late_rob         (late_rob),
    .late_lq_idx      (late_lq_idx),
    .late_sq_idx      (late_sq_idx),
    .late_data        (late_data),
    .ordv_valid       (ordv_valid),
    .ordv_thread      (ordv_thread),
    .ordv_rob         (ordv_rob),
    .cmt_ld_valid     (cmt_ld_valid),
    .cmt_ld_thread    (cmt_ld_thread),
    .cmt_ld_lq_idx    (cmt_ld_lq_idx),
    .cmt_ld_ready     (cmt_ld_ready),
    .cmt_st_valid     (cmt_st_valid),
    .cmt_st_thread    (cmt_st_thread),
    .cmt_st_sq_idx    (cmt_st_sq_idx),
    .cmt_st_ready     (cmt_st_ready),
    .flush_valid      (flush_valid),
    .flush_thread     (flush_thread),
    .flush_rob        (flush_rob),
    .ctx_satp_mode    (ctx_satp_mode),
    .ctx_asid         (ctx_asid),
    .ctx_priv         (ctx_priv),
    .ctx_sum          (ctx_sum),
    .ctx_mxr          (ctx_mxr),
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
    .ptw_rsp_ppn      (ptw_rsp_ppn),
    .ptw_rsp_level    (ptw_rsp_level),
    .ptw_rsp_perm     (ptw_rsp_perm),
    .ptw_rsp_fault    (ptw_rsp_fault),
    .csr_valid        (csr_valid),
    .csr_write        (csr_we),
    .csr_addr         (csr_addr),
    .csr_wdata        (csr_wdata),
    .csr_ready        (csr_ready),
    .csr_rvalid       (csr_rvalid),
    .csr_rdata        (csr_rdata),
    .acq_valid        (acq_valid),
    .acq_ready        (acq_ready),
    .acq_op           (acq_op),
    .acq_addr         (acq_addr),
    .acq_source       (acq_source),
    .gnt_valid        (gnt_valid),
    .gnt_ready        (gnt_ready),
    .gnt_op           (gnt_op),
    .gnt_param        (gnt_param),
    .gnt_source       (gnt_source),
    .gnt_beat         (gnt_beat),
    .gnt_data         (gnt_data),
    .rel_valid        (rel_valid),
    .rel_ready        (rel_ready),
    .rel_op           (rel_op),
    .rel_param        (rel_param),
    .rel_addr         (rel_addr),
    .rel_source       (rel_source),
    .rel_beat         (rel_beat),
    .rel_data         (rel_data),
    .prb_valid        (prb_valid),
    .prb_ready        (prb_ready),
    .prb_op           (prb_op),
    .prb_addr         (prb_addr),
    .status_error     (status_error)
  );

  // TESTBENCH OBJECTS
  tb_model model;
  tb_core  core;
  tb_l2    l2;
  tb_ptw   ptw;
  tb_csr   csr;
  bit      objects_ready = 0;
  int      cyc = 0;
  int      rst_cnt = 0;
  bit      live = 0;
  int      release_cycle = -1;
  int      max_cycles = 2000000;
  int      stall_limit = 40000;
  bit      status_error_q = 0;
  string   test_name;
  longint unsigned trace_line = 64'hffff_ffff_ffff_ffff;

  // PER-CYCLE ENGINE
  always @(posedge clk) begin
    if (objects_ready) begin
      cyc++;
      core.cycle = cyc;
      l2.cycle = cyc;
      ptw.cycle = cyc;
      csr.cycle = cyc;
      if (!rst_n) rst_cnt = 0;
      else if (rst_cnt < 8) rst_cnt++;
      sample_pins();

      if (rst_cnt < 3) begin
        // The first sampled edge is skipped. Flops behind the reset synchronizer that start
        // from random values with its output already low see no reset edge, so they clear
        // only at that first edge.
        if (cyc > 1) check_quiet();
        if (live) begin
          live = 0;
          block_reset();
        end
        core.idle_pins();
        l2.reset_state();
        ptw.reset_state();
        csr.d_valid = 0;
        if (rst_cnt == 2) begin
          release_cycle = cyc;
          live = 1;
          step_drive();
        end
      end else begin
        core.observe();
        l2.observe();
        ptw.observe();
        csr.observe();
        cover_cycle();
        step_drive();
        if (cyc > max_cycles) $fatal(1, "watchdog: %s ran past %0d cycles", test_name, max_cycles);
        if (core.busy() && cyc - core.last_progress > stall_limit)
          $fatal(1, "watchdog: no load value, store response or commit for %0d cycles (cycle %0d)", stall_limit, cyc);
      end
      apply_pins();
    end
  end

  // GRANT READY INDEPENDENCE
  // gnt_ready may follow registered state only. One time step after the falling edge the
  // grant inputs are swapped for random values with gnt_valid inverted, and gnt_ready must
  // not move. The driven values are restored one step later, well before the rising edge.
  // A private generator is used so the tests' random streams stay as they were.
  longint unsigned swap_state = 64'h6a09_e667_f3bc_c908;

  function automatic longint unsigned swap_random();
    swap_state = swap_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return swap_state ^ (swap_state >> 31);
  endfunction

  always @(negedge clk) begin
    logic ready_held, valid_held, beat_held;
    logic [1:0] op_held, param_held;
    logic [SRC_W-1:0] source_held;
    logic [255:0] data_held;
    if (objects_ready) begin
      #1;
      ready_held = gnt_ready;
      valid_held = gnt_valid;
      op_held = gnt_op;
      param_held = gnt_param;
      source_held = gnt_source;
      beat_held = gnt_beat;
      data_held = gnt_data;
      gnt_valid = !valid_held;
      gnt_op = 2'(swap_random());
      gnt_param = 2'(swap_random());
      gnt_source = SRC_W'(swap_random());
      gnt_beat = 1'(swap_random());
      for (int i = 0; i < 4; i++) gnt_data[i*64 +: 64] = swap_random();
      #1;
      if (gnt_ready !== ready_held)
        l2.protocol($sformatf("gnt_ready went from %0d to %0d when gnt_valid went from %0d to %0d and op %0d source %0d beat %0d became op %0d source %0d beat %0d",
                              ready_held, gnt_ready, valid_held, gnt_valid, op_held, source_held, beat_held, gnt_op, gnt_source, gnt_beat));
      gnt_valid = valid_held;
      gnt_op = op_held;
      gnt_param = param_held;
      gnt_source = source_held;
      gnt_beat = beat_held;
      gnt_data = data_held;
    end
  end

  function automatic void step_drive();
    core.drive();
    l2.drive();
    ptw.drive();
    csr.drive();
  endfunction

  // Every valid and ready output is low while the block is held in reset.
  function automatic void check_quiet();
    if (disp_ld_ready != 0 || disp_st_ready || iss_ld_ready != 0 || ld_rsp_valid != 0 || st_iss_ready ||
        st_rsp_valid || late_valid || ordv_valid || cmt_ld_ready != 0 || cmt_st_ready || sfence_ready ||
        ptw_req_valid || csr_ready || csr_rvalid || acq_valid || gnt_ready || rel_valid || prb_ready)
      $fatal(1, "a valid or ready output is high during reset (cycle %0d)", cyc);
  endfunction

  // The block lost every queue, MSHR and line state, the L2 keeps only what was written back.
  function automatic void block_reset();
    core.on_reset();
    l2.reset_state();
    ptw.reset_state();
    csr.reset_state();
    model.mem.delete();
    foreach (l2.image[l]) for (int b = 0; b < 64; b++) model.mem[(l << 6) + longint'(b)] = l2.image[l][b*8 +: 8];
    model.last0.delete();
    model.last1.delete();
    model.corr_last.delete();
  endfunction

  function automatic void sample_pins();
    core.s_disp_ld_ready = disp_ld_ready;
    core.s_disp_ld_lq_idx = disp_ld_lq_idx;
    core.s_disp_st_ready = disp_st_ready;
    core.s_disp_st_sq_idx = disp_st_sq_idx;
    core.s_iss_ld_ready = iss_ld_ready;
    core.s_ld_rsp_valid = ld_rsp_valid;
    core.s_ld_rsp_thread = ld_rsp_thread;
    core.s_ld_rsp_rob = ld_rsp_rob;
    core.s_ld_rsp_lq_idx = ld_rsp_lq_idx;
    core.s_ld_rsp_kind = ld_rsp_kind;
    core.s_ld_rsp_cause = ld_rsp_cause;
    core.s_ld_rsp_data = ld_rsp_data;
    core.s_st_iss_ready = st_iss_ready;
    core.s_st_rsp_valid = st_rsp_valid;
    core.s_st_rsp_thread = st_rsp_thread;
    core.s_st_rsp_rob = st_rsp_rob;
    core.s_st_rsp_sq_idx = st_rsp_sq_idx;
    core.s_st_rsp_kind = st_rsp_kind;
    core.s_st_rsp_cause = st_rsp_cause;
    core.s_late_valid = late_valid;
    core.s_late_kind = late_kind;
    core.s_late_thread = late_thread;
    core.s_late_rob = late_rob;
    core.s_late_lq_idx = late_lq_idx;
    core.s_late_sq_idx = late_sq_idx;
    core.s_late_data = late_data;
    core.s_ordv_valid = ordv_valid;
    core.s_ordv_thread = ordv_thread;
    core.s_ordv_rob = ordv_rob;
    core.s_cmt_ld_ready = cmt_ld_ready;
    core.s_cmt_st_ready = cmt_st_ready;
    core.s_sfence_ready = sfence_ready;
    l2.s_acq_valid = acq_valid;
    l2.s_acq_op = acq_op;
    l2.s_acq_addr = acq_addr;
    l2.s_acq_source = acq_source;
    l2.s_gnt_ready = gnt_ready;
    l2.s_rel_valid = rel_valid;
    l2.s_rel_ready = rel_ready;
    l2.s_rel_op = rel_op;
    l2.s_rel_param = rel_param;
    l2.s_rel_addr = rel_addr;
    l2.s_rel_source = rel_source;
    l2.s_rel_beat = rel_beat;
    l2.s_rel_data = rel_data;
    l2.s_prb_ready = prb_ready;
    ptw.s_req_valid = ptw_req_valid;
    ptw.s_req_thread = ptw_req_thread;
    ptw.s_req_asid = ptw_req_asid;
    ptw.s_req_vpn = ptw_req_vpn;
    csr.s_ready = csr_ready;
    csr.s_rvalid = csr_rvalid;
    csr.s_rdata = csr_rdata;
    status_error_q = status_error;
  endfunction

  function automatic void apply_pins();
    disp_ld_valid <= core.d_disp_ld_valid;
    disp_ld_thread <= core.d_disp_ld_thread;
    disp_ld_rob <= core.d_disp_ld_rob;
    disp_ld_size <= core.d_disp_ld_size;
    disp_ld_signed <= core.d_disp_ld_signed;
    disp_st_valid <= core.d_disp_st_valid;
    disp_st_thread <= core.d_disp_st_thread;
    disp_st_rob <= core.d_disp_st_rob;
    disp_st_op <= core.d_disp_st_op;
    disp_st_amo_func <= core.d_disp_st_amo_func;
    disp_st_size <= core.d_disp_st_size;
    disp_st_pos <= core.d_disp_st_pos;
    iss_ld_valid <= core.d_iss_ld_valid;
    iss_ld_thread <= core.d_iss_ld_thread;
    iss_ld_lq_idx <= core.d_iss_ld_lq_idx;
    iss_ld_base <= core.d_iss_ld_base;
    iss_ld_offset <= core.d_iss_ld_offset;
    st_iss_valid <= core.d_st_iss_valid;
    st_iss_thread <= core.d_st_iss_thread;
    st_iss_sq_idx <= core.d_st_iss_sq_idx;
    st_iss_base <= core.d_st_iss_base;
    st_iss_offset <= core.d_st_iss_offset;
    st_iss_data <= core.d_st_iss_data;
    cmt_ld_valid <= core.d_cmt_ld_valid;
    cmt_ld_thread <= core.d_cmt_ld_thread;
    cmt_ld_lq_idx <= core.d_cmt_ld_lq_idx;
    cmt_st_valid <= core.d_cmt_st_valid;
    cmt_st_thread <= core.d_cmt_st_thread;
    cmt_st_sq_idx <= core.d_cmt_st_sq_idx;
    flush_valid <= core.d_flush_valid;
    flush_thread <= core.d_flush_thread;
    flush_rob <= core.d_flush_rob;
    sfence_valid <= core.d_sfence_valid;
    sfence_thread <= core.d_sfence_thread;
    sfence_asid_valid <= core.d_sfence_asid_valid;
    sfence_asid <= core.d_sfence_asid;
    sfence_va_valid <= core.d_sfence_va_valid;
    sfence_va <= core.d_sfence_va;
    ctx_satp_mode <= {4'(model.satp_mode[1]), 4'(model.satp_mode[0])};
    ctx_asid <= {16'(model.asid[1]), 16'(model.asid[0])};
    ctx_priv <= {2'(model.priv[1]), 2'(model.priv[0])};
    ctx_sum <= {model.sum[1], model.sum[0]};
    ctx_mxr <= {model.mxr[1], model.mxr[0]};
    ptw_req_ready <= ptw.d_req_ready;
    ptw_rsp_valid <= ptw.d_rsp_valid;
    ptw_rsp_thread <= 1'(ptw.d_rsp_thread);
    ptw_rsp_ppn <= 44'(ptw.d_rsp_ppn);
    ptw_rsp_level <= 2'(ptw.d_rsp_level);
    ptw_rsp_perm <= ptw.d_rsp_perm;
    ptw_rsp_fault <= 2'(ptw.d_rsp_fault);
    csr_valid <= csr.d_valid;
    csr_we <= csr.d_write;
    csr_addr <= 12'(csr.d_addr);
    csr_wdata <= csr.d_wdata;
    acq_ready <= l2.d_acq_ready;
    gnt_valid <= l2.d_gnt_valid;
    gnt_op <= 2'(l2.d_gnt_op);
    gnt_param <= 2'(l2.d_gnt_param);
    gnt_source <= SRC_W'(l2.d_gnt_source);
    gnt_beat <= l2.d_gnt_beat;
    gnt_data <= l2.d_gnt_data;
    rel_ready_base <= l2.d_rel_ready;
    rel_hold_data <= (l2.rel_block == 2);
    prb_valid <= l2.d_prb_valid;
    prb_op <= 1'(l2.d_prb_op);
    prb_addr <= PA_W'(l2.d_prb_addr);
  endfunction

  // BASIC TASKS
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_live();
    while (!(live && rst_cnt >= 3)) @(negedge clk);
  endtask

  task automatic reset_block(int n);
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (n) @(posedge clk);
    rst_n <= 1'b1;
    wait_live();
  endtask

  task automatic wait_core_idle(string what, int limit = 400000);
    int start;
    start = cyc;
    while (core.busy()) begin
      @(negedge clk);
      if (cyc - start > limit) $fatal(1, "%s: operations still in flight after %0d cycles", what, limit);
    end
  endtask

  task automatic wait_thread_idle(int t, string what, int limit = 400000);
    int start;
    start = cyc;
    while (core.thread_busy(t)) begin
      @(negedge clk);
      if (cyc - start > limit) $fatal(1, "%s: thread %0d still busy after %0d cycles", what, t, limit);
    end
  endtask

  task automatic wait_l2_quiet(int n, int limit = 100000);
    int start, q;
    start = cyc;
    q = 0;
    while (q < n) begin
      @(negedge clk);
      if (l2.idle() && !acq_valid && !rel_valid) q++;
      else q = 0;
      if (cyc - start > limit) $fatal(1, "L2 link still busy after %0d cycles", limit);
    end
  endtask

  task automatic wait_probe(tb_probe p, int limit = 5000);
    int start;
    start = cyc;
    while (p.answer_cycle < 0) begin
      @(negedge clk);
      if (cyc - start > limit) $fatal(1, "probe of line %h not answered in %0d cycles", p.line << 6, limit);
    end
  endtask

  task automatic csr_access(bit wr, int addr, longint unsigned wdata, output longint unsigned rdata);
    tb_csr_req r;
    int start;
    r = new();
    r.write = wr;
    r.addr = addr;
    r.wdata = wdata;
    csr.q.push_back(r);
    start = cyc;
    while (!r.done) begin
      @(negedge clk);
      if (cyc - start > 2000) $fatal(1, "CSR access to %h not answered in 2000 cycles", addr);
    end
    rdata = r.rdata;
  endtask

  task automatic csr_write(int addr, longint unsigned data);
    longint unsigned unused;
    csr_access(1, addr, data, unused);
  endtask

  task automatic csr_read(int addr, output longint unsigned data);
    csr_access(0, addr, 0, data);
  endtask

  // OPERATION BUILDERS
  function automatic longint unsigned priv_base(int t);
    return t ? PRIV_BASE1 : PRIV_BASE0;
  endfunction

  function automatic longint unsigned set_line(longint unsigned region, int set, int way);
    return region + longint'(way) * 4096 + longint'(set) * 64;
  endfunction

  function automatic tb_op ld(int t, longint unsigned va, int size = 3, bit sgn = 0);
    tb_op op;
    op = new(K_LD, t, va, size);
    op.sgn = sgn;
    core.push(op);
    return op;
  endfunction

  function automatic tb_op st(int t, longint unsigned va, int size, longint unsigned data);
    tb_op op;
    op = new(K_ST, t, va, size, data);
    core.push(op);
    return op;
  endfunction

  function automatic tb_op fence(int t);
    tb_op op;
    op = new(K_FENCE, t, 0, 0);
    core.push(op);
    return op;
  endfunction

  function automatic tb_op atomic(int t, kind_e k, longint unsigned va, int size, longint unsigned data, int func = 0);
    tb_op op;
    op = new(k, t, va, size, data);
    op.amo = func;
    core.push(op);
    return op;
  endfunction

  task automatic wait_dispatched(tb_op op, int limit = 5000);
    int start;
    start = cyc;
    while (!op.dispatched) begin
      @(negedge clk);
      if (cyc - start > limit) $fatal(1, "%s not dispatched in %0d cycles", core.opname(op), limit);
    end
  endtask

  task automatic wait_value(tb_op op, int limit = 20000);
    int start;
    start = cyc;
    while (!op.has_value) begin
      @(negedge clk);
      if (cyc - start > limit) $fatal(1, "%s got no value in %0d cycles", core.opname(op), limit);
    end
  endtask

  // Issue one or two dispatched operations in one cycle when the block takes them.
  task automatic issue_now(tb_op a, int pa, tb_op b = null, int pb = -1);
    int start;
    a.want_issue = 1;
    a.want_pipe = pa;
    if (b != null) begin
      b.want_issue = 1;
      b.want_pipe = pb;
    end
    start = cyc;
    while (a.want_issue || (b != null && b.want_issue)) begin
      @(negedge clk);
      if (cyc - start > 2000) $fatal(1, "manual issue of %s not taken", core.opname(a));
    end
    while (a.in_pipe || (b != null && b.in_pipe)) @(negedge clk);
  endtask

  // Dispatch one operation in program order and return its LQ or SQ index.
  task automatic dispatch(tb_op op, output int idx);
    core.push(op);
    wait_dispatched(op);
    idx = (op.kind == K_LD) ? op.lq : op.sq;
  endtask

  task automatic issue(tb_op op, int pipe = 0);
    issue_now(op, pipe);
  endtask

  task automatic commit(tb_op op, int limit = 20000);
    int start;
    core.auto_commit[op.thr] = 1;
    start = cyc;
    while (!op.committed) begin
      @(negedge clk);
      if (cyc - start > limit) $fatal(1, "%s not committed in %0d cycles", core.opname(op), limit);
    end
  endtask

  task automatic flush(int t, int rob);
    core.freq_v[t] = 1;
    core.freq_rob[t] = rob;
    core.freq_at[t] = cyc;
    core.freq_trap[t] = 0;
    while (core.freq_v[t]) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic set_manual(int t, bit manual);
    core.auto_issue[t] = !manual;
  endtask

  // FINAL CHECKS
  function automatic void compare_images();
    bit seen[longint unsigned];
    int bytes;
    bytes = 0;
    foreach (l2.image[l]) seen[l] = 1;
    foreach (model.mem[a]) seen[a >> 6] = 1;
    foreach (seen[l]) begin
      for (int b = 0; b < 64; b++) begin
        longint unsigned pa;
        byte unsigned got;
        bit [2:0] w;
        pa = (l << 6) + longint'(b);
        got = l2.rd_byte(pa);
        w = model.who(pa);
        if (w == 3'b011 && (model.last0.exists(pa) || model.last1.exists(pa))) begin
          if (!((model.last0.exists(pa) && got == model.last0[pa]) || (model.last1.exists(pa) && got == model.last1[pa])))
            $fatal(1, "final memory at %h is %h, neither thread's last store", pa, got);
        end else if (w[2] && w[1:0] != 0) begin
          // a thread and another core both write this byte, no single final value
        end else if (got != model.rd(pa)) begin
          $fatal(1, "final memory at %h is %h, expected %h", pa, got, model.rd(pa));
        end
        bytes++;
      end
    end
    $display("final memory: %0d bytes in %0d lines match the model", bytes, seen.num());
  endfunction

  task automatic check_counters();
    longint unsigned v, expv;
    for (int t = 0; t < 2; t++) begin
      int base;
      base = t ? LW_CSR_CNT_T1 : LW_CSR_CNT_T0;
      for (int k = LW_CNT_RPL_TLB; k < COUNTERS; k++) begin
        csr_read(base + 8 * k, v);
        if (k <= LW_CNT_RPL_BUSY) expv = core.rpl[t][k - LW_CNT_RPL_TLB];
        else if (k == LW_CNT_MISSES) expv = core.misses[t];
        else if (k == LW_CNT_DISP_STALL) expv = core.stalls[t];
        else if (k == ATOMIC_COUNTER) expv = core.atomics[t];
        else expv = core.sc_fails[t];
        if (v != expv) $fatal(1, "thread %0d counter %0d reads %0d, the model counted %0d", t, k, v, expv);
      end
    end
    $display("event counters match the model");
  endtask

  task automatic check_occupancy_zero();
    longint unsigned v;
    for (int t = 0; t < 2; t++)
      for (int k = 0; k < 4; k++) begin
        csr_read((t ? LW_CSR_CNT_T1 : LW_CSR_CNT_T0) + 8 * k, v);
        if (v != 0) $fatal(1, "thread %0d occupancy counter %0d reads %0d when idle", t, k, v);
      end
  endtask

  // Commit everything, drain committed stores, then take every line back and compare memory.
  task automatic drain_and_check(bit counters = 0);
    tb_probe dummy;
    l2.vc_write_pm = 0;
    l2.vc_probe_pm = 0;
    core.flush_pm = 0;
    for (int t = 0; t < 2; t++) begin
      core.auto_issue[t] = 1;
      core.auto_commit[t] = 1;
      core.auto_dispatch[t] = 1;
      core.drop_flushed[t] = 0;
    end
    l2.hold_line.delete();
    l2.rel_block = 0;
    wait_core_idle("drain");
    void'(fence(0));
    void'(fence(1));
    wait_core_idle("drain fence");
    wait_l2_quiet(64);
    l2.check_clean_releases();
    if (counters) begin
      check_occupancy_zero();
      check_counters();
    end
    l2.probe_everything();
    wait_l2_quiet(16);
    compare_images();
  endtask

  // RANDOM TRAFFIC
  longint unsigned rt_lines[2][$];
  longint unsigned rt_mono[$];
  int rt_mono_next[longint unsigned];
  int rt_crossing_pct;
  int rt_fence_pct;
  int rt_atomic_pct;
  int rt_mono_pct;
  int rt_share_pct;
  longint unsigned rt_share_lines[$];

  function automatic void rt_setup(int sets, int ways_per_set, int share_lines, int mono_words, bit vc);
    for (int t = 0; t < 2; t++) begin
      rt_lines[t].delete();
      for (int s = 0; s < sets; s++)
        for (int w = 0; w < ways_per_set; w++)
          rt_lines[t].push_back(set_line(priv_base(t), s * 7 % 64, w));
    end
    rt_share_lines.delete();
    for (int i = 0; i < share_lines; i++) rt_share_lines.push_back(set_line(SHARE_BASE, (i * 5) % 64, i / 8));
    rt_mono.delete();
    l2.vc_words.delete();
    for (int i = 0; i < mono_words; i++) begin
      longint unsigned wa;
      int writer;
      wa = MONO_BASE + longint'(i / 4) * 64 + longint'(i % 4) * 16;
      writer = vc ? (i % 3) : (i % 2);
      model.mono_declare(wa, writer);
      rt_mono.push_back(wa);
      rt_mono_next[wa] = 0;
      if (writer == 2) l2.vc_words.push_back(wa);
    end
  endfunction

  function automatic void rt_gen(int t, int n);
    for (int i = 0; i < n; i++) begin
      int r;
      r = rnd(100);
      if (r < rt_fence_pct) begin
        void'(fence(t));
        continue;
      end
      r = rnd(100);
      if (r < rt_mono_pct && rt_mono.size() > 0) begin
        longint unsigned wa;
        wa = rt_mono[rnd(rt_mono.size())];
        if (model.mono_writer[wa] == t && rnd(3) == 0) begin
          rt_mono_next[wa]++;
          void'(st(t, wa, 3, longint'(rt_mono_next[wa])));
        end else void'(ld(t, wa, 3));
        continue;
      end
      begin
        longint unsigned line, a;
        int size, off, lim;
        bit half;
        half = 0;
        if (rnd(100) < rt_share_pct && rt_share_lines.size() > 0) begin
          line = rt_share_lines[rnd(rt_share_lines.size())];
          half = 1;
        end else line = rt_lines[t][rnd(rt_lines[t].size())];
        size = rnd(4);
        if (half) begin
          // each thread keeps to its own half of a shared line
          off = rnd(32 - (1 << size) + 1) + (t ? 32 : 0);
        end else if (rnd(100) < rt_crossing_pct) begin
          off = 64 - rnd(1 << size);
          if (off == 64) off = 63;
        end else begin
          lim = 64 - (1 << size);
          off = rnd(lim + 1);
          if (rnd(2) == 0) off = off & ~((1 << size) - 1);
        end
        a = line + longint'(off);
        if (rt_atomic_pct > 0 && rnd(100) < rt_atomic_pct && !half) begin
          kind_e k;
          int sz;
          sz = 2 + rnd(2);
          a = line + longint'(rnd(64 >> sz) << sz);
          case (rnd(3))
            0: k = K_AMO;
            1: k = K_LR;
            default: k = K_SC;
          endcase
          void'(atomic(t, k, a, sz, rnd64(), rnd(9)));
          continue;
        end
        if (rnd(100) < 55) void'(ld(t, a, size, rnd(2)));
        else void'(st(t, a, size, rnd64()));
        if (rnd(8) == 0) core.prog[t][core.prog[t].size() - 1].rob_delta = 2;
      end
    end
  endfunction

  task automatic random_run(int seed_mode);
    int n;
    n = 2500;
    rt_crossing_pct = 2;
    rt_fence_pct = 0;
    rt_atomic_pct = 0;
    rt_mono_pct = 0;
    rt_share_pct = 0;
    l2.latency = 24;
    l2.jitter = 8;
    l2.bp_acq = 20;
    l2.bp_rel = 20;
    l2.gap_gnt = 20;
    l2.gap_prb = 20;
    case (seed_mode)
      1: begin
        rt_setup(6, 10, 0, 0, 0);
      end
      2: begin
        rt_setup(4, 10, 16, 12, 1);
        rt_mono_pct = 15;
        rt_share_pct = 15;
        l2.vc_write_pm = 20;
        l2.vc_probe_pm = 10;
        core.flush_pm = 2;
      end
      3: begin
        rt_setup(2, 12, 8, 8, 1);
        rt_mono_pct = 10;
        rt_share_pct = 20;
        rt_fence_pct = 4;
        l2.gets_param = 0;
        l2.bp_acq = 40;
        l2.bp_rel = 40;
        l2.gap_gnt = 40;
        l2.vc_write_pm = 30;
        l2.vc_probe_pm = 20;
        core.flush_pm = 5;
      end
      default: begin
        rt_setup(3, 11, 8, 12, 1);
        rt_mono_pct = 10;
        rt_share_pct = 15;
        rt_fence_pct = 3;
        rt_atomic_pct = 2;
        l2.gets_param = 0;
        l2.jitter = 40;
        l2.vc_write_pm = 20;
        l2.vc_probe_pm = 20;
        core.flush_pm = 3;
        core.backoff_max = 8;
      end
    endcase
    rt_gen(0, n);
    rt_gen(1, n);
    if (seed_mode == 4) begin
      wait_cycles(2000);
      csr_write(LW_CSR_WAY_MASK_T0, 64'hF0);
      csr_write(LW_CSR_WAY_MASK_T1, 64'h0F);
      wait_cycles(2000);
      csr_write(LW_CSR_MSHR_FLOOR, 64'h2);
      wait_cycles(2000);
      csr_write(LW_CSR_WAY_MASK_T0, 64'h3C);
      csr_write(LW_CSR_WAY_MASK_T1, 64'hC3);
    end
    wait_core_idle("random traffic");
    $display("random: T0 %0d commits, T1 %0d commits, %0d/%0d order violations, %0d/%0d flushes, %0d acquires",
             core.commits[0], core.commits[1], core.ordv_count[0], core.ordv_count[1],
             core.flush_count[0], core.flush_count[1], l2.acq_ops.size());
    drain_and_check(1);
  endtask

  `include "tb_cover.svh"
  `include "tb_spike.svh"
  `include "tb_tests_store.svh"
  `include "tb_tests.svh"
  `include "tb_tests_atomics.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_points.svh"
  `include "tb_tests_order.svh"
  `include "tb_tests_mutants.svh"
  `include "tb_tests_link.svh"
  `include "tb_tests_grant.svh"
  `include "tb_tests_pf.svh"
  `include "tb_tests_repairs.svh"
  `include "tb_tests_report.svh"
  `include "tb_tests_refill.svh"
  `include "tb_tests_progress.svh"

  // TEST SELECTION
  initial begin
    int seed;
    bit found;
    bit pf_given;
    longint unsigned pf_ctrl;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test= given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("trace_line=%h", trace_line));
    rng_seed(seed);
    // diagnosis only, to see what the models find past a failing design assertion
    if ($test$plusargs("design_asserts_off")) $assertoff;
    model = new();
    core = new(model);
    l2 = new(model);
    ptw = new(model);
    csr = new();
    core.cov_on = 1;
    l2.cov_on = 1;
    l2.trace_line = trace_line >> 6;
    void'($value$plusargs("trace_pa=%h", core.trace_pa));
    objects_ready = 1;
    reset_block(6);
    pf_watch();
    // +pf=<PF_CTRL> runs any test with the prefetchers set up before its traffic
    pf_given = $value$plusargs("pf=%h", pf_ctrl);
    if (pf_given) begin
      pf_write(pf_ctrl, test_name);
      $display("%s: PF_CTRL written %h before the test", test_name, pf_ctrl);
    end
    run_pf_test(test_name, found);
    if (!found) run_order_test(test_name, found);
    if (!found) run_mutant_test(test_name, found);
    if (!found) run_link_test(test_name, found);
    if (!found) run_grant_test(test_name, found);
    if (!found) run_repairs_test(test_name, found);
    if (!found) run_report_test(test_name, found);
    if (!found) run_refill_test(test_name, found);
    if (!found) run_progress_test(test_name, found);
    if (!found) run_test(test_name);
    if (pf_given) pf_report(test_name);
    core.settle_reports(1);
    $display("PASS %s", test_name);
    $finish;
  end
endmodule
