// Load and store queues with the store pipe.
module lw_lsq #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 24,
    parameter LQ_IDX_W   = $clog2(LQ_ENTRIES),
    parameter SQ_IDX_W   = $clog2(SQ_ENTRIES),
    parameter ROB_W      = 8,
    parameter PA_W       = 44,
    parameter LINE_W     = PA_W - 6
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH
    input  wire [           1:0] disp_ld_valid,
    input  wire [           1:0] disp_ld_thread,
    input  wire [   2*ROB_W-1:0] disp_ld_rob,
    input  wire [           3:0] disp_ld_size,
    input  wire [           1:0] disp_ld_signed,
    output wire [           1:0] disp_ld_ready,
    output wire [2*LQ_IDX_W-1:0] disp_ld_lq_idx,
    input  wire                  disp_st_valid,
    input  wire                  disp_st_thread,
    input  wire [     ROB_W-1:0] disp_st_rob,
    input  wire [           2:0] disp_st_op,
    /* verilator lint_off UNUSEDSIGNAL */  // kept per entry by the atomics unit
    input  wire [           3:0] disp_st_amo_func,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           1:0] disp_st_size,
    input  wire [           1:0] disp_st_pos,
    output wire                  disp_st_ready,
    output wire [  SQ_IDX_W-1:0] disp_st_sq_idx,

    // STORE ISSUE AND RESPONSE
    input  wire                st_iss_valid,
    input  wire                st_iss_thread,
    input  wire [SQ_IDX_W-1:0] st_iss_sq_idx,
    input  wire [         5:0] st_iss_base,
    input  wire [         5:0] st_iss_offset,
    input  wire [        63:0] st_iss_data,
    output wire                st_iss_ready,
    output wire                st_rsp_valid,
    output wire                st_rsp_thread,
    output wire [   ROB_W-1:0] st_rsp_rob,
    output wire [SQ_IDX_W-1:0] st_rsp_sq_idx,
    output wire [         1:0] st_rsp_kind,
    output wire [         2:0] st_rsp_cause,

    // COMMIT
    input  wire [           1:0] cmt_ld_valid,
    input  wire [           1:0] cmt_ld_thread,
    input  wire [2*LQ_IDX_W-1:0] cmt_ld_lq_idx,
    output wire [           1:0] cmt_ld_ready,
    input  wire                  cmt_st_valid,
    input  wire                  cmt_st_thread,
    input  wire [  SQ_IDX_W-1:0] cmt_st_sq_idx,
    output wire                  cmt_st_ready,

    // FLUSH
    input wire             flush_valid,
    input wire             flush_thread,
    input wire [ROB_W-1:0] flush_rob,

    // ORDER VIOLATION
    output wire             ordv_valid,
    output wire             ordv_thread,
    output wire [ROB_W-1:0] ordv_rob,

    // LOAD PIPES
    input  wire [           1:0] pipe_rd_thread_s1,
    input  wire [2*LQ_IDX_W-1:0] pipe_rd_idx_s1,
    output wire [           1:0] pipe_rd_valid_s1,
    output wire [   2*ROB_W-1:0] pipe_rd_rob_s1,
    output wire [           3:0] pipe_rd_size_s1,
    output wire [           1:0] pipe_rd_signed_s1,
    input  wire [           1:0] pipe_addr_valid_s2,
    input  wire [           1:0] pipe_addr_thread_s2,
    input  wire [2*LQ_IDX_W-1:0] pipe_addr_lq_idx_s2,
    input  wire [    2*PA_W-1:0] pipe_addr_pa_s2,
    input  wire [           3:0] pipe_addr_size_s2,
    output wire [           1:0] pipe_fwd_hit_s3,
    output wire [           1:0] pipe_fwd_partial_s3,
    output wire [         127:0] pipe_fwd_data_s3,
    output wire [           1:0] pipe_order_replay_s3,

    // LOAD OUTCOMES
    input wire [           1:0] ld_rsp_valid,
    input wire [           1:0] ld_rsp_thread,
    input wire [2*LQ_IDX_W-1:0] ld_rsp_lq_idx,
    input wire [           3:0] ld_rsp_kind,
    input wire                  late_valid,
    input wire                  late_kind,
    input wire                  late_thread,
    input wire [  LQ_IDX_W-1:0] late_lq_idx,
    input wire [  SQ_IDX_W-1:0] late_sq_idx,

    // STORE TRANSLATION
    output wire            st_tlb_req_s1,
    output wire            st_tlb_thread_s1,
    output wire            st_tlb_write_s1,
    input  wire            st_tlb_hit_s2,
    input  wire [PA_W-1:0] st_tlb_pa_s2,
    input  wire            st_tlb_exc_s2,
    input  wire [     2:0] st_tlb_exc_cause_s2,

    // COMMITTED STORES
    output wire            csb_cmt_valid,
    output wire            csb_cmt_thread,
    output wire [PA_W-1:0] csb_cmt_pa,
    output wire [     1:0] csb_cmt_size,
    output wire [    63:0] csb_cmt_data,
    input  wire            csb_cmt_ready,
    input  wire [     1:0] csb_thread_busy,
    output wire [     1:0] st_drained,

    // ORDERING NOTIFICATIONS
    input wire [         3:0] ntf_valid,
    input wire [4*LINE_W-1:0] ntf_line,
    input wire [         7:0] ntf_thread_mask,

    // ATOMIC HAND-OFF
    output wire                amo_valid,
    output wire                amo_thread,
    output wire [SQ_IDX_W-1:0] amo_sq_idx,
    output wire [   ROB_W-1:0] amo_rob,
    output wire [         2:0] amo_op,
    output wire [         1:0] amo_size,
    output wire [    PA_W-1:0] amo_pa,
    output wire [        63:0] amo_data,

    // STATUS
    output wire [2*(LQ_IDX_W+1)-1:0] lq_occ,
    output wire [2*(SQ_IDX_W+1)-1:0] sq_occ,
    output wire [               1:0] disp_stall,
    output wire                      err_core_if
);

  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = SQ_IDX_W + 1;

  wire [                  1:0] lq_one_free;
  wire [                  1:0] lq_two_free;
  wire [                  1:0] sq_free;
  wire [       2*LQ_PTR_W-1:0] lq_tail;
  wire [       2*LQ_PTR_W-1:0] lq_head;
  wire [       2*SQ_PTR_W-1:0] sq_tail;
  wire [       2*SQ_PTR_W-1:0] sq_head;
  wire [                  1:0] ld_alloc;
  wire [       2*LQ_PTR_W-1:0] ld_pos;
  wire [       2*SQ_PTR_W-1:0] ld_sq_snap;
  wire                         st_alloc;
  wire [         SQ_IDX_W-1:0] st_idx;
  wire [         LQ_PTR_W-1:0] st_lq_snap;
  wire                         lq_misuse;
  wire                         sq_misuse;
  wire                         st_misuse;
  wire [       2*SQ_PTR_W-1:0] fwd_sq_snap_s2;
  wire [     2*LQ_ENTRIES-1:0] lq_valid;
  wire [     4*LQ_ENTRIES-1:0] lq_state;
  wire [2*LQ_ENTRIES*PA_W-1:0] lq_pa;
  wire [     4*LQ_ENTRIES-1:0] lq_size;
  wire [     2*LQ_ENTRIES-1:0] flag_set;
  wire [     2*LQ_ENTRIES-1:0] hazard_set;
  wire [     2*LQ_ENTRIES-1:0] hazard_write;
  wire [     2*SQ_ENTRIES-1:0] sq_store_known;
  wire [     2*SQ_ENTRIES-1:0] sq_barrier;
  wire [2*SQ_ENTRIES*PA_W-1:0] sq_pa;
  wire [     4*SQ_ENTRIES-1:0] sq_size;
  wire [   128*SQ_ENTRIES-1:0] sq_data;
  wire                         sq_rd_thread;
  wire [         SQ_IDX_W-1:0] sq_rd_idx;
  wire                         sq_rd_valid;
  wire [                  2:0] sq_rd_op;
  wire [                  1:0] sq_rd_size;
  wire [            ROB_W-1:0] sq_rd_rob;
  wire [         LQ_PTR_W-1:0] sq_rd_lq_snap;
  wire                         sq_wr_valid;
  wire                         sq_wr_thread;
  wire [         SQ_IDX_W-1:0] sq_wr_idx;
  wire [             PA_W-1:0] sq_wr_pa;
  wire [                 63:0] sq_wr_data;
  wire [                  1:0] st_chk_size;
  wire [         LQ_PTR_W-1:0] st_chk_lq_snap;
  wire [                  1:0] cmt_ld_open;
  wire [       2*SQ_PTR_W-1:0] cmt_ld_sq_snap;
  wire                         cmt_st_open;
  wire [       2*SQ_PTR_W-1:0] sq_cmt_pos;

  // DISPATCH CONTROL
  lw_lsq_ctrl #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LQ_IDX_W  (LQ_IDX_W),
      .SQ_IDX_W  (SQ_IDX_W)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .disp_ld_valid (disp_ld_valid),
      .disp_ld_thread(disp_ld_thread),
      .disp_ld_ready (disp_ld_ready),
      .disp_ld_lq_idx(disp_ld_lq_idx),
      .disp_st_valid (disp_st_valid),
      .disp_st_thread(disp_st_thread),
      .disp_st_pos   (disp_st_pos),
      .disp_st_ready (disp_st_ready),
      .disp_st_sq_idx(disp_st_sq_idx),
      .disp_stall    (disp_stall),
      .cmt_ld_valid  (cmt_ld_valid),
      .cmt_ld_thread (cmt_ld_thread),
      .cmt_ld_open   (cmt_ld_open),
      .cmt_ld_sq_snap(cmt_ld_sq_snap),
      .cmt_ld_ready  (cmt_ld_ready),
      .cmt_st_valid  (cmt_st_valid),
      .cmt_st_thread (cmt_st_thread),
      .cmt_st_open   (cmt_st_open),
      .sq_cmt_pos    (sq_cmt_pos),
      .cmt_st_ready  (cmt_st_ready),
      .flush_valid   (flush_valid),
      .flush_thread  (flush_thread),
      .lq_one_free   (lq_one_free),
      .lq_two_free   (lq_two_free),
      .sq_free       (sq_free),
      .lq_tail       (lq_tail),
      .sq_tail       (sq_tail),
      .ld_alloc      (ld_alloc),
      .ld_pos        (ld_pos),
      .ld_sq_snap    (ld_sq_snap),
      .st_alloc      (st_alloc),
      .st_idx        (st_idx),
      .st_lq_snap    (st_lq_snap),
      .lq_misuse     (lq_misuse),
      .sq_misuse     (sq_misuse),
      .st_misuse     (st_misuse),
      .err_core_if   (err_core_if)
  );

  // LOAD QUEUE
  lw_lq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LQ_IDX_W  (LQ_IDX_W),
      .SQ_IDX_W  (SQ_IDX_W),
      .ROB_W     (ROB_W),
      .PA_W      (PA_W)
  ) u_lq (
      .clk                (clk),
      .rst_n              (rst_n),
      .ld_alloc           (ld_alloc),
      .disp_ld_thread     (disp_ld_thread),
      .disp_ld_rob        (disp_ld_rob),
      .disp_ld_size       (disp_ld_size),
      .disp_ld_signed     (disp_ld_signed),
      .ld_pos             (ld_pos),
      .ld_sq_snap         (ld_sq_snap),
      .lq_one_free        (lq_one_free),
      .lq_two_free        (lq_two_free),
      .lq_tail            (lq_tail),
      .lq_head            (lq_head),
      .pipe_rd_thread_s1  (pipe_rd_thread_s1),
      .pipe_rd_idx_s1     (pipe_rd_idx_s1),
      .pipe_rd_valid_s1   (pipe_rd_valid_s1),
      .pipe_rd_rob_s1     (pipe_rd_rob_s1),
      .pipe_rd_size_s1    (pipe_rd_size_s1),
      .pipe_rd_signed_s1  (pipe_rd_signed_s1),
      .pipe_addr_valid_s2 (pipe_addr_valid_s2),
      .pipe_addr_thread_s2(pipe_addr_thread_s2),
      .pipe_addr_lq_idx_s2(pipe_addr_lq_idx_s2),
      .pipe_addr_pa_s2    (pipe_addr_pa_s2),
      .pipe_addr_size_s2  (pipe_addr_size_s2),
      .fwd_sq_snap_s2     (fwd_sq_snap_s2),
      .ld_rsp_valid       (ld_rsp_valid),
      .ld_rsp_thread      (ld_rsp_thread),
      .ld_rsp_lq_idx      (ld_rsp_lq_idx),
      .ld_rsp_kind        (ld_rsp_kind),
      .late_valid         (late_valid),
      .late_kind          (late_kind),
      .late_thread        (late_thread),
      .late_lq_idx        (late_lq_idx),
      .lq_valid           (lq_valid),
      .lq_state           (lq_state),
      .lq_pa              (lq_pa),
      .lq_size            (lq_size),
      .flag_set           (flag_set),
      .hazard_set         (hazard_set),
      .hazard_write       (hazard_write),
      .cmt_ld_valid       (cmt_ld_valid),
      .cmt_ld_thread      (cmt_ld_thread),
      .cmt_ld_lq_idx      (cmt_ld_lq_idx),
      .cmt_ld_ready       (cmt_ld_ready),
      .cmt_ld_open        (cmt_ld_open),
      .cmt_ld_sq_snap     (cmt_ld_sq_snap),
      .flush_valid        (flush_valid),
      .flush_thread       (flush_thread),
      .flush_rob          (flush_rob),
      .ordv_valid         (ordv_valid),
      .ordv_thread        (ordv_thread),
      .ordv_rob           (ordv_rob),
      .lq_occ             (lq_occ),
      .lq_misuse          (lq_misuse)
  );

  // LOAD ORDERING SEARCH
  lw_lq_search #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LQ_IDX_W  (LQ_IDX_W),
      .PA_W      (PA_W),
      .LINE_W    (LINE_W)
  ) u_lq_search (
      .clk                (clk),
      .rst_n              (rst_n),
      .lq_valid           (lq_valid),
      .lq_state           (lq_state),
      .lq_pa              (lq_pa),
      .lq_size            (lq_size),
      .lq_head            (lq_head),
      .pipe_addr_valid_s2 (pipe_addr_valid_s2),
      .pipe_addr_thread_s2(pipe_addr_thread_s2),
      .pipe_addr_lq_idx_s2(pipe_addr_lq_idx_s2),
      .pipe_addr_pa_s2    (pipe_addr_pa_s2),
      .st_chk_valid       (sq_wr_valid),
      .st_chk_thread      (sq_wr_thread),
      .st_chk_pa          (sq_wr_pa),
      .st_chk_size        (st_chk_size),
      .st_chk_lq_snap     (st_chk_lq_snap),
      .ntf_valid          (ntf_valid),
      .ntf_line           (ntf_line),
      .ntf_thread_mask    (ntf_thread_mask),
      .flag_set           (flag_set),
      .hazard_set         (hazard_set),
      .hazard_write       (hazard_write)
  );

  // STORE QUEUE
  lw_sq #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .LQ_IDX_W  (LQ_IDX_W),
      .SQ_IDX_W  (SQ_IDX_W),
      .ROB_W     (ROB_W),
      .PA_W      (PA_W)
  ) u_sq (
      .clk            (clk),
      .rst_n          (rst_n),
      .st_alloc       (st_alloc),
      .disp_st_thread (disp_st_thread),
      .disp_st_rob    (disp_st_rob),
      .disp_st_op     (disp_st_op),
      .disp_st_size   (disp_st_size),
      .st_idx         (st_idx),
      .st_lq_snap     (st_lq_snap),
      .sq_free        (sq_free),
      .sq_tail        (sq_tail),
      .sq_head        (sq_head),
      .sq_rd_thread   (sq_rd_thread),
      .sq_rd_idx      (sq_rd_idx),
      .sq_rd_valid    (sq_rd_valid),
      .sq_rd_op       (sq_rd_op),
      .sq_rd_size     (sq_rd_size),
      .sq_rd_rob      (sq_rd_rob),
      .sq_rd_lq_snap  (sq_rd_lq_snap),
      .sq_wr_valid    (sq_wr_valid),
      .sq_wr_thread   (sq_wr_thread),
      .sq_wr_idx      (sq_wr_idx),
      .sq_wr_pa       (sq_wr_pa),
      .sq_wr_data     (sq_wr_data),
      .sq_store_known (sq_store_known),
      .sq_barrier     (sq_barrier),
      .sq_pa          (sq_pa),
      .sq_size        (sq_size),
      .sq_data        (sq_data),
      .cmt_st_valid   (cmt_st_valid),
      .cmt_st_thread  (cmt_st_thread),
      .cmt_st_sq_idx  (cmt_st_sq_idx),
      .cmt_st_ready   (cmt_st_ready),
      .late_valid     (late_valid),
      .late_kind      (late_kind),
      .late_thread    (late_thread),
      .late_sq_idx    (late_sq_idx),
      .cmt_st_open    (cmt_st_open),
      .sq_cmt_pos     (sq_cmt_pos),
      .csb_cmt_valid  (csb_cmt_valid),
      .csb_cmt_thread (csb_cmt_thread),
      .csb_cmt_pa     (csb_cmt_pa),
      .csb_cmt_size   (csb_cmt_size),
      .csb_cmt_data   (csb_cmt_data),
      .csb_cmt_ready  (csb_cmt_ready),
      .csb_thread_busy(csb_thread_busy),
      .st_drained     (st_drained),
      .flush_valid    (flush_valid),
      .flush_thread   (flush_thread),
      .flush_rob      (flush_rob),
      .sq_occ         (sq_occ),
      .sq_misuse      (sq_misuse)
  );

  // FORWARDING SEARCH, PIPE 0
  lw_sq_fwd #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SQ_IDX_W  (SQ_IDX_W),
      .PA_W      (PA_W)
  ) u_fwd0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .ld_valid_s2    (pipe_addr_valid_s2[0]),
      .ld_thread_s2   (pipe_addr_thread_s2[0]),
      .ld_pa_s2       (pipe_addr_pa_s2[0+:PA_W]),
      .ld_size_s2     (pipe_addr_size_s2[0+:2]),
      .ld_sq_snap_s2  (fwd_sq_snap_s2[0+:SQ_PTR_W]),
      .sq_store_known (sq_store_known),
      .sq_barrier     (sq_barrier),
      .sq_pa          (sq_pa),
      .sq_size        (sq_size),
      .sq_data        (sq_data),
      .sq_head        (sq_head),
      .fwd_hit_s3     (pipe_fwd_hit_s3[0]),
      .fwd_partial_s3 (pipe_fwd_partial_s3[0]),
      .fwd_data_s3    (pipe_fwd_data_s3[0+:64]),
      .order_replay_s3(pipe_order_replay_s3[0])
  );

  // FORWARDING SEARCH, PIPE 1
  lw_sq_fwd #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SQ_IDX_W  (SQ_IDX_W),
      .PA_W      (PA_W)
  ) u_fwd1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .ld_valid_s2    (pipe_addr_valid_s2[1]),
      .ld_thread_s2   (pipe_addr_thread_s2[1]),
      .ld_pa_s2       (pipe_addr_pa_s2[PA_W+:PA_W]),
      .ld_size_s2     (pipe_addr_size_s2[2+:2]),
      .ld_sq_snap_s2  (fwd_sq_snap_s2[SQ_PTR_W+:SQ_PTR_W]),
      .sq_store_known (sq_store_known),
      .sq_barrier     (sq_barrier),
      .sq_pa          (sq_pa),
      .sq_size        (sq_size),
      .sq_data        (sq_data),
      .sq_head        (sq_head),
      .fwd_hit_s3     (pipe_fwd_hit_s3[1]),
      .fwd_partial_s3 (pipe_fwd_partial_s3[1]),
      .fwd_data_s3    (pipe_fwd_data_s3[64+:64]),
      .order_replay_s3(pipe_order_replay_s3[1])
  );

  // STORE PIPE
  lw_st_pipe #(
      .LQ_IDX_W(LQ_IDX_W),
      .SQ_IDX_W(SQ_IDX_W),
      .ROB_W   (ROB_W),
      .PA_W    (PA_W)
  ) u_st_pipe (
      .clk                (clk),
      .rst_n              (rst_n),
      .st_iss_valid       (st_iss_valid),
      .st_iss_thread      (st_iss_thread),
      .st_iss_sq_idx      (st_iss_sq_idx),
      .st_iss_base        (st_iss_base),
      .st_iss_offset      (st_iss_offset),
      .st_iss_data        (st_iss_data),
      .st_iss_ready       (st_iss_ready),
      .sq_rd_thread       (sq_rd_thread),
      .sq_rd_idx          (sq_rd_idx),
      .sq_rd_valid        (sq_rd_valid),
      .sq_rd_op           (sq_rd_op),
      .sq_rd_size         (sq_rd_size),
      .sq_rd_rob          (sq_rd_rob),
      .sq_rd_lq_snap      (sq_rd_lq_snap),
      .st_tlb_req_s1      (st_tlb_req_s1),
      .st_tlb_thread_s1   (st_tlb_thread_s1),
      .st_tlb_write_s1    (st_tlb_write_s1),
      .st_tlb_hit_s2      (st_tlb_hit_s2),
      .st_tlb_pa_s2       (st_tlb_pa_s2),
      .st_tlb_exc_s2      (st_tlb_exc_s2),
      .st_tlb_exc_cause_s2(st_tlb_exc_cause_s2),
      .sq_wr_valid        (sq_wr_valid),
      .sq_wr_thread       (sq_wr_thread),
      .sq_wr_idx          (sq_wr_idx),
      .sq_wr_pa           (sq_wr_pa),
      .sq_wr_data         (sq_wr_data),
      .st_chk_size        (st_chk_size),
      .st_chk_lq_snap     (st_chk_lq_snap),
      .st_rsp_valid       (st_rsp_valid),
      .st_rsp_thread      (st_rsp_thread),
      .st_rsp_rob         (st_rsp_rob),
      .st_rsp_sq_idx      (st_rsp_sq_idx),
      .st_rsp_kind        (st_rsp_kind),
      .st_rsp_cause       (st_rsp_cause),
      .flush_valid        (flush_valid),
      .flush_thread       (flush_thread),
      .flush_rob          (flush_rob),
      .amo_valid          (amo_valid),
      .amo_thread         (amo_thread),
      .amo_sq_idx         (amo_sq_idx),
      .amo_rob            (amo_rob),
      .amo_op             (amo_op),
      .amo_size           (amo_size),
      .amo_pa             (amo_pa),
      .amo_data           (amo_data),
      .st_misuse          (st_misuse)
  );

endmodule
