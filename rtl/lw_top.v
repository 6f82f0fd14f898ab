// Leeward-LSU top level: unit instances and the wires between them.
module lw_top #(
    parameter LQ_ENTRIES     = 32,  // per thread
    parameter SQ_ENTRIES     = 24,  // per thread
    parameter CSB_ENTRIES    = 16,
    parameter CSB_THREAD_MAX = 12,
    parameter MSHRS          = 16,
    parameter TARGETS        = 8,
    parameter FILL_BUFFERS   = 4,
    parameter WBB_ENTRIES    = 8,
    parameter WBB_THREAD_MAX = 6,
    parameter SETS           = 64,
    parameter TLB_ENTRIES    = 32,
    parameter PA_W           = 44,
    parameter ROB_W          = 8,
    parameter ASID_W         = 16,
    parameter LQ_IDX_W       = $clog2(LQ_ENTRIES),
    parameter SQ_IDX_W       = $clog2(SQ_ENTRIES),
    parameter CSB_IDX_W      = $clog2(CSB_ENTRIES),
    parameter MSHR_IDX_W     = $clog2(MSHRS),
    parameter WBB_IDX_W      = $clog2(WBB_ENTRIES),
    parameter SET_W          = $clog2(SETS),
    parameter TAG_W          = PA_W - 6 - SET_W,
    parameter LINE_W         = PA_W - 6,
    parameter SRC_W          = (MSHR_IDX_W > WBB_IDX_W) ? MSHR_IDX_W : WBB_IDX_W
) (
    input  wire                    clk,
    input  wire                    rst_n,

    // DISPATCH
    input  wire [1:0]              disp_ld_valid,
    input  wire [1:0]              disp_ld_thread,
    input  wire [2*ROB_W-1:0]      disp_ld_rob,
    input  wire [3:0]              disp_ld_size,
    input  wire [1:0]              disp_ld_signed,
    output wire [1:0]              disp_ld_ready,
    output wire [2*LQ_IDX_W-1:0]   disp_ld_lq_idx,
    input  wire                    disp_st_valid,
    input  wire                    disp_st_thread,
    input  wire [ROB_W-1:0]        disp_st_rob,
    input  wire [2:0]              disp_st_op,
    input  wire [3:0]              disp_st_amo_func,
    input  wire [1:0]              disp_st_size,
    input  wire [1:0]              disp_st_pos,
    output wire                    disp_st_ready,
    output wire [SQ_IDX_W-1:0]     disp_st_sq_idx,

    // LOAD ISSUE
    input  wire [1:0]              iss_ld_valid,
    input  wire [1:0]              iss_ld_thread,
    input  wire [2*LQ_IDX_W-1:0]   iss_ld_lq_idx,
    input  wire [127:0]            iss_ld_base,
    input  wire [23:0]             iss_ld_offset,
    output wire [1:0]              iss_ld_ready,

    // LOAD RESPONSE
    output wire [1:0]              ld_rsp_valid,
    output wire [1:0]              ld_rsp_thread,
    output wire [2*ROB_W-1:0]      ld_rsp_rob,
    output wire [2*LQ_IDX_W-1:0]   ld_rsp_lq_idx,
    output wire [3:0]              ld_rsp_kind,
    output wire [5:0]              ld_rsp_cause,
    output wire [127:0]            ld_rsp_data,

    // STORE ISSUE AND RESPONSE
    input  wire                    st_iss_valid,
    input  wire                    st_iss_thread,
    input  wire [SQ_IDX_W-1:0]     st_iss_sq_idx,
    input  wire [63:0]             st_iss_base,
    input  wire [11:0]             st_iss_offset,
    input  wire [63:0]             st_iss_data,
    output wire                    st_iss_ready,
    output wire                    st_rsp_valid,
    output wire                    st_rsp_thread,
    output wire [ROB_W-1:0]        st_rsp_rob,
    output wire [SQ_IDX_W-1:0]     st_rsp_sq_idx,
    output wire [1:0]              st_rsp_kind,
    output wire [2:0]              st_rsp_cause,

    // LATE RESPONSE
    output wire                    late_valid,
    output wire                    late_kind,
    output wire                    late_thread,
    output wire [ROB_W-1:0]        late_rob,
    output wire [LQ_IDX_W-1:0]     late_lq_idx,
    output wire [SQ_IDX_W-1:0]     late_sq_idx,
    output wire [63:0]             late_data,

    // ORDER VIOLATION
    output wire                    ordv_valid,
    output wire                    ordv_thread,
    output wire [ROB_W-1:0]        ordv_rob,

    // COMMIT
    input  wire [1:0]              cmt_ld_valid,
    input  wire [1:0]              cmt_ld_thread,
    input  wire [2*LQ_IDX_W-1:0]   cmt_ld_lq_idx,
    output wire [1:0]              cmt_ld_ready,
    input  wire                    cmt_st_valid,
    input  wire                    cmt_st_thread,
    input  wire [SQ_IDX_W-1:0]     cmt_st_sq_idx,
    output wire                    cmt_st_ready,

    // FLUSH
    input  wire                    flush_valid,
    input  wire                    flush_thread,
    input  wire [ROB_W-1:0]        flush_rob,

    // THREAD CONTEXT
    input  wire [7:0]              ctx_satp_mode,
    input  wire [2*ASID_W-1:0]     ctx_asid,
    input  wire [3:0]              ctx_priv,
    input  wire [1:0]              ctx_sum,
    input  wire [1:0]              ctx_mxr,

    // SFENCE.VMA
    input  wire                    sfence_valid,
    input  wire                    sfence_thread,
    input  wire                    sfence_asid_valid,
    input  wire [ASID_W-1:0]       sfence_asid,
    input  wire                    sfence_va_valid,
    input  wire [63:0]             sfence_va,
    output wire                    sfence_ready,

    // PAGE WALKER
    output wire                    ptw_req_valid,
    input  wire                    ptw_req_ready,
    output wire                    ptw_req_thread,
    output wire [ASID_W-1:0]       ptw_req_asid,
    output wire [26:0]             ptw_req_vpn,
    input  wire                    ptw_rsp_valid,
    input  wire                    ptw_rsp_thread,
    input  wire [43:0]             ptw_rsp_ppn,
    input  wire [1:0]              ptw_rsp_level,
    input  wire [7:0]              ptw_rsp_perm,
    input  wire [1:0]              ptw_rsp_fault,

    // CSR BUS
    input  wire                    csr_valid,
    input  wire                    csr_write,
    input  wire [11:0]             csr_addr,
    input  wire [63:0]             csr_wdata,
    output wire                    csr_ready,
    output wire                    csr_rvalid,
    output wire [63:0]             csr_rdata,

    // L2 ACQUIRE
    output wire                    acq_valid,
    input  wire                    acq_ready,
    output wire [1:0]              acq_op,
    output wire [PA_W-1:0]         acq_addr,
    output wire [SRC_W-1:0]        acq_source,

    // L2 GRANT
    input  wire                    gnt_valid,
    output wire                    gnt_ready,
    input  wire [1:0]              gnt_op,
    input  wire [1:0]              gnt_param,
    input  wire [SRC_W-1:0]        gnt_source,
    input  wire                    gnt_beat,
    input  wire [255:0]            gnt_data,

    // L2 RELEASE
    output wire                    rel_valid,
    input  wire                    rel_ready,
    output wire [1:0]              rel_op,
    output wire [1:0]              rel_param,
    output wire [PA_W-1:0]         rel_addr,
    output wire [SRC_W-1:0]        rel_source,
    output wire                    rel_beat,
    output wire [255:0]            rel_data,

    // L2 PROBE
    input  wire                    prb_valid,
    output wire                    prb_ready,
    input  wire                    prb_op,
    input  wire [PA_W-1:0]         prb_addr,

    // ERROR
    output wire                    status_error
);

  // Only the client numbers and the pin count of the shared encodings are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RESET
  wire                             rst_sync_n;

  // LOAD QUEUE READ IN S1
  wire [1:0]                       pipe_lq_rd_thread_s1;
  wire [2*LQ_IDX_W-1:0]            pipe_lq_rd_idx_s1;
  wire [1:0]                       lsq_rd_valid_s1;
  wire [2*ROB_W-1:0]               lsq_rd_rob_s1;
  wire [3:0]                       lsq_rd_size_s1;
  wire [1:0]                       lsq_rd_signed_s1;

  // TRANSLATION
  wire [2:0]                       tlb_req_s1;
  wire [2:0]                       tlb_thread_s1;
  wire [191:0]                     tlb_base_s1 = {st_iss_base, iss_ld_base};
  wire [35:0]                      tlb_offset_s1 = {st_iss_offset, iss_ld_offset};
  wire [2:0]                       tlb_hit_s2;
  wire [3*PA_W-1:0]                tlb_pa_s2;
  wire [2:0]                       tlb_exc_s2;
  wire [8:0]                       tlb_exc_cause_s2;
  wire                             tlb_port1_busy;
  wire                             tlb_write_s1;
  wire [1:0]                       lsq_st_drained;

  // TAG READ
  wire [1:0]                       pipe_tag_rd_s1;
  wire [2*SET_W-1:0]               pipe_tag_set_s1;
  wire [2*8*TAG_W-1:0]             arr_tag_row_s2;
  wire [31:0]                      arr_state_row_s2;

  // LOAD BANK ACCESS
  wire [1:0]                       pipe_bank_req_s2;
  wire [15:0]                      pipe_bank_mask_s2;
  wire [5:0]                       pipe_bank_way_s2;
  wire [2*SET_W-1:0]               pipe_bank_set_s2;
  wire [1:0]                       pipe_bank_thread_s2;
  wire [1:0]                       arr_bank_gnt_s2;
  wire [1023:0]                    arr_bank_data_s3;

  // LOAD ADDRESS IN S2
  wire [1:0]                       pipe_addr_valid_s2;
  wire [1:0]                       pipe_addr_thread_s2;
  wire [2*LQ_IDX_W-1:0]            pipe_addr_lq_idx_s2;
  wire [2*PA_W-1:0]                pipe_addr_pa_s2;
  wire [3:0]                       pipe_addr_size_s2;

  // STORE QUEUE FORWARDING AND ORDER
  wire [1:0]                       lsq_fwd_hit_s3;
  wire [1:0]                       lsq_fwd_partial_s3;
  wire [127:0]                     lsq_fwd_data_s3;
  wire [1:0]                       lsq_order_replay_s3;

  // COMMITTED STORE BUFFER FORWARDING
  wire [15:0]                      csb_fwd_mask_s3;
  wire [127:0]                     csb_fwd_data_s3;

  // MISS REQUEST AND ANSWER
  wire [1:0]                       pipe_miss_valid_s3;
  wire [1:0]                       pipe_miss_alloc_s3;
  wire [1:0]                       pipe_miss_thread_s3;
  wire [2*LQ_IDX_W-1:0]            pipe_miss_lq_idx_s3;
  wire [2*ROB_W-1:0]               pipe_miss_rob_s3;
  wire [2*PA_W-1:0]                pipe_miss_pa_s3;
  wire [3:0]                       pipe_miss_size_s3;
  wire [1:0]                       pipe_miss_signed_s3;
  wire [1:0]                       mshr_rsp_valid_s4;
  wire [3:0]                       mshr_rsp_kind_s4;
  wire [127:0]                     mshr_rsp_data_s4;

  // REPLACEMENT TOUCH (pipe 0, pipe 1, install)
  wire [2:0]                       evict_touch_valid;
  wire [3*SET_W-1:0]               evict_touch_set;
  wire [8:0]                       evict_touch_way;

  // COMMIT TO THE CSB
  wire                             lsq_cmt_valid;
  wire                             lsq_cmt_thread;
  wire [PA_W-1:0]                  lsq_cmt_pa;
  wire [1:0]                       lsq_cmt_size;
  wire [63:0]                      lsq_cmt_data;
  wire                             csb_cmt_ready;
  wire [1:0]                       csb_thread_busy;

  // ORDERING NOTIFICATIONS (evict, probe, drain, atomic)
  wire [3:0]                       ntf_valid;
  wire [4*LINE_W-1:0]              ntf_line;
  wire [7:0]                       ntf_thread_mask;

  // MAINTENANCE LOOKUP (probe, drain, atomic, prefetch)
  wire [3:0]                       mnt_req;
  wire [4*SET_W-1:0]               mnt_set;
  wire [4*TAG_W-1:0]               mnt_tag;
  wire [3:0]                       arr_mnt_gnt;
  wire [3:0]                       arr_mnt_rsp_valid;
  wire [3:0]                       arr_mnt_rsp_hit;
  // The prefetcher needs only the hit of its lookup, so its way and state lanes are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0]                      arr_mnt_rsp_way;
  wire [7:0]                       arr_mnt_rsp_state;
  /* verilator lint_on UNUSEDSIGNAL */

  // STRIDE PREFETCHER
  wire [1:0]                       pf_enable;
  wire [7:0]                       pf_degree;
  wire [1:0]                       pf_trn_valid_s3;
  wire [1:0]                       pf_trn_useful_s3;
  wire [1:0]                       pf_use_valid;
  wire [2*SET_W-1:0]               pf_use_set;
  wire [5:0]                       pf_use_way;
  wire [1:0]                       pf_use_thread;
  wire [2*LINE_W-1:0]              pf_use_line;
  wire [1:0]                       pf_use_first;
  wire                             pf_inst;
  wire                             pf_vic_line_valid;
  wire [LINE_W-1:0]                pf_vic_line;
  wire                             pf_req_valid;
  wire                             pf_req_thread;
  wire [LINE_W-1:0]                pf_req_line;
  wire                             pf_req_grant;
  wire [1:0]                       pf_sent;
  wire [1:0]                       pf_cnt_sent;
  wire [3:0]                       pf_cnt_useful;
  wire [5:0]                       pf_cnt_drop;

  // STATE WRITES (probe, drain, atomic)
  wire [2:0]                       stw_valid;
  wire [3*SET_W-1:0]               stw_set;
  wire [8:0]                       stw_way;
  wire [5:0]                       stw_state;

  // BACKGROUND BANK TRAFFIC (refill, drain write, write-back, probe, atomics, drain read)
  wire [LW_BG_CLIENTS-1:0]         bg_req;
  wire [LW_BG_CLIENTS-1:0]         bg_write;
  wire [LW_BG_CLIENTS-1:0]         bg_thread;
  wire [8*LW_BG_CLIENTS-1:0]       bg_mask;
  wire [LW_BG_CLIENTS*SET_W-1:0]   bg_set;
  wire [3*LW_BG_CLIENTS-1:0]       bg_way;
  wire [512*LW_BG_CLIENTS-1:0]     bg_wdata;
  wire [8*LW_BG_CLIENTS-1:0]       arr_bg_gnt;
  // The refill and drain write clients only write, so their read lanes are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [512*LW_BG_CLIENTS-1:0]     arr_bg_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // INSTALL
  wire                             mshr_inst_valid;
  wire [SET_W-1:0]                 mshr_inst_set;
  wire [2:0]                       mshr_inst_way;
  wire [TAG_W-1:0]                 mshr_inst_tag;
  wire [1:0]                       mshr_inst_state;

  // VICTIM CHOICE
  wire                             mshr_vic_req_valid;
  wire [MSHR_IDX_W-1:0]            mshr_vic_req_mshr;
  wire                             mshr_vic_req_thread;
  wire [SET_W-1:0]                 mshr_vic_req_set;
  wire                             evict_vic_gnt;
  wire [2:0]                       evict_vic_way;
  wire                             evict_vic_settled_valid;
  wire [MSHR_IDX_W-1:0]            evict_vic_settled_mshr;
  wire [MSHRS-1:0]                 mshr_rsv_valid;
  wire [MSHRS*SET_W-1:0]           mshr_rsv_set;
  wire [MSHRS*3-1:0]               mshr_rsv_way;
  wire [SET_W-1:0]                 evict_arr_set;
  wire [8*TAG_W-1:0]               arr_vic_tag_row;
  wire [15:0]                      arr_vic_state_row;
  wire                             evict_inv_valid;
  wire [SET_W-1:0]                 evict_inv_set;
  wire [2:0]                       evict_inv_way;
  wire [WBB_ENTRIES-1:0]           evict_wbb_valid;
  wire [WBB_ENTRIES*LINE_W-1:0]    evict_wbb_line;

  // PINS
  wire [LW_DRAIN_PINS-1:0]         pin_valid;
  wire [LW_DRAIN_PINS*SET_W-1:0]   pin_set;
  wire [LW_DRAIN_PINS*3-1:0]       pin_way;
  wire                             probe_pin_valid;
  wire [SET_W-1:0]                 probe_pin_set;
  wire [2:0]                       probe_pin_way;

  // DRAIN CLIENTS
  assign bg_write[LW_BG_DRAIN]                   = 1'b1;
  assign bg_write[LW_BG_DRAIN_READ]              = 1'b0;
  assign bg_wdata[512*LW_BG_DRAIN_READ+:512]     = {512{1'b0}};

  // STORE MISSES
  wire                             csb_sm_req_valid;
  wire                             csb_sm_req_thread;
  wire [CSB_IDX_W-1:0]             csb_sm_req_idx;
  wire [LINE_W-1:0]                csb_sm_req_line;
  wire                             csb_sm_req_upgrade;
  wire [2:0]                       csb_sm_req_way;
  wire                             mshr_sm_req_ready;
  wire                             mshr_sm_fill_valid;
  wire [CSB_IDX_W-1:0]             mshr_sm_fill_idx;
  wire [2:0]                       mshr_sm_fill_way;
  wire                             csb_sm_done_valid;
  wire [CSB_IDX_W-1:0]             csb_sm_done_idx;
  wire [LINE_W-1:0]                csb_line_chk_line;
  wire                             mshr_line_chk_busy;
  wire                             port_sm_req_valid;
  wire                             port_sm_req_thread;
  wire [CSB_IDX_W:0]               port_sm_req_idx;
  wire [LINE_W-1:0]                port_sm_req_line;
  wire                             port_sm_req_upgrade;
  wire [2:0]                       port_sm_req_way;
  wire                             port_csb_sm_req_ready;
  wire                             mshr_sm_fill_valid_all;
  wire [CSB_IDX_W:0]               mshr_sm_fill_idx_all;
  wire [2:0]                       mshr_sm_fill_way_all;
  wire                             port_sm_done_valid;
  wire [CSB_IDX_W:0]               port_sm_done_idx;

  // LATE ANSWERS OF THE MSHR FILE
  wire                             mshr_late_valid;
  wire                             mshr_late_kind;
  wire                             mshr_late_thread;
  wire [ROB_W-1:0]                 mshr_late_rob;
  wire [LQ_IDX_W-1:0]              mshr_late_lq_idx;
  wire [SQ_IDX_W-1:0]              mshr_late_sq_idx;
  wire [63:0]                      mshr_late_data;

  // ATOMICS
  wire                             lsq_amo_valid;
  wire                             lsq_amo_thread;
  wire [SQ_IDX_W-1:0]              lsq_amo_sq_idx;
  wire [ROB_W-1:0]                 lsq_amo_rob;
  wire [2:0]                       lsq_amo_op;
  wire [1:0]                       lsq_amo_size;
  wire [PA_W-1:0]                  lsq_amo_pa;
  wire [63:0]                      lsq_amo_data;
  wire                             amo_lock_valid;
  wire [SET_W-1:0]                 amo_lock_set;
  wire [2:0]                       amo_lock_way;
  wire                             amo_keep_valid;
  wire [SET_W-1:0]                 amo_keep_set;
  wire [2:0]                       amo_keep_way;
  wire [1:0]                       amo_hold_valid;
  wire [2*LINE_W-1:0]              amo_hold_line;
  wire                             coh_prb_busy_valid;
  wire [LINE_W-1:0]                coh_prb_busy_line;
  wire                             amo_sm_req_valid;
  wire                             amo_sm_req_thread;
  wire [LINE_W-1:0]                amo_sm_req_line;
  wire                             amo_sm_req_upgrade;
  wire [2:0]                       amo_sm_req_way;
  wire                             port_amo_sm_req_ready;
  wire                             port_amo_sm_fill_valid;
  wire [2:0]                       port_amo_sm_fill_way;
  wire                             amo_sm_done_valid;
  wire                             port_amo_sm_done_ready;
  wire                             amo_late_req;
  wire                             amo_late_valid;
  wire                             amo_late_thread;
  wire [ROB_W-1:0]                 amo_late_rob;
  wire [SQ_IDX_W-1:0]              amo_late_sq_idx;
  wire [63:0]                      amo_late_data;
  wire [1:0]                       amo_ev_atomic;
  wire [1:0]                       amo_ev_sc_fail;

  // ACQUIRE, GRANT AND GRANTACK BETWEEN MSHRS AND THE AGENT
  wire                             mshr_acq_valid;
  wire [1:0]                       mshr_acq_op;
  wire [PA_W-1:0]                  mshr_acq_addr;
  wire [SRC_W-1:0]                 mshr_acq_source;
  wire                             coh_acq_ready;
  wire                             coh_gnt_valid;
  wire [1:0]                       coh_gnt_op;
  wire [1:0]                       coh_gnt_param;
  wire [SRC_W-1:0]                 coh_gnt_source;
  wire                             coh_gnt_beat;
  wire [255:0]                     coh_gnt_data;
  wire                             mshr_gnt_ready;
  wire                             mshr_gack_valid;
  wire [PA_W-1:0]                  mshr_gack_addr;
  wire [SRC_W-1:0]                 mshr_gack_source;
  wire                             coh_gack_ready;

  // WRITE-BACK BUFFER AND THE AGENT
  wire                             evict_rel_valid;
  wire                             evict_rel_beat;
  wire [LINE_W-1:0]                evict_rel_line;
  wire [WBB_IDX_W-1:0]             evict_rel_source;
  wire [255:0]                     evict_rel_data;
  wire                             coh_rel_ready;
  wire                             coh_rack_valid;
  wire [WBB_IDX_W-1:0]             coh_rack_source;
  wire [LINE_W-1:0]                coh_prb_chk_line;
  wire                             evict_prb_wbb_hit;
  wire [WBB_IDX_W-1:0]             evict_prb_wbb_idx;
  wire                             evict_prb_wbb_ready;
  wire                             evict_prb_wbb_sent;
  wire [511:0]                     evict_prb_wbb_data;
  wire                             coh_prb_wbb_drop;
  wire [WBB_IDX_W-1:0]             coh_prb_wbb_drop_idx;

  // CONFIGURATION, COUNTERS AND ERRORS
  wire [7:0]                       csr_way_mask_t0;
  wire [7:0]                       csr_way_mask_t1;
  wire [3:0]                       csr_mshr_floor;
  wire [2*(LQ_IDX_W+1)-1:0]        lsq_lq_occ;
  wire [2*(SQ_IDX_W+1)-1:0]        lsq_sq_occ;
  wire [2*(CSB_IDX_W+1)-1:0]       csb_occ;
  wire [2*(MSHR_IDX_W+1)-1:0]      mshr_occ;
  wire [1:0]                       lsq_disp_stall;
  wire                             lsq_err_core_if;
  wire [1:0]                       pipe_err_core_if;
  wire                             mshr_err;
  wire                             coh_err_protocol;

  lw_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .rst_n_out (rst_sync_n)
  );

  // LOAD AND STORE QUEUES
  lw_lsq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LQ_IDX_W  (LQ_IDX_W),
      .SQ_IDX_W  (SQ_IDX_W),
      .ROB_W     (ROB_W),
      .PA_W      (PA_W),
      .LINE_W    (LINE_W)
  ) u_lsq (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .disp_ld_valid        (disp_ld_valid),
      .disp_ld_thread       (disp_ld_thread),
      .disp_ld_rob          (disp_ld_rob),
      .disp_ld_size         (disp_ld_size),
      .disp_ld_signed       (disp_ld_signed),
      .disp_ld_ready        (disp_ld_ready),
      .disp_ld_lq_idx       (disp_ld_lq_idx),
      .disp_st_valid        (disp_st_valid),
      .disp_st_thread       (disp_st_thread),
      .disp_st_rob          (disp_st_rob),
      .disp_st_op           (disp_st_op),
      .disp_st_amo_func     (disp_st_amo_func),
      .disp_st_size         (disp_st_size),
      .disp_st_pos          (disp_st_pos),
      .disp_st_ready        (disp_st_ready),
      .disp_st_sq_idx       (disp_st_sq_idx),
      .st_iss_valid         (st_iss_valid),
      .st_iss_thread        (st_iss_thread),
      .st_iss_sq_idx        (st_iss_sq_idx),
      .st_iss_base          (st_iss_base[5:0]),
      .st_iss_offset        (st_iss_offset[5:0]),
      .st_iss_data          (st_iss_data),
      .st_iss_ready         (st_iss_ready),
      .st_rsp_valid         (st_rsp_valid),
      .st_rsp_thread        (st_rsp_thread),
      .st_rsp_rob           (st_rsp_rob),
      .st_rsp_sq_idx        (st_rsp_sq_idx),
      .st_rsp_kind          (st_rsp_kind),
      .st_rsp_cause         (st_rsp_cause),
      .cmt_ld_valid         (cmt_ld_valid),
      .cmt_ld_thread        (cmt_ld_thread),
      .cmt_ld_lq_idx        (cmt_ld_lq_idx),
      .cmt_ld_ready         (cmt_ld_ready),
      .cmt_st_valid         (cmt_st_valid),
      .cmt_st_thread        (cmt_st_thread),
      .cmt_st_sq_idx        (cmt_st_sq_idx),
      .cmt_st_ready         (cmt_st_ready),
      .flush_valid          (flush_valid),
      .flush_thread         (flush_thread),
      .flush_rob            (flush_rob),
      .ordv_valid           (ordv_valid),
      .ordv_thread          (ordv_thread),
      .ordv_rob             (ordv_rob),
      .pipe_rd_thread_s1    (pipe_lq_rd_thread_s1),
      .pipe_rd_idx_s1       (pipe_lq_rd_idx_s1),
      .pipe_rd_valid_s1     (lsq_rd_valid_s1),
      .pipe_rd_rob_s1       (lsq_rd_rob_s1),
      .pipe_rd_size_s1      (lsq_rd_size_s1),
      .pipe_rd_signed_s1    (lsq_rd_signed_s1),
      .pipe_addr_valid_s2   (pipe_addr_valid_s2),
      .pipe_addr_thread_s2  (pipe_addr_thread_s2),
      .pipe_addr_lq_idx_s2  (pipe_addr_lq_idx_s2),
      .pipe_addr_pa_s2      (pipe_addr_pa_s2),
      .pipe_addr_size_s2    (pipe_addr_size_s2),
      .pipe_fwd_hit_s3      (lsq_fwd_hit_s3),
      .pipe_fwd_partial_s3  (lsq_fwd_partial_s3),
      .pipe_fwd_data_s3     (lsq_fwd_data_s3),
      .pipe_order_replay_s3 (lsq_order_replay_s3),
      .ld_rsp_valid         (ld_rsp_valid),
      .ld_rsp_thread        (ld_rsp_thread),
      .ld_rsp_lq_idx        (ld_rsp_lq_idx),
      .ld_rsp_kind          (ld_rsp_kind),
      .late_valid           (late_valid),
      .late_kind            (late_kind),
      .late_thread          (late_thread),
      .late_lq_idx          (late_lq_idx),
      .late_sq_idx          (late_sq_idx),
      .st_tlb_req_s1        (tlb_req_s1[2]),
      .st_tlb_thread_s1     (tlb_thread_s1[2]),
      .st_tlb_write_s1      (tlb_write_s1),
      .st_tlb_hit_s2        (tlb_hit_s2[2]),
      .st_tlb_pa_s2         (tlb_pa_s2[2*PA_W+:PA_W]),
      .st_tlb_exc_s2        (tlb_exc_s2[2]),
      .st_tlb_exc_cause_s2  (tlb_exc_cause_s2[6+:3]),
      .csb_cmt_valid        (lsq_cmt_valid),
      .csb_cmt_thread       (lsq_cmt_thread),
      .csb_cmt_pa           (lsq_cmt_pa),
      .csb_cmt_size         (lsq_cmt_size),
      .csb_cmt_data         (lsq_cmt_data),
      .csb_cmt_ready        (csb_cmt_ready),
      .csb_thread_busy      (csb_thread_busy),
      .st_drained           (lsq_st_drained),
      .ntf_valid            (ntf_valid),
      .ntf_line             (ntf_line),
      .ntf_thread_mask      (ntf_thread_mask),
      .amo_valid            (lsq_amo_valid),
      .amo_thread           (lsq_amo_thread),
      .amo_sq_idx           (lsq_amo_sq_idx),
      .amo_rob              (lsq_amo_rob),
      .amo_op               (lsq_amo_op),
      .amo_size             (lsq_amo_size),
      .amo_pa               (lsq_amo_pa),
      .amo_data             (lsq_amo_data),
      .lq_occ               (lsq_lq_occ),
      .sq_occ               (lsq_sq_occ),
      .disp_stall           (lsq_disp_stall),
      .err_core_if          (lsq_err_core_if)
  );

  // LOAD PIPE 0
  lw_load_pipe #(
      .PIPE_ID (0),
      .LQ_IDX_W(LQ_IDX_W),
      .ROB_W   (ROB_W),
      .PA_W    (PA_W),
      .SET_W   (SET_W),
      .TAG_W   (TAG_W)
  ) u_pipe0 (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .port_busy         (1'b0),
      .iss_valid         (iss_ld_valid[0]),
      .iss_thread        (iss_ld_thread[0]),
      .iss_lq_idx        (iss_ld_lq_idx[0+:LQ_IDX_W]),
      .iss_base          (iss_ld_base[0+:12]),
      .iss_offset        (iss_ld_offset[0+:12]),
      .iss_ready         (iss_ld_ready[0]),
      .rsp_valid         (ld_rsp_valid[0]),
      .rsp_thread        (ld_rsp_thread[0]),
      .rsp_rob           (ld_rsp_rob[0+:ROB_W]),
      .rsp_lq_idx        (ld_rsp_lq_idx[0+:LQ_IDX_W]),
      .rsp_kind          (ld_rsp_kind[0+:2]),
      .rsp_cause         (ld_rsp_cause[0+:3]),
      .rsp_data          (ld_rsp_data[0+:64]),
      .flush_valid       (flush_valid),
      .flush_thread      (flush_thread),
      .flush_rob         (flush_rob),
      .lq_rd_thread_s1   (pipe_lq_rd_thread_s1[0]),
      .lq_rd_idx_s1      (pipe_lq_rd_idx_s1[0+:LQ_IDX_W]),
      .lq_rd_valid_s1    (lsq_rd_valid_s1[0]),
      .lq_rd_rob_s1      (lsq_rd_rob_s1[0+:ROB_W]),
      .lq_rd_size_s1     (lsq_rd_size_s1[0+:2]),
      .lq_rd_signed_s1   (lsq_rd_signed_s1[0]),
      .tlb_req_s1        (tlb_req_s1[0]),
      .tlb_thread_s1     (tlb_thread_s1[0]),
      .tlb_hit_s2        (tlb_hit_s2[0]),
      .tlb_pa_s2         (tlb_pa_s2[0+:PA_W]),
      .tlb_exc_s2        (tlb_exc_s2[0]),
      .tlb_exc_cause_s2  (tlb_exc_cause_s2[0+:3]),
      .tag_rd_s1         (pipe_tag_rd_s1[0]),
      .tag_set_s1        (pipe_tag_set_s1[0+:SET_W]),
      .tag_row_s2        (arr_tag_row_s2[0+:8*TAG_W]),
      .state_row_s2      (arr_state_row_s2[0+:16]),
      .bank_req_s2       (pipe_bank_req_s2[0]),
      .bank_mask_s2      (pipe_bank_mask_s2[0+:8]),
      .bank_way_s2       (pipe_bank_way_s2[0+:3]),
      .bank_set_s2       (pipe_bank_set_s2[0+:SET_W]),
      .bank_thread_s2    (pipe_bank_thread_s2[0]),
      .bank_gnt_s2       (arr_bank_gnt_s2[0]),
      .bank_data_s3      (arr_bank_data_s3[0+:512]),
      .addr_valid_s2     (pipe_addr_valid_s2[0]),
      .addr_thread_s2    (pipe_addr_thread_s2[0]),
      .addr_lq_idx_s2    (pipe_addr_lq_idx_s2[0+:LQ_IDX_W]),
      .addr_pa_s2        (pipe_addr_pa_s2[0+:PA_W]),
      .addr_size_s2      (pipe_addr_size_s2[0+:2]),
      .fwd_hit_s3        (lsq_fwd_hit_s3[0]),
      .fwd_partial_s3    (lsq_fwd_partial_s3[0]),
      .fwd_data_s3       (lsq_fwd_data_s3[0+:64]),
      .order_replay_s3   (lsq_order_replay_s3[0]),
      .csb_mask_s3       (csb_fwd_mask_s3[0+:8]),
      .csb_data_s3       (csb_fwd_data_s3[0+:64]),
      .miss_valid_s3     (pipe_miss_valid_s3[0]),
      .miss_alloc_s3     (pipe_miss_alloc_s3[0]),
      .miss_thread_s3    (pipe_miss_thread_s3[0]),
      .miss_lq_idx_s3    (pipe_miss_lq_idx_s3[0+:LQ_IDX_W]),
      .miss_rob_s3       (pipe_miss_rob_s3[0+:ROB_W]),
      .miss_pa_s3        (pipe_miss_pa_s3[0+:PA_W]),
      .miss_size_s3      (pipe_miss_size_s3[0+:2]),
      .miss_signed_s3    (pipe_miss_signed_s3[0]),
      .mshr_valid_s4     (mshr_rsp_valid_s4[0]),
      .mshr_kind_s4      (mshr_rsp_kind_s4[0+:2]),
      .mshr_data_s4      (mshr_rsp_data_s4[0+:64]),
      .hit_valid_s3      (evict_touch_valid[0]),
      .hit_set_s3        (evict_touch_set[0+:SET_W]),
      .hit_way_s3        (evict_touch_way[0+:3]),
      .pfm_use_valid     (pf_use_valid[0]),
      .pfm_use_set       (pf_use_set[0+:SET_W]),
      .pfm_use_way       (pf_use_way[0+:3]),
      .pfm_use_thread    (pf_use_thread[0]),
      .pfm_use_line      (pf_use_line[0+:LINE_W]),
      .lock_valid        (amo_lock_valid),
      .lock_set          (amo_lock_set),
      .lock_way          (amo_lock_way),
      .err_core_if       (pipe_err_core_if[0])
  );

  // LOAD PIPE 1
  lw_load_pipe #(
      .PIPE_ID (1),
      .LQ_IDX_W(LQ_IDX_W),
      .ROB_W   (ROB_W),
      .PA_W    (PA_W),
      .SET_W   (SET_W),
      .TAG_W   (TAG_W)
  ) u_pipe1 (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .port_busy         (tlb_port1_busy),
      .iss_valid         (iss_ld_valid[1]),
      .iss_thread        (iss_ld_thread[1]),
      .iss_lq_idx        (iss_ld_lq_idx[LQ_IDX_W+:LQ_IDX_W]),
      .iss_base          (iss_ld_base[64+:12]),
      .iss_offset        (iss_ld_offset[12+:12]),
      .iss_ready         (iss_ld_ready[1]),
      .rsp_valid         (ld_rsp_valid[1]),
      .rsp_thread        (ld_rsp_thread[1]),
      .rsp_rob           (ld_rsp_rob[ROB_W+:ROB_W]),
      .rsp_lq_idx        (ld_rsp_lq_idx[LQ_IDX_W+:LQ_IDX_W]),
      .rsp_kind          (ld_rsp_kind[2+:2]),
      .rsp_cause         (ld_rsp_cause[3+:3]),
      .rsp_data          (ld_rsp_data[64+:64]),
      .flush_valid       (flush_valid),
      .flush_thread      (flush_thread),
      .flush_rob         (flush_rob),
      .lq_rd_thread_s1   (pipe_lq_rd_thread_s1[1]),
      .lq_rd_idx_s1      (pipe_lq_rd_idx_s1[LQ_IDX_W+:LQ_IDX_W]),
      .lq_rd_valid_s1    (lsq_rd_valid_s1[1]),
      .lq_rd_rob_s1      (lsq_rd_rob_s1[ROB_W+:ROB_W]),
      .lq_rd_size_s1     (lsq_rd_size_s1[2+:2]),
      .lq_rd_signed_s1   (lsq_rd_signed_s1[1]),
      .tlb_req_s1        (tlb_req_s1[1]),
      .tlb_thread_s1     (tlb_thread_s1[1]),
      .tlb_hit_s2        (tlb_hit_s2[1]),
      .tlb_pa_s2         (tlb_pa_s2[PA_W+:PA_W]),
      .tlb_exc_s2        (tlb_exc_s2[1]),
      .tlb_exc_cause_s2  (tlb_exc_cause_s2[3+:3]),
      .tag_rd_s1         (pipe_tag_rd_s1[1]),
      .tag_set_s1        (pipe_tag_set_s1[SET_W+:SET_W]),
      .tag_row_s2        (arr_tag_row_s2[8*TAG_W+:8*TAG_W]),
      .state_row_s2      (arr_state_row_s2[16+:16]),
      .bank_req_s2       (pipe_bank_req_s2[1]),
      .bank_mask_s2      (pipe_bank_mask_s2[8+:8]),
      .bank_way_s2       (pipe_bank_way_s2[3+:3]),
      .bank_set_s2       (pipe_bank_set_s2[SET_W+:SET_W]),
      .bank_thread_s2    (pipe_bank_thread_s2[1]),
      .bank_gnt_s2       (arr_bank_gnt_s2[1]),
      .bank_data_s3      (arr_bank_data_s3[512+:512]),
      .addr_valid_s2     (pipe_addr_valid_s2[1]),
      .addr_thread_s2    (pipe_addr_thread_s2[1]),
      .addr_lq_idx_s2    (pipe_addr_lq_idx_s2[LQ_IDX_W+:LQ_IDX_W]),
      .addr_pa_s2        (pipe_addr_pa_s2[PA_W+:PA_W]),
      .addr_size_s2      (pipe_addr_size_s2[2+:2]),
      .fwd_hit_s3        (lsq_fwd_hit_s3[1]),
      .fwd_partial_s3    (lsq_fwd_partial_s3[1]),
      .fwd_data_s3       (lsq_fwd_data_s3[64+:64]),
      .order_replay_s3   (lsq_order_replay_s3[1]),
      .csb_mask_s3       (csb_fwd_mask_s3[8+:8]),
      .csb_data_s3       (csb_fwd_data_s3[64+:64]),
      .miss_valid_s3     (pipe_miss_valid_s3[1]),
      .miss_alloc_s3     (pipe_miss_alloc_s3[1]),
      .miss_thread_s3    (pipe_miss_thread_s3[1]),
      .miss_lq_idx_s3    (pipe_miss_lq_idx_s3[LQ_IDX_W+:LQ_IDX_W]),
      .miss_rob_s3       (pipe_miss_rob_s3[ROB_W+:ROB_W]),
      .miss_pa_s3        (pipe_miss_pa_s3[PA_W+:PA_W]),
      .miss_size_s3      (pipe_miss_size_s3[2+:2]),
      .miss_signed_s3    (pipe_miss_signed_s3[1]),
      .mshr_valid_s4     (mshr_rsp_valid_s4[1]),
      .mshr_kind_s4      (mshr_rsp_kind_s4[2+:2]),
      .mshr_data_s4      (mshr_rsp_data_s4[64+:64]),
      .hit_valid_s3      (evict_touch_valid[1]),
      .hit_set_s3        (evict_touch_set[SET_W+:SET_W]),
      .hit_way_s3        (evict_touch_way[3+:3]),
      .pfm_use_valid     (pf_use_valid[1]),
      .pfm_use_set       (pf_use_set[SET_W+:SET_W]),
      .pfm_use_way       (pf_use_way[3+:3]),
      .pfm_use_thread    (pf_use_thread[1]),
      .pfm_use_line      (pf_use_line[LINE_W+:LINE_W]),
      .lock_valid        (amo_lock_valid),
      .lock_set          (amo_lock_set),
      .lock_way          (amo_lock_way),
      .err_core_if       (pipe_err_core_if[1])
  );

  // TRANSLATION
  lw_dtlb #(
      .TLB_ENTRIES(TLB_ENTRIES),
      .PA_W       (PA_W),
      .ASID_W     (ASID_W)
  ) u_dtlb (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctx_satp_mode     (ctx_satp_mode),
      .ctx_asid          (ctx_asid),
      .ctx_priv          (ctx_priv),
      .ctx_sum           (ctx_sum),
      .ctx_mxr           (ctx_mxr),
      .lk_valid_s1       (tlb_req_s1),
      .lk_thread_s1      (tlb_thread_s1),
      .lk_base_s1        (tlb_base_s1),
      .lk_offset_s1      (tlb_offset_s1),
      .lk_write_s1       (tlb_write_s1),
      .lk_hit_s2         (tlb_hit_s2),
      .lk_pa_s2          (tlb_pa_s2),
      .lk_exc_s2         (tlb_exc_s2),
      .lk_exc_cause_s2   (tlb_exc_cause_s2),
      .port1_busy        (tlb_port1_busy),
      .st_drained        (lsq_st_drained),
      .sfence_valid      (sfence_valid),
      .sfence_thread     (sfence_thread),
      .sfence_asid_valid (sfence_asid_valid),
      .sfence_asid       (sfence_asid),
      .sfence_va_valid   (sfence_va_valid),
      .sfence_va         (sfence_va),
      .sfence_ready      (sfence_ready),
      .ptw_req_valid     (ptw_req_valid),
      .ptw_req_ready     (ptw_req_ready),
      .ptw_req_thread    (ptw_req_thread),
      .ptw_req_asid      (ptw_req_asid),
      .ptw_req_vpn       (ptw_req_vpn),
      .ptw_rsp_valid     (ptw_rsp_valid),
      .ptw_rsp_thread    (ptw_rsp_thread),
      .ptw_rsp_ppn       (ptw_rsp_ppn),
      .ptw_rsp_level     (ptw_rsp_level),
      .ptw_rsp_perm      (ptw_rsp_perm),
      .ptw_rsp_fault     (ptw_rsp_fault)
  );

  // TAGS, STATE AND DATA BANKS
  lw_array #(
      .SETS      (SETS),
      .SET_W     (SET_W),
      .TAG_W     (TAG_W),
      .BG_CLIENTS(LW_BG_CLIENTS)
  ) u_array (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .tag_rd_s1        (pipe_tag_rd_s1),
      .tag_set_s1       (pipe_tag_set_s1),
      .tag_row_s2       (arr_tag_row_s2),
      .state_row_s2     (arr_state_row_s2),
      .bank_req_s2      (pipe_bank_req_s2),
      .bank_mask_s2     (pipe_bank_mask_s2),
      .bank_way_s2      (pipe_bank_way_s2),
      .bank_set_s2      (pipe_bank_set_s2),
      .bank_thread_s2   (pipe_bank_thread_s2),
      .bank_gnt_s2      (arr_bank_gnt_s2),
      .bank_data_s3     (arr_bank_data_s3),
      .mnt_req          (mnt_req),
      .mnt_set          (mnt_set),
      .mnt_tag          (mnt_tag),
      .mnt_gnt          (arr_mnt_gnt),
      .mnt_rsp_valid    (arr_mnt_rsp_valid),
      .mnt_rsp_hit      (arr_mnt_rsp_hit),
      .mnt_rsp_way      (arr_mnt_rsp_way),
      .mnt_rsp_state    (arr_mnt_rsp_state),
      .vic_set          (evict_arr_set),
      .vic_tag_row      (arr_vic_tag_row),
      .vic_state_row    (arr_vic_state_row),
      .inv_valid        (evict_inv_valid),
      .inv_set          (evict_inv_set),
      .inv_way          (evict_inv_way),
      .inst_valid       (mshr_inst_valid),
      .inst_set         (mshr_inst_set),
      .inst_way         (mshr_inst_way),
      .inst_tag         (mshr_inst_tag),
      .inst_state       (mshr_inst_state),
      .inst_pf          (pf_inst),
      .pfm_use_valid    (pf_use_valid),
      .pfm_use_set      (pf_use_set),
      .pfm_use_way      (pf_use_way),
      .pfm_use_first    (pf_use_first),
      .stw_valid        (stw_valid),
      .stw_set          (stw_set),
      .stw_way          (stw_way),
      .stw_state        (stw_state),
      .bg_req           (bg_req),
      .bg_write         (bg_write),
      .bg_thread        (bg_thread),
      .bg_mask          (bg_mask),
      .bg_set           (bg_set),
      .bg_way           (bg_way),
      .bg_wdata         (bg_wdata),
      .bg_gnt           (arr_bg_gnt),
      .bg_rdata         (arr_bg_rdata)
  );

  // MSHRS AND FILL BUFFERS
  lw_mshr #(
      .MSHRS       (MSHRS),
      .TARGETS     (TARGETS),
      .FILL_BUFFERS(FILL_BUFFERS),
      .WBB_ENTRIES (WBB_ENTRIES),
      .LQ_IDX_W    (LQ_IDX_W),
      .SQ_IDX_W    (SQ_IDX_W),
      .CSB_IDX_W   (CSB_IDX_W + 1),
      .MSHR_IDX_W  (MSHR_IDX_W),
      .ROB_W       (ROB_W),
      .PA_W        (PA_W),
      .SET_W       (SET_W),
      .TAG_W       (TAG_W),
      .LINE_W      (LINE_W),
      .SRC_W       (SRC_W)
  ) u_mshr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .req_valid_s3      (pipe_miss_valid_s3),
      .req_alloc_s3      (pipe_miss_alloc_s3),
      .req_thread_s3     (pipe_miss_thread_s3),
      .req_lq_idx_s3     (pipe_miss_lq_idx_s3),
      .req_rob_s3        (pipe_miss_rob_s3),
      .req_pa_s3         (pipe_miss_pa_s3),
      .req_size_s3       (pipe_miss_size_s3),
      .req_signed_s3     (pipe_miss_signed_s3),
      .rsp_valid_s4      (mshr_rsp_valid_s4),
      .rsp_kind_s4       (mshr_rsp_kind_s4),
      .rsp_data_s4       (mshr_rsp_data_s4),
      .sm_req_valid      (port_sm_req_valid),
      .sm_req_thread     (port_sm_req_thread),
      .sm_req_idx        (port_sm_req_idx),
      .sm_req_line       (port_sm_req_line),
      .sm_req_upgrade    (port_sm_req_upgrade),
      .sm_req_way        (port_sm_req_way),
      .sm_req_ready      (mshr_sm_req_ready),
      .sm_fill_valid     (mshr_sm_fill_valid_all),
      .sm_fill_idx       (mshr_sm_fill_idx_all),
      .sm_fill_way       (mshr_sm_fill_way_all),
      .sm_done_valid     (port_sm_done_valid),
      .sm_done_idx       (port_sm_done_idx),
      .line_chk_line     (csb_line_chk_line),
      .line_chk_busy     (mshr_line_chk_busy),
      .vic_req_valid     (mshr_vic_req_valid),
      .vic_req_mshr      (mshr_vic_req_mshr),
      .vic_req_thread    (mshr_vic_req_thread),
      .vic_req_set       (mshr_vic_req_set),
      .vic_gnt           (evict_vic_gnt),
      .vic_way           (evict_vic_way),
      .vic_settled_valid (evict_vic_settled_valid),
      .vic_settled_mshr  (evict_vic_settled_mshr),
      .rsv_valid         (mshr_rsv_valid),
      .rsv_set           (mshr_rsv_set),
      .rsv_way           (mshr_rsv_way),
      .wbb_valid         (evict_wbb_valid),
      .wbb_line          (evict_wbb_line),
      .acq_valid         (mshr_acq_valid),
      .acq_op            (mshr_acq_op),
      .acq_addr          (mshr_acq_addr),
      .acq_source        (mshr_acq_source),
      .acq_ready         (coh_acq_ready),
      .gnt_valid         (coh_gnt_valid),
      .gnt_op            (coh_gnt_op),
      .gnt_param         (coh_gnt_param),
      .gnt_source        (coh_gnt_source),
      .gnt_beat          (coh_gnt_beat),
      .gnt_data          (coh_gnt_data),
      .gnt_ready         (mshr_gnt_ready),
      .gack_valid        (mshr_gack_valid),
      .gack_addr         (mshr_gack_addr),
      .gack_source       (mshr_gack_source),
      .gack_ready        (coh_gack_ready),
      .inst_valid        (mshr_inst_valid),
      .inst_set          (mshr_inst_set),
      .inst_way          (mshr_inst_way),
      .inst_tag          (mshr_inst_tag),
      .inst_state        (mshr_inst_state),
      .inst_pf           (pf_inst),
      .pf_req_valid      (pf_req_valid),
      .pf_req_thread     (pf_req_thread),
      .pf_req_line       (pf_req_line),
      .pf_req_grant      (pf_req_grant),
      .pf_sent           (pf_sent),
      .trn_valid_s3      (pf_trn_valid_s3),
      .trn_useful_s3     (pf_trn_useful_s3),
      .touch_valid       (evict_touch_valid[2]),
      .touch_set         (evict_touch_set[2*SET_W+:SET_W]),
      .touch_way         (evict_touch_way[6+:3]),
      .bg_req            (bg_req[0]),
      .bg_write          (bg_write[0]),
      .bg_thread         (bg_thread[0]),
      .bg_mask           (bg_mask[0+:8]),
      .bg_set            (bg_set[0+:SET_W]),
      .bg_way            (bg_way[0+:3]),
      .bg_wdata          (bg_wdata[0+:512]),
      .bg_gnt            (arr_bg_gnt[0+:8]),
      .late_valid        (mshr_late_valid),
      .late_kind         (mshr_late_kind),
      .late_thread       (mshr_late_thread),
      .late_rob          (mshr_late_rob),
      .late_lq_idx       (mshr_late_lq_idx),
      .late_sq_idx       (mshr_late_sq_idx),
      .late_data         (mshr_late_data),
      .late_hold         (amo_late_req),
      .flush_valid       (flush_valid),
      .flush_thread      (flush_thread),
      .flush_rob         (flush_rob),
      .mshr_floor        (csr_mshr_floor),
      .occ               (mshr_occ),
      .err               (mshr_err)
  );

  // VICTIM CHOICE AND WRITE-BACK BUFFER
  lw_evict #(
      .MSHRS         (MSHRS),
      .MSHR_IDX_W    (MSHR_IDX_W),
      .WBB_ENTRIES   (WBB_ENTRIES),
      .WBB_THREAD_MAX(WBB_THREAD_MAX),
      .WBB_IDX_W     (WBB_IDX_W),
      .SETS          (SETS),
      .SET_W         (SET_W),
      .TAG_W         (TAG_W),
      .LINE_W        (LINE_W),
      .PINS          (LW_DRAIN_PINS + 1)
  ) u_evict (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .way_mask_t0       (csr_way_mask_t0),
      .way_mask_t1       (csr_way_mask_t1),
      .mshr_floor        (csr_mshr_floor),
      .vic_req_valid     (mshr_vic_req_valid),
      .vic_req_mshr      (mshr_vic_req_mshr),
      .vic_req_thread    (mshr_vic_req_thread),
      .vic_req_set       (mshr_vic_req_set),
      .vic_gnt           (evict_vic_gnt),
      .vic_way           (evict_vic_way),
      .vic_settled_valid (evict_vic_settled_valid),
      .vic_settled_mshr  (evict_vic_settled_mshr),
      .rsv_valid         (mshr_rsv_valid),
      .rsv_set           (mshr_rsv_set),
      .rsv_way           (mshr_rsv_way),
      .pin_valid         ({probe_pin_valid, pin_valid}),
      .pin_set           ({probe_pin_set, pin_set}),
      .pin_way           ({probe_pin_way, pin_way}),
      .lock_valid        (amo_keep_valid),
      .lock_set          (amo_keep_set),
      .lock_way          (amo_keep_way),
      .arr_set           (evict_arr_set),
      .arr_tag_row       (arr_vic_tag_row),
      .arr_state_row     (arr_vic_state_row),
      .inv_valid         (evict_inv_valid),
      .inv_set           (evict_inv_set),
      .inv_way           (evict_inv_way),
      .touch_valid       (evict_touch_valid),
      .touch_set         (evict_touch_set),
      .touch_way         (evict_touch_way),
      .bg_req            (bg_req[2]),
      .bg_write          (bg_write[2]),
      .bg_thread         (bg_thread[2]),
      .bg_mask           (bg_mask[16+:8]),
      .bg_set            (bg_set[2*SET_W+:SET_W]),
      .bg_way            (bg_way[6+:3]),
      .bg_wdata          (bg_wdata[1024+:512]),
      .bg_gnt            (arr_bg_gnt[16+:8]),
      .bg_rdata          (arr_bg_rdata[1024+:512]),
      .vic_line_valid    (pf_vic_line_valid),
      .vic_line          (pf_vic_line),
      .wbb_valid         (evict_wbb_valid),
      .wbb_line          (evict_wbb_line),
      .rel_valid         (evict_rel_valid),
      .rel_beat          (evict_rel_beat),
      .rel_line          (evict_rel_line),
      .rel_source        (evict_rel_source),
      .rel_data          (evict_rel_data),
      .rel_ready         (coh_rel_ready),
      .rack_valid        (coh_rack_valid),
      .rack_source       (coh_rack_source),
      .prb_chk_line      (coh_prb_chk_line),
      .prb_wbb_hit       (evict_prb_wbb_hit),
      .prb_wbb_idx       (evict_prb_wbb_idx),
      .prb_wbb_ready     (evict_prb_wbb_ready),
      .prb_wbb_sent      (evict_prb_wbb_sent),
      .prb_wbb_data      (evict_prb_wbb_data),
      .prb_wbb_drop      (coh_prb_wbb_drop),
      .prb_wbb_drop_idx  (coh_prb_wbb_drop_idx),
      .ntf_valid         (ntf_valid[0]),
      .ntf_line          (ntf_line[0+:LINE_W]),
      .ntf_thread_mask   (ntf_thread_mask[0+:2])
  );

  // COHERENCE AGENT
  lw_coh #(
      .PA_W     (PA_W),
      .SET_W    (SET_W),
      .TAG_W    (TAG_W),
      .LINE_W   (LINE_W),
      .SRC_W    (SRC_W),
      .WBB_IDX_W(WBB_IDX_W),
      .DRAIN_PINS(LW_DRAIN_PINS)
  ) u_coh (
      .clk              (clk),
      .rst_n            (rst_sync_n),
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
      .mshr_acq_valid   (mshr_acq_valid),
      .mshr_acq_op      (mshr_acq_op),
      .mshr_acq_addr    (mshr_acq_addr),
      .mshr_acq_source  (mshr_acq_source),
      .mshr_acq_ready   (coh_acq_ready),
      .mshr_gnt_valid   (coh_gnt_valid),
      .mshr_gnt_op      (coh_gnt_op),
      .mshr_gnt_param   (coh_gnt_param),
      .mshr_gnt_source  (coh_gnt_source),
      .mshr_gnt_beat    (coh_gnt_beat),
      .mshr_gnt_data    (coh_gnt_data),
      .mshr_gnt_ready   (mshr_gnt_ready),
      .mshr_gack_valid  (mshr_gack_valid),
      .mshr_gack_addr   (mshr_gack_addr),
      .mshr_gack_source (mshr_gack_source),
      .mshr_gack_ready  (coh_gack_ready),
      .wbb_rel_valid    (evict_rel_valid),
      .wbb_rel_beat     (evict_rel_beat),
      .wbb_rel_line     (evict_rel_line),
      .wbb_rel_source   (evict_rel_source),
      .wbb_rel_data     (evict_rel_data),
      .wbb_rel_ready    (coh_rel_ready),
      .wbb_rack_valid   (coh_rack_valid),
      .wbb_rack_source  (coh_rack_source),
      .prb_chk_line     (coh_prb_chk_line),
      .prb_wbb_hit      (evict_prb_wbb_hit),
      .prb_wbb_idx      (evict_prb_wbb_idx),
      .prb_wbb_ready    (evict_prb_wbb_ready),
      .prb_wbb_sent     (evict_prb_wbb_sent),
      .prb_wbb_data     (evict_prb_wbb_data),
      .prb_wbb_drop     (coh_prb_wbb_drop),
      .prb_wbb_drop_idx (coh_prb_wbb_drop_idx),
      .mnt_req          (mnt_req[0]),
      .mnt_set          (mnt_set[0+:SET_W]),
      .mnt_tag          (mnt_tag[0+:TAG_W]),
      .mnt_gnt          (arr_mnt_gnt[0]),
      .mnt_rsp_valid    (arr_mnt_rsp_valid[0]),
      .mnt_rsp_hit      (arr_mnt_rsp_hit[0]),
      .mnt_rsp_way      (arr_mnt_rsp_way[0+:3]),
      .mnt_rsp_state    (arr_mnt_rsp_state[0+:2]),
      .stw_valid        (stw_valid[0]),
      .stw_set          (stw_set[0+:SET_W]),
      .stw_way          (stw_way[0+:3]),
      .stw_state        (stw_state[0+:2]),
      .bg_req           (bg_req[3]),
      .bg_write         (bg_write[3]),
      .bg_thread        (bg_thread[3]),
      .bg_mask          (bg_mask[24+:8]),
      .bg_set           (bg_set[3*SET_W+:SET_W]),
      .bg_way           (bg_way[9+:3]),
      .bg_wdata         (bg_wdata[1536+:512]),
      .bg_gnt           (arr_bg_gnt[24+:8]),
      .bg_rdata         (arr_bg_rdata[1536+:512]),
      .pin_valid        (probe_pin_valid),
      .pin_set          (probe_pin_set),
      .pin_way          (probe_pin_way),
      .drain_pin_valid  (pin_valid),
      .drain_pin_set    (pin_set),
      .drain_pin_way    (pin_way),
      .lock_valid       (amo_lock_valid),
      .lock_set         (amo_lock_set),
      .lock_way         (amo_lock_way),
      .resv_hold_valid  (amo_hold_valid),
      .resv_hold_line   (amo_hold_line),
      .prb_busy_valid   (coh_prb_busy_valid),
      .prb_busy_line    (coh_prb_busy_line),
      .ntf_valid        (ntf_valid[1]),
      .ntf_line         (ntf_line[LINE_W+:LINE_W]),
      .ntf_thread_mask  (ntf_thread_mask[2+:2]),
      .err_protocol     (coh_err_protocol)
  );

  // COMMITTED STORE BUFFER
  lw_csb #(
      .CSB_ENTRIES   (CSB_ENTRIES),
      .CSB_THREAD_MAX(CSB_THREAD_MAX),
      .CSB_IDX_W     (CSB_IDX_W),
      .PA_W          (PA_W),
      .SET_W         (SET_W),
      .TAG_W         (TAG_W),
      .LINE_W        (LINE_W),
      .PINS          (LW_DRAIN_PINS)
  ) u_csb (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cmt_valid      (lsq_cmt_valid),
      .cmt_thread     (lsq_cmt_thread),
      .cmt_pa         (lsq_cmt_pa),
      .cmt_size       (lsq_cmt_size),
      .cmt_data       (lsq_cmt_data),
      .cmt_ready      (csb_cmt_ready),
      .thread_busy    (csb_thread_busy),
      .fwd_valid_s2   (pipe_addr_valid_s2),
      .fwd_thread_s2  (pipe_addr_thread_s2),
      .fwd_pa_s2      (pipe_addr_pa_s2),
      .fwd_size_s2    (pipe_addr_size_s2),
      .fwd_mask_s3    (csb_fwd_mask_s3),
      .fwd_data_s3    (csb_fwd_data_s3),
      .mnt_req        (mnt_req[1]),
      .mnt_set        (mnt_set[SET_W+:SET_W]),
      .mnt_tag        (mnt_tag[TAG_W+:TAG_W]),
      .mnt_gnt        (arr_mnt_gnt[1]),
      .mnt_rsp_valid  (arr_mnt_rsp_valid[1]),
      .mnt_rsp_hit    (arr_mnt_rsp_hit[1]),
      .mnt_rsp_way    (arr_mnt_rsp_way[3+:3]),
      .mnt_rsp_state  (arr_mnt_rsp_state[2+:2]),
      .stw_valid      (stw_valid[1]),
      .stw_set        (stw_set[SET_W+:SET_W]),
      .stw_way        (stw_way[3+:3]),
      .stw_state      (stw_state[2+:2]),
      .bg_wr_req      (bg_req[LW_BG_DRAIN]),
      .bg_wr_thread   (bg_thread[LW_BG_DRAIN]),
      .bg_wr_mask     (bg_mask[8*LW_BG_DRAIN+:8]),
      .bg_wr_set      (bg_set[LW_BG_DRAIN*SET_W+:SET_W]),
      .bg_wr_way      (bg_way[3*LW_BG_DRAIN+:3]),
      .bg_wr_data     (bg_wdata[512*LW_BG_DRAIN+:512]),
      .bg_wr_gnt      (arr_bg_gnt[8*LW_BG_DRAIN+:8]),
      .bg_rd_req      (bg_req[LW_BG_DRAIN_READ]),
      .bg_rd_thread   (bg_thread[LW_BG_DRAIN_READ]),
      .bg_rd_mask     (bg_mask[8*LW_BG_DRAIN_READ+:8]),
      .bg_rd_set      (bg_set[LW_BG_DRAIN_READ*SET_W+:SET_W]),
      .bg_rd_way      (bg_way[3*LW_BG_DRAIN_READ+:3]),
      .bg_rd_gnt      (arr_bg_gnt[8*LW_BG_DRAIN_READ+:8]),
      .bg_rd_data     (arr_bg_rdata[512*LW_BG_DRAIN_READ+:512]),
      .pin_valid      (pin_valid),
      .pin_set        (pin_set),
      .pin_way        (pin_way),
      .probe_pin_valid(probe_pin_valid),
      .probe_pin_set  (probe_pin_set),
      .probe_pin_way  (probe_pin_way),
      .inv_valid      (evict_inv_valid),
      .inv_set        (evict_inv_set),
      .inv_way        (evict_inv_way),
      .lock_valid     (amo_lock_valid),
      .lock_set       (amo_lock_set),
      .lock_way       (amo_lock_way),
      .ntf_valid      (ntf_valid[2]),
      .ntf_line       (ntf_line[2*LINE_W+:LINE_W]),
      .ntf_thread_mask(ntf_thread_mask[4+:2]),
      .sm_req_valid   (csb_sm_req_valid),
      .sm_req_thread  (csb_sm_req_thread),
      .sm_req_idx     (csb_sm_req_idx),
      .sm_req_line    (csb_sm_req_line),
      .sm_req_upgrade (csb_sm_req_upgrade),
      .sm_req_way     (csb_sm_req_way),
      .sm_req_ready   (port_csb_sm_req_ready),
      .sm_fill_valid  (mshr_sm_fill_valid),
      .sm_fill_idx    (mshr_sm_fill_idx),
      .sm_fill_way    (mshr_sm_fill_way),
      .sm_done_valid  (csb_sm_done_valid),
      .sm_done_idx    (csb_sm_done_idx),
      .line_chk_line  (csb_line_chk_line),
      .line_chk_busy  (mshr_line_chk_busy),
      .occ            (csb_occ)
  );

  // ATOMICS UNIT
  lw_amo #(
      .PA_W      (PA_W),
      .SET_W     (SET_W),
      .TAG_W     (TAG_W),
      .LINE_W    (LINE_W),
      .SQ_ENTRIES(SQ_ENTRIES),
      .SQ_IDX_W  (SQ_IDX_W),
      .ROB_W     (ROB_W),
      .DRAIN_PINS(LW_DRAIN_PINS)
  ) u_amo (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .disp_st_valid     (disp_st_valid),
      .disp_st_ready     (disp_st_ready),
      .disp_st_thread    (disp_st_thread),
      .disp_st_sq_idx    (disp_st_sq_idx),
      .disp_st_amo_func  (disp_st_amo_func),
      .iss_valid         (lsq_amo_valid),
      .iss_thread        (lsq_amo_thread),
      .iss_sq_idx        (lsq_amo_sq_idx),
      .iss_rob           (lsq_amo_rob),
      .iss_op            (lsq_amo_op),
      .iss_size          (lsq_amo_size),
      .iss_pa            (lsq_amo_pa),
      .iss_data          (lsq_amo_data),
      .st_drained        (lsq_st_drained),
      .mnt_req           (mnt_req[2]),
      .mnt_set           (mnt_set[2*SET_W+:SET_W]),
      .mnt_tag           (mnt_tag[2*TAG_W+:TAG_W]),
      .mnt_gnt           (arr_mnt_gnt[2]),
      .mnt_rsp_valid     (arr_mnt_rsp_valid[2]),
      .mnt_rsp_hit       (arr_mnt_rsp_hit[2]),
      .mnt_rsp_way       (arr_mnt_rsp_way[6+:3]),
      .mnt_rsp_state     (arr_mnt_rsp_state[4+:2]),
      .stw_valid         (stw_valid[2]),
      .stw_set           (stw_set[2*SET_W+:SET_W]),
      .stw_way           (stw_way[6+:3]),
      .stw_state         (stw_state[4+:2]),
      .bg_req            (bg_req[4]),
      .bg_write          (bg_write[4]),
      .bg_thread         (bg_thread[4]),
      .bg_mask           (bg_mask[32+:8]),
      .bg_set            (bg_set[4*SET_W+:SET_W]),
      .bg_way            (bg_way[12+:3]),
      .bg_wdata          (bg_wdata[2048+:512]),
      .bg_gnt            (arr_bg_gnt[32+:8]),
      .bg_rdata          (arr_bg_rdata[2048+:512]),
      .pin_valid         (pin_valid[0+:LW_DRAIN_PINS]),
      .pin_set           (pin_set[0+:LW_DRAIN_PINS*SET_W]),
      .pin_way           (pin_way[0+:LW_DRAIN_PINS*3]),
      .prb_busy_valid    (coh_prb_busy_valid),
      .prb_busy_line     (coh_prb_busy_line),
      .lock_valid        (amo_lock_valid),
      .lock_set          (amo_lock_set),
      .lock_way          (amo_lock_way),
      .keep_valid        (amo_keep_valid),
      .keep_set          (amo_keep_set),
      .keep_way          (amo_keep_way),
      .hold_valid        (amo_hold_valid),
      .hold_line         (amo_hold_line),
      .sm_req_valid      (amo_sm_req_valid),
      .sm_req_thread     (amo_sm_req_thread),
      .sm_req_line       (amo_sm_req_line),
      .sm_req_upgrade    (amo_sm_req_upgrade),
      .sm_req_way        (amo_sm_req_way),
      .sm_req_ready      (port_amo_sm_req_ready),
      .sm_fill_valid     (port_amo_sm_fill_valid),
      .sm_fill_way       (port_amo_sm_fill_way),
      .sm_done_valid     (amo_sm_done_valid),
      .sm_done_ready     (port_amo_sm_done_ready),
      .ntf_valid         (ntf_valid),
      .ntf_line          (ntf_line),
      .ntf_thread_mask   (ntf_thread_mask),
      .wr_ntf_valid      (ntf_valid[3]),
      .wr_ntf_line       (ntf_line[3*LINE_W+:LINE_W]),
      .wr_ntf_thread_mask(ntf_thread_mask[6+:2]),
      .late_req          (amo_late_req),
      .late_valid        (amo_late_valid),
      .late_thread       (amo_late_thread),
      .late_rob          (amo_late_rob),
      .late_sq_idx       (amo_late_sq_idx),
      .late_data         (amo_late_data),
      .ev_atomic         (amo_ev_atomic),
      .ev_sc_fail        (amo_ev_sc_fail)
  );

  // STORE-MISS AND LATE PORT SHARING
  lw_amo_port #(
      .CSB_IDX_W(CSB_IDX_W),
      .SQ_IDX_W (SQ_IDX_W),
      .LQ_IDX_W (LQ_IDX_W),
      .ROB_W    (ROB_W),
      .LINE_W   (LINE_W)
  ) u_amo_port (
      .csb_req_valid   (csb_sm_req_valid),
      .csb_req_thread  (csb_sm_req_thread),
      .csb_req_idx     (csb_sm_req_idx),
      .csb_req_line    (csb_sm_req_line),
      .csb_req_upgrade (csb_sm_req_upgrade),
      .csb_req_way     (csb_sm_req_way),
      .csb_req_ready   (port_csb_sm_req_ready),
      .csb_fill_valid  (mshr_sm_fill_valid),
      .csb_fill_idx    (mshr_sm_fill_idx),
      .csb_fill_way    (mshr_sm_fill_way),
      .csb_done_valid  (csb_sm_done_valid),
      .csb_done_idx    (csb_sm_done_idx),
      .amo_req_valid   (amo_sm_req_valid),
      .amo_req_thread  (amo_sm_req_thread),
      .amo_req_line    (amo_sm_req_line),
      .amo_req_upgrade (amo_sm_req_upgrade),
      .amo_req_way     (amo_sm_req_way),
      .amo_req_ready   (port_amo_sm_req_ready),
      .amo_fill_valid  (port_amo_sm_fill_valid),
      .amo_fill_way    (port_amo_sm_fill_way),
      .amo_done_valid  (amo_sm_done_valid),
      .amo_done_ready  (port_amo_sm_done_ready),
      .sm_req_valid    (port_sm_req_valid),
      .sm_req_thread   (port_sm_req_thread),
      .sm_req_idx      (port_sm_req_idx),
      .sm_req_line     (port_sm_req_line),
      .sm_req_upgrade  (port_sm_req_upgrade),
      .sm_req_way      (port_sm_req_way),
      .sm_req_ready    (mshr_sm_req_ready),
      .sm_fill_valid   (mshr_sm_fill_valid_all),
      .sm_fill_idx     (mshr_sm_fill_idx_all),
      .sm_fill_way     (mshr_sm_fill_way_all),
      .sm_done_valid   (port_sm_done_valid),
      .sm_done_idx     (port_sm_done_idx),
      .mshr_late_valid (mshr_late_valid),
      .mshr_late_kind  (mshr_late_kind),
      .mshr_late_thread(mshr_late_thread),
      .mshr_late_rob   (mshr_late_rob),
      .mshr_late_lq_idx(mshr_late_lq_idx),
      .mshr_late_sq_idx(mshr_late_sq_idx),
      .mshr_late_data  (mshr_late_data),
      .amo_late_valid  (amo_late_valid),
      .amo_late_thread (amo_late_thread),
      .amo_late_rob    (amo_late_rob),
      .amo_late_sq_idx (amo_late_sq_idx),
      .amo_late_data   (amo_late_data),
      .late_valid      (late_valid),
      .late_kind       (late_kind),
      .late_thread     (late_thread),
      .late_rob        (late_rob),
      .late_lq_idx     (late_lq_idx),
      .late_sq_idx     (late_sq_idx),
      .late_data       (late_data)
  );

  // STRIDE PREFETCHER
  lw_pf_port #(
      .SET_W      (SET_W),
      .TAG_W      (TAG_W),
      .LINE_W     (LINE_W),
      .WBB_ENTRIES(WBB_ENTRIES)
  ) u_pf_port (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .pf_enable     (pf_enable),
      .pf_degree     (pf_degree),
      .trn_valid_s3  (pf_trn_valid_s3),
      .trn_useful_s3 (pf_trn_useful_s3),
      .trn_thread_s3 (pipe_miss_thread_s3),
      .trn_line_s3   ({pipe_miss_pa_s3[PA_W+6+:LINE_W], pipe_miss_pa_s3[6+:LINE_W]}),
      .pfm_use_first (pf_use_first),
      .pfm_use_thread(pf_use_thread),
      .pfm_use_line  (pf_use_line),
      .mnt_req       (mnt_req[3]),
      .mnt_set       (mnt_set[3*SET_W+:SET_W]),
      .mnt_tag       (mnt_tag[3*TAG_W+:TAG_W]),
      .mnt_gnt       (arr_mnt_gnt[3]),
      .mnt_rsp_valid (arr_mnt_rsp_valid[3]),
      .mnt_rsp_hit   (arr_mnt_rsp_hit[3]),
      .wbb_valid     (evict_wbb_valid),
      .wbb_line      (evict_wbb_line),
      .vic_line_valid(pf_vic_line_valid),
      .vic_line      (pf_vic_line),
      .inst_valid    (mshr_inst_valid),
      .inst_set      (mshr_inst_set),
      .inst_tag      (mshr_inst_tag),
      .pf_req_valid  (pf_req_valid),
      .pf_req_thread (pf_req_thread),
      .pf_req_line   (pf_req_line),
      .pf_req_grant  (pf_req_grant),
      .pf_sent       (pf_sent),
      .pf_cnt_sent   (pf_cnt_sent),
      .pf_cnt_useful (pf_cnt_useful),
      .pf_cnt_drop   (pf_cnt_drop)
  );

  // CONFIGURATION AND COUNTERS
  lw_csr #(
      .LQ_IDX_W  (LQ_IDX_W),
      .SQ_IDX_W  (SQ_IDX_W),
      .CSB_IDX_W (CSB_IDX_W),
      .MSHR_IDX_W(MSHR_IDX_W)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .csr_valid      (csr_valid),
      .csr_write      (csr_write),
      .csr_addr       (csr_addr),
      .csr_wdata      (csr_wdata),
      .csr_ready      (csr_ready),
      .csr_rvalid     (csr_rvalid),
      .csr_rdata      (csr_rdata),
      .way_mask_t0    (csr_way_mask_t0),
      .way_mask_t1    (csr_way_mask_t1),
      .mshr_floor     (csr_mshr_floor),
      .pf_enable      (pf_enable),
      .pf_degree      (pf_degree),
      .pf_cnt_sent    (pf_cnt_sent),
      .pf_cnt_useful  (pf_cnt_useful),
      .pf_cnt_drop    (pf_cnt_drop),
      .lq_occ         (lsq_lq_occ),
      .sq_occ         (lsq_sq_occ),
      .csb_occ        (csb_occ),
      .mshr_occ       (mshr_occ),
      .ld_rsp_valid   (ld_rsp_valid),
      .ld_rsp_thread  (ld_rsp_thread),
      .ld_rsp_kind    (ld_rsp_kind),
      .ld_rsp_cause   (ld_rsp_cause),
      .disp_stall     (lsq_disp_stall),
      .amo_answer     (amo_ev_atomic),
      .sc_fail        (amo_ev_sc_fail),
      .err_lsq        (lsq_err_core_if),
      .err_pipe       (pipe_err_core_if),
      .err_mshr       (mshr_err),
      .err_protocol   (coh_err_protocol),
      .status_error   (status_error)
  );

endmodule
