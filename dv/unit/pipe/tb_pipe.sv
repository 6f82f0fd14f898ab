module tb_pipe;

  `include "lw_defs.vh"

  localparam int LQ_IDX_W = 5;
  localparam int ROB_W = 8;
  localparam int PA_W = 44;
  localparam int SETS = 64;
  localparam int SET_W = 6;
  localparam int TAG_W = PA_W - 6 - SET_W;
  localparam int MAX_CYC = 100000;

  localparam longint MISS_PAGE = 64'h00000_7_0001;  // DTLB misses on this VA page
  localparam longint FAULT_PAGE = 64'h00000_7_0002;  // DTLB page fault on this VA page

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // PIPE PORTS, packed per pipe
  logic [           1:0] port_busy;
  logic [           1:0] iss_valid;
  logic [           1:0] iss_thread;
  logic [2*LQ_IDX_W-1:0] iss_lq_idx;
  logic [         127:0] iss_base;
  logic [          23:0] iss_offset;
  logic [           1:0] iss_ready;
  logic [           1:0] rsp_valid;
  logic [           1:0] rsp_thread;
  logic [   2*ROB_W-1:0] rsp_rob;
  logic [2*LQ_IDX_W-1:0] rsp_lq_idx;
  logic [           3:0] rsp_kind;
  logic [           5:0] rsp_cause;
  logic [         127:0] rsp_data;
  logic                  flush_valid;
  logic                  flush_thread;
  logic [     ROB_W-1:0] flush_rob;
  logic [           1:0] lq_rd_thread_s1;
  logic [2*LQ_IDX_W-1:0] lq_rd_idx_s1;
  logic [           1:0] lq_rd_valid_s1;
  logic [   2*ROB_W-1:0] lq_rd_rob_s1;
  logic [           3:0] lq_rd_size_s1;
  logic [           1:0] lq_rd_signed_s1;
  logic [           1:0] tlb_req_s1;
  logic [           1:0] tlb_thread_s1;
  logic [           1:0] tlb_hit_s2;
  logic [    2*PA_W-1:0] tlb_pa_s2;
  logic [           1:0] tlb_exc_s2;
  logic [           5:0] tlb_exc_cause_s2;
  logic [           1:0] tag_rd_s1;
  logic [   2*SET_W-1:0] tag_set_s1;
  logic [ 2*8*TAG_W-1:0] tag_row_s2;
  logic [          31:0] state_row_s2;
  logic [           1:0] bank_req_s2;
  logic [          15:0] bank_mask_s2;
  logic [           5:0] bank_way_s2;
  logic [   2*SET_W-1:0] bank_set_s2;
  logic [           1:0] bank_thread_s2;
  logic [           1:0] bank_gnt_s2;
  logic [        1023:0] bank_data_s3;
  logic [           1:0] addr_valid_s2;
  logic [           1:0] addr_thread_s2;
  logic [2*LQ_IDX_W-1:0] addr_lq_idx_s2;
  logic [    2*PA_W-1:0] addr_pa_s2;
  logic [           3:0] addr_size_s2;
  logic [           1:0] fwd_hit_s3;
  logic [           1:0] fwd_partial_s3;
  logic [         127:0] fwd_data_s3;
  logic [           1:0] order_replay_s3;
  logic [          15:0] csb_mask_s3;
  logic [         127:0] csb_data_s3;
  logic [           1:0] miss_valid_s3;
  logic [           1:0] miss_alloc_s3;
  logic [           1:0] miss_thread_s3;
  logic [2*LQ_IDX_W-1:0] miss_lq_idx_s3;
  logic [   2*ROB_W-1:0] miss_rob_s3;
  logic [    2*PA_W-1:0] miss_pa_s3;
  logic [           3:0] miss_size_s3;
  logic [           1:0] miss_signed_s3;
  logic [           1:0] mshr_valid_s4;
  logic [           3:0] mshr_kind_s4;
  logic [         127:0] mshr_data_s4;
  logic [           1:0] hit_valid_s3;
  logic [   2*SET_W-1:0] hit_set_s3;
  logic [           5:0] hit_way_s3;
  logic [           1:0] pfm_use_valid;
  logic [   2*SET_W-1:0] pfm_use_set;
  logic [           5:0] pfm_use_way;
  logic [           1:0] pfm_use_thread;
  logic [ 2*(PA_W-6)-1:0] pfm_use_line;
  logic [           1:0] pfm_use_first;
  logic [           1:0] err_core_if;

  // ARRAY WRITE PORTS (setup only)
  logic                  inst_valid;
  logic [     SET_W-1:0] inst_set;
  logic [           2:0] inst_way;
  logic [     TAG_W-1:0] inst_tag;
  logic [           1:0] inst_state;
  logic                  inst_pf;
  logic [           3:0] bg_req;
  logic [          31:0] bg_mask;
  logic [   4*SET_W-1:0] bg_set;
  logic [          11:0] bg_way;
  logic [        2047:0] bg_wdata;
  logic [          31:0] bg_gnt;
  logic [        2047:0] bg_rdata;

  for (genvar p = 0; p < 2; p++) begin : g_pipe
    lw_load_pipe #(
        .PIPE_ID (p),
        .LQ_IDX_W(LQ_IDX_W),
        .ROB_W   (ROB_W),
        .PA_W    (PA_W),
        .SET_W   (SET_W),
        .TAG_W   (TAG_W)
    ) u_pipe (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_busy       (port_busy[p]),
        .iss_valid       (iss_valid[p]),
        .iss_thread      (iss_thread[p]),
        .iss_lq_idx      (iss_lq_idx[p*LQ_IDX_W+:LQ_IDX_W]),
        .iss_base        (iss_base[64*p+:12]),
        .iss_offset      (iss_offset[12*p+:12]),
        .iss_ready       (iss_ready[p]),
        .rsp_valid       (rsp_valid[p]),
        .rsp_thread      (rsp_thread[p]),
        .rsp_rob         (rsp_rob[p*ROB_W+:ROB_W]),
        .rsp_lq_idx      (rsp_lq_idx[p*LQ_IDX_W+:LQ_IDX_W]),
        .rsp_kind        (rsp_kind[2*p+:2]),
        .rsp_cause       (rsp_cause[3*p+:3]),
        .rsp_data        (rsp_data[64*p+:64]),
        .flush_valid     (flush_valid),
        .flush_thread    (flush_thread),
        .flush_rob       (flush_rob),
        .lq_rd_thread_s1 (lq_rd_thread_s1[p]),
        .lq_rd_idx_s1    (lq_rd_idx_s1[p*LQ_IDX_W+:LQ_IDX_W]),
        .lq_rd_valid_s1  (lq_rd_valid_s1[p]),
        .lq_rd_rob_s1    (lq_rd_rob_s1[p*ROB_W+:ROB_W]),
        .lq_rd_size_s1   (lq_rd_size_s1[2*p+:2]),
        .lq_rd_signed_s1 (lq_rd_signed_s1[p]),
        .tlb_req_s1      (tlb_req_s1[p]),
        .tlb_thread_s1   (tlb_thread_s1[p]),
        .tlb_hit_s2      (tlb_hit_s2[p]),
        .tlb_pa_s2       (tlb_pa_s2[p*PA_W+:PA_W]),
        .tlb_exc_s2      (tlb_exc_s2[p]),
        .tlb_exc_cause_s2(tlb_exc_cause_s2[3*p+:3]),
        .tag_rd_s1       (tag_rd_s1[p]),
        .tag_set_s1      (tag_set_s1[p*SET_W+:SET_W]),
        .tag_row_s2      (tag_row_s2[p*8*TAG_W+:8*TAG_W]),
        .state_row_s2    (state_row_s2[16*p+:16]),
        .bank_req_s2     (bank_req_s2[p]),
        .bank_mask_s2    (bank_mask_s2[8*p+:8]),
        .bank_way_s2     (bank_way_s2[3*p+:3]),
        .bank_set_s2     (bank_set_s2[p*SET_W+:SET_W]),
        .bank_thread_s2  (bank_thread_s2[p]),
        .bank_gnt_s2     (bank_gnt_s2[p]),
        .bank_data_s3    (bank_data_s3[512*p+:512]),
        .addr_valid_s2   (addr_valid_s2[p]),
        .addr_thread_s2  (addr_thread_s2[p]),
        .addr_lq_idx_s2  (addr_lq_idx_s2[p*LQ_IDX_W+:LQ_IDX_W]),
        .addr_pa_s2      (addr_pa_s2[p*PA_W+:PA_W]),
        .addr_size_s2    (addr_size_s2[2*p+:2]),
        .fwd_hit_s3      (fwd_hit_s3[p]),
        .fwd_partial_s3  (fwd_partial_s3[p]),
        .fwd_data_s3     (fwd_data_s3[64*p+:64]),
        .order_replay_s3 (order_replay_s3[p]),
        .csb_mask_s3     (csb_mask_s3[8*p+:8]),
        .csb_data_s3     (csb_data_s3[64*p+:64]),
        .miss_valid_s3   (miss_valid_s3[p]),
        .miss_alloc_s3   (miss_alloc_s3[p]),
        .miss_thread_s3  (miss_thread_s3[p]),
        .miss_lq_idx_s3  (miss_lq_idx_s3[p*LQ_IDX_W+:LQ_IDX_W]),
        .miss_rob_s3     (miss_rob_s3[p*ROB_W+:ROB_W]),
        .miss_pa_s3      (miss_pa_s3[p*PA_W+:PA_W]),
        .miss_size_s3    (miss_size_s3[2*p+:2]),
        .miss_signed_s3  (miss_signed_s3[p]),
        .mshr_valid_s4   (mshr_valid_s4[p]),
        .mshr_kind_s4    (mshr_kind_s4[2*p+:2]),
        .mshr_data_s4    (mshr_data_s4[64*p+:64]),
        .hit_valid_s3    (hit_valid_s3[p]),
        .hit_set_s3      (hit_set_s3[p*SET_W+:SET_W]),
        .hit_way_s3      (hit_way_s3[3*p+:3]),
        .pfm_use_valid   (pfm_use_valid[p]),
        .pfm_use_set     (pfm_use_set[p*SET_W+:SET_W]),
        .pfm_use_way     (pfm_use_way[3*p+:3]),
        .pfm_use_thread  (pfm_use_thread[p]),
        .pfm_use_line    (pfm_use_line[p*(PA_W-6)+:PA_W-6]),
        .lock_valid      (1'b0),
        .lock_set        ('0),
        .lock_way        (3'd0),
        .err_core_if     (err_core_if[p])
    );
  end

  lw_array #(
      .SETS (SETS),
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) u_array (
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
      .mnt_req       (4'b0000),
      .mnt_set       ('0),
      .mnt_tag       ('0),
      .mnt_gnt       (),
      .mnt_rsp_valid (),
      .mnt_rsp_hit   (),
      .mnt_rsp_way   (),
      .mnt_rsp_state (),
      .vic_set       ('0),
      .vic_tag_row   (),
      .vic_state_row (),
      .inv_valid     (1'b0),
      .inv_set       ('0),
      .inv_way       ('0),
      .inst_valid    (inst_valid),
      .inst_set      (inst_set),
      .inst_way      (inst_way),
      .inst_tag      (inst_tag),
      .inst_state    (inst_state),
      .stw_valid     (3'b000),
      .stw_set       ('0),
      .stw_way       ('0),
      .stw_state     ('0),
      .inst_pf       (inst_pf),
      .pfm_use_valid (pfm_use_valid),
      .pfm_use_set   (pfm_use_set),
      .pfm_use_way   (pfm_use_way),
      .pfm_use_first (pfm_use_first),
      .bg_req        (bg_req),
      .bg_write      (4'b0001),
      .bg_thread     (4'b0000),
      .bg_mask       (bg_mask),
      .bg_set        (bg_set),
      .bg_way        (bg_way),
      .bg_wdata      (bg_wdata),
      .bg_gnt        (bg_gnt),
      .bg_rdata      (bg_rdata)
  );

  // REFERENCE MEMORY: every byte is a fixed function of its address
  function automatic logic [7:0] mem_byte(input logic [PA_W-1:0] pa);
    logic [31:0] h;
    h = pa[31:0] * 32'h9E3779B1 ^ {pa[43:32], 20'h5A5A5};
    return h[31:24] ^ h[7:0];
  endfunction

  // CACHE CONTENTS, SQ, CSB AND MSHR SETTINGS
  int               line_way        [longint];  // installed line address to way
  logic             line_mark       [longint];  // prefetched mark of an installed line
  logic             sq_valid        [2];
  logic [ PA_W-1:0] sq_pa           [2];
  logic [      1:0] sq_size         [2];
  logic [     63:0] sq_data         [2];
  logic             csb_valid       [2];
  logic [ PA_W-7:0] csb_line        [2];
  logic [     63:0] csb_mask        [2];
  logic [      7:0] csb_byte        [2]                                         [64];
  logic             order_flag      [2];
  logic [      1:0] mshr_alloc_kind [2];
  logic [      1:0] mshr_lookup_kind[2];

  // LQ STAND-IN
  logic             lq_valid        [2]                                         [32];
  logic [ROB_W-1:0] lq_rob          [2]                                         [32];
  logic [      1:0] lq_size         [2]                                         [32];
  logic             lq_signed       [2]                                         [32];

  for (genvar p = 0; p < 2; p++) begin : g_lq
    assign lq_rd_valid_s1[p] = lq_valid[lq_rd_thread_s1[p]][lq_rd_idx_s1[p*LQ_IDX_W+:LQ_IDX_W]];
    assign lq_rd_rob_s1[p*ROB_W+:ROB_W]    = lq_rob[lq_rd_thread_s1[p]][lq_rd_idx_s1[p*LQ_IDX_W+:LQ_IDX_W]];
    assign lq_rd_size_s1[2*p+:2] = lq_size[lq_rd_thread_s1[p]][lq_rd_idx_s1[p*LQ_IDX_W+:LQ_IDX_W]];
    assign lq_rd_signed_s1[p] = lq_signed[lq_rd_thread_s1[p]][lq_rd_idx_s1[p*LQ_IDX_W+:LQ_IDX_W]];
  end

  // DTLB STAND-IN: identity map, one missing page, one faulting page
  // It forms the address from the issue ports, as the DTLB does.
  logic [63:0] tlb_va_q[2];

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++)
      if (tlb_req_s1[p])
        tlb_va_q[p] <= iss_base[64*p+:64] + {{52{iss_offset[12*p+11]}}, iss_offset[12*p+:12]};
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      tlb_pa_s2[p*PA_W+:PA_W]  = tlb_va_q[p][PA_W-1:0];
      tlb_exc_s2[p]            = (tlb_va_q[p] >> 12) == FAULT_PAGE;
      tlb_exc_cause_s2[3*p+:3] = LW_EXC_PAGE;
      tlb_hit_s2[p]            = !tlb_exc_s2[p] && (tlb_va_q[p] >> 12) != MISS_PAGE;
    end
  end

  // SQ AND CSB STAND-INS, registered for S3
  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      logic            thr;
      logic [PA_W-1:0] pa;
      int              n;
      int              over;
      thr = addr_thread_s2[p];
      pa = addr_pa_s2[p*PA_W+:PA_W];
      n = 1 << addr_size_s2[2*p+:2];
      over = 0;
      fwd_data_s3[64*p+:64] <= '0;
      for (int k = 0; k < n; k++) begin
        longint d;
        d = longint'(pa + k) - longint'(sq_pa[thr]);
        if (sq_valid[thr] && d >= 0 && d < (1 << sq_size[thr])) begin
          over++;
          fwd_data_s3[64*p+8*k+:8] <= sq_data[thr][8*d+:8];
        end
      end
      fwd_hit_s3[p]      <= addr_valid_s2[p] && over > 0;
      fwd_partial_s3[p]  <= addr_valid_s2[p] && over > 0 && over < n;
      order_replay_s3[p] <= addr_valid_s2[p] && order_flag[thr];
      for (int k = 0; k < 8; k++) begin
        int o;
        o = pa[5:0] + k;
        if (addr_valid_s2[p] && csb_valid[thr] && o < 64 && csb_line[thr] == pa[PA_W-1:6] && csb_mask[thr][o]) begin
          csb_mask_s3[8*p+k]       <= 1'b1;
          csb_data_s3[64*p+8*k+:8] <= csb_byte[thr][o];
        end else begin
          csb_mask_s3[8*p+k]       <= 1'b0;
          csb_data_s3[64*p+8*k+:8] <= 8'hEE;
        end
      end
    end
  end

  // MSHR STAND-IN: answers every request in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_valid_s4 <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        mshr_valid_s4[p] <= miss_valid_s3[p];
        mshr_kind_s4[2*p+:2]  <= miss_alloc_s3[p] ? mshr_alloc_kind[miss_thread_s3[p]] :
            mshr_lookup_kind[miss_thread_s3[p]];
        for (int k = 0; k < 8; k++)
        mshr_data_s4[64*p+8*k+:8] <= mem_byte(miss_pa_s3[p*PA_W+:PA_W] + k);
      end
    end
  end

  // EXPECTED RESPONSES
  typedef struct {
    int                  due;
    logic                thread;
    logic [ROB_W-1:0]    rob;
    logic [LQ_IDX_W-1:0] idx;
    logic [PA_W-1:0]     pa;
    logic [1:0]          size;
    logic                sgn;
    logic [1:0]          kind;
    logic [2:0]          cause;
    logic [63:0]         data;
    logic                answer;      // a response is due
    logic                array_hit;   // data from the array, may lose the bank
    logic [15:0]         macros;
    logic                bank_maybe;
    logic                miss;
    logic                alloc;
    logic [2:0]          way;
    logic                touched;
    logic                csb_full;    // every byte from the CSB
    logic                used;        // raised pfm_use_valid in S3
  } exp_t;

  exp_t exp_q[2][$];
  int cyc;
  int checks;
  int bank_replays;
  int split_replays;
  int err_due[2];
  int data_rsp[2];
  int first_uses;
  int shared_first_uses;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > MAX_CYC) $fatal(1, "tb_pipe watchdog expired");
  end

  task automatic fail(input string msg);
    $fatal(1, "tb_pipe cycle %0d: %s", cyc, msg);
  endtask

  function automatic logic rob_at_or_after(input logic [ROB_W-1:0] a, input logic [ROB_W-1:0] b);
    if (a[ROB_W-1] == b[ROB_W-1]) return a[ROB_W-2:0] >= b[ROB_W-2:0];
    return a[ROB_W-2:0] < b[ROB_W-2:0];
  endfunction

  function automatic logic [63:0] extend(input logic [63:0] raw, input logic [1:0] size,
                                         input logic sgn);
    case (size)
      LW_SIZE_B:   return sgn ? 64'(signed'(raw[7:0])) : 64'(raw[7:0]);
      LW_SIZE_H:   return sgn ? 64'(signed'(raw[15:0])) : 64'(raw[15:0]);
      LW_SIZE_W32: return sgn ? 64'(signed'(raw[31:0])) : 64'(raw[31:0]);
      default:     return raw;
    endcase
  endfunction

  // REFERENCE OUTCOME
  function automatic exp_t predict(input logic thr, input logic [63:0] va, input logic [1:0] size,
                                   input logic sgn);
    exp_t            e;
    int              n;
    int              off;
    logic [    63:0] mem;
    logic [    63:0] merged;
    int              csb_cnt;
    int              sq_over;
    logic [    63:0] sq_bytes;
    logic [PA_W-1:0] pa;
    pa = va[PA_W-1:0];
    e = '{default: '0};
    e.pa = pa;
    e.size = size;
    e.sgn = sgn;
    e.answer = 1'b1;
    n = 1 << size;
    off = pa[5:0];
    csb_cnt = 0;
    sq_over = 0;
    for (int k = 0; k < 8; k++) begin
      mem[8*k+:8] = mem_byte(pa + k);
      merged[8*k+:8] = mem[8*k+:8];
      sq_bytes[8*k+:8] = 8'h00;
      if (k < n && csb_valid[thr] && csb_line[thr] == pa[PA_W-1:6] && off + k < 64 && csb_mask[thr][off+k]) begin
        merged[8*k+:8] = csb_byte[thr][off+k];
        csb_cnt++;
      end
      if (k < n && sq_valid[thr] && pa + k >= sq_pa[thr] && pa + k < sq_pa[thr] + (1 << sq_size[thr])) begin
        sq_over++;
        sq_bytes[8*k+:8] = sq_data[thr][8*(pa+k-sq_pa[thr])+:8];
      end
    end
    e.csb_full = csb_cnt == n;
    e.kind = LW_RSP_DATA;
    if (off + n > 64) begin
      e.kind  = LW_RSP_EXC;
      e.cause = LW_EXC_MISALIGN;
    end else if ((va >> 12) == FAULT_PAGE) begin
      e.kind  = LW_RSP_EXC;
      e.cause = LW_EXC_PAGE;
    end else if ((va >> 12) == MISS_PAGE) begin
      e.kind  = LW_RSP_REPLAY;
      e.cause = LW_RPL_TLB_MISS;
    end else begin
      if (line_way.exists(longint'(pa[PA_W-1:6]))) begin
        e.way = line_way[longint'(pa[PA_W-1:6])];
        for (int k = 0; k < n; k++) e.macros[2*((off+k)/8)+e.way[2]] = 1'b1;
      end
      if (order_flag[thr]) begin
        e.kind  = LW_RSP_REPLAY;
        e.cause = LW_RPL_ORDER;
      end else if (sq_over > 0 && sq_over < n) begin
        e.kind  = LW_RSP_REPLAY;
        e.cause = LW_RPL_FWD;
      end else if (sq_over == n) begin
        e.data = sq_bytes;
      end else if (e.macros != 0) begin
        e.array_hit = 1'b1;
        e.data = merged;
      end else if (csb_cnt == n) begin
        e.data = merged;
      end else if (csb_cnt > 0) begin
        e.miss = 1'b1;
        if (mshr_lookup_kind[thr] == LW_MK_DATA) e.data = merged;
        else begin
          e.kind  = LW_RSP_REPLAY;
          e.cause = LW_RPL_FWD;
        end
      end else begin
        e.miss  = 1'b1;
        e.alloc = 1'b1;
        case (mshr_alloc_kind[thr])
          LW_MK_DATA:   e.data = mem;
          LW_MK_TARGET: e.kind = LW_RSP_MISS;
          default: begin
            e.kind  = LW_RSP_REPLAY;
            e.cause = LW_RPL_QUOTA;
          end
        endcase
      end
    end
    if (e.kind == LW_RSP_DATA) e.data = extend(e.data, size, sgn);
    return e;
  endfunction

  // ISSUE DRIVER STATE
  logic [ROB_W-1:0] next_rob [2];
  int               next_idx [2];
  logic             want     [2];
  logic             want_thr [2];
  logic [     63:0] want_va  [2];
  logic [      1:0] want_size[2];
  logic             want_sgn [2];
  logic             want_bad [2];

  task automatic clear_issue();
    for (int p = 0; p < 2; p++) begin
      want[p]     = 1'b0;
      want_bad[p] = 1'b0;
    end
  endtask

  // One cycle: drive issues and a flush, predict, then check the outputs of the cycle.
  task automatic step(input logic do_flush = 1'b0, input logic fthr = 1'b0,
                      input logic [ROB_W-1:0] frob = '0);
    exp_t e[2];
    logic [ROB_W-1:0] rob[2];
    iss_valid = '0;
    flush_valid = do_flush;
    flush_thread = fthr;
    flush_rob = frob;
    for (int p = 0; p < 2; p++) begin
      if (want[p]) begin
        int idx;
        idx = p * 16 + next_idx[p];
        next_idx[p] = (next_idx[p] + 1) % 16;
        iss_valid[p] = 1'b1;
        iss_thread[p] = want_thr[p];
        iss_lq_idx[p*LQ_IDX_W+:LQ_IDX_W] = idx;
        // the base and offset split exercises the sign-extended add
        iss_offset[12*p+:12] = $urandom_range(0, 4095);
        iss_base[64*p+:64] = want_va[p] - {{52{iss_offset[12*p+11]}}, iss_offset[12*p+:12]};
        lq_valid[want_thr[p]][idx] = !want_bad[p];
        rob[p] = next_rob[want_thr[p]];
        next_rob[want_thr[p]]++;
        lq_rob[want_thr[p]][idx]    = rob[p];
        lq_size[want_thr[p]][idx]   = want_size[p];
        lq_signed[want_thr[p]][idx] = want_sgn[p];
      end
    end
    #1;
    for (int p = 0; p < 2; p++) begin
      if (want[p]) begin
        if (!iss_ready[p]) fail("issue port not ready");
        e[p]        = predict(want_thr[p], want_va[p], want_size[p], want_sgn[p]);
        e[p].due    = cyc + 4;
        e[p].thread = want_thr[p];
        e[p].rob    = rob[p];
        e[p].idx    = iss_lq_idx[p*LQ_IDX_W+:LQ_IDX_W];
        if (want_bad[p]) begin
          e[p].answer = 1'b0;
          err_due[p]  = cyc + 1;
        end
      end
    end
    // loads of one cycle on a shared macro may lose it
    if (want[0] && want[1] && !want_bad[0] && !want_bad[1] && (e[0].macros & e[1].macros) != 0) begin
      e[0].bank_maybe = 1'b1;
      e[1].bank_maybe = 1'b1;
    end
    for (int p = 0; p < 2; p++) if (want[p]) exp_q[p].push_back(e[p]);

    // a flush drops the thread's loads in flight from this cycle on
    if (do_flush) begin
      for (int p = 0; p < 2; p++) begin
        foreach (exp_q[p][i]) begin
          if (exp_q[p][i].due > cyc && exp_q[p][i].thread == fthr && rob_at_or_after(
                  exp_q[p][i].rob, frob
              ))
            exp_q[p][i].answer = 1'b0;
        end
      end
    end

    check_uses();
    @(negedge clk);
    check_outputs();
  endtask

  // Prefetched mark uses in S3, seen after this cycle's flush is applied. A load uses its
  // line when it is answered data read from the array, and pipe 0 takes the first use when
  // both pipes use one line.
  task automatic check_uses();
    logic [PA_W-7:0] use_line[2];

    for (int p = 0; p < 2; p++) begin
      use_line[p] = pfm_use_line[p*(PA_W-6)+:PA_W-6];
      if (pfm_use_first[p] && !pfm_use_valid[p]) fail($sformatf("pipe %0d first use without a use", p));
      foreach (exp_q[p][i]) begin
        if (exp_q[p][i].due == cyc + 2) begin
          if (pfm_use_valid[p]) begin
            logic exp_first;
            if (!exp_q[p][i].array_hit || !exp_q[p][i].answer || exp_q[p][i].csb_full)
              fail($sformatf("pipe %0d use by a load not answered from the array", p));
            if (pfm_use_set[p*SET_W+:SET_W] !== exp_q[p][i].pa[11:6] ||
                pfm_use_way[3*p+:3] !== exp_q[p][i].way || pfm_use_thread[p] !== exp_q[p][i].thread ||
                use_line[p] !== exp_q[p][i].pa[PA_W-1:6])
              fail($sformatf("pipe %0d use fields", p));
            exp_q[p][i].used = 1'b1;
            exp_first = line_mark.exists(longint'(use_line[p])) && line_mark[longint'(use_line[p])];
            if (p == 1 && pfm_use_valid[0] && use_line[0] == use_line[1]) begin
              if (exp_first && pfm_use_first[0]) shared_first_uses++;
              exp_first = 1'b0;
            end
            if (pfm_use_first[p] !== exp_first)
              fail($sformatf("pipe %0d pfm_use_first %b expected %b", p, pfm_use_first[p], exp_first));
            if (exp_first) first_uses++;
          end else if (exp_q[p][i].array_hit && exp_q[p][i].answer && !exp_q[p][i].csb_full &&
                       !exp_q[p][i].bank_maybe) begin
            fail($sformatf("pipe %0d load answered from the array without a use", p));
          end
        end
      end
      if (pfm_use_valid[p] && !(exp_q[p].size() > 0)) fail("use from an empty pipe");
    end
    for (int p = 0; p < 2; p++) begin
      if (pfm_use_valid[p]) line_mark[longint'(use_line[p])] = 1'b0;
    end
  endtask

  // S3, S4 AND RESPONSE CHECKS
  task automatic check_outputs();
    exp_t got[2];
    for (int p = 0; p < 2; p++) begin
      if (err_core_if[p] !== (err_due[p] == cyc)) fail($sformatf("pipe %0d err_core_if", p));
      // S3 of the load issued two cycles ago
      foreach (exp_q[p][i]) begin
        if (exp_q[p][i].due == cyc + 2) begin
          if (hit_valid_s3[p]) begin
            if (!exp_q[p][i].array_hit) fail($sformatf("pipe %0d touch without an array hit", p));
            if (hit_set_s3[p*SET_W+:SET_W] !== exp_q[p][i].pa[11:6] || hit_way_s3[3*p+:3] !== exp_q[p][i].way)
              fail($sformatf("pipe %0d touch set or way", p));
            exp_q[p][i].touched = 1'b1;
          end
          if (miss_valid_s3[p] !== (exp_q[p][i].miss && exp_q[p][i].answer))
            fail($sformatf("pipe %0d miss request", p));
          if (miss_valid_s3[p]) begin
            if (miss_alloc_s3[p] !== exp_q[p][i].alloc) fail($sformatf("pipe %0d miss alloc", p));
            if (miss_pa_s3[p*PA_W+:PA_W] !== exp_q[p][i].pa || miss_size_s3[2*p+:2] !== exp_q[p][i].size ||
                miss_signed_s3[p] !== exp_q[p][i].sgn || miss_rob_s3[p*ROB_W+:ROB_W] !== exp_q[p][i].rob ||
                miss_thread_s3[p] !== exp_q[p][i].thread || miss_lq_idx_s3[p*LQ_IDX_W+:LQ_IDX_W] !== exp_q[p][i].idx)
              fail($sformatf("pipe %0d miss request fields", p));
          end
        end
      end
      if (hit_valid_s3[p] && !(exp_q[p].size() > 0)) fail("touch from an empty pipe");
      // response
      if (exp_q[p].size() > 0 && exp_q[p][0].due == cyc) begin
        exp_t e;
        e = exp_q[p].pop_front();
        got[p] = e;
        if (rsp_valid[p] !== e.answer)
          fail($sformatf("pipe %0d rsp_valid %b expected %b", p, rsp_valid[p], e.answer));
        if (e.answer) begin
          if (rsp_thread[p] !== e.thread || rsp_rob[p*ROB_W+:ROB_W] !== e.rob || rsp_lq_idx[p*LQ_IDX_W+:LQ_IDX_W] !== e.idx)
            fail($sformatf(
                 "pipe %0d pa %h size %0d kind %0d/%0d response tags thr %0d/%0d rob %0d/%0d idx %0d/%0d",
                 p,
                 e.pa,
                 e.size,
                 rsp_kind[2*p+:2],
                 e.kind,
                 rsp_thread[p],
                 e.thread,
                 rsp_rob[p*ROB_W+:ROB_W],
                 e.rob,
                 rsp_lq_idx[p*LQ_IDX_W+:LQ_IDX_W],
                 e.idx
                 ));
          if (e.bank_maybe && e.array_hit && rsp_kind[2*p+:2] == LW_RSP_REPLAY && rsp_cause[3*p+:3] == LW_RPL_BANK) begin
            bank_replays++;
            if (e.touched) fail("touch on a load that lost its bank");
            if (e.used) fail("use by a load that lost its bank");
          end else begin
            if (rsp_kind[2*p+:2] !== e.kind)
              fail($sformatf("pipe %0d kind %0d expected %0d", p, rsp_kind[2*p+:2], e.kind));
            if (e.kind != LW_RSP_DATA && rsp_cause[3*p+:3] !== e.cause)
              fail($sformatf("pipe %0d cause %0d expected %0d", p, rsp_cause[3*p+:3], e.cause));
            if (e.kind == LW_RSP_DATA && rsp_data[64*p+:64] !== e.data)
              fail($sformatf(
                   "pipe %0d data %h expected %h (pa %h size %0d signed %0d)",
                   p,
                   rsp_data[64*p+:64],
                   e.data,
                   e.pa,
                   e.size,
                   e.sgn
                   ));
            if (e.array_hit && !e.touched) fail("array hit without a touch");
            if (e.array_hit && !e.csb_full && !e.used) fail("array data without a use");
            if (e.kind == LW_RSP_DATA) data_rsp[p]++;
          end
          checks++;
        end
      end else if (rsp_valid[p]) begin
        fail($sformatf("pipe %0d response with nothing due", p));
      end
    end
    // A pair on one shared macro has exactly one loser. Both may lose only when
    // they share two macros and each won one of them.
    if (rsp_valid == 2'b11 && rsp_kind[1:0] == LW_RSP_REPLAY && rsp_kind[3:2] == LW_RSP_REPLAY &&
        rsp_cause[2:0] == LW_RPL_BANK && rsp_cause[5:3] == LW_RPL_BANK) begin
      if ($countones(got[0].macros & got[1].macros) < 2)
        fail("both loads of a pair on one shared macro replayed");
      split_replays++;
    end
  endtask

  task automatic drain();
    clear_issue();
    repeat (6) step();
  endtask

  // SETUP: fill lines through the refill client and install their tags
  task automatic install(input logic [PA_W-7:0] line, input int way, input logic [1:0] st,
                         input logic pf = 1'b0);
    logic [7:0] left;
    left = 8'hFF;
    while (left != 0) begin
      @(negedge clk);
      bg_req  = 4'b0001;
      bg_mask = {24'd0, left};
      bg_set  = 24'(line[SET_W-1:0]);
      bg_way  = 12'(way);
      for (int k = 0; k < 64; k++) bg_wdata[8*k+:8] = mem_byte({line, 6'(k)});
      #1;
      left = left & ~bg_gnt[7:0];
    end
    @(negedge clk);
    bg_req     = 4'b0000;
    inst_valid = 1'b1;
    inst_set   = line[SET_W-1:0];
    inst_way   = 3'(way);
    inst_tag   = line[PA_W-7:SET_W];
    inst_state = st;
    inst_pf    = pf;
    @(negedge clk);
    inst_valid = 1'b0;
    inst_pf    = 1'b0;
    line_way[longint'(line)]  = way;
    line_mark[longint'(line)] = pf;
  endtask

  // ADDRESS POOLS
  logic [PA_W-7:0] hit_lines [$];
  logic [PA_W-7:0] miss_lines[$];

  function automatic logic [63:0] pick_va(input bit hit, input int off);
    logic [PA_W-7:0] line;
    line = hit ? hit_lines[$urandom_range(0, hit_lines.size()-1)] :
        miss_lines[$urandom_range(0, miss_lines.size()-1)];
    return {20'd0, line, 6'(off)};
  endfunction

  task automatic set_issue(input int p, input logic thr, input logic [63:0] va,
                           input logic [1:0] size, input logic sgn);
    want[p]      = 1'b1;
    want_thr[p]  = thr;
    want_va[p]   = va;
    want_size[p] = size;
    want_sgn[p]  = sgn;
  endtask

  task automatic reset_env();
    for (int t = 0; t < 2; t++) begin
      sq_valid[t]         = 1'b0;
      csb_valid[t]        = 1'b0;
      order_flag[t]       = 1'b0;
      mshr_alloc_kind[t]  = LW_MK_TARGET;
      mshr_lookup_kind[t] = LW_MK_NODATA;
    end
  endtask

  // TESTS
  task automatic test_sizes();
    // every size, signed and unsigned, at every offset of one line, one pipe at a time
    for (int p = 0; p < 2; p++) begin
      for (int sz = 0; sz < 4; sz++) begin
        for (int sg = 0; sg < 2; sg++) begin
          for (int off = 0; off < 64; off++) begin
            clear_issue();
            set_issue(p, 1'(off % 2), pick_va(1, off), 2'(sz), 1'(sg));
            step();
          end
        end
      end
    end
    drain();
  endtask

  task automatic test_conflict();
    int start_replays;
    start_replays = bank_replays;
    for (int i = 0; i < 200; i++) begin
      logic [PA_W-7:0] a;
      logic [PA_W-7:0] b;
      int off;
      a = hit_lines[$urandom_range(0, hit_lines.size()-1)];
      b = hit_lines[$urandom_range(0, hit_lines.size()-1)];
      while (line_way[longint'(a)] / 4 != line_way[longint'(b)] / 4)
      b = hit_lines[$urandom_range(0, hit_lines.size()-1)];
      off = 8 * $urandom_range(0, 7);
      clear_issue();
      set_issue(0, 1'(i % 2), {20'd0, a, 6'(off)}, LW_SIZE_D, 1'b0);
      set_issue(1, 1'((i / 2) % 2), {20'd0, b, 6'(off)}, LW_SIZE_D, 1'b0);
      step();
    end
    drain();
    if (bank_replays - start_replays != 200)
      fail($sformatf("%0d bank replays for 200 conflicting pairs", bank_replays - start_replays));
  endtask

  task automatic test_throughput(input int n);
    int start0;
    int start1;
    int first;
    int last;
    start0 = data_rsp[0];
    start1 = data_rsp[1];
    first  = cyc + 4;
    for (int i = 0; i < n; i++) begin
      clear_issue();
      set_issue(0, 1'b0, pick_va(1, 8 * $urandom_range(0, 3)), 2'($urandom_range(0, 3)),
                1'($urandom_range(0, 1)));
      set_issue(1, 1'b1, pick_va(1, 32 + 8 * $urandom_range(0, 3)), 2'($urandom_range(0, 3)),
                1'($urandom_range(0, 1)));
      step();
    end
    last = cyc + 3;
    drain();
    if (data_rsp[0] - start0 != n || data_rsp[1] - start1 != n)
      fail("bank-disjoint hits did not all return data");
    $display("tb_pipe: bank-disjoint hits, %0d data responses in %0d cycles, %0.2f loads per cycle",
             data_rsp[0] - start0 + data_rsp[1] - start1, last - first + 1,
             real'(data_rsp[0] - start0 + data_rsp[1] - start1) / real'(last - first + 1));
  endtask

  task automatic test_exceptions();
    // line crossing, DTLB fault, DTLB miss and their priority
    clear_issue();
    set_issue(0, 1'b0, pick_va(1, 60), LW_SIZE_D, 1'b0);
    set_issue(1, 1'b1, pick_va(1, 63), LW_SIZE_H, 1'b1);
    step();
    clear_issue();
    set_issue(0, 1'b0, (FAULT_PAGE << 12) | 64'h100, LW_SIZE_W32, 1'b0);
    set_issue(1, 1'b1, (MISS_PAGE << 12) | 64'h208, LW_SIZE_D, 1'b0);
    step();
    clear_issue();
    set_issue(0, 1'b0, (FAULT_PAGE << 12) | 64'h13E, LW_SIZE_W32, 1'b0);
    set_issue(1, 1'b1, (MISS_PAGE << 12) | 64'h23C, LW_SIZE_D, 1'b0);
    step();
    drain();
  endtask

  task automatic test_misses();
    logic [1:0] kinds[3];
    kinds = '{LW_MK_TARGET, LW_MK_REFUSED, LW_MK_DATA};
    for (int k = 0; k < 3; k++) begin
      drain();
      mshr_alloc_kind[0] = kinds[k];
      mshr_alloc_kind[1] = kinds[(k+1)%3];
      for (int i = 0; i < 20; i++) begin
        clear_issue();
        set_issue(0, 1'b0, pick_va(0, $urandom_range(0, 56)), 2'($urandom_range(0, 3)),
                  1'($urandom_range(0, 1)));
        set_issue(1, 1'b1, pick_va(0, $urandom_range(0, 56)), 2'($urandom_range(0, 3)),
                  1'($urandom_range(0, 1)));
        step();
      end
    end
    drain();
    reset_env();
  endtask

  task automatic test_forwarding();
    logic [PA_W-7:0] hl;
    logic [PA_W-7:0] ml;
    hl = hit_lines[0];
    ml = miss_lines[0];
    // CSB bytes of thread 0 on a hit line, of thread 1 on a missing line
    csb_valid[0] = 1'b1;
    csb_line[0] = hl;
    csb_mask[0] = 64'h00FF_0F00_F0F0_1248;
    csb_valid[1] = 1'b1;
    csb_line[1] = ml;
    csb_mask[1] = 64'hFFFF_0000_00FF_F00F;
    for (int t = 0; t < 2; t++) for (int k = 0; k < 64; k++) csb_byte[t][k] = $urandom();
    for (int lk = 0; lk < 2; lk++) begin
      drain();
      mshr_lookup_kind[1] = lk ? LW_MK_DATA : LW_MK_NODATA;
      for (int i = 0; i < 200; i++) begin
        clear_issue();
        set_issue(0, 1'b0, {20'd0, hl, 6'($urandom_range(0, 56))}, 2'($urandom_range(0, 3)),
                  1'($urandom_range(0, 1)));
        set_issue(1, 1'b1, {20'd0, ml, 6'($urandom_range(0, 56))}, 2'($urandom_range(0, 3)),
                  1'($urandom_range(0, 1)));
        step();
      end
    end
    drain();
    // one older store per thread, full and partial cover, then the order replay
    sq_valid[0] = 1'b1;
    sq_pa[0]    = {hl, 6'd16};
    sq_size[0]  = LW_SIZE_D;
    sq_data[0]  = {$urandom(), $urandom()};
    sq_valid[1] = 1'b1;
    sq_pa[1]    = {ml, 6'd4};
    sq_size[1]  = LW_SIZE_W32;
    sq_data[1]  = {$urandom(), $urandom()};
    for (int i = 0; i < 200; i++) begin
      clear_issue();
      set_issue(0, 1'b0, {20'd0, hl, 6'($urandom_range(8, 28))}, 2'($urandom_range(0, 3)),
                1'($urandom_range(0, 1)));
      set_issue(1, 1'b1, {20'd0, ml, 6'($urandom_range(0, 10))}, 2'($urandom_range(0, 3)),
                1'($urandom_range(0, 1)));
      step();
    end
    drain();
    order_flag[1] = 1'b1;
    for (int i = 0; i < 20; i++) begin
      clear_issue();
      set_issue(0, 1'b0, {20'd0, hl, 6'($urandom_range(8, 28))}, 2'($urandom_range(0, 3)),
                1'($urandom_range(0, 1)));
      set_issue(1, 1'b1, {20'd0, ml, 6'($urandom_range(0, 10))}, 2'($urandom_range(0, 3)),
                1'($urandom_range(0, 1)));
      step();
    end
    drain();
    reset_env();
  endtask

  task automatic test_flush();
    // loads of both threads every cycle, a flush of one thread at each distance
    for (int d = 0; d < 5; d++) begin
      logic [ROB_W-1:0] frob;
      for (int i = 0; i < 8; i++) begin
        clear_issue();
        set_issue(0, 1'b1, pick_va(1, 0), LW_SIZE_D, 1'b0);
        set_issue(1, 1'b0, pick_va(1, 32), LW_SIZE_D, 1'b0);
        if (i == 3) frob = next_rob[1];
        if (i == 3 + d) step(1'b1, 1'b1, frob);
        else step();
      end
      drain();
    end
    // thread 1 ids across the wrap of the index
    next_rob[1] = 8'd124;
    for (int i = 0; i < 8; i++) begin
      clear_issue();
      set_issue(0, 1'b1, pick_va(1, 8), LW_SIZE_W32, 1'b1);
      if (i == 6) step(1'b1, 1'b1, 8'd254);  // older than 124 across the wrap
      else step();
    end
    drain();
    next_rob[1] = 8'd124;
    for (int i = 0; i < 8; i++) begin
      clear_issue();
      set_issue(0, 1'b1, pick_va(1, 8), LW_SIZE_W32, 1'b1);
      if (i == 6) step(1'b1, 1'b1, 8'd128);  // index 0 after the wrap
      else step();
    end
    drain();
  endtask

  task automatic test_core_if();
    clear_issue();
    set_issue(1, 1'b0, pick_va(1, 0), LW_SIZE_D, 1'b0);
    want_bad[1] = 1'b1;
    step();
    drain();
    // port_busy holds pipe 1
    @(negedge clk);
    port_busy = 2'b10;
    #1;
    if (iss_ready !== 2'b01) fail("iss_ready with port_busy");
    @(negedge clk);
    port_busy = 2'b00;
  endtask

  // Lines installed as prefetched, used once by one pipe, by both pipes in one cycle,
  // and by loads that take no array data.
  task automatic test_marks();
    logic [PA_W-7:0] ml[4];
    drain();
    for (int i = 0; i < 4; i++) begin
      ml[i] = hit_lines[3 * i];
      install(ml[i], line_way[longint'(ml[i])], LW_ST_S, 1'b1);
    end
    @(negedge clk);
    clear_issue();
    set_issue(1, 1'b0, {20'd0, ml[0], 6'd8}, LW_SIZE_D, 1'b0);
    step();
    clear_issue();
    set_issue(0, 1'b1, {20'd0, ml[0], 6'd16}, LW_SIZE_D, 1'b0);
    step();
    clear_issue();
    set_issue(0, 1'b0, {20'd0, ml[1], 6'd0}, LW_SIZE_D, 1'b0);
    set_issue(1, 1'b1, {20'd0, ml[1], 6'd32}, LW_SIZE_D, 1'b0);
    step();
    drain();
    // every byte from the CSB, then a load of the same line that reads the array
    csb_valid[0] = 1'b1;
    csb_line[0]  = ml[2];
    csb_mask[0]  = 64'h0000_0000_0000_00FF;
    for (int k = 0; k < 64; k++) csb_byte[0][k] = $urandom();
    clear_issue();
    set_issue(0, 1'b0, {20'd0, ml[2], 6'd0}, LW_SIZE_D, 1'b0);
    step();
    clear_issue();
    set_issue(0, 1'b0, {20'd0, ml[2], 6'd8}, LW_SIZE_D, 1'b0);
    step();
    // a flush kills the load of the last line, a later load uses it
    clear_issue();
    set_issue(1, 1'b1, {20'd0, ml[3], 6'd0}, LW_SIZE_D, 1'b0);
    step();
    clear_issue();
    step();
    step(1'b1, 1'b1, next_rob[1] - 8'd1);
    drain();
    clear_issue();
    set_issue(1, 1'b1, {20'd0, ml[3], 6'd0}, LW_SIZE_D, 1'b0);
    step();
    drain();
    reset_env();
    for (int i = 0; i < 4; i++) begin
      if (line_mark[longint'(ml[i])]) fail($sformatf("marked line %0d never used", i));
    end
    if (shared_first_uses == 0) fail("both pipes never used one marked line in one cycle");
    // marks again for the random run
    for (int i = 0; i < 8; i++) install(hit_lines[i], line_way[longint'(hit_lines[i])], LW_ST_E, 1'b1);
    @(negedge clk);
  endtask

  task automatic test_random(input int n);
    for (int i = 0; i < n; i++) begin
      if (i % 500 == 0) begin
        drain();
        for (int t = 0; t < 2; t++) begin
          mshr_alloc_kind[t] = 2'($urandom_range(0, 2));
          mshr_lookup_kind[t] = $urandom_range(0, 1) ? LW_MK_DATA : LW_MK_NODATA;
          csb_valid[t] = $urandom_range(0, 1);
          csb_line[t] = $urandom_range(0, 1) ? hit_lines[$urandom_range(0, 3)] :
              miss_lines[$urandom_range(0, 3)];
          csb_mask[t] = {$urandom(), $urandom()} & {$urandom(), $urandom()};
          for (int k = 0; k < 64; k++) csb_byte[t][k] = $urandom();
          sq_valid[t]   = $urandom_range(0, 3) == 0;
          sq_pa[t]      = {hit_lines[$urandom_range(0, 3)], 6'($urandom_range(0, 7) * 8)};
          sq_size[t]    = LW_SIZE_D;
          sq_data[t]    = {$urandom(), $urandom()};
          order_flag[t] = $urandom_range(0, 15) == 0;
        end
      end
      clear_issue();
      for (int p = 0; p < 2; p++) begin
        if ($urandom_range(0, 3) != 0) begin
          int r;
          logic [63:0] va;
          r = $urandom_range(0, 19);
          if (r == 0) va = (FAULT_PAGE << 12) | 64'($urandom_range(0, 4095));
          else if (r == 1) va = (MISS_PAGE << 12) | 64'($urandom_range(0, 4095));
          else va = pick_va(r < 6 ? 0 : 1, $urandom_range(0, 63));
          set_issue(p, 1'($urandom_range(0, 1)), va, 2'($urandom_range(0, 3)), 1'($urandom_range(
                    0, 1)));
        end
      end
      step();
    end
    drain();
    reset_env();
  endtask

  initial begin
    cyc           = 0;
    checks        = 0;
    bank_replays  = 0;
    split_replays = 0;
    err_due       = '{-1, -1};
    data_rsp      = '{0, 0};
    next_rob      = '{8'd0, 8'd100};
    next_idx      = '{0, 0};
    port_busy     = '0;
    iss_valid     = '0;
    iss_thread    = '0;
    iss_lq_idx    = '0;
    iss_base      = '0;
    iss_offset    = '0;
    flush_valid   = 1'b0;
    flush_thread  = 1'b0;
    flush_rob     = '0;
    inst_valid    = 1'b0;
    inst_set      = '0;
    inst_way      = '0;
    inst_tag      = '0;
    inst_state    = '0;
    inst_pf       = 1'b0;
    first_uses    = 0;
    shared_first_uses = 0;
    bg_req        = '0;
    bg_mask       = '0;
    bg_set        = '0;
    bg_way        = '0;
    bg_wdata      = '0;
    for (int t = 0; t < 2; t++) for (int i = 0; i < 32; i++) lq_valid[t][i] = 1'b0;
    reset_env();
    clear_issue();
    void'($urandom(32'h5EED_0001));
    repeat (3) @(negedge clk);
    if (iss_ready !== 2'b00) fail("iss_ready high in reset");
    rst_n = 1'b1;

    // 24 lines over 8 sets and all ways, and 16 missing lines
    for (int i = 0; i < 24; i++) begin
      logic [PA_W-7:0] line;
      line = {26'($urandom()), 6'(i % 8)} & {(PA_W - 6) {1'b1}};
      line[PA_W-7:PA_W-12] = 6'd1;  // keep clear of the DTLB test pages
      install(line, i / 3, 2'($urandom_range(1, 3)));
      hit_lines.push_back(line);
    end
    for (int i = 0; i < 16; i++) begin
      logic [PA_W-7:0] line;
      line = {26'($urandom()), 6'(i % 8)} & {(PA_W - 6) {1'b1}};
      line[PA_W-7:PA_W-12] = 6'd2;
      miss_lines.push_back(line);
    end
    @(negedge clk);

    test_sizes();
    test_exceptions();
    test_conflict();
    test_throughput(1000);
    test_misses();
    test_forwarding();
    test_flush();
    test_core_if();
    test_marks();
    test_random(6000);

    $display(
        "tb_pipe: %0d responses checked, %0d bank replays, %0d pairs that both lost a split grant",
        checks, bank_replays, split_replays);
    $display("tb_pipe: %0d first uses of marked lines, %0d with both pipes on the line", first_uses,
             shared_first_uses);
    $display("PASS tb_pipe");
    $finish;
  end

endmodule
