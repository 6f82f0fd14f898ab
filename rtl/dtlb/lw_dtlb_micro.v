// Store micro-TLB: four entries tagged by thread and ASID, refilled through DTLB lookup port 1.
module lw_dtlb_micro #(
    parameter PA_W   = 44,
    parameter ASID_W = 16
) (
    input wire clk,
    input wire rst_n,

    // THREAD CONTEXT
    input wire [         7:0] ctx_satp_mode,
    input wire [2*ASID_W-1:0] ctx_asid,
    input wire [         3:0] ctx_priv,
    input wire [         1:0] ctx_sum,
    input wire [         1:0] ctx_mxr,

    // LOOKUP
    input  wire            lk_valid_s1,
    input  wire            lk_thread_s1,
    input  wire [    63:0] lk_base_s1,
    input  wire [    11:0] lk_offset_s1,     // signed
    input  wire            lk_write_s1,      // W and D needed, else R (or X with MXR)
    output wire            lk_hit_s2,
    output wire [PA_W-1:0] lk_pa_s2,
    output wire            lk_exc_s2,
    output wire [     2:0] lk_exc_cause_s2,
    output reg             thread_s2,
    output wire            fault_take_s2,

    // KEPT FAULTS
    input wire [         1:0] fault_valid,
    input wire [2*ASID_W-1:0] fault_asid,
    input wire [        53:0] fault_vpn,
    input wire [         5:0] fault_cause,

    // REFILL
    output reg              refill_s1,
    output reg              refill_thread_s1,
    output reg  [     63:0] refill_va_s1,
    output reg              refill_s2,
    input  wire             refill_hit_s2,
    input  wire [PA_W-13:0] refill_ppn_s2,
    input  wire [      1:0] refill_level_s2,
    input  wire [      7:0] refill_perm_s2,
    input  wire             refill_over_s2,

    // SFENCE.VMA
    input wire sfence_fire,
    input wire sfence_thread
);

  // The shared encodings cover every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = 4;
  localparam VPN_W = 27;
  localparam PPN_W = PA_W - 12;
  localparam LEVEL_4K = 2'd0;
  localparam CTX_W = 4 + ASID_W + 2 + 1 + 1;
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
  reg [ENTRIES-1:0] ent_valid;
  reg [ENTRIES-1:0] ent_thread;
  reg [ENTRIES-1:0] ent_global;
  reg [ENTRIES-1:0] ent_over;
  reg [ ASID_W-1:0] ent_asid  [0:ENTRIES-1];
  reg [  VPN_W-1:0] ent_vpn   [0:ENTRIES-1];
  reg [        1:0] ent_level [0:ENTRIES-1];
  reg [        7:0] ent_perm  [0:ENTRIES-1];
  reg [  PPN_W-1:0] ent_ppn   [0:ENTRIES-1];

  reg [ENTRIES-1:0] clear_mask;
  reg [ENTRIES-1:0] fill_mask;
  wire [ENTRIES-1:0] ent_change = clear_mask | fill_mask;

  // S1 CAM
  // The compare is the one of the DTLB ports, base plus offset against each VPN by sum
  // equality, with only the page offset added.
  wire [ENTRIES-1:0] match_s1;
  wire               negative_s1 = lk_offset_s1[OFFSET_W-1];
  wire [ ASID_W-1:0] asid_s1 = ctx_asid[lk_thread_s1*ASID_W+:ASID_W];
  wire               carry_12_s1;
  wire               carry_21_s1;
  wire               carry_30_s1;
  wire [       63:0] va_s2;

  lw_dtlb_addr u_addr (
      .clk        (clk),
      .base_s1    (lk_base_s1),
      .offset_s1  (lk_offset_s1),
      .carry_12_s1(carry_12_s1),
      .carry_21_s1(carry_21_s1),
      .carry_30_s1(carry_30_s1),
      .va_s2      (va_s2)
  );

  genvar ge;
  generate
    for (ge = 0; ge < ENTRIES; ge = ge + 1) begin : g_entry
      wire page_hit;

      lw_dtlb_page_eq u_page_eq (
          .base_vpn(lk_base_s1[12+:VPN_W]),
          .negative(negative_s1),
          .carry_12(carry_12_s1),
          .carry_21(carry_21_s1),
          .carry_30(carry_30_s1),
          .vpn     (ent_vpn[ge]),
          .level   (ent_level[ge]),
          .hit     (page_hit)
      );

      assign match_s1[ge] = ent_valid[ge] && ent_thread[ge] == lk_thread_s1 &&
                            (ent_global[ge] || ent_asid[ge] == asid_s1) && page_hit;
    end
  endgenerate

  // S2 REGISTERS
  // A match is dropped when its entry is written or cleared at the same edge.
  reg               valid_s2;
  reg               write_s2;
  reg [ENTRIES-1:0] match_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
      thread_s2 <= 1'b0;
      match_s2  <= {ENTRIES{1'b0}};
    end else begin
      valid_s2  <= lk_valid_s1;
      thread_s2 <= lk_thread_s1;
      match_s2  <= match_s1 & ~ent_change;
    end
  end

  always @(posedge clk) begin
    write_s2 <= lk_write_s1;
  end

  // S2 ENTRY SELECT
  reg             hit_any_s2;
  reg [PPN_W-1:0] sel_ppn_s2;
  reg [      1:0] sel_level_s2;
  reg [      7:0] sel_perm_s2;
  reg             sel_over_s2;

  always @(*) begin : entry_select
    integer e;
    hit_any_s2   = 1'b0;
    sel_ppn_s2   = {PPN_W{1'b0}};
    sel_level_s2 = 2'd0;
    sel_perm_s2  = 8'd0;
    sel_over_s2  = 1'b0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (match_s2[e]) begin
        hit_any_s2   = 1'b1;
        sel_ppn_s2   = sel_ppn_s2 | ent_ppn[e];
        sel_level_s2 = sel_level_s2 | ent_level[e];
        sel_perm_s2  = sel_perm_s2 | ent_perm[e];
        sel_over_s2  = sel_over_s2 | ent_over[e];
      end
    end
  end

  // S2 CHECKS
  wire miss_s2;

  lw_dtlb_port #(
      .PA_W  (PA_W),
      .ASID_W(ASID_W)
  ) u_check (
      .valid_s2       (valid_s2),
      .thread_s2      (thread_s2),
      .write_s2       (write_s2),
      .va_s2          (va_s2),
      .hit_any_s2     (hit_any_s2),
      .ppn_s2         (sel_ppn_s2),
      .level_s2       (sel_level_s2),
      .perm_s2        (sel_perm_s2),
      .ppn_over_s2    (sel_over_s2),
      .ctx_satp_mode  (ctx_satp_mode),
      .ctx_asid       (ctx_asid),
      .ctx_priv       (ctx_priv),
      .ctx_sum        (ctx_sum),
      .ctx_mxr        (ctx_mxr),
      .fault_valid    (fault_valid),
      .fault_asid     (fault_asid),
      .fault_vpn      (fault_vpn),
      .fault_cause    (fault_cause),
      .lk_hit_s2      (lk_hit_s2),
      .lk_pa_s2       (lk_pa_s2),
      .lk_exc_s2      (lk_exc_s2),
      .lk_exc_cause_s2(lk_exc_cause_s2),
      .miss_s2        (miss_s2),
      .fault_take_s2  (fault_take_s2)
  );

  // CONTEXT CHANGE
  reg  [CTX_W-1:0] ctx_seen   [0:1];
  wire [      1:0] ctx_change;

  genvar gt;
  generate
    for (gt = 0; gt < 2; gt = gt + 1) begin : g_ctx
      wire [CTX_W-1:0] ctx_now = {
        ctx_satp_mode[gt*4+:4], ctx_asid[gt*ASID_W+:ASID_W], ctx_priv[gt*2+:2], ctx_sum[gt], ctx_mxr[gt]
      };

      assign ctx_change[gt] = ctx_now != ctx_seen[gt];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ctx_seen[gt] <= {CTX_W{1'b0}};
        else ctx_seen[gt] <= ctx_now;
      end
    end
  endgenerate

  // REFILL REQUEST
  // A miss on a page whose refill is under way for the thread, or was installed at the last
  // edge after the missing lookup had read the entries, takes no second slot.
  reg              refill_thread_s2;
  reg  [VPN_W-1:0] refill_vpn_s2;
  reg              refill_s3;
  reg              refill_thread_s3;
  reg  [VPN_W-1:0] refill_vpn_s3;
  wire             dup_s1 = refill_s1 && refill_thread_s1 == thread_s2 &&
                            refill_va_s1[12+:VPN_W] == va_s2[12+:VPN_W];
  wire             dup_s2 = refill_s2 && refill_thread_s2 == thread_s2 &&
                            refill_vpn_s2 == va_s2[12+:VPN_W];
  wire             dup_s3 = refill_s3 && refill_thread_s3 == thread_s2 &&
                            refill_vpn_s3 == va_s2[12+:VPN_W];
  wire             refill_want = miss_s2 && !dup_s1 && !dup_s2 && !dup_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_s1 <= 1'b0;
      refill_s2 <= 1'b0;
      refill_s3 <= 1'b0;
    end else begin
      refill_s1 <= refill_want;
      refill_s2 <= refill_s1;
      refill_s3 <= refill_s2;
    end
  end

  always @(posedge clk) begin
    if (refill_want) begin
      refill_thread_s1 <= thread_s2;
      refill_va_s1     <= va_s2;
    end
    refill_thread_s2 <= refill_thread_s1;
    refill_vpn_s2    <= refill_va_s1[12+:VPN_W];
    refill_thread_s3 <= refill_thread_s2;
    refill_vpn_s3    <= refill_vpn_s2;
  end

  // CLEAR AND INSTALL
  // A clear of the thread wins over an install in the same cycle, so nothing read from the
  // DTLB before an SFENCE.VMA or a context change outlives it.
  reg [1:0] clear_thread;
  reg       present;
  reg       free_found;
  reg [1:0] free_idx;
  reg [1:0] rr_ptr;
  wire      fill_valid;
  wire [1:0] fill_idx = free_found ? free_idx : rr_ptr;

  always @(*) begin : clear_select
    integer t;
    integer e;
    for (t = 0; t < 2; t = t + 1) begin
      clear_thread[t] = (sfence_fire && sfence_thread == t[0]) || ctx_change[t];
    end
    present    = 1'b0;
    free_found = 1'b0;
    free_idx   = 2'd0;
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      clear_mask[e] = ent_valid[e] && clear_thread[ent_thread[e]];
      if (ent_valid[e] && ent_thread[e] == refill_thread_s2 &&
          (ent_global[e] || ent_asid[e] == ctx_asid[refill_thread_s2*ASID_W+:ASID_W]) &&
          page_match(ent_vpn[e], ent_level[e], refill_vpn_s2)) begin
        present = 1'b1;
      end
      if (!ent_valid[e]) begin
        free_found = 1'b1;
        free_idx   = e[1:0];
      end
    end
  end

  assign fill_valid = refill_s2 && refill_hit_s2 && !present && !clear_thread[refill_thread_s2];

  always @(*) begin : fill_decode
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      fill_mask[e] = fill_valid && fill_idx == e[1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {ENTRIES{1'b0}};
      rr_ptr    <= 2'd0;
    end else begin
      ent_valid <= (ent_valid & ~clear_mask) | fill_mask;
      if (fill_valid && !free_found) rr_ptr <= rr_ptr + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      ent_thread[fill_idx] <= refill_thread_s2;
      ent_global[fill_idx] <= refill_perm_s2[LW_PTE_G];
      ent_over[fill_idx]   <= refill_over_s2;
      ent_asid[fill_idx]   <= ctx_asid[refill_thread_s2*ASID_W+:ASID_W];
      ent_vpn[fill_idx]    <= refill_vpn_s2;
      ent_level[fill_idx]  <= refill_level_s2;
      ent_perm[fill_idx]   <= refill_perm_s2;
      ent_ppn[fill_idx]    <= refill_ppn_s2;
    end
  end

endmodule
