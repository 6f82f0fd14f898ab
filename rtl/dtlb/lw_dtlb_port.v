// DTLB S2 answer of one lookup port: physical address, permission and fault checks.
module lw_dtlb_port #(
    parameter PA_W   = 44,
    parameter ASID_W = 16
) (
    input wire             valid_s2,
    input wire             thread_s2,
    input wire             write_s2,     // W and D needed, else R (or X with MXR)
    input wire [     63:0] va_s2,
    input wire             hit_any_s2,
    input wire [PA_W-13:0] ppn_s2,
    input wire [      1:0] level_s2,
    input wire [      7:0] perm_s2,
    input wire             ppn_over_s2,

    // THREAD CONTEXT
    input wire [         7:0] ctx_satp_mode,
    input wire [2*ASID_W-1:0] ctx_asid,
    input wire [         3:0] ctx_priv,
    input wire [         1:0] ctx_sum,
    input wire [         1:0] ctx_mxr,

    // KEPT FAULTS
    input wire [         1:0] fault_valid,
    input wire [2*ASID_W-1:0] fault_asid,
    input wire [        53:0] fault_vpn,
    input wire [         5:0] fault_cause,

    // ANSWER
    output reg             lk_hit_s2,
    output wire [PA_W-1:0] lk_pa_s2,
    output reg             lk_exc_s2,
    output reg  [     2:0] lk_exc_cause_s2,
    output wire            miss_s2,
    output wire            fault_take_s2
);

  // The shared encodings cover every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PPN_W = PA_W - 12;
  localparam VPN_W = 27;
  localparam LEVEL_4K = 2'd0;
  localparam LEVEL_2M = 2'd1;

  // CONTEXT OF THE THREAD
  wire [3:0] mode = ctx_satp_mode[thread_s2*4+:4];
  wire [1:0] priv = ctx_priv[thread_s2*2+:2];
  wire sum = ctx_sum[thread_s2];
  wire mxr = ctx_mxr[thread_s2];
  wire [ASID_W-1:0] asid = ctx_asid[thread_s2*ASID_W+:ASID_W];

  // ADDRESS CHECKS
  wire translate = (mode == LW_SATP_SV39) && (priv != LW_PRIV_M);
  wire bare_over = |va_s2[63:PA_W];
  wire canonical = (va_s2[63:38] == {26{1'b0}}) || (va_s2[63:38] == {26{1'b1}});
  wire [VPN_W-1:0] vpn = va_s2[12+:VPN_W];

  // PERMISSIONS
  wire readable = perm_s2[LW_PTE_R] || (perm_s2[LW_PTE_X] && mxr);
  wire access_ok = write_s2 ? (perm_s2[LW_PTE_W] && perm_s2[LW_PTE_D]) : readable;
  wire user_ok = perm_s2[LW_PTE_U] ? (priv == LW_PRIV_U || sum) : (priv != LW_PRIV_U);
  wire perm_ok = access_ok && user_ok && perm_s2[LW_PTE_A];

  // KEPT FAULT
  wire              kept = fault_valid[thread_s2] &&
                           (fault_vpn[thread_s2*VPN_W+:VPN_W] == vpn) &&
                           (fault_asid[thread_s2*ASID_W+:ASID_W] == asid);
  wire sv39_miss = valid_s2 && translate && canonical && !hit_any_s2;

  assign miss_s2       = sv39_miss && !kept;
  assign fault_take_s2 = sv39_miss && kept;

  // PHYSICAL ADDRESS
  reg [PA_W-1:0] page_pa;

  always @(*) begin
    case (level_s2)
      LEVEL_4K: page_pa = {ppn_s2, va_s2[11:0]};
      LEVEL_2M: page_pa = {ppn_s2[PPN_W-1:9], va_s2[20:0]};
      default:  page_pa = {ppn_s2[PPN_W-1:18], va_s2[29:0]};
    endcase
  end

  assign lk_pa_s2 = translate ? page_pa : va_s2[PA_W-1:0];

  // OUTCOME
  // A permission fault is a page fault and wins over the access fault of a PPN above PA_W.
  always @(*) begin
    lk_hit_s2       = 1'b0;
    lk_exc_s2       = 1'b0;
    lk_exc_cause_s2 = LW_EXC_PAGE;
    if (valid_s2) begin
      if (!translate) begin
        lk_hit_s2       = !bare_over;
        lk_exc_s2       = bare_over;
        lk_exc_cause_s2 = LW_EXC_ACCESS;
      end else if (!canonical) begin
        lk_exc_s2 = 1'b1;
      end else if (hit_any_s2) begin
        if (!perm_ok) begin
          lk_exc_s2 = 1'b1;
        end else if (ppn_over_s2) begin
          lk_exc_s2       = 1'b1;
          lk_exc_cause_s2 = LW_EXC_ACCESS;
        end else begin
          lk_hit_s2 = 1'b1;
        end
      end else if (kept) begin
        lk_exc_s2       = 1'b1;
        lk_exc_cause_s2 = fault_cause[thread_s2*3+:3];
      end
    end
  end

endmodule
