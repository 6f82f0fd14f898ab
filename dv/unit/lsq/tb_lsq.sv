module tb_lsq #(
    parameter int LQ_ENTRIES = 32,
    parameter int SQ_ENTRIES = 24
);

  localparam int MAX_CYC = 60000;

  logic clk = 1'b0;
  logic full_done;
  logic small_done;
  int   cycle = 0;

  always #5 clk = ~clk;

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYC) $fatal(1, "tb_lsq: watchdog expired at cycle %0d", cycle);
  end

  // BENCHES
  // The second bench runs the smallest queues, so wrap and full cases come often.
  lsq_bench #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .SEED      (64'h1234_5678_9abc_def1),
      .CYCLES    (14000),
      .NAME      ("default")
  ) u_default (
      .clk (clk),
      .done(full_done)
  );

  lsq_bench #(
      .LQ_ENTRIES(4),
      .SQ_ENTRIES(4),
      .SEED      (64'h0bad_cafe_f00d_0001),
      .CYCLES    (14000),
      .NAME      ("small")
  ) u_small (
      .clk (clk),
      .done(small_done)
  );

  initial begin
    wait (full_done && small_done);
    $display("PASS tb_lsq");
    $finish;
  end

endmodule

module lsq_bench #(
    parameter int           LQ_ENTRIES = 32,
    parameter int           SQ_ENTRIES = 24,
    parameter logic  [63:0] SEED       = 64'h1,
    parameter int           CYCLES     = 10000,
    parameter string        NAME       = "bench"
) (
    input  logic clk,
    output logic done
);

  `include "lw_defs.vh"

  localparam int LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam int SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam int ROB_W = 8;
  localparam int PA_W = 44;
  localparam int LINE_W = PA_W - 6;

  localparam int LD_IDLE = 0;
  localparam int LD_ISSUED = 1;
  localparam int LD_WAIT = 2;
  localparam int LD_DONE = 3;
  localparam int LD_FAULT = 4;  // answered with an exception, holds no address

  // DUT PORTS
  logic                      rst_n;
  logic [               1:0] disp_ld_valid;
  logic [               1:0] disp_ld_thread;
  logic [       2*ROB_W-1:0] disp_ld_rob;
  logic [               3:0] disp_ld_size;
  logic [               1:0] disp_ld_signed;
  logic [               1:0] disp_ld_ready;
  logic [    2*LQ_IDX_W-1:0] disp_ld_lq_idx;
  logic                      disp_st_valid;
  logic                      disp_st_thread;
  logic [         ROB_W-1:0] disp_st_rob;
  logic [               2:0] disp_st_op;
  logic [               3:0] disp_st_amo_func;
  logic [               1:0] disp_st_size;
  logic [               1:0] disp_st_pos;
  logic                      disp_st_ready;
  logic [      SQ_IDX_W-1:0] disp_st_sq_idx;
  logic                      st_iss_valid;
  logic                      st_iss_thread;
  logic [      SQ_IDX_W-1:0] st_iss_sq_idx;
  logic [              63:0] st_iss_base;
  logic [              11:0] st_iss_offset;
  logic [              63:0] st_iss_data;
  logic                      st_iss_ready;
  logic                      st_rsp_valid;
  logic                      st_rsp_thread;
  logic [         ROB_W-1:0] st_rsp_rob;
  logic [      SQ_IDX_W-1:0] st_rsp_sq_idx;
  logic [               1:0] st_rsp_kind;
  logic [               2:0] st_rsp_cause;
  logic [               1:0] cmt_ld_valid;
  logic [               1:0] cmt_ld_thread;
  logic [    2*LQ_IDX_W-1:0] cmt_ld_lq_idx;
  logic [               1:0] cmt_ld_ready;
  logic                      cmt_st_valid;
  logic                      cmt_st_thread;
  logic [      SQ_IDX_W-1:0] cmt_st_sq_idx;
  logic                      cmt_st_ready;
  logic                      flush_valid;
  logic                      flush_thread;
  logic [         ROB_W-1:0] flush_rob;
  logic                      ordv_valid;
  logic                      ordv_thread;
  logic [         ROB_W-1:0] ordv_rob;
  logic [               1:0] pipe_rd_thread_s1;
  logic [    2*LQ_IDX_W-1:0] pipe_rd_idx_s1;
  logic [               1:0] pipe_rd_valid_s1;
  logic [       2*ROB_W-1:0] pipe_rd_rob_s1;
  logic [               3:0] pipe_rd_size_s1;
  logic [               1:0] pipe_rd_signed_s1;
  logic [               1:0] pipe_addr_valid_s2;
  logic [               1:0] pipe_addr_thread_s2;
  logic [    2*LQ_IDX_W-1:0] pipe_addr_lq_idx_s2;
  logic [        2*PA_W-1:0] pipe_addr_pa_s2;
  logic [               3:0] pipe_addr_size_s2;
  logic [               1:0] pipe_fwd_hit_s3;
  logic [               1:0] pipe_fwd_partial_s3;
  logic [             127:0] pipe_fwd_data_s3;
  logic [               1:0] pipe_order_replay_s3;
  logic [               1:0] ld_rsp_valid;
  logic [               1:0] ld_rsp_thread;
  logic [    2*LQ_IDX_W-1:0] ld_rsp_lq_idx;
  logic [               3:0] ld_rsp_kind;
  logic                      late_valid;
  logic                      late_kind;
  logic                      late_thread;
  logic [      LQ_IDX_W-1:0] late_lq_idx;
  logic [      SQ_IDX_W-1:0] late_sq_idx;
  logic                      st_tlb_req_s1;
  logic                      amo_valid;
  logic                      amo_thread;
  logic [      SQ_IDX_W-1:0] amo_sq_idx;
  logic [         ROB_W-1:0] amo_rob;
  logic [               2:0] amo_op;
  logic [               1:0] amo_size;
  logic [              43:0] amo_pa;
  logic [              63:0] amo_data;
  logic                      st_tlb_thread_s1;
  logic                      st_tlb_write_s1;
  logic                      st_tlb_hit_s2;
  logic [          PA_W-1:0] st_tlb_pa_s2;
  logic                      st_tlb_exc_s2;
  logic [               2:0] st_tlb_exc_cause_s2;
  logic                      csb_cmt_valid;
  logic                      csb_cmt_thread;
  logic [          PA_W-1:0] csb_cmt_pa;
  logic [               1:0] csb_cmt_size;
  logic [              63:0] csb_cmt_data;
  logic                      csb_cmt_ready;
  logic [               1:0] csb_thread_busy;
  logic [               1:0] st_drained;
  logic [               3:0] ntf_valid;
  logic [      4*LINE_W-1:0] ntf_line;
  logic [               7:0] ntf_thread_mask;
  logic [2*(LQ_IDX_W+1)-1:0] lq_occ;
  logic [2*(SQ_IDX_W+1)-1:0] sq_occ;
  logic [               1:0] disp_stall;
  logic                      err_core_if;

  lw_lsq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LQ_IDX_W  (LQ_IDX_W),
      .SQ_IDX_W  (SQ_IDX_W),
      .ROB_W     (ROB_W),
      .PA_W      (PA_W),
      .LINE_W    (LINE_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .disp_ld_valid       (disp_ld_valid),
      .disp_ld_thread      (disp_ld_thread),
      .disp_ld_rob         (disp_ld_rob),
      .disp_ld_size        (disp_ld_size),
      .disp_ld_signed      (disp_ld_signed),
      .disp_ld_ready       (disp_ld_ready),
      .disp_ld_lq_idx      (disp_ld_lq_idx),
      .disp_st_valid       (disp_st_valid),
      .disp_st_thread      (disp_st_thread),
      .disp_st_rob         (disp_st_rob),
      .disp_st_op          (disp_st_op),
      .disp_st_amo_func    (disp_st_amo_func),
      .disp_st_size        (disp_st_size),
      .disp_st_pos         (disp_st_pos),
      .disp_st_ready       (disp_st_ready),
      .disp_st_sq_idx      (disp_st_sq_idx),
      .st_iss_valid        (st_iss_valid),
      .st_iss_thread       (st_iss_thread),
      .st_iss_sq_idx       (st_iss_sq_idx),
      .st_iss_base         (st_iss_base[5:0]),
      .st_iss_offset       (st_iss_offset[5:0]),
      .st_iss_data         (st_iss_data),
      .st_iss_ready        (st_iss_ready),
      .st_rsp_valid        (st_rsp_valid),
      .st_rsp_thread       (st_rsp_thread),
      .st_rsp_rob          (st_rsp_rob),
      .st_rsp_sq_idx       (st_rsp_sq_idx),
      .st_rsp_kind         (st_rsp_kind),
      .st_rsp_cause        (st_rsp_cause),
      .cmt_ld_valid        (cmt_ld_valid),
      .cmt_ld_thread       (cmt_ld_thread),
      .cmt_ld_lq_idx       (cmt_ld_lq_idx),
      .cmt_ld_ready        (cmt_ld_ready),
      .cmt_st_valid        (cmt_st_valid),
      .cmt_st_thread       (cmt_st_thread),
      .cmt_st_sq_idx       (cmt_st_sq_idx),
      .cmt_st_ready        (cmt_st_ready),
      .flush_valid         (flush_valid),
      .flush_thread        (flush_thread),
      .flush_rob           (flush_rob),
      .ordv_valid          (ordv_valid),
      .ordv_thread         (ordv_thread),
      .ordv_rob            (ordv_rob),
      .pipe_rd_thread_s1   (pipe_rd_thread_s1),
      .pipe_rd_idx_s1      (pipe_rd_idx_s1),
      .pipe_rd_valid_s1    (pipe_rd_valid_s1),
      .pipe_rd_rob_s1      (pipe_rd_rob_s1),
      .pipe_rd_size_s1     (pipe_rd_size_s1),
      .pipe_rd_signed_s1   (pipe_rd_signed_s1),
      .pipe_addr_valid_s2  (pipe_addr_valid_s2),
      .pipe_addr_thread_s2 (pipe_addr_thread_s2),
      .pipe_addr_lq_idx_s2 (pipe_addr_lq_idx_s2),
      .pipe_addr_pa_s2     (pipe_addr_pa_s2),
      .pipe_addr_size_s2   (pipe_addr_size_s2),
      .pipe_fwd_hit_s3     (pipe_fwd_hit_s3),
      .pipe_fwd_partial_s3 (pipe_fwd_partial_s3),
      .pipe_fwd_data_s3    (pipe_fwd_data_s3),
      .pipe_order_replay_s3(pipe_order_replay_s3),
      .ld_rsp_valid        (ld_rsp_valid),
      .ld_rsp_thread       (ld_rsp_thread),
      .ld_rsp_lq_idx       (ld_rsp_lq_idx),
      .ld_rsp_kind         (ld_rsp_kind),
      .late_valid          (late_valid),
      .late_kind           (late_kind),
      .late_thread         (late_thread),
      .late_lq_idx         (late_lq_idx),
      .late_sq_idx         (late_sq_idx),
      .st_tlb_req_s1       (st_tlb_req_s1),
      .amo_valid           (amo_valid),
      .amo_thread          (amo_thread),
      .amo_sq_idx          (amo_sq_idx),
      .amo_rob             (amo_rob),
      .amo_op              (amo_op),
      .amo_size            (amo_size),
      .amo_pa              (amo_pa),
      .amo_data            (amo_data),
      .st_tlb_thread_s1    (st_tlb_thread_s1),
      .st_tlb_write_s1     (st_tlb_write_s1),
      .st_tlb_hit_s2       (st_tlb_hit_s2),
      .st_tlb_pa_s2        (st_tlb_pa_s2),
      .st_tlb_exc_s2       (st_tlb_exc_s2),
      .st_tlb_exc_cause_s2 (st_tlb_exc_cause_s2),
      .csb_cmt_valid       (csb_cmt_valid),
      .csb_cmt_thread      (csb_cmt_thread),
      .csb_cmt_pa          (csb_cmt_pa),
      .csb_cmt_size        (csb_cmt_size),
      .csb_cmt_data        (csb_cmt_data),
      .csb_cmt_ready       (csb_cmt_ready),
      .csb_thread_busy     (csb_thread_busy),
      .st_drained          (st_drained),
      .ntf_valid           (ntf_valid),
      .ntf_line            (ntf_line),
      .ntf_thread_mask     (ntf_thread_mask),
      .lq_occ              (lq_occ),
      .sq_occ              (sq_occ),
      .disp_stall          (disp_stall),
      .err_core_if         (err_core_if)
  );

  // REFERENCE MODEL STATE
  // Program order is kept as a sequence number per thread. Older stores of a load are
  // those dispatched before it, counted at dispatch, so no queue position is used.
  typedef struct {
    int          seq;
    int          idx;
    logic [7:0]  rob;
    logic [1:0]  size;
    logic        sgn;
    int          num;
    int          st_before;
    int          state;
    logic [43:0] pa;
    logic        flag;
    logic        hazard;  // notified before its value, decided by its answer
    logic        reported;
    logic        busy;
    logic        exc;
    int          addr_cyc;
  } load_t;

  typedef struct {
    int          seq;
    int          idx;
    logic [7:0]  rob;
    logic [2:0]  op;
    logic [1:0]  size;
    int          num;
    int          ld_before;
    logic        known;
    logic [43:0] pa;
    logic [63:0] data;
    logic        committed;
    logic        busy;
    logic        answered;
    logic        result;  // LR, SC or AMO answered on the late port
    logic        exc;
  } store_t;

  typedef struct {
    logic        valid;
    int          thread;
    int          seq;
    int          idx;
    logic [43:0] pa;
    logic [1:0]  size;
    logic        fault;  // crosses a line or faults, so S2 broadcasts nothing
  } pipe_t;

  typedef struct {
    int due;
    int pipe;
    int thread;
    int seq;
    int kind;
  } ld_rsp_t;

  typedef struct {
    int due;
    int thread;
    int seq;
  } late_t;

  typedef struct {
    int          thread;
    int          seq;
    int          idx;
    logic [7:0]  rob;
    int          s2_cyc;
    int          chk_cyc;
    int          rsp_cyc;
    int          kind;
    int          cause;
    logic [43:0] pa;
    logic [63:0] data;
    logic        killed;
    logic        tlb_hit;
    logic        tlb_exc;
    logic [2:0]  tlb_cause;
  } st_fl_t;

  typedef struct {
    int thread;
    int seq;
    int due;
  } flush_req_t;

  load_t                     lq                 [2] [$];
  store_t                    sq                 [2] [$];
  int                        lq_head            [2];
  int                        sq_head            [2];
  int                        seq_next           [2];
  int                        ld_num_next        [2];
  int                        st_num_next        [2];
  logic       [         7:0] rob_next           [2];
  int                        last_ordv;
  int                        last_csb;
  logic                      csb_parked         [2];  // head refused and not taken since
  int                        csb_passed         [2];  // offers in a row that passed a parked head
  pipe_t                     s1                 [2];
  pipe_t                     s2                 [2];
  logic                      exp_s3_v           [2];
  logic                      exp_hit            [2];
  logic                      exp_part           [2];
  logic                      exp_rep            [2];
  logic       [        63:0] exp_data           [2];
  int                        exp_bytes          [2];
  ld_rsp_t                   rsp_q              [$];
  late_t                     late_q             [$];
  st_fl_t                    st_fl              [$];
  flush_req_t                flush_q            [$];
  logic                      err_next;
  logic       [         3:0] ntf_prev_valid;
  logic       [4*LINE_W-1:0] ntf_prev_line;
  logic       [         7:0] ntf_prev_mask;
  logic       [        37:0] line_base          [3];
  int                        cyc;

  // per-cycle plan
  int                        disp_seq           [3];
  int                        disp_rob_ok        [3];
  logic                      fl_v;
  int                        fl_t;
  int                        fl_seq;
  logic                      s1_bad             [2];
  int                        st_iss_rec;
  logic                      st_iss_bad;
  logic       [        63:0] st_iss_va;

  // KNOBS
  int                        k_disp;
  int                        k_thread1;
  int                        k_fence;
  int                        k_atomic;
  int                        k_gap;
  int                        k_ld_issue;
  int                        k_st_issue;
  int                        k_cmt              [2];
  int                        k_cmt_past;
  int                        k_csb_ready;
  int                        k_busy;
  int                        k_flush;
  int                        k_ntf;
  int                        k_rsp_data;
  int                        k_rsp_miss;
  int                        k_rsp_exc;
  int                        k_late_span;
  int                        k_misuse;
  int                        k_disp_thread_only;

  // SCENARIO COUNTERS
  int                        n_isolation;
  int                        n_rule_refusal;
  int                        n_fwd_full;
  int                        n_fwd_partial;
  int                        n_fwd_none;
  int                        n_fwd_youngest;
  int                        n_order_replay;
  int                        n_wrap_fwd;
  int                        n_viol_entry;
  int                        n_viol_s2;
  int                        n_ntf_flag;
  int                        n_ntf_second;
  int                        n_haz_replay;
  int                        n_haz_miss;
  int                        n_haz_exc;
  int                        n_haz_data;
  int                        n_haz_late;
  int                        n_wait_ignore      [2];  // eviction, probe
  int                        n_wait_take        [2];  // drain, atomic
  int                        n_ordv;
  int                        n_flush;
  int                        n_csb_stall;
  int                        n_csb_take;
  int                        n_csb_pass;
  int                        n_fence_refused;
  int                        n_fence_taken;
  int                        n_cmt_st_held;
  int                        n_cmt_ld_held;
  int                        n_cmt_st_older;
  int                        n_misuse;
  int                        n_reset_first;
  int                        n_st_exc;
  int                        n_st_replay;
  int                        n_ld_commit;
  int                        n_ld_fault;
  int                        n_exc_case;

  // RANDOM NUMBERS
  logic       [        63:0] rng;

  function automatic int unsigned rnd(int unsigned n);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return (n == 0) ? 0 : int'(rng[40:9] % n);
  endfunction

  function automatic bit chance(int pct);
    return rnd(100) < pct;
  endfunction

  function automatic logic [63:0] rnd64();
    logic [63:0] value;
    value[31:0]  = rnd(32'hffff_ffff);
    value[63:32] = rnd(32'hffff_ffff);
    return value;
  endfunction

  // HELPERS
  function automatic int bytes_of(logic [1:0] size);
    return 1 << size;
  endfunction

  function automatic int find_ld(int t, int seq);
    for (int i = 0; i < lq[t].size(); i++) if (lq[t][i].seq == seq) return i;
    return -1;
  endfunction

  function automatic int find_ld_idx(int t, int idx);
    for (int i = 0; i < lq[t].size(); i++) if (lq[t][i].idx == idx) return i;
    return -1;
  endfunction

  function automatic int find_st(int t, int seq);
    for (int i = 0; i < sq[t].size(); i++) if (sq[t][i].seq == seq) return i;
    return -1;
  endfunction

  function automatic int find_st_idx(int t, int idx);
    for (int i = 0; i < sq[t].size(); i++) if (sq[t][i].idx == idx) return i;
    return -1;
  endfunction

  function automatic int first_uncommitted(int t);
    for (int i = 0; i < sq[t].size(); i++) if (!sq[t][i].committed) return i;
    return sq[t].size();
  endfunction

  function automatic bit has_committed(int t);
    for (int i = 0; i < sq[t].size(); i++) if (sq[t][i].committed) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit rob_at_or_after(logic [7:0] a, logic [7:0] b);
    logic [7:0] distance;
    distance = a - b;
    return distance < 8'd128;
  endfunction

  function automatic logic [43:0] gen_pa(logic [1:0] size, bit allow_cross);
    int line;
    int b;
    int off;
    line = rnd(3);
    b    = bytes_of(size);
    if (allow_cross && b > 1 && chance(5)) off = 64 - b + 1 + rnd(b - 1);
    else if (chance(15)) off = rnd(64 - b + 1);
    else off = rnd(3) * 8 + ((rnd(8) >> size) << size);
    return {line_base[line], off[5:0]};
  endfunction

  function automatic bit overlap(logic [43:0] pa_a, logic [1:0] size_a, logic [43:0] pa_b,
                                 logic [1:0] size_b);
    int start_a;
    int start_b;
    start_a = pa_a[5:0];
    start_b = pa_b[5:0];
    if (pa_a[43:6] != pa_b[43:6]) return 1'b0;
    return start_a < start_b + bytes_of(size_b) && start_b < start_a + bytes_of(size_a);
  endfunction

  // Oldest uncommitted ROB id of a thread, used to keep every live id within half the ROB.
  function automatic bit rob_window_ok(int t);
    int         best_seq;
    logic [7:0] best_rob;
    int         first;
    best_seq = -1;
    best_rob = rob_next[t];
    if (lq[t].size() > 0) begin
      best_seq = lq[t][0].seq;
      best_rob = lq[t][0].rob;
    end
    first = first_uncommitted(t);
    if (first < sq[t].size() && (best_seq < 0 || sq[t][first].seq < best_seq))
      best_rob = sq[t][first].rob;
    return 8'(rob_next[t] - best_rob) < 8'd96;
  endfunction

  task automatic fail(string what);
    for (int t = 0; t < 2; t++) begin
      $display("thread %0d LQ head %0d", t, lq_head[t]);
      for (int i = 0; i < lq[t].size(); i++)
      $display(
          "  ld seq %0d idx %0d rob %0d state %0d pa %h flag %b hazard %b rep %b num %0d stb %0d",
          lq[t][i].seq,
          lq[t][i].idx,
          lq[t][i].rob,
          lq[t][i].state,
          lq[t][i].pa,
          lq[t][i].flag,
          lq[t][i].hazard,
          lq[t][i].reported,
          lq[t][i].num,
          lq[t][i].st_before
      );
      $display("thread %0d SQ head %0d", t, sq_head[t]);
      for (int i = 0; i < sq[t].size(); i++)
      $display(
          "  st seq %0d idx %0d rob %0d op %0d known %b pa %h cmt %b num %0d ldb %0d",
          sq[t][i].seq,
          sq[t][i].idx,
          sq[t][i].rob,
          sq[t][i].op,
          sq[t][i].known,
          sq[t][i].pa,
          sq[t][i].committed,
          sq[t][i].num,
          sq[t][i].ld_before
      );
    end
    $fatal(1, "tb_lsq %s: cycle %0d: %s", NAME, cyc, what);
  endtask

  // RESET OF THE MODEL
  task automatic model_reset();
    for (int t = 0; t < 2; t++) begin
      lq[t].delete();
      sq[t].delete();
      lq_head[t]     = 0;
      sq_head[t]     = 0;
      ld_num_next[t] = 0;
      st_num_next[t] = 0;
      s1[t].valid    = 1'b0;
      s2[t].valid    = 1'b0;
      exp_s3_v[t]    = 1'b0;
    end
    last_ordv      = 0;
    last_csb       = 0;
    csb_parked     = '{1'b0, 1'b0};
    csb_passed     = '{0, 0};
    err_next       = 1'b0;
    ntf_prev_valid = 4'b0000;
    ntf_prev_line  = '0;
    ntf_prev_mask  = '0;
    rsp_q.delete();
    late_q.delete();
    st_fl.delete();
    flush_q.delete();
  endtask

  task automatic drive_idle();
    disp_ld_valid       = 2'b00;
    disp_ld_thread      = 2'b00;
    disp_ld_rob         = '0;
    disp_ld_size        = '0;
    disp_ld_signed      = '0;
    disp_st_valid       = 1'b0;
    disp_st_thread      = 1'b0;
    disp_st_rob         = '0;
    disp_st_op          = '0;
    disp_st_amo_func    = '0;
    disp_st_size        = '0;
    disp_st_pos         = '0;
    st_iss_valid        = 1'b0;
    st_iss_thread       = 1'b0;
    st_iss_sq_idx       = '0;
    st_iss_base         = '0;
    st_iss_offset       = '0;
    st_iss_data         = '0;
    cmt_ld_valid        = 2'b00;
    cmt_ld_thread       = 2'b00;
    cmt_ld_lq_idx       = '0;
    cmt_st_valid        = 1'b0;
    cmt_st_thread       = 1'b0;
    cmt_st_sq_idx       = '0;
    flush_valid         = 1'b0;
    flush_thread        = 1'b0;
    flush_rob           = '0;
    pipe_rd_thread_s1   = '0;
    pipe_rd_idx_s1      = '0;
    pipe_addr_valid_s2  = 2'b00;
    pipe_addr_thread_s2 = '0;
    pipe_addr_lq_idx_s2 = '0;
    pipe_addr_pa_s2     = '0;
    pipe_addr_size_s2   = '0;
    ld_rsp_valid        = 2'b00;
    ld_rsp_thread       = '0;
    ld_rsp_lq_idx       = '0;
    ld_rsp_kind         = '0;
    late_valid          = 1'b0;
    late_kind           = 1'b0;
    late_thread         = 1'b0;
    late_lq_idx         = '0;
    late_sq_idx         = '0;
    st_tlb_hit_s2       = 1'b0;
    st_tlb_pa_s2        = '0;
    st_tlb_exc_s2       = 1'b0;
    st_tlb_exc_cause_s2 = '0;
    csb_cmt_ready       = 1'b0;
    csb_thread_busy     = 2'b00;
    ntf_valid           = 4'b0000;
    ntf_line            = '0;
    ntf_thread_mask     = '0;
  endtask

  // PHASES
  task automatic set_phase(int c);
    k_disp             = 60;
    k_thread1          = 50;
    k_fence            = 4;
    k_atomic           = 2;
    k_gap              = 1;
    k_ld_issue         = 70;
    k_st_issue         = 60;
    k_cmt[0]           = 60;
    k_cmt_past         = 60;
    k_cmt[1]           = 60;
    k_csb_ready        = 70;
    k_busy             = 10;
    k_flush            = 1;
    k_ntf              = 3;
    k_rsp_data         = 55;
    k_rsp_miss         = 20;
    k_rsp_exc          = 3;
    k_late_span        = 20;
    k_misuse           = 2;
    k_disp_thread_only = -1;
    if (c >= 1000 && c < 2000) begin
      // thread 1 fills up and stalls while thread 0 keeps dispatching
      k_cmt[1] = 0;
      k_flush  = 0;
      k_misuse = 0;
    end else if (c >= 2000 && c < 4000) begin
      // committed stores wait in the SQ while the ROB wraps past them
      k_csb_ready        = (c < 3500) ? 0 : 70;
      k_disp_thread_only = 0;
      k_fence            = 0;
      k_atomic           = 0;
      k_flush            = 0;
      k_misuse           = 0;
      k_gap              = 3;
      k_ntf              = 0;
    end else if (c >= 6000 && c < 7000) begin
      k_fence     = 25;
      k_csb_ready = 40;
      k_busy      = 30;
    end else if (c >= 9000 && c < 10000) begin
      k_ntf   = 20;
      k_flush = 3;
    end else if (c >= 11000 && c < 13000) begin
      // held hazards: notifications often meet loads between S2 and their answers
      k_ntf       = 12;
      k_rsp_data  = 35;
      k_rsp_miss  = 30;
      k_rsp_exc   = 12;
      k_late_span = (c < 12000) ? 4 : 40;
    end
  endtask

  // DRIVE
  task automatic drive_flush();
    fl_v = 1'b0;
    while (flush_q.size() > 0 && flush_q[0].due <= cyc) begin
      int t;
      int li;
      int si;
      t  = flush_q[0].thread;
      li = find_ld(t, flush_q[0].seq);
      si = find_st(t, flush_q[0].seq);
      if ((li >= 0) || (si >= 0 && !sq[t][si].committed)) begin
        fl_v   = 1'b1;
        fl_t   = t;
        fl_seq = flush_q[0].seq;
        void'(flush_q.pop_front());
        break;
      end
      void'(flush_q.pop_front());
    end
    if (!fl_v && chance(k_flush)) begin
      int t;
      int first;
      int pick;
      t     = rnd(2);
      first = first_uncommitted(t);
      pick  = rnd(lq[t].size() + sq[t].size() - first);
      if (pick < lq[t].size()) begin
        fl_v   = 1'b1;
        fl_t   = t;
        fl_seq = lq[t][pick].seq;
      end else if (first + pick - lq[t].size() < sq[t].size()) begin
        fl_v   = 1'b1;
        fl_t   = t;
        fl_seq = sq[t][first+pick-lq[t].size()].seq;
      end
    end
    if (fl_v) begin
      int li;
      li           = find_ld(fl_t, fl_seq);
      flush_valid  = 1'b1;
      flush_thread = fl_t[0];
      flush_rob    = (li >= 0) ? lq[fl_t][li].rob : sq[fl_t][find_st(fl_t, fl_seq)].rob;
    end
  endtask

  // Slots of one thread take ROB ids in program order (store position given by pos).
  task automatic drive_dispatch();
    logic [7:0] rob_run[2];
    int         order  [3];
    rob_run[0] = rob_next[0];
    rob_run[1] = rob_next[1];
    disp_ld_valid[0] = chance(k_disp);
    disp_ld_valid[1] = chance(k_disp);
    disp_st_valid    = chance(k_disp);
    disp_ld_thread[0] = (k_disp_thread_only >= 0) ? k_disp_thread_only[0] : chance(k_thread1);
    disp_ld_thread[1] = (k_disp_thread_only >= 0) ? k_disp_thread_only[0] : chance(k_thread1);
    disp_st_thread    = (k_disp_thread_only >= 0) ? k_disp_thread_only[0] : chance(k_thread1);
    if (k_disp_thread_only == 0 && cyc >= 2000 && cyc < 4000)
      disp_st_valid = (cyc < 2100) && chance(50);
    disp_st_pos = rnd(3);
    for (int s = 0; s < 2; s++) begin
      disp_ld_size[2*s+:2] = rnd(4);
      disp_ld_signed[s]    = rnd(2);
      if (!rob_window_ok(disp_ld_thread[s])) disp_ld_valid[s] = 1'b0;
    end
    if (!rob_window_ok(disp_st_thread)) disp_st_valid = 1'b0;
    disp_st_size     = rnd(4);
    disp_st_amo_func = rnd(9);
    if (chance(k_fence)) disp_st_op = LW_SOP_FENCE;
    else if (chance(k_atomic)) disp_st_op = 3'(LW_SOP_LR + rnd(3));
    else disp_st_op = LW_SOP_STORE;

    // program order of the three slots, slot 2 is the store
    case (disp_st_pos)
      LW_SPOS_FIRST:  order = '{2, 0, 1};
      LW_SPOS_MIDDLE: order = '{0, 2, 1};
      default:        order = '{0, 1, 2};
    endcase
    for (int k = 0; k < 3; k++) begin
      int s;
      int t;
      s = order[k];
      if (s == 2) begin
        if (!disp_st_valid) continue;
        t = disp_st_thread;
        rob_run[t] = rob_run[t] + 8'(rnd(k_gap + 1));
        disp_st_rob = rob_run[t];
        rob_run[t] = rob_run[t] + 1;
      end else begin
        if (!disp_ld_valid[s]) continue;
        t = disp_ld_thread[s];
        rob_run[t] = rob_run[t] + 8'(rnd(k_gap + 1));
        disp_ld_rob[s*8+:8] = rob_run[t];
        rob_run[t] = rob_run[t] + 1;
      end
    end
  endtask

  task automatic drive_load_pipes();
    // S2 from the S1 of the cycle before, dropped if flushed meanwhile
    for (int p = 0; p < 2; p++) begin
      s2[p] = s1[p];
      s1[p].valid = 1'b0;
      s1_bad[p] = 1'b0;
      if (s2[p].valid && find_ld(s2[p].thread, s2[p].seq) < 0) s2[p].valid = 1'b0;
      if (s2[p].valid && !s2[p].fault) begin
        pipe_addr_valid_s2[p]                     = 1'b1;
        pipe_addr_thread_s2[p]                    = s2[p].thread[0];
        pipe_addr_lq_idx_s2[p*LQ_IDX_W+:LQ_IDX_W] = s2[p].idx[LQ_IDX_W-1:0];
        pipe_addr_pa_s2[p*PA_W+:PA_W]             = s2[p].pa;
        pipe_addr_size_s2[2*p+:2]                 = s2[p].size;
      end else begin
        pipe_addr_pa_s2[p*PA_W+:PA_W] = {line_base[rnd(3)], 6'(rnd(64))};
      end
    end

    // new loads into S1
    for (int p = 0; p < 2; p++) begin
      int t;
      int cand[$];
      t = rnd(2);
      pipe_rd_thread_s1[p] = t[0];
      pipe_rd_idx_s1[p*LQ_IDX_W+:LQ_IDX_W] = rnd(LQ_ENTRIES);
      if (!chance(k_ld_issue)) continue;
      for (int i = 0; i < lq[t].size(); i++)
      if (lq[t][i].state == LD_IDLE && !lq[t][i].busy) cand.push_back(i);
      if (cand.size() == 0) begin
        if (lq[t].size() < LQ_ENTRIES && chance(20)) begin
          int idx;
          idx = (lq_head[t] + lq[t].size()) % LQ_ENTRIES;
          pipe_rd_idx_s1[p*LQ_IDX_W+:LQ_IDX_W] = idx[LQ_IDX_W-1:0];
          s1_bad[p] = 1'b1;
        end
        continue;
      end
      begin
        int i;
        i                                    = cand[rnd(cand.size())];
        lq[t][i].busy                        = 1'b1;
        s1[p].valid                          = 1'b1;
        s1[p].thread                         = t;
        s1[p].seq                            = lq[t][i].seq;
        s1[p].idx                            = lq[t][i].idx;
        s1[p].size                           = lq[t][i].size;
        s1[p].pa                             = gen_pa(lq[t][i].size, 1'b0);
        s1[p].fault                          = chance(4);
        pipe_rd_idx_s1[p*LQ_IDX_W+:LQ_IDX_W] = lq[t][i].idx[LQ_IDX_W-1:0];
      end
    end

    // responses due this cycle, none for flushed loads
    for (int q = 0; q < rsp_q.size(); q++) begin
      if (rsp_q[q].due == cyc) begin
        int p;
        int i;
        p = rsp_q[q].pipe;
        i = find_ld(rsp_q[q].thread, rsp_q[q].seq);
        if (i >= 0) begin
          ld_rsp_valid[p]                     = 1'b1;
          ld_rsp_thread[p]                    = rsp_q[q].thread[0];
          ld_rsp_lq_idx[p*LQ_IDX_W+:LQ_IDX_W] = lq[rsp_q[q].thread][i].idx[LQ_IDX_W-1:0];
          ld_rsp_kind[2*p+:2]                 = rsp_q[q].kind[1:0];
        end
      end
    end

    // late port, one answer a cycle
    while (late_q.size() > 0) begin
      int pick;
      int i;
      pick = -1;
      for (int q = 0; q < late_q.size(); q++) begin
        if (late_q[q].due <= cyc) begin
          pick = q;
          break;
        end
      end
      if (pick < 0) break;
      i = find_ld(late_q[pick].thread, late_q[pick].seq);
      if (i < 0) begin
        late_q.delete(pick);
        continue;
      end
      late_valid  = 1'b1;
      late_kind   = LW_LATE_LOAD;
      late_thread = late_q[pick].thread[0];
      late_lq_idx = lq[late_q[pick].thread][i].idx[LQ_IDX_W-1:0];
      break;
    end
    if (!late_valid && chance(10)) begin
      int t;
      int k;
      t = rnd(2);
      k = first_uncommitted(t);
      if (k >= 0 && k < sq[t].size() && sq[t][k].op != LW_SOP_STORE && sq[t][k].op != LW_SOP_FENCE &&
          sq[t][k].answered && !sq[t][k].exc && !sq[t][k].busy && !sq[t][k].result) begin
        late_valid  = 1'b1;
        late_kind   = LW_LATE_ATOMIC;
        late_thread = t[0];
        late_lq_idx = rnd(LQ_ENTRIES);
        late_sq_idx = sq[t][k].idx[SQ_IDX_W-1:0];
      end
    end
  endtask

  task automatic drive_store_issue();
    st_iss_rec = -1;
    st_iss_bad = 1'b0;
    st_iss_data = rnd64();
    st_iss_base = rnd64();
    st_iss_offset = rnd(4096);
    st_iss_thread = rnd(2);
    st_iss_sq_idx = rnd(SQ_ENTRIES);
    if (chance(k_misuse)) begin
      int t;
      int idx;
      t   = rnd(2);
      idx = rnd(SQ_ENTRIES);
      if (find_st_idx(t, idx) < 0) begin
        st_iss_valid  = 1'b1;
        st_iss_thread = t[0];
        st_iss_sq_idx = idx[SQ_IDX_W-1:0];
        st_iss_bad    = 1'b1;
      end
      return;
    end
    if (!chance(k_st_issue)) return;
    begin
      int            t;
      int            cand       [$];
      int            first;
      int            i;
      st_fl_t        rec;
      logic   [63:0] va;
      logic   [63:0] offset_ext;
      t     = rnd(2);
      first = first_uncommitted(t);
      for (int k = first; k < sq[t].size(); k++) begin
        if (sq[t][k].busy || sq[t][k].exc) continue;
        if (sq[t][k].op == LW_SOP_STORE && !sq[t][k].known) cand.push_back(k);
        if ((sq[t][k].op == LW_SOP_LR || sq[t][k].op == LW_SOP_SC || sq[t][k].op == LW_SOP_AMO) &&
            !sq[t][k].answered && k == first && (lq[t].size() == 0 || lq[t][0].seq > sq[t][k].seq))
          cand.push_back(k);
      end
      if (cand.size() == 0) return;
      i             = cand[rnd(cand.size())];
      sq[t][i].busy = 1'b1;
      rec.thread    = t;
      rec.seq       = sq[t][i].seq;
      rec.idx       = sq[t][i].idx;
      rec.rob       = sq[t][i].rob;
      rec.s2_cyc    = cyc + 1;
      rec.chk_cyc   = -1;
      rec.rsp_cyc   = cyc + 3;
      rec.pa        = gen_pa(sq[t][i].size, 1'b1);
      rec.data      = st_iss_data;
      rec.killed    = 1'b0;
      rec.tlb_hit   = chance(88);
      rec.tlb_exc   = chance(5);
      rec.tlb_cause = chance(50) ? LW_EXC_PAGE : LW_EXC_ACCESS;
      if (sq[t][i].op != LW_SOP_STORE && (int'(rec.pa[5:0]) % bytes_of(sq[t][i].size)) != 0) begin
        rec.kind  = LW_SRSP_EXC;
        rec.cause = LW_EXC_MISALIGN;
      end else if (sq[t][i].op == LW_SOP_STORE && int'(rec.pa[5:0]) + bytes_of(sq[t][i].size) > 64) begin
        rec.kind  = LW_SRSP_EXC;
        rec.cause = LW_EXC_MISALIGN;
      end else if (rec.tlb_exc) begin
        rec.kind  = LW_SRSP_EXC;
        rec.cause = rec.tlb_cause;
      end else if (!rec.tlb_hit) begin
        rec.kind  = LW_SRSP_REPLAY;
        rec.cause = LW_RPL_TLB_MISS;
      end else begin
        rec.kind  = LW_SRSP_DONE;
        rec.cause = 0;
      end
      va            = (rnd64() << 12) | {52'd0, rec.pa[11:0]};
      offset_ext    = {{52{st_iss_offset[11]}}, st_iss_offset};
      st_iss_base   = va - offset_ext;
      st_iss_va     = va;
      st_iss_valid  = 1'b1;
      st_iss_thread = t[0];
      st_iss_sq_idx = sq[t][i].idx[SQ_IDX_W-1:0];
      st_fl.push_back(rec);
      st_iss_rec = st_fl.size() - 1;
    end
  endtask

  task automatic drive_store_tlb();
    st_tlb_hit_s2       = rnd(2);
    st_tlb_exc_s2       = chance(10);
    st_tlb_exc_cause_s2 = rnd(3);
    st_tlb_pa_s2        = {line_base[rnd(3)], 6'(rnd(64))};
    for (int q = 0; q < st_fl.size(); q++) begin
      if (st_fl[q].s2_cyc == cyc && !st_fl[q].killed) begin
        st_tlb_hit_s2       = st_fl[q].tlb_hit;
        st_tlb_exc_s2       = st_fl[q].tlb_exc;
        st_tlb_exc_cause_s2 = st_fl[q].tlb_cause;
        st_tlb_pa_s2        = st_fl[q].pa;
      end
    end
  endtask

  // Commit walks each thread in program order. A flagged load or a FENCE, LR, SC or AMO
  // that may be refused is sometimes followed by younger operations of its thread in the
  // same cycle, which the block must then refuse with it.
  task automatic drive_commit();
    int ld_slots;
    bit st_used;
    int first_thread;
    ld_slots     = 0;
    st_used      = 1'b0;
    first_thread = rnd(2);
    if (chance(k_misuse)) begin
      int t;
      t = rnd(2);
      if (lq[t].size() > 1 && !lq[t][1].flag) begin
        cmt_ld_valid[0]            = 1'b1;
        cmt_ld_thread[0]           = t[0];
        cmt_ld_lq_idx[0+:LQ_IDX_W] = lq[t][1].idx[LQ_IDX_W-1:0];
        return;
      end
    end
    for (int k = 0; k < 2; k++) begin
      int t;
      int li;
      int si;
      t  = first_thread ^ k;
      li = 0;
      si = first_uncommitted(t);
      if (!chance(k_cmt[t])) continue;
      forever begin
        bit take_load;
        if (li >= lq[t].size() && si >= sq[t].size()) break;
        take_load = li < lq[t].size() && (si >= sq[t].size() || lq[t][li].seq < sq[t][si].seq);
        if (take_load) begin
          if (ld_slots == 2) break;
          if (lq[t][li].exc) begin
            if (find_ld(t, lq[t][li].seq) >= 0 && flush_q.size() < 4)
              flush_q.push_back('{thread: t, seq: lq[t][li].seq, due: cyc + 1});
            break;
          end
          if (lq[t][li].flag) begin
            if (chance(30)) begin
              cmt_ld_valid[ld_slots]                     = 1'b1;
              cmt_ld_thread[ld_slots]                    = t[0];
              cmt_ld_lq_idx[ld_slots*LQ_IDX_W+:LQ_IDX_W] = lq[t][li].idx[LQ_IDX_W-1:0];
              ld_slots++;
              li++;
              if (chance(k_cmt_past)) continue;
            end
            break;
          end
          if (lq[t][li].state != LD_DONE) break;
          cmt_ld_valid[ld_slots]                     = 1'b1;
          cmt_ld_thread[ld_slots]                    = t[0];
          cmt_ld_lq_idx[ld_slots*LQ_IDX_W+:LQ_IDX_W] = lq[t][li].idx[LQ_IDX_W-1:0];
          ld_slots++;
          li++;
        end else begin
          if (st_used) break;
          if (sq[t][si].exc && (sq[t][si].op == LW_SOP_STORE || chance(50))) begin
            if (flush_q.size() < 4)
              flush_q.push_back('{thread: t, seq: sq[t][si].seq, due: cyc + 1});
            break;
          end
          if (sq[t][si].op == LW_SOP_STORE && !sq[t][si].known) break;
          if (sq[t][si].op != LW_SOP_STORE && sq[t][si].op != LW_SOP_FENCE && !sq[t][si].result)
            break;
          cmt_st_valid  = 1'b1;
          cmt_st_thread = t[0];
          cmt_st_sq_idx = sq[t][si].idx[SQ_IDX_W-1:0];
          st_used       = 1'b1;
          si++;
          if (sq[t][si-1].op != LW_SOP_STORE && !chance(k_cmt_past)) break;
        end
      end
    end
  endtask

  task automatic drive_misc();
    csb_cmt_ready = chance(k_csb_ready);
    if (chance(20)) csb_thread_busy = {chance(k_busy), chance(k_busy)};
    for (int n = 0; n < 4; n++) begin
      if (chance(k_ntf)) begin
        ntf_valid[n]               = 1'b1;
        ntf_line[n*LINE_W+:LINE_W] = line_base[rnd(3)];
        ntf_thread_mask[2*n+:2]    = 2'(1 + rnd(3));
      end else begin
        ntf_line[n*LINE_W+:LINE_W] = line_base[rnd(3)];
        ntf_thread_mask[2*n+:2]    = rnd(4);
      end
    end
  endtask

  // CHECK
  logic [1:0] exp_ld_ready;
  logic       exp_st_ready;
  logic [1:0] exp_cmt_ld_ready;
  logic       exp_cmt_st_ready;
  int         alloc_rank       [3];

  task automatic check_dispatch();
    int order[3];
    logic refused[2];
    int loads_taken[2];
    logic ok[3];
    logic [1:0] stall;
    refused[0]     = 1'b0;
    refused[1]     = 1'b0;
    loads_taken[0] = 0;
    loads_taken[1] = 0;
    case (disp_st_pos)
      LW_SPOS_FIRST:  order = '{2, 0, 1};
      LW_SPOS_MIDDLE: order = '{0, 2, 1};
      default:        order = '{0, 1, 2};
    endcase
    ok[0] = 1'b0;
    ok[1] = 1'b0;
    ok[2] = 1'b0;
    stall = 2'b00;
    for (int k = 0; k < 3; k++) begin
      int s;
      int t;
      bit room;
      s = order[k];
      if (s == 2 && !disp_st_valid) continue;
      if (s < 2 && !disp_ld_valid[s]) continue;
      t = (s == 2) ? disp_st_thread : disp_ld_thread[s];
      if (s == 2) room = sq[t].size() < SQ_ENTRIES;
      else room = lq[t].size() + loads_taken[t] < LQ_ENTRIES;
      if (fl_v && fl_t == t) room = 1'b0;
      ok[s] = room && !refused[t];
      if (room && refused[t]) n_rule_refusal++;
      if (!ok[s]) begin
        refused[t] = 1'b1;
        stall[t]   = 1'b1;
      end else if (s < 2) begin
        alloc_rank[s] = loads_taken[t];
        loads_taken[t]++;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (disp_ld_valid[s] && disp_ld_ready[s] !== ok[s])
        fail($sformatf("disp_ld_ready[%0d] is %b, expected %b", s, disp_ld_ready[s], ok[s]));
      if (disp_ld_valid[s] && ok[s]) begin
        int t;
        int idx;
        t   = disp_ld_thread[s];
        idx = (lq_head[t] + lq[t].size() + alloc_rank[s]) % LQ_ENTRIES;
        if (disp_ld_lq_idx[s*LQ_IDX_W+:LQ_IDX_W] !== idx[LQ_IDX_W-1:0])
          fail($sformatf(
               "disp_ld_lq_idx[%0d] is %0d, expected %0d",
               s,
               disp_ld_lq_idx[s*LQ_IDX_W+:LQ_IDX_W],
               idx
               ));
      end
    end
    if (disp_st_valid && disp_st_ready !== ok[2])
      fail($sformatf("disp_st_ready is %b, expected %b", disp_st_ready, ok[2]));
    if (disp_st_valid && ok[2]) begin
      int idx;
      idx = (sq_head[disp_st_thread] + sq[disp_st_thread].size()) % SQ_ENTRIES;
      if (disp_st_sq_idx !== idx[SQ_IDX_W-1:0])
        fail($sformatf("disp_st_sq_idx is %0d, expected %0d", disp_st_sq_idx, idx));
    end
    if (disp_stall !== stall) fail($sformatf("disp_stall is %b, expected %b", disp_stall, stall));
    if (stall[1] && !stall[0] && ((disp_ld_valid[0] && !disp_ld_thread[0] && ok[0]) ||
                                  (disp_ld_valid[1] && !disp_ld_thread[1] && ok[1])))
      n_isolation++;
    exp_ld_ready = {ok[1], ok[0]};
    exp_st_ready = ok[2];
  endtask

  task automatic check_outputs();
    // pipe S1 reads
    for (int p = 0; p < 2; p++) begin
      if (s1[p].valid) begin
        int i;
        i = find_ld(s1[p].thread, s1[p].seq);
        if (pipe_rd_valid_s1[p] !== 1'b1 || pipe_rd_rob_s1[p*8+:8] !== lq[s1[p].thread][i].rob ||
            pipe_rd_size_s1[2*p+:2] !== lq[s1[p].thread][i].size || pipe_rd_signed_s1[p] !== lq[s1[p].thread][i].sgn)
          fail($sformatf("pipe %0d S1 read of entry %0d is wrong", p, s1[p].idx));
      end
      if (s1_bad[p] && pipe_rd_valid_s1[p] !== 1'b0)
        fail($sformatf("pipe %0d S1 read of a free entry is valid", p));
    end

    // forwarding results of the loads in S2 last cycle
    for (int p = 0; p < 2; p++) begin
      logic hit;
      logic part;
      logic rep;
      hit  = exp_s3_v[p] && exp_hit[p];
      part = exp_s3_v[p] && exp_part[p];
      rep  = exp_s3_v[p] && exp_rep[p];
      if (pipe_fwd_hit_s3[p] !== hit || pipe_fwd_partial_s3[p] !== part || pipe_order_replay_s3[p] !== rep)
        fail($sformatf(
             "pipe %0d S3: hit %b partial %b order %b, expected %b %b %b",
             p,
             pipe_fwd_hit_s3[p],
             pipe_fwd_partial_s3[p],
             pipe_order_replay_s3[p],
             hit,
             part,
             rep
             ));
      if (hit && !part) begin
        for (int b = 0; b < exp_bytes[p]; b++) begin
          if (pipe_fwd_data_s3[64*p+8*b+:8] !== exp_data[p][8*b+:8])
            fail($sformatf(
                 "pipe %0d S3 data byte %0d is %h, expected %h",
                 p,
                 b,
                 pipe_fwd_data_s3[64*p+8*b+:8],
                 exp_data[p][8*b+:8]
                 ));
        end
      end
    end

    // store pipe
    if (st_iss_ready !== 1'b1) fail("st_iss_ready low out of reset");
    if (st_iss_rec >= 0) begin
      int t;
      t = st_fl[st_iss_rec].thread;
      if (st_tlb_req_s1 !== 1'b1) fail("st_tlb_req_s1 low for an issued store or atomic");
      if (st_tlb_write_s1 !== (sq[t][find_st(t, st_fl[st_iss_rec].seq)].op != LW_SOP_LR))
        fail("st_tlb_write_s1 wrong for an issued store or atomic, only an LR asks for read permission");
      if (st_tlb_req_s1 && st_tlb_thread_s1 !== st_iss_thread)
        fail($sformatf("st_tlb_thread_s1 is %0d, expected %0d", st_tlb_thread_s1, st_iss_thread));
    end else if (st_tlb_req_s1 !== 1'b0) fail("st_tlb_req_s1 without a store");
    begin
      int hand;
      hand = -1;
      for (int q = 0; q < st_fl.size(); q++) begin
        int si;
        if (st_fl[q].rsp_cyc != cyc + 1 || st_fl[q].killed || st_fl[q].kind != LW_SRSP_DONE) continue;
        si = find_st(st_fl[q].thread, st_fl[q].seq);
        if (si >= 0 && sq[st_fl[q].thread][si].op != LW_SOP_STORE) hand = q;
      end
      if (amo_valid !== (hand >= 0)) fail($sformatf("amo_valid is %b, expected %b", amo_valid, hand >= 0));
      if (hand >= 0 && (amo_thread !== st_fl[hand].thread[0] || amo_sq_idx !== st_fl[hand].idx[SQ_IDX_W-1:0] ||
                        amo_pa !== st_fl[hand].pa || amo_data !== st_fl[hand].data))
        fail("atomic hand-off fields wrong");
    end
    begin
      int due;
      due = -1;
      for (int q = 0; q < st_fl.size(); q++)
      if (st_fl[q].rsp_cyc == cyc && !st_fl[q].killed) due = q;
      if (due < 0 && st_rsp_valid !== 1'b0) fail("unexpected store response");
      if (due >= 0) begin
        if (st_rsp_valid !== 1'b1 || st_rsp_thread !== st_fl[due].thread[0] || st_rsp_rob !== st_fl[due].rob ||
            st_rsp_sq_idx !== st_fl[due].idx[SQ_IDX_W-1:0] || st_rsp_kind !== st_fl[due].kind[1:0] ||
            (st_fl[due].kind != LW_SRSP_DONE && st_rsp_cause !== st_fl[due].cause[2:0]))
          fail($sformatf(
               "store response: valid %b kind %0d cause %0d rob %0d, expected kind %0d cause %0d rob %0d",
               st_rsp_valid,
               st_rsp_kind,
               st_rsp_cause,
               st_rsp_rob,
               st_fl[due].kind,
               st_fl[due].cause,
               st_fl[due].rob
               ));
      end
    end

    // commit ready
    // Each slot first qualifies on its own. A slot is then accepted when every older slot
    // of its thread in this cycle qualifies, with the order taken from the model's program
    // sequence numbers.
    begin
      logic   [1:0] ld_open;
      logic         st_open;
      longint       ld_seq     [2];
      longint       st_seq;
      bit     [1:0] ld_known;
      bit           st_known;
      bit           barrier;
      for (int s = 0; s < 2; s++) begin
        int t;
        int i;
        t           = cmt_ld_thread[s];
        i           = find_ld_idx(t, cmt_ld_lq_idx[s*LQ_IDX_W+:LQ_IDX_W]);
        ld_open[s]  = !(i >= 0 && lq[t][i].flag);
        ld_known[s] = cmt_ld_valid[s] && i >= 0;
        ld_seq[s]   = (i >= 0) ? lq[t][i].seq : 0;
      end
      begin
        int t;
        int i;
        t        = cmt_st_thread;
        i        = find_st_idx(t, cmt_st_sq_idx);
        barrier  = i >= 0 && sq[t][i].op != LW_SOP_STORE;
        st_open  = !barrier || (!has_committed(t) && !csb_thread_busy[t] &&
                                (sq[t][i].op == LW_SOP_FENCE || sq[t][i].result));
        st_known = cmt_st_valid && i >= 0;
        st_seq   = (i >= 0) ? sq[t][i].seq : 0;
        if (cmt_st_valid && barrier && sq[t][i].op == LW_SOP_FENCE) begin
          if (st_open) n_fence_taken++;
          else n_fence_refused++;
        end
      end
      for (int s = 0; s < 2; s++) begin
        logic exp;
        bit   same_st;
        exp = ld_open[s];
        if (s == 1 && cmt_ld_valid[0] && cmt_ld_thread[0] == cmt_ld_thread[1])
          exp = exp && ld_open[0];
        same_st = ld_known[s] && st_known && cmt_ld_thread[s] == cmt_st_thread;
        if (same_st && st_seq < ld_seq[s]) begin
          exp = exp && st_open;
          if (cmt_ld_valid[s]) n_cmt_st_older++;
          if (cmt_ld_valid[s] && ld_open[s] && !st_open) n_cmt_ld_held++;
        end
        exp_cmt_ld_ready[s] = exp;
        if (cmt_ld_valid[s] && cmt_ld_ready[s] !== exp)
          fail($sformatf("cmt_ld_ready[%0d] is %b, expected %b", s, cmt_ld_ready[s], exp));
      end
      exp_cmt_st_ready = st_open;
      for (int s = 0; s < 2; s++) begin
        if (ld_known[s] && st_known && cmt_ld_thread[s] == cmt_st_thread && ld_seq[s] < st_seq) begin
          exp_cmt_st_ready = exp_cmt_st_ready && ld_open[s];
          if (st_open && !ld_open[s]) n_cmt_st_held++;
        end
      end
      if (cmt_st_valid && cmt_st_ready !== exp_cmt_st_ready)
        fail($sformatf("cmt_st_ready is %b, expected %b", cmt_st_ready, exp_cmt_st_ready));
    end

    // drain state and occupancy
    for (int t = 0; t < 2; t++) begin
      logic drained;
      drained = !has_committed(t) && !csb_thread_busy[t];
      if (st_drained[t] !== drained)
        fail($sformatf("st_drained[%0d] is %b, expected %b", t, st_drained[t], drained));
      if (lq_occ[t*(LQ_IDX_W+1)+:LQ_IDX_W+1] !== (LQ_IDX_W + 1)'(lq[t].size()))
        fail($sformatf(
             "lq_occ[%0d] is %0d, expected %0d", t, lq_occ[t*(LQ_IDX_W+1)+:LQ_IDX_W+1], lq[t].size()
             ));
      if (sq_occ[t*(SQ_IDX_W+1)+:SQ_IDX_W+1] !== (SQ_IDX_W + 1)'(sq[t].size()))
        fail($sformatf(
             "sq_occ[%0d] is %0d, expected %0d", t, sq_occ[t*(SQ_IDX_W+1)+:SQ_IDX_W+1], sq[t].size()
             ));
    end

    // committed stores to the CSB
    begin
      logic cand[2];
      int   sel;
      for (int t = 0; t < 2; t++) cand[t] = sq[t].size() > 0 && sq[t][0].committed;
      // The thread not taken last goes first unless it is parked and the other is not. A
      // parked head passed over 7 times in a row is offered next.
      if (cand[0] && cand[1]) begin
        sel = 1 - last_csb;
        if (csb_parked[sel] && !csb_parked[1-sel]) sel = 1 - sel;
        for (int t = 0; t < 2; t++) if (csb_parked[t] && csb_passed[t] == 7) sel = t;
      end else sel = cand[1] ? 1 : 0;
      if (csb_cmt_valid !== (cand[0] || cand[1]))
        fail($sformatf("csb_cmt_valid is %b", csb_cmt_valid));
      if (cand[0] || cand[1]) begin
        if (csb_cmt_thread !== sel[0] || csb_cmt_pa !== sq[sel][0].pa || csb_cmt_size !== sq[sel][0].size ||
            csb_cmt_data !== sq[sel][0].data)
          fail($sformatf(
               "CSB hand-off: thread %0d pa %h data %h, expected thread %0d pa %h data %h",
               csb_cmt_thread,
               csb_cmt_pa,
               csb_cmt_data,
               sel,
               sq[sel][0].pa,
               sq[sel][0].data
               ));
      end
    end

    // order violations
    begin
      int pend[2];
      int sel;
      for (int t = 0; t < 2; t++) begin
        pend[t] = -1;
        for (int i = 0; i < lq[t].size(); i++) begin
          if (lq[t][i].flag && !lq[t][i].reported) begin
            pend[t] = i;
            break;
          end
        end
      end
      sel = (pend[1] >= 0 && (pend[0] < 0 || last_ordv == 0)) ? 1 : 0;
      if (ordv_valid !== (pend[0] >= 0 || pend[1] >= 0))
        fail($sformatf("ordv_valid is %b", ordv_valid));
      if (pend[sel] >= 0 && (ordv_thread !== sel[0] || ordv_rob !== lq[sel][pend[sel]].rob))
        fail($sformatf(
             "ordv thread %0d rob %0d, expected thread %0d rob %0d",
             ordv_thread,
             ordv_rob,
             sel,
             lq[sel][pend[sel]].rob
             ));
    end

    if (err_core_if !== err_next)
      fail($sformatf("err_core_if is %b, expected %b", err_core_if, err_next));
  endtask

  // MODEL STEP
  function automatic bit in_s2_now(int t, int seq, output logic [43:0] pa);
    for (int p = 0; p < 2; p++) begin
      if (s2[p].valid && !s2[p].fault && s2[p].thread == t && s2[p].seq == seq) begin
        pa = s2[p].pa;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic step();
    logic flag_new[2][$];
    logic in_s2[2][$];
    logic [43:0] eff_pa[2][$];

    // order violation report
    if (ordv_valid) begin
      int t;
      t = ordv_thread;
      for (int i = 0; i < lq[t].size(); i++) begin
        if (lq[t][i].flag && !lq[t][i].reported) begin
          lq[t][i].reported = 1'b1;
          if (flush_q.size() < 4)
            flush_q.push_back('{thread: t, seq: lq[t][i].seq, due: cyc + 1 + rnd(3)});
          break;
        end
      end
      last_ordv = t;
      n_ordv++;
    end

    // effective state of every load at the start of the cycle
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < lq[t].size(); i++) begin
        logic [43:0] pa;
        logic        now;
        now = in_s2_now(t, lq[t][i].seq, pa);
        flag_new[t].push_back(1'b0);
        in_s2[t].push_back(now);
        eff_pa[t].push_back(now ? pa : lq[t][i].pa);
      end
    end

    // expected S3 of loads in S2 now
    for (int p = 0; p < 2; p++) begin
      exp_s3_v[p]  = s2[p].valid && !s2[p].fault;
      exp_hit[p]   = 1'b0;
      exp_part[p]  = 1'b0;
      exp_rep[p]   = 1'b0;
      exp_data[p]  = '0;
      exp_bytes[p] = bytes_of(s2[p].size);
      if (exp_s3_v[p]) begin
        int t;
        int li;
        int best;
        int found;
        t     = s2[p].thread;
        li    = find_ld(t, s2[p].seq);
        best  = -1;
        found = 0;
        for (int k = 0; k < sq[t].size(); k++) begin
          if (sq[t][k].num >= lq[t][li].st_before) continue;
          if (sq[t][k].op != LW_SOP_STORE && !sq[t][k].committed && !sq[t][k].result) exp_rep[p] = 1'b1;
          if (sq[t][k].op == LW_SOP_STORE && sq[t][k].known && overlap(
                  s2[p].pa, s2[p].size, sq[t][k].pa, sq[t][k].size
              )) begin
            found++;
            if (best < 0 || sq[t][k].num > sq[t][best].num) best = k;
          end
        end
        if (exp_rep[p]) n_order_replay++;
        if (best < 0) n_fwd_none++;
        else begin
          int ld_start;
          int st_start;
          ld_start = s2[p].pa[5:0];
          st_start = sq[t][best].pa[5:0];
          exp_hit[p] = 1'b1;
          exp_part[p] = !(st_start <= ld_start &&
                          ld_start + bytes_of(s2[p].size) <= st_start + bytes_of(sq[t][best].size));
          if (!exp_part[p]) begin
            for (int b = 0; b < exp_bytes[p]; b++)
            exp_data[p][8*b+:8] = sq[t][best].data[8*(ld_start-st_start+b)+:8];
            n_fwd_full++;
            if (sq[t][best].committed && rob_at_or_after(sq[t][best].rob, lq[t][li].rob))
              n_wrap_fwd++;
          end else n_fwd_partial++;
          if (found > 1) n_fwd_youngest++;
        end
      end
    end

    // store S2: write, and the younger-load search in the next cycle
    // The search sees loads whose address is recorded. A load in S2 in the search cycle
    // already sees the store in the SQ.
    for (int q = 0; q < st_fl.size(); q++) begin
      if (st_fl[q].chk_cyc == cyc) begin
        int t;
        int si;
        t  = st_fl[q].thread;
        si = find_st(t, st_fl[q].seq);
        for (int i = 0; i < lq[t].size(); i++) begin
          if (lq[t][i].num < sq[t][si].ld_before) continue;
          if (lq[t][i].state == LD_IDLE || lq[t][i].state == LD_FAULT || in_s2[t][i]) continue;
          if (!overlap(lq[t][i].pa, lq[t][i].size, st_fl[q].pa, sq[t][si].size)) continue;
          flag_new[t][i] = 1'b1;
          if (lq[t][i].addr_cyc == cyc - 1) n_viol_s2++;
          else n_viol_entry++;
          break;
        end
      end
      if (st_fl[q].s2_cyc == cyc && !st_fl[q].killed) begin
        int t;
        t = st_fl[q].thread;
        if (fl_v && fl_t == t && st_fl[q].seq >= fl_seq) begin
          st_fl[q].killed = 1'b1;
          continue;
        end
        // An atomic holds its younger loads with order replays, so only a store searches.
        if (st_fl[q].kind == LW_SRSP_DONE && sq[t][find_st(t, st_fl[q].seq)].op == LW_SOP_STORE) st_fl[q].chk_cyc = cyc + 1;
      end
    end

    // notifications of this cycle and the cycle before
    // A performed load is flagged at once. A load without its value only takes a hazard,
    // which its answer below turns into a flag or drops. A load waiting for its late
    // answer takes the hazard from the drain and atomic sources only.
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < lq[t].size(); i++) begin
        bit older_unperf;
        bit hit_now;
        bit hit_prev;
        bit hit_src[4];
        bit waiting;
        if ((lq[t][i].state == LD_IDLE || lq[t][i].state == LD_FAULT) && !in_s2[t][i]) continue;
        older_unperf = 1'b0;
        for (int j = 0; j < i; j++)
        if ((lq[t][j].state != LD_DONE && lq[t][j].state != LD_FAULT) || in_s2[t][j]) older_unperf = 1'b1;
        if (!older_unperf) continue;
        hit_now  = 1'b0;
        hit_prev = 1'b0;
        for (int n = 0; n < 4; n++) begin
          bit now;
          bit prev;
          now        = ntf_valid[n] && ntf_thread_mask[2*n+t] && ntf_line[n*LINE_W+:LINE_W] == eff_pa[t][i][43:6];
          prev       = ntf_prev_valid[n] && ntf_prev_mask[2*n+t] &&
                       ntf_prev_line[n*LINE_W+:LINE_W] == eff_pa[t][i][43:6];
          hit_src[n] = now || prev;
          hit_now    = hit_now || now;
          hit_prev   = hit_prev || prev;
        end
        if (!hit_now && !hit_prev) continue;
        waiting = lq[t][i].state == LD_WAIT && !in_s2[t][i];
        if (lq[t][i].state == LD_DONE && !in_s2[t][i]) begin
          if (!lq[t][i].flag && !flag_new[t][i]) begin
            n_ntf_flag++;
            if (!hit_now) n_ntf_second++;
          end
          flag_new[t][i] = 1'b1;
        end else if (waiting) begin
          bit quiet;
          quiet = !lq[t][i].flag && !flag_new[t][i] && !lq[t][i].hazard;
          for (int n = 0; n < 2; n++)
          if (quiet && hit_src[n] && !hit_src[LW_NTF_DRAIN] && !hit_src[LW_NTF_ATOMIC]) n_wait_ignore[n]++;
          for (int n = 0; n < 2; n++) if (quiet && hit_src[LW_NTF_DRAIN+n]) n_wait_take[n]++;
          if (hit_src[LW_NTF_DRAIN] || hit_src[LW_NTF_ATOMIC]) lq[t][i].hazard = 1'b1;
        end else lq[t][i].hazard = 1'b1;
      end
    end
    ntf_prev_valid = ntf_valid;
    ntf_prev_line  = ntf_line;
    ntf_prev_mask  = ntf_thread_mask;

    // load outcomes
    for (int p = 0; p < 2; p++) begin
      if (ld_rsp_valid[p]) begin
        int t;
        int i;
        t = ld_rsp_thread[p];
        i = find_ld_idx(t, ld_rsp_lq_idx[p*LQ_IDX_W+:LQ_IDX_W]);
        case (ld_rsp_kind[2*p+:2])
          LW_RSP_REPLAY: begin
            lq[t][i].state = LD_IDLE;
            lq[t][i].busy  = 1'b0;
            if (lq[t][i].hazard && !lq[t][i].flag && !flag_new[t][i]) n_haz_replay++;
          end
          LW_RSP_MISS: begin
            lq[t][i].state = LD_WAIT;
            late_q.push_back('{due: cyc + 2 + rnd(k_late_span), thread: t, seq: lq[t][i].seq});
            if (lq[t][i].hazard && !lq[t][i].flag && !flag_new[t][i]) n_haz_miss++;
          end
          LW_RSP_EXC: begin
            lq[t][i].state = LD_FAULT;
            lq[t][i].busy  = 1'b0;
            lq[t][i].exc   = 1'b1;
            if (lq[t][i].hazard && !lq[t][i].flag && !flag_new[t][i]) n_haz_exc++;
          end
          default: begin
            lq[t][i].state = LD_DONE;
            lq[t][i].busy  = 1'b0;
            if (lq[t][i].hazard) begin
              if (!lq[t][i].flag && !flag_new[t][i]) n_haz_data++;
              flag_new[t][i] = 1'b1;
            end
          end
        endcase
        lq[t][i].hazard = 1'b0;
      end
    end
    if (late_valid && late_kind == LW_LATE_ATOMIC) begin
      int si;
      si = find_st_idx(late_thread, late_sq_idx);
      if (si >= 0) sq[late_thread][si].result = 1'b1;
    end
    if (late_valid && late_kind == LW_LATE_LOAD) begin
      int t;
      int i;
      t = late_thread;
      i = find_ld_idx(t, late_lq_idx);
      lq[t][i].state = LD_DONE;
      lq[t][i].busy = 1'b0;
      if (lq[t][i].hazard) begin
        if (!lq[t][i].flag && !flag_new[t][i]) n_haz_late++;
        flag_new[t][i] = 1'b1;
      end
      lq[t][i].hazard = 1'b0;
      for (int q = 0; q < late_q.size(); q++) begin
        if (late_q[q].thread == t && late_q[q].seq == lq[t][i].seq) begin
          late_q.delete(q);
          break;
        end
      end
    end

    // loads in S2: record and schedule their responses
    for (int p = 0; p < 2; p++) begin
      if (s2[p].valid) begin
        int i;
        int kind;
        i = find_ld(s2[p].thread, s2[p].seq);
        if (!s2[p].fault) begin
          lq[s2[p].thread][i].state    = LD_ISSUED;
          lq[s2[p].thread][i].pa       = s2[p].pa;
          lq[s2[p].thread][i].addr_cyc = cyc;
        end
        if (s2[p].fault) begin
          kind = LW_RSP_EXC;
          n_ld_fault++;
        end else if (exp_rep[p] || exp_part[p]) kind = LW_RSP_REPLAY;
        else begin
          int r;
          r = rnd(100);
          if (r < k_rsp_data) kind = LW_RSP_DATA;
          else if (r < k_rsp_data + k_rsp_miss) kind = LW_RSP_MISS;
          else if (r < 100 - k_rsp_exc) kind = LW_RSP_REPLAY;
          else kind = LW_RSP_EXC;
        end
        rsp_q.push_back('{due: cyc + 3, pipe: p, thread: s2[p].thread, seq: s2[p].seq,
                        kind: kind});
      end
    end
    for (int q = rsp_q.size() - 1; q >= 0; q--) if (rsp_q[q].due <= cyc) rsp_q.delete(q);

    // new flags
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < lq[t].size(); i++) if (flag_new[t][i]) lq[t][i].flag = 1'b1;
    end

    // store writes
    for (int q = 0; q < st_fl.size(); q++) begin
      if (st_fl[q].s2_cyc == cyc && !st_fl[q].killed) begin
        int t;
        int si;
        t  = st_fl[q].thread;
        si = find_st(t, st_fl[q].seq);
        if (st_fl[q].kind == LW_SRSP_DONE) begin
          sq[t][si].known = 1'b1;
          sq[t][si].pa    = st_fl[q].pa;
          sq[t][si].data  = st_fl[q].data;
        end
      end
      if (st_fl[q].rsp_cyc == cyc && !st_fl[q].killed) begin
        int t;
        int si;
        t  = st_fl[q].thread;
        si = find_st(t, st_fl[q].seq);
        if (si >= 0) begin
          sq[t][si].busy     = 1'b0;
          sq[t][si].answered = 1'b1;
          if (st_fl[q].kind == LW_SRSP_EXC) begin
            sq[t][si].exc = 1'b1;
            n_st_exc++;
          end
          if (st_fl[q].kind == LW_SRSP_REPLAY) n_st_replay++;
        end
      end
    end
    for (int q = st_fl.size() - 1; q >= 0; q--)
      if (st_fl[q].rsp_cyc <= cyc || st_fl[q].killed) st_fl.delete(q);

    // commit
    err_next = 1'b0;
    if (st_iss_bad) begin
      err_next = 1'b1;
      n_misuse++;
    end
    begin
      bit ok0;
      ok0 = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (cmt_ld_valid[s] && exp_cmt_ld_ready[s]) begin
          int t;
          bit ok;
          t  = cmt_ld_thread[s];
          ok = lq[t].size() > 0 && lq[t][0].idx == cmt_ld_lq_idx[s*LQ_IDX_W+:LQ_IDX_W];
          if (s == 1 && cmt_ld_valid[0] && cmt_ld_thread[0] == cmt_ld_thread[1] && !ok0) ok = 1'b0;
          if (s == 0) ok0 = ok;
          if (ok) begin
            void'(lq[t].pop_front());
            void'(flag_new[t].pop_front());
            lq_head[t] = (lq_head[t] + 1) % LQ_ENTRIES;
            n_ld_commit++;
          end else begin
            err_next = 1'b1;
            n_misuse++;
          end
        end
      end
    end
    for (int t = 0; t < 2; t++) begin
      if (csb_cmt_valid && csb_cmt_thread != t && csb_parked[t]) begin
        csb_passed[t]++;
        n_csb_pass++;
      end else csb_passed[t] = 0;
    end
    if (csb_cmt_valid) csb_parked[csb_cmt_thread] = !csb_cmt_ready;
    if (csb_cmt_valid && csb_cmt_ready) begin
      int sel;
      sel = csb_cmt_thread;
      void'(sq[sel].pop_front());
      sq_head[sel] = (sq_head[sel] + 1) % SQ_ENTRIES;
      last_csb = sel;
      n_csb_take++;
    end else if (csb_cmt_valid) n_csb_stall++;
    if (cmt_st_valid && exp_cmt_st_ready) begin
      int t;
      int i;
      t = cmt_st_thread;
      i = find_st_idx(t, cmt_st_sq_idx);
      if (i >= 0 && i == first_uncommitted(t)) begin
        sq[t][i].committed = 1'b1;
        if (sq[t][i].op != LW_SOP_STORE) begin
          void'(sq[t].pop_front());
          sq_head[t] = (sq_head[t] + 1) % SQ_ENTRIES;
        end
      end else begin
        err_next = 1'b1;
        n_misuse++;
      end
    end

    // flush
    if (fl_v) begin
      int t;
      t = fl_t;
      n_flush++;
      while (lq[t].size() > 0 && lq[t][lq[t].size()-1].seq >= fl_seq) void'(lq[t].pop_back());
      while (sq[t].size() > 0 && !sq[t][sq[t].size()-1].committed && sq[t][sq[t].size()-1].seq >= fl_seq)
      void'(sq[t].pop_back());
      for (int q = 0; q < st_fl.size(); q++)
      if (st_fl[q].thread == t && st_fl[q].seq >= fl_seq) st_fl[q].killed = 1'b1;
      rob_next[t] = flush_rob;
    end

    // allocation in program order
    begin
      int order[3];
      case (disp_st_pos)
        LW_SPOS_FIRST:  order = '{2, 0, 1};
        LW_SPOS_MIDDLE: order = '{0, 2, 1};
        default:        order = '{0, 1, 2};
      endcase
      for (int k = 0; k < 3; k++) begin
        int s;
        s = order[k];
        if (s == 2 && disp_st_valid && exp_st_ready) begin
          store_t st;
          int     t;
          t            = disp_st_thread;
          st.seq       = seq_next[t]++;
          st.idx       = (sq_head[t] + sq[t].size()) % SQ_ENTRIES;
          st.rob       = disp_st_rob;
          st.op        = disp_st_op;
          st.size      = disp_st_size;
          st.num       = st_num_next[t]++;
          st.ld_before = ld_num_next[t];
          st.known     = 1'b0;
          st.pa        = '0;
          st.data      = '0;
          st.committed = 1'b0;
          st.busy      = 1'b0;
          st.answered  = 1'b0;
          st.result    = 1'b0;
          st.exc       = 1'b0;
          sq[t].push_back(st);
          rob_next[t] = disp_st_rob + 1;
        end else if (s < 2 && disp_ld_valid[s] && exp_ld_ready[s]) begin
          load_t ld;
          int    t;
          t            = disp_ld_thread[s];
          ld.seq       = seq_next[t]++;
          ld.idx       = (lq_head[t] + lq[t].size()) % LQ_ENTRIES;
          ld.rob       = disp_ld_rob[s*8+:8];
          ld.size      = disp_ld_size[2*s+:2];
          ld.sgn       = disp_ld_signed[s];
          ld.num       = ld_num_next[t]++;
          ld.st_before = st_num_next[t];
          ld.state     = LD_IDLE;
          ld.pa        = '0;
          ld.flag      = 1'b0;
          ld.hazard    = 1'b0;
          ld.addr_cyc  = -1;
          ld.reported  = 1'b0;
          ld.busy      = 1'b0;
          ld.exc       = 1'b0;
          lq[t].push_back(ld);
          rob_next[t] = disp_ld_rob[s*8+:8] + 1;
        end
      end
    end
  endtask

  // EXCEPTED LOADS
  // Directed cases on a reset queue of thread 0. Load A to 0x720010 performs and commits in
  // an entry, and loads to another line are committed until load B, younger than a store
  // S to A's bytes, gets the same entry. B is answered with an exception and never records
  // an address, so neither the store nor a notification of A's line may report it. Load C,
  // older than S, is never issued, so a notification is a hazard for every younger load
  // that holds the line.
  localparam logic [43:0] EXC_PA = 44'h720010;
  localparam logic [43:0] EXC_OTHER_PA = 44'h7400c0;

  logic [7:0] exc_rob;
  int         exc_reports;
  logic [7:0] exc_report_rob;

  task automatic exc_next();
    #1;
    if (ordv_valid) begin
      exc_reports++;
      exc_report_rob = ordv_rob;
      if (ordv_thread !== 1'b0) fail("excepted load case: report for thread 1");
    end
    @(negedge clk);
    drive_idle();
    csb_cmt_ready = 1'b1;
  endtask

  task automatic exc_wait(int cycles);
    for (int c = 0; c < cycles; c++) exc_next();
  endtask

  task automatic exc_dispatch_load(output int idx, output logic [7:0] rob);
    disp_ld_valid[0]  = 1'b1;
    disp_ld_thread[0] = 1'b0;
    disp_ld_rob[7:0]  = exc_rob;
    disp_ld_size[1:0] = LW_SIZE_D;
    #1;
    if (disp_ld_ready[0] !== 1'b1) fail("excepted load case: load dispatch refused");
    idx = int'(disp_ld_lq_idx[LQ_IDX_W-1:0]);
    rob = exc_rob;
    exc_rob++;
    exc_next();
  endtask

  // S2 broadcast and load response of thread 0 on pipe 0, driven in the present cycle
  task automatic exc_s2(int idx, logic [43:0] pa);
    pipe_addr_valid_s2[0]             = 1'b1;
    pipe_addr_thread_s2[0]            = 1'b0;
    pipe_addr_lq_idx_s2[LQ_IDX_W-1:0] = idx[LQ_IDX_W-1:0];
    pipe_addr_pa_s2[PA_W-1:0]         = pa;
    pipe_addr_size_s2[1:0]            = LW_SIZE_D;
  endtask

  task automatic exc_respond(int idx, logic [1:0] kind);
    ld_rsp_valid[0]             = 1'b1;
    ld_rsp_thread[0]            = 1'b0;
    ld_rsp_lq_idx[LQ_IDX_W-1:0] = idx[LQ_IDX_W-1:0];
    ld_rsp_kind[1:0]            = kind;
  endtask

  // S2 broadcast when record is set, and the response three cycles later, left open so
  // the caller can add to that cycle
  task automatic exc_perform(int idx, bit record, logic [43:0] pa, logic [1:0] kind);
    if (record) exc_s2(idx, pa);
    exc_wait(3);
    exc_respond(idx, kind);
  endtask

  task automatic exc_commit_load(int idx);
    cmt_ld_valid[0]             = 1'b1;
    cmt_ld_thread[0]            = 1'b0;
    cmt_ld_lq_idx[LQ_IDX_W-1:0] = idx[LQ_IDX_W-1:0];
    #1;
    if (cmt_ld_ready[0] !== 1'b1) fail("excepted load case: commit of a performed load refused");
    exc_next();
  endtask

  // S is issued delay cycles after B's exception, or a probe notification names A's line
  // instead. With younger set, a load D after B reads A's bytes before that, and D must be
  // the one load reported.
  task automatic exc_case(int delay, bit own, bit younger, bit by_ntf);
    int         a_idx;
    int         b_idx;
    int         c_idx;
    int         d_idx;
    int         idx;
    int         sq_idx;
    logic [7:0] rob;
    logic [7:0] d_rob;

    run_reset(3);
    @(negedge clk);
    rst_n = 1'b1;
    drive_idle();
    exc_rob        = 8'd0;
    exc_reports    = 0;
    exc_report_rob = 8'd0;

    // A, then loads to another line until the entry comes round again
    exc_dispatch_load(a_idx, rob);
    exc_perform(a_idx, 1'b1, own ? EXC_OTHER_PA : EXC_PA, LW_RSP_DATA);
    exc_next();
    exc_commit_load(a_idx);
    for (int k = 1; k < LQ_ENTRIES - 1; k++) begin
      exc_dispatch_load(idx, rob);
      exc_perform(idx, 1'b1, EXC_OTHER_PA + 44'(8 * k), LW_RSP_DATA);
      exc_next();
      exc_commit_load(idx);
    end

    // C, S and B in program order
    exc_dispatch_load(c_idx, rob);
    disp_st_valid  = 1'b1;
    disp_st_thread = 1'b0;
    disp_st_rob    = exc_rob;
    disp_st_op     = LW_SOP_STORE;
    disp_st_size   = LW_SIZE_D;
    disp_st_pos    = LW_SPOS_FIRST;
    #1;
    if (disp_st_ready !== 1'b1) fail("excepted load case: store dispatch refused");
    sq_idx = int'(disp_st_sq_idx);
    exc_rob++;
    exc_next();
    exc_dispatch_load(b_idx, rob);
    if (b_idx != a_idx) fail($sformatf("excepted load case: B has entry %0d, A had %0d", b_idx, a_idx));

    // With own set, B first records A's address itself and replays.
    if (own) begin
      exc_perform(b_idx, 1'b1, EXC_PA, LW_RSP_REPLAY);
      exc_next();
    end
    exc_perform(b_idx, 1'b0, EXC_PA, LW_RSP_EXC);
    if (younger) begin
      exc_next();
      exc_dispatch_load(d_idx, d_rob);
      exc_perform(d_idx, 1'b1, EXC_PA, LW_RSP_DATA);
    end
    exc_wait(delay);

    if (by_ntf) begin
      ntf_valid[LW_NTF_PROBE]               = 1'b1;
      ntf_line[LW_NTF_PROBE*LINE_W+:LINE_W] = EXC_PA[43:6];
      ntf_thread_mask[2*LW_NTF_PROBE+:2]    = 2'b01;
      exc_next();
    end else begin
      st_iss_valid  = 1'b1;
      st_iss_thread = 1'b0;
      st_iss_sq_idx = sq_idx[SQ_IDX_W-1:0];
      st_iss_base   = {58'd0, EXC_PA[5:0]};
      st_iss_offset = 12'd0;
      st_iss_data   = 64'h0123_4567_89ab_cdef;
      exc_next();
      st_tlb_hit_s2 = 1'b1;
      st_tlb_pa_s2  = EXC_PA;
      exc_next();
    end
    exc_wait(8);

    if (younger) begin
      if (exc_reports != 1 || exc_report_rob !== d_rob)
        fail($sformatf(
             "excepted load case: %0d reports, last rob %0d, expected one for load D rob %0d",
             exc_reports, exc_report_rob, d_rob
             ));
    end else if (exc_reports != 0)
      fail($sformatf("excepted load case: %0d reports for a load that took an exception", exc_reports));
    n_exc_case++;
  endtask

  task automatic run_exc_cases();
    for (int d = 0; d < 4; d++) exc_case(d, 1'b0, 1'b0, 1'b0);
    exc_case(0, 1'b1, 1'b0, 1'b0);
    exc_case(1, 1'b0, 1'b1, 1'b0);
    exc_case(0, 1'b0, 1'b0, 1'b1);
    exc_case(0, 1'b1, 1'b0, 1'b1);
    exc_case(2, 1'b0, 1'b1, 1'b1);
  endtask

  // HELD HAZARD CASES
  // Thread 0 holds an older load C that is never issued and a younger load Y to line
  // NTF_PA. Y is in S2 in cycle 0 and answered in cycle 3, and after a miss its late answer
  // comes in cycle 3 + late. One notification of a single source names Y's line in cycle d.
  localparam logic [43:0] NTF_PA = 44'h7a0028;

  int n_ntf_case;

  // Reports due under the held hazard rule, counted from the timeline above
  function automatic bit ntf_case_report(logic [1:0] kind, int source, int d, int late);
    if (d < -1) return 1'b0;
    case (kind)
      LW_RSP_DATA: return 1'b1;
      LW_RSP_MISS: begin
        if (source == LW_NTF_DRAIN || source == LW_NTF_ATOMIC) return d >= 3;
        return d >= 3 + late;
      end
      default: return 1'b0;
    endcase
  endfunction

  task automatic ntf_case(logic [1:0] kind, int source, int d, int late);
    int         c_idx;
    int         y_idx;
    logic [7:0] rob;
    logic [7:0] y_rob;
    int         last;
    bit         expect_report;

    run_reset(3);
    @(negedge clk);
    rst_n = 1'b1;
    drive_idle();
    exc_rob        = 8'(rnd(256));
    exc_reports    = 0;
    exc_report_rob = 8'd0;
    exc_dispatch_load(c_idx, rob);
    exc_dispatch_load(y_idx, y_rob);
    exc_wait(3);

    last = (d > 3 + late) ? d : 3 + late;
    for (int c = -3; c <= last + 6; c++) begin
      if (c == 0) exc_s2(y_idx, NTF_PA);
      if (c == 3) exc_respond(y_idx, kind);
      if (kind == LW_RSP_MISS && c == 3 + late) begin
        late_valid  = 1'b1;
        late_kind   = LW_LATE_LOAD;
        late_thread = 1'b0;
        late_lq_idx = y_idx[LQ_IDX_W-1:0];
      end
      if (c == d) begin
        ntf_valid[source]               = 1'b1;
        ntf_line[source*LINE_W+:LINE_W] = NTF_PA[43:6];
        ntf_thread_mask[2*source+:2]    = 2'b01;
      end
      exc_next();
    end

    expect_report = ntf_case_report(kind, source, d, late);
    if (exc_reports != int'(expect_report) || (expect_report && exc_report_rob !== y_rob))
      fail($sformatf(
           "held hazard case: answer %0d late %0d source %0d at cycle %0d: %0d reports (rob %0d), expected %0d for rob %0d",
           kind, late, source, d, exc_reports, exc_report_rob, expect_report, y_rob
           ));
    n_ntf_case++;
  endtask

  task automatic run_ntf_cases();
    logic [1:0] kinds[4] = '{LW_RSP_DATA, LW_RSP_REPLAY, LW_RSP_EXC, LW_RSP_MISS};
    foreach (kinds[k]) begin
      for (int source = 0; source < 4; source++) begin
        if (kinds[k] == LW_RSP_MISS) begin
          for (int late = 1; late <= 4; late += 3)
          for (int d = -2; d <= late + 5; d++) ntf_case(kinds[k], source, d, late);
        end else begin
          for (int d = -2; d <= 6; d++) ntf_case(kinds[k], source, d, 1);
        end
      end
    end
  endtask

  // REFUSED HAND-OFF CASE
  // The CSB refuses every store of thread 0, as at its cap with its lines waiting for fills,
  // while it takes those of thread 1. Thread 1's store must leave its SQ at once and its
  // FENCE must be accepted within 64 cycles of the store's commit. Each thread's stores must
  // reach the CSB in commit order with their own address and data.
  typedef struct {
    int          idx;
    logic [7:0]  rob;
    logic [43:0] pa;
    logic [63:0] data;
  } handoff_st_t;

  logic        ho_refuse   [2];
  int          ho_busy     [2];
  handoff_st_t ho_expect   [2] [$];
  int          ho_offers   [2];
  int          ho_refused  [2];
  int          ho_taken    [2];
  int          ho_now;
  logic  [7:0] ho_rob      [2];

  // CSB side of one cycle, after the other inputs of the cycle are driven
  task automatic handoff_cycle();
    int t;
    for (int k = 0; k < 2; k++) csb_thread_busy[k] = ho_busy[k] > 0;
    csb_cmt_ready = csb_cmt_valid && !ho_refuse[csb_cmt_thread];
    #1;
    t = csb_cmt_thread;
    if (csb_cmt_valid) begin
      ho_offers[t]++;
      if (ho_expect[t].size() == 0) fail($sformatf("CSB offer of thread %0d with no committed store", t));
      if (csb_cmt_pa !== ho_expect[t][0].pa || csb_cmt_size !== 2'd3 || csb_cmt_data !== ho_expect[t][0].data)
        fail($sformatf("CSB offer of thread %0d: pa %h data %h, expected pa %h data %h", t, csb_cmt_pa,
                       csb_cmt_data, ho_expect[t][0].pa, ho_expect[t][0].data));
      if (!csb_cmt_ready) ho_refused[t]++;
    end
    for (int k = 0; k < 2; k++) begin
      if (csb_cmt_valid && csb_cmt_ready && t == k) begin
        void'(ho_expect[k].pop_front());
        ho_taken[k]++;
        ho_busy[k] = 6;
      end else if (ho_busy[k] > 0) ho_busy[k]--;
    end
    ho_now++;
  endtask

  task automatic handoff_dispatch(int t, logic [2:0] op, output int idx);
    @(negedge clk);
    drive_idle();
    disp_st_valid  = 1'b1;
    disp_st_thread = t[0];
    disp_st_rob    = ho_rob[t];
    disp_st_op     = op;
    disp_st_size   = 2'd3;
    disp_st_pos    = LW_SPOS_LAST;
    handoff_cycle();
    if (disp_st_ready !== 1'b1) fail($sformatf("refused-hand-off case: dispatch of thread %0d refused", t));
    idx       = int'(disp_st_sq_idx);
    ho_rob[t] = ho_rob[t] + 8'd1;
  endtask

  task automatic handoff_store(int t, output handoff_st_t st);
    handoff_dispatch(t, LW_SOP_STORE, st.idx);
    st.pa   = {line_base[rnd(3)], 3'(rnd(8)), 3'b000};
    st.data = rnd64();
    @(negedge clk);
    drive_idle();
    st_iss_valid  = 1'b1;
    st_iss_thread = t[0];
    st_iss_sq_idx = st.idx[SQ_IDX_W-1:0];
    st_iss_base   = {58'd0, st.pa[5:0]};
    st_iss_offset = '0;
    st_iss_data   = st.data;
    handoff_cycle();
    @(negedge clk);
    drive_idle();
    st_tlb_hit_s2 = 1'b1;
    st_tlb_pa_s2  = st.pa;
    handoff_cycle();
  endtask

  task automatic handoff_commit(int t, handoff_st_t st);
    @(negedge clk);
    drive_idle();
    cmt_st_valid  = 1'b1;
    cmt_st_thread = t[0];
    cmt_st_sq_idx = st.idx[SQ_IDX_W-1:0];
    handoff_cycle();
    if (cmt_st_ready !== 1'b1) fail($sformatf("refused-hand-off case: commit of thread %0d refused", t));
    ho_expect[t].push_back(st);
  endtask

  task automatic handoff_idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive_idle();
      handoff_cycle();
    end
  endtask

  task automatic run_refused_handoff();
    handoff_st_t held[$];
    handoff_st_t stream[$];
    handoff_st_t st;
    int          fence_idx;
    int          commit_at;
    int          stream_n;
    int          offers0;
    run_reset(3);
    @(negedge clk);
    drive_idle();
    rst_n = 1'b1;
    for (int t = 0; t < 2; t++) begin
      ho_refuse[t]  = 1'b0;
      ho_busy[t]    = 0;
      ho_offers[t]  = 0;
      ho_refused[t] = 0;
      ho_taken[t]   = 0;
      ho_rob[t]     = 8'(rnd(256));
      ho_expect[t].delete();
    end
    ho_now = 0;

    // thread 0 commits stores that the CSB keeps refusing
    ho_refuse[0] = 1'b1;
    for (int i = 0; i < SQ_ENTRIES - 1; i++) begin
      handoff_store(0, st);
      held.push_back(st);
    end
    foreach (held[i]) handoff_commit(0, held[i]);
    handoff_idle(20);
    if (ho_refused[0] == 0) fail("refused-hand-off case: thread 0 was never refused");

    // thread 1 commits a store and presents its FENCE from the next cycle on
    handoff_store(1, st);
    handoff_dispatch(1, LW_SOP_FENCE, fence_idx);
    handoff_commit(1, st);
    commit_at = ho_now - 1;
    forever begin
      @(negedge clk);
      drive_idle();
      cmt_st_valid  = 1'b1;
      cmt_st_thread = 1'b1;
      cmt_st_sq_idx = fence_idx[SQ_IDX_W-1:0];
      handoff_cycle();
      if (cmt_st_ready === 1'b1) break;
      if (ho_now - commit_at > 64)
        fail($sformatf("refused-hand-off case: FENCE of thread 1 not accepted %0d cycles after its store, %0d of its stores taken",
                       ho_now - commit_at, ho_taken[1]));
    end
    $display("tb_lsq %s: refused hand-off: FENCE of thread 1 accepted %0d cycles after its store", NAME,
             ho_now - commit_at);
    handoff_idle(2);

    // a stream of thread 1 passes the refused head, which is still offered now and then
    stream_n = SQ_ENTRIES;
    ho_refuse[1] = 1'b1;
    for (int i = 0; i < stream_n; i++) begin
      handoff_store(1, st);
      stream.push_back(st);
    end
    foreach (stream[i]) handoff_commit(1, stream[i]);
    handoff_idle(4);
    offers0 = ho_offers[0];
    ho_refuse[1] = 1'b0;
    handoff_idle(stream_n + stream_n / 7 + 12);
    if (ho_expect[1].size() != 0)
      fail($sformatf("refused-hand-off case: %0d stores of thread 1 left behind the refused thread", ho_expect[1].size()));
    if (stream_n >= 9 && ho_offers[0] == offers0) fail("refused-hand-off case: the refused head was not offered again");

    // once the CSB takes thread 0 again, its stores leave in order
    ho_refuse[0] = 1'b0;
    handoff_idle(SQ_ENTRIES + 4);
    if (ho_expect[0].size() != 0 || sq_occ !== '0)
      fail($sformatf("refused-hand-off case: %0d stores of thread 0 still held", ho_expect[0].size()));
    $display("tb_lsq %s: refused hand-off: offers %0d and %0d, refused %0d and %0d", NAME, ho_offers[0],
             ho_offers[1], ho_refused[0], ho_refused[1]);
    drive_idle();
  endtask

  // RESET CHECK
  task automatic check_in_reset();
    if (disp_ld_ready !== 2'b00 || disp_st_ready !== 1'b0 || st_iss_ready !== 1'b0 || cmt_ld_ready !== 2'b00 ||
        cmt_st_ready !== 1'b0)
      fail("a ready is high in reset");
    if (csb_cmt_valid !== 1'b0 || ordv_valid !== 1'b0 || st_rsp_valid !== 1'b0 || lq_occ !== '0 || sq_occ !== '0 ||
        err_core_if !== 1'b0 || pipe_fwd_hit_s3 !== 2'b00 || pipe_order_replay_s3 !== 2'b00)
      fail("an output is not at its reset value");
  endtask

  task automatic run_reset(int cycles);
    rst_n = 1'b0;
    model_reset();
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      drive_idle();
      disp_ld_valid = 2'b11;
      disp_st_valid = 1'b1;
      cmt_ld_valid  = 2'b11;
      cmt_st_valid  = 1'b1;
      st_iss_valid  = 1'b1;
      #1;
      check_in_reset();
    end
  endtask

  // MAIN
  initial begin
    done = 1'b0;
    rng  = SEED;
    for (int l = 0; l < 3; l++) line_base[l] = 38'(rnd64());
    for (int t = 0; t < 2; t++) begin
      seq_next[t] = 0;
      rob_next[t] = 8'(rnd(256));
    end
    n_isolation = 0;
    n_rule_refusal = 0;
    n_fwd_full = 0;
    n_fwd_partial = 0;
    n_fwd_none = 0;
    n_fwd_youngest = 0;
    n_order_replay = 0;
    n_wrap_fwd = 0;
    n_viol_entry = 0;
    n_viol_s2 = 0;
    n_ntf_flag = 0;
    n_ntf_second = 0;
    n_haz_replay = 0;
    n_haz_miss = 0;
    n_haz_exc = 0;
    n_haz_data = 0;
    n_haz_late = 0;
    n_wait_ignore = '{0, 0};
    n_wait_take = '{0, 0};
    n_ordv = 0;
    n_flush = 0;
    n_csb_stall = 0;
    n_csb_take = 0;
    n_csb_pass = 0;
    n_fence_refused = 0;
    n_fence_taken = 0;
    n_cmt_st_held = 0;
    n_cmt_ld_held = 0;
    n_cmt_st_older = 0;
    n_misuse = 0;
    n_reset_first = 0;
    n_st_exc = 0;
    n_st_replay = 0;
    n_ld_commit = 0;
    n_ld_fault = 0;
    n_exc_case = 0;
    drive_idle();
    cyc = 0;
    run_reset(4);

    for (cyc = 0; cyc < CYCLES; cyc++) begin
      bit first_after_reset;
      @(negedge clk);
      first_after_reset = (rst_n == 1'b0);
      rst_n = 1'b1;
      set_phase(cyc);
      drive_idle();
      drive_flush();
      drive_dispatch();
      if (first_after_reset) begin
        // every slot is offered in the first cycle after reset and must be taken
        disp_ld_valid = 2'b11;
        disp_st_valid = 1'b1;
        disp_st_op    = LW_SOP_STORE;
        disp_ld_thread = 2'b00;
        disp_st_thread = 1'b1;
        disp_ld_rob   = {rob_next[0] + 8'd1, rob_next[0]};
        disp_st_rob   = rob_next[1];
      end
      drive_load_pipes();
      drive_store_tlb();
      drive_store_issue();
      drive_commit();
      drive_misc();
      #1;
      check_dispatch();
      if (first_after_reset) begin
        if (exp_ld_ready !== 2'b11 || exp_st_ready !== 1'b1)
          fail("model refuses dispatch after reset");
        n_reset_first++;
      end
      check_outputs();
      step();

      // reset in mid-traffic, asserted between clock edges
      if (cyc == CYCLES / 2 || cyc == CYCLES / 2 + 1500) begin
        #2;
        run_reset(3);
      end
    end

    run_exc_cases();
    n_ntf_case = 0;
    run_ntf_cases();

    // SCENARIO COVERAGE
    $display(
        "tb_lsq %s: isolation %0d rule %0d fwd full %0d partial %0d none %0d youngest %0d order %0d wrap %0d",
        NAME, n_isolation, n_rule_refusal, n_fwd_full, n_fwd_partial, n_fwd_none, n_fwd_youngest,
        n_order_replay, n_wrap_fwd);
    $display(
        "tb_lsq %s: violation entry %0d s2 %0d ntf %0d second %0d ordv %0d flush %0d csb stall %0d take %0d pass %0d",
        NAME, n_viol_entry, n_viol_s2, n_ntf_flag, n_ntf_second, n_ordv, n_flush, n_csb_stall,
        n_csb_take, n_csb_pass);
    $display(
        "tb_lsq %s: fence refused %0d taken %0d misuse %0d reset %0d st exc %0d replay %0d load commits %0d",
        NAME, n_fence_refused, n_fence_taken, n_misuse, n_reset_first, n_st_exc, n_st_replay,
        n_ld_commit);
    $display("tb_lsq %s: commit store older than a load %0d, store held %0d, load held %0d", NAME,
             n_cmt_st_older, n_cmt_st_held, n_cmt_ld_held);
    $display("tb_lsq %s: loads with an exception %0d, excepted load cases %0d", NAME, n_ld_fault,
             n_exc_case);
    $display(
        "tb_lsq %s: hazard dropped by replay %0d miss %0d exception %0d, flagged by data %0d late %0d",
        NAME, n_haz_replay, n_haz_miss, n_haz_exc, n_haz_data, n_haz_late);
    $display("tb_lsq %s: held hazard cases %0d", NAME, n_ntf_case);
    $display("tb_lsq %s: waiting load ignored eviction %0d probe %0d, took drain %0d atomic %0d", NAME,
             n_wait_ignore[0], n_wait_ignore[1], n_wait_take[0], n_wait_take[1]);
    if (n_isolation == 0) fail("no cycle with thread 1 stalled and thread 0 dispatching");
    if (n_rule_refusal == 0) fail("no slot refused by the older-slot rule");
    if (n_fwd_full == 0 || n_fwd_partial == 0 || n_fwd_none == 0 || n_fwd_youngest == 0)
      fail("forwarding case missed");
    if (n_order_replay == 0) fail("no order replay");
    if (n_wrap_fwd == 0) fail("no forward from a committed store across a ROB wrap");
    if (n_viol_entry == 0 || n_viol_s2 == 0) fail("store-load violation case missed");
    if (n_ntf_flag == 0 || n_ntf_second == 0) fail("notification case missed");
    if (n_haz_replay == 0 || n_haz_miss == 0 || n_haz_exc == 0) fail("no hazard dropped by each answer kind");
    if (n_haz_data == 0 || n_haz_late == 0) fail("no held hazard flagged by a data and a late answer");
    if (n_wait_ignore[0] == 0 || n_wait_ignore[1] == 0) fail("no waiting load met an eviction and a probe");
    if (n_wait_take[0] == 0 || n_wait_take[1] == 0) fail("no waiting load took a drain and an atomic notification");
    if (n_ordv == 0 || n_flush == 0) fail("no order report or flush");
    if (n_csb_stall == 0 || n_csb_take == 0) fail("no CSB back-pressure");
    if (n_csb_pass == 0) fail("no CSB offer passed a refused head");
    if (n_fence_refused == 0 || n_fence_taken == 0) fail("FENCE commit gating missed");
    // A load behind a FENCE, LR, SC or AMO replays with order until that operation
    // commits, so no performed load can follow a refused store slot yet and the load-held
    // count stays zero.
    if (n_cmt_st_older == 0 || n_cmt_st_held == 0) fail("commit slot ordering case missed");
    if (n_misuse == 0) fail("no interface misuse");
    if (n_reset_first < 3) fail("reset case missed");
    if (n_st_exc == 0 || n_st_replay == 0) fail("store exception or replay missed");
    if (n_ld_fault == 0) fail("no load answered with an exception");
    run_refused_handoff();
    done = 1'b1;
  end

endmodule
