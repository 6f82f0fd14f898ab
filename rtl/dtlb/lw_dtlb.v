// Data TLB: fully associative Sv39 entries shared by both threads, two lookup ports and the store micro-TLB.
module lw_dtlb #(
    parameter TLB_ENTRIES = 32,
    parameter PA_W        = 44,
    parameter ASID_W      = 16
) (
    input wire clk,
    input wire rst_n,

    // THREAD CONTEXT
    input wire [         7:0] ctx_satp_mode,
    input wire [2*ASID_W-1:0] ctx_asid,
    input wire [         3:0] ctx_priv,
    input wire [         1:0] ctx_sum,
    input wire [         1:0] ctx_mxr,

    // LOOKUP PORTS
    input  wire [       2:0] lk_valid_s1,
    input  wire [       2:0] lk_thread_s1,
    input  wire [     191:0] lk_base_s1,
    input  wire [      35:0] lk_offset_s1,     // signed, 12 bits a port
    input  wire              lk_write_s1,      // access kind of the store pipe lookup
    output wire [       2:0] lk_hit_s2,
    output wire [3*PA_W-1:0] lk_pa_s2,
    output wire [       2:0] lk_exc_s2,
    output wire [       8:0] lk_exc_cause_s2,
    output wire              port1_busy,

    // SFENCE.VMA
    input  wire [       1:0] st_drained,
    input  wire              sfence_valid,
    input  wire              sfence_thread,
    input  wire              sfence_asid_valid,
    input  wire [ASID_W-1:0] sfence_asid,
    input  wire              sfence_va_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the VPN selects entries
    input  wire [      63:0] sfence_va,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire              sfence_ready,

    // PAGE WALKER
    output wire              ptw_req_valid,
    input  wire              ptw_req_ready,
    output wire              ptw_req_thread,
    output wire [ASID_W-1:0] ptw_req_asid,
    output wire [      26:0] ptw_req_vpn,
    input  wire              ptw_rsp_valid,
    input  wire              ptw_rsp_thread,
    input  wire [      43:0] ptw_rsp_ppn,
    input  wire [       1:0] ptw_rsp_level,
    input  wire [       7:0] ptw_rsp_perm,
    input  wire [       1:0] ptw_rsp_fault
);

  // The shared encodings cover every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = 2;
  localparam IDX_W = (TLB_ENTRIES > 1) ? $clog2(TLB_ENTRIES) : 1;
  localparam VPN_W = 27;
  localparam integer LAST_IDX = TLB_ENTRIES - 1;
  localparam PPN_W = PA_W - 12;
  localparam RSP_PPN_W = 44;
  localparam LEVEL_4K = 2'd0;
  localparam OFFSET_W = LW_IMM_W;

  function page_match;
    input [VPN_W-1:0] tag_vpn;
    input [1:0] level;
    input [VPN_W-1:0] vpn;
    begin
      page_match = (tag_vpn[26:18] == vpn[26:18]) &&
                   (level[1] || tag_vpn[17:9] == vpn[17:9]) &&
                   (level != LEVEL_4K || tag_vpn[8:0] == vpn[8:0]);
    end
  endfunction

  // ENTRIES
  reg  [      TLB_ENTRIES-1:0] ent_valid;
  reg  [      TLB_ENTRIES-1:0] ent_thread;
  reg  [      TLB_ENTRIES-1:0] ent_global;
  reg  [      TLB_ENTRIES-1:0] ent_ppn_over;  // PPN reaches above PA_W
  reg  [           ASID_W-1:0] ent_asid                                [0:TLB_ENTRIES-1];
  reg  [            VPN_W-1:0] ent_vpn                                 [0:TLB_ENTRIES-1];
  reg  [                  1:0] ent_level                               [0:TLB_ENTRIES-1];
  reg  [                  7:0] ent_perm                                [0:TLB_ENTRIES-1];
  reg  [            PPN_W-1:0] ent_ppn                                 [0:TLB_ENTRIES-1];

  wire                         sfence_fire;
  wire [            VPN_W-1:0] sfence_vpn;
  reg  [      TLB_ENTRIES-1:0] inv_mask;
  reg  [      TLB_ENTRIES-1:0] fill_mask;
  wire [      TLB_ENTRIES-1:0] ent_change;

  wire                         fill_valid;
  wire                         fill_thread;
  wire [           ASID_W-1:0] fill_asid;
  wire [            VPN_W-1:0] fill_vpn;
  wire                         fill_ppn_over;
  reg  [            IDX_W-1:0] fill_idx;
  reg                          free_found;
  reg  [            IDX_W-1:0] free_idx;
  reg  [            IDX_W-1:0] rr_ptr;

  // CONTEXT REGISTER
  // The context is static while a thread has memory operations in flight, so it is taken
  // a cycle late. That keeps the core's context ports off the S1 compare and S2 checks.
  reg  [                  7:0] satp_mode_q;
  reg  [         2*ASID_W-1:0] asid_q;
  reg  [                  3:0] priv_q;
  reg  [                  1:0] sum_q;
  reg  [                  1:0] mxr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      satp_mode_q <= 8'd0;
      asid_q      <= {2 * ASID_W{1'b0}};
      priv_q      <= 4'd0;
      sum_q       <= 2'd0;
      mxr_q       <= 2'd0;
    end else begin
      satp_mode_q <= ctx_satp_mode;
      asid_q      <= ctx_asid;
      priv_q      <= ctx_priv;
      sum_q       <= ctx_sum;
      mxr_q       <= ctx_mxr;
    end
  end

  // PORT 1 SHARING
  // The micro-TLB refill takes port 1 for one cycle. Pipe 1 is held off in that cycle
  // through port1_busy, which is a register, so the two never meet.
  wire                         refill_s1;
  wire                         refill_thread_s1;
  wire [                 63:0] refill_va_s1;
  wire                         refill_s2;
  wire [            PORTS-1:0] cam_valid_s1 = {lk_valid_s1[1] | refill_s1, lk_valid_s1[0]};
  wire [            PORTS-1:0] cam_thread_s1 = {
    refill_s1 ? refill_thread_s1 : lk_thread_s1[1], lk_thread_s1[0]
  };
  wire [         PORTS*64-1:0] cam_base_s1 = {
    refill_s1 ? refill_va_s1 : lk_base_s1[64+:64], lk_base_s1[0+:64]
  };
  wire [   PORTS*OFFSET_W-1:0] cam_offset_s1 = {
    refill_s1 ? {OFFSET_W{1'b0}} : lk_offset_s1[OFFSET_W+:OFFSET_W], lk_offset_s1[0+:OFFSET_W]
  };

  // S1 CAM
  // The full address is not formed in S1. Each entry compares base plus offset with its VPN
  // by sum equality, and only the page offset is added here.
  wire [PORTS*TLB_ENTRIES-1:0] match_s1;
  wire [         PORTS*64-1:0] va_s2;

  genvar gp;
  genvar ge;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_cam
      wire [        63:0] base = cam_base_s1[64*gp+:64];
      wire [OFFSET_W-1:0] offset = cam_offset_s1[OFFSET_W*gp+:OFFSET_W];
      wire                negative = offset[OFFSET_W-1];
      wire                thread = cam_thread_s1[gp];
      wire [  ASID_W-1:0] asid = asid_q[thread*ASID_W+:ASID_W];
      wire                carry_12;
      wire                carry_21;
      wire                carry_30;

      // The full sum is needed only from S2, by the canonical check, the walk request and
      // the bare-mode address.
      lw_dtlb_addr u_addr (
          .clk        (clk),
          .base_s1    (base),
          .offset_s1  (offset),
          .carry_12_s1(carry_12),
          .carry_21_s1(carry_21),
          .carry_30_s1(carry_30),
          .va_s2      (va_s2[64*gp+:64])
      );

      for (ge = 0; ge < TLB_ENTRIES; ge = ge + 1) begin : g_entry
        wire page_hit;

        lw_dtlb_page_eq u_page_eq (
            .base_vpn(base[12+:VPN_W]),
            .negative(negative),
            .carry_12(carry_12),
            .carry_21(carry_21),
            .carry_30(carry_30),
            .vpn     (ent_vpn[ge]),
            .level   (ent_level[ge]),
            .hit     (page_hit)
        );

        assign match_s1[gp*TLB_ENTRIES+ge] = ent_valid[ge] && (ent_thread[ge] == thread) &&
                                             (ent_global[ge] || ent_asid[ge] == asid) && page_hit;
      end
    end
  endgenerate

  // S2 REGISTERS
  // A match is dropped when its entry is written or invalidated at the same edge, because S2
  // reads the entry fields again and would otherwise see the new contents.
  reg [            PORTS-1:0] valid_s2;
  reg [            PORTS-1:0] thread_s2;
  reg [PORTS*TLB_ENTRIES-1:0] match_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= {PORTS{1'b0}};
      thread_s2 <= {PORTS{1'b0}};
      match_s2  <= {PORTS * TLB_ENTRIES{1'b0}};
    end else begin
      valid_s2  <= cam_valid_s1;
      thread_s2 <= cam_thread_s1;
      match_s2  <= match_s1 & ~{PORTS{ent_change}};
    end
  end

  // S2 ENTRY SELECT
  reg [      PORTS-1:0] hit_any_s2;
  reg [PORTS*PPN_W-1:0] sel_ppn_s2;
  reg [    PORTS*2-1:0] sel_level_s2;
  reg [    PORTS*8-1:0] sel_perm_s2;
  reg [      PORTS-1:0] sel_over_s2;

  always @(*) begin : entry_select
    integer p;
    integer e;
    hit_any_s2   = {PORTS{1'b0}};
    sel_ppn_s2   = {PORTS * PPN_W{1'b0}};
    sel_level_s2 = {PORTS * 2{1'b0}};
    sel_perm_s2  = {PORTS * 8{1'b0}};
    sel_over_s2  = {PORTS{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      for (e = 0; e < TLB_ENTRIES; e = e + 1) begin
        if (match_s2[p*TLB_ENTRIES+e]) begin
          hit_any_s2[p]              = 1'b1;
          sel_ppn_s2[p*PPN_W+:PPN_W] = sel_ppn_s2[p*PPN_W+:PPN_W] | ent_ppn[e];
          sel_level_s2[p*2+:2]       = sel_level_s2[p*2+:2] | ent_level[e];
          sel_perm_s2[p*8+:8]        = sel_perm_s2[p*8+:8] | ent_perm[e];
          sel_over_s2[p]             = sel_over_s2[p] | ent_ppn_over[e];
        end
      end
    end
  end

  // S2 PORT CHECKS
  wire [         1:0] fault_valid;
  wire [2*ASID_W-1:0] fault_asid;
  wire [ 2*VPN_W-1:0] fault_vpn;
  wire [         5:0] fault_cause;
  wire [   PORTS-1:0] miss_s2;
  wire [   PORTS-1:0] fault_take_s2;
  wire                micro_thread_s2;
  wire                micro_take_s2;

  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
      lw_dtlb_port #(
          .PA_W  (PA_W),
          .ASID_W(ASID_W)
      ) u_port (
          .valid_s2       (valid_s2[gp]),
          .thread_s2      (thread_s2[gp]),
          .write_s2       (1'b0),
          .va_s2          (va_s2[64*gp+:64]),
          .hit_any_s2     (hit_any_s2[gp]),
          .ppn_s2         (sel_ppn_s2[gp*PPN_W+:PPN_W]),
          .level_s2       (sel_level_s2[gp*2+:2]),
          .perm_s2        (sel_perm_s2[gp*8+:8]),
          .ppn_over_s2    (sel_over_s2[gp]),
          .ctx_satp_mode  (satp_mode_q),
          .ctx_asid       (asid_q),
          .ctx_priv       (priv_q),
          .ctx_sum        (sum_q),
          .ctx_mxr        (mxr_q),
          .fault_valid    (fault_valid),
          .fault_asid     (fault_asid),
          .fault_vpn      (fault_vpn),
          .fault_cause    (fault_cause),
          .lk_hit_s2      (lk_hit_s2[gp]),
          .lk_pa_s2       (lk_pa_s2[gp*PA_W+:PA_W]),
          .lk_exc_s2      (lk_exc_s2[gp]),
          .lk_exc_cause_s2(lk_exc_cause_s2[gp*3+:3]),
          .miss_s2        (miss_s2[gp]),
          .fault_take_s2  (fault_take_s2[gp])
      );
    end
  endgenerate

  // STORE MICRO-TLB
  lw_dtlb_micro #(
      .PA_W  (PA_W),
      .ASID_W(ASID_W)
  ) u_micro (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_satp_mode   (satp_mode_q),
      .ctx_asid        (asid_q),
      .ctx_priv        (priv_q),
      .ctx_sum         (sum_q),
      .ctx_mxr         (mxr_q),
      .lk_valid_s1     (lk_valid_s1[2]),
      .lk_thread_s1    (lk_thread_s1[2]),
      .lk_base_s1      (lk_base_s1[128+:64]),
      .lk_offset_s1    (lk_offset_s1[2*OFFSET_W+:OFFSET_W]),
      .lk_write_s1     (lk_write_s1),
      .lk_hit_s2       (lk_hit_s2[2]),
      .lk_pa_s2        (lk_pa_s2[2*PA_W+:PA_W]),
      .lk_exc_s2       (lk_exc_s2[2]),
      .lk_exc_cause_s2 (lk_exc_cause_s2[6+:3]),
      .thread_s2       (micro_thread_s2),
      .fault_take_s2   (micro_take_s2),
      .fault_valid     (fault_valid),
      .fault_asid      (fault_asid),
      .fault_vpn       (fault_vpn),
      .fault_cause     (fault_cause),
      .refill_s1       (refill_s1),
      .refill_thread_s1(refill_thread_s1),
      .refill_va_s1    (refill_va_s1),
      .refill_s2       (refill_s2),
      .refill_hit_s2   (hit_any_s2[1]),
      .refill_ppn_s2   (sel_ppn_s2[PPN_W+:PPN_W]),
      .refill_level_s2 (sel_level_s2[2+:2]),
      .refill_perm_s2  (sel_perm_s2[8+:8]),
      .refill_over_s2  (sel_over_s2[1]),
      .sfence_fire     (sfence_fire),
      .sfence_thread   (sfence_thread)
  );

  assign port1_busy = refill_s1;

  // WALKS AND KEPT FAULTS
  lw_dtlb_walk #(
      .ASID_W(ASID_W)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_asid         (asid_q),
      .miss_s2          ({1'b0, miss_s2}),
      .thread_s2        ({micro_thread_s2, thread_s2}),
      .va_s2            ({64'd0, va_s2}),
      .fault_take_s2    ({micro_take_s2, fault_take_s2[1] && !refill_s2, fault_take_s2[0]}),
      .sfence_fire      (sfence_fire),
      .sfence_thread    (sfence_thread),
      .sfence_asid_valid(sfence_asid_valid),
      .sfence_asid      (sfence_asid),
      .sfence_va_valid  (sfence_va_valid),
      .sfence_region    (sfence_vpn[26:18]),
      .ptw_req_valid    (ptw_req_valid),
      .ptw_req_ready    (ptw_req_ready),
      .ptw_req_thread   (ptw_req_thread),
      .ptw_req_asid     (ptw_req_asid),
      .ptw_req_vpn      (ptw_req_vpn),
      .ptw_rsp_valid    (ptw_rsp_valid),
      .ptw_rsp_thread   (ptw_rsp_thread),
      .ptw_rsp_fault    (ptw_rsp_fault),
      .fill_valid       (fill_valid),
      .fill_thread      (fill_thread),
      .fill_asid        (fill_asid),
      .fill_vpn         (fill_vpn),
      .fault_valid      (fault_valid),
      .fault_asid       (fault_asid),
      .fault_vpn        (fault_vpn),
      .fault_cause      (fault_cause)
  );

  // SFENCE.VMA
  reg ready_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_enable <= 1'b0;
    end else begin
      ready_enable <= 1'b1;
    end
  end

  assign sfence_ready = ready_enable && sfence_valid && st_drained[sfence_thread];
  assign sfence_fire  = sfence_ready;
  assign sfence_vpn   = sfence_va[12+:VPN_W];

  always @(*) begin : invalidate
    integer e;
    for (e = 0; e < TLB_ENTRIES; e = e + 1) begin
      inv_mask[e] = sfence_fire && ent_valid[e] && (ent_thread[e] == sfence_thread) &&
                    (!sfence_asid_valid || (!ent_global[e] && ent_asid[e] == sfence_asid)) &&
                    (!sfence_va_valid || page_match(ent_vpn[e], ent_level[e], sfence_vpn));
    end
  end

  // REPLACEMENT
  always @(*) begin : free_search
    integer e;
    free_found = 1'b0;
    free_idx   = {IDX_W{1'b0}};
    for (e = TLB_ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!ent_valid[e]) begin
        free_found = 1'b1;
        free_idx   = e[IDX_W-1:0];
      end
    end
    fill_idx = free_found ? free_idx : rr_ptr;
  end

  always @(*) begin : fill_decode
    integer e;
    for (e = 0; e < TLB_ENTRIES; e = e + 1) begin
      fill_mask[e] = fill_valid && (fill_idx == e[IDX_W-1:0]);
    end
  end

  assign ent_change = inv_mask | fill_mask;

  generate
    if (RSP_PPN_W > PPN_W) begin : g_ppn_over
      assign fill_ppn_over = |ptw_rsp_ppn[RSP_PPN_W-1:PPN_W];
    end else begin : g_ppn_fits
      assign fill_ppn_over = 1'b0;
    end
  endgenerate

  // INSTALL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {TLB_ENTRIES{1'b0}};
      rr_ptr    <= {IDX_W{1'b0}};
    end else begin
      ent_valid <= (ent_valid & ~inv_mask) | fill_mask;
      if (fill_valid && !free_found) begin
        rr_ptr <= (rr_ptr == LAST_IDX[IDX_W-1:0]) ? {IDX_W{1'b0}} : rr_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      ent_thread[fill_idx]   <= fill_thread;
      ent_global[fill_idx]   <= ptw_rsp_perm[LW_PTE_G];
      ent_ppn_over[fill_idx] <= fill_ppn_over;
      ent_asid[fill_idx]     <= fill_asid;
      ent_vpn[fill_idx]      <= fill_vpn;
      ent_level[fill_idx]    <= ptw_rsp_level;
      ent_perm[fill_idx]     <= ptw_rsp_perm;
      ent_ppn[fill_idx]      <= ptw_rsp_ppn[PPN_W-1:0];
    end
  end

endmodule
