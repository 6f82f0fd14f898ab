// Unknown-value checks for the four-state run of a synthesized or laid-out netlist.

// RESET MONITOR
// Bound into the netlist's top. settled rises two clock edges after the first reset and
// stays high. released counts edges since rst_n last rose. check_flops pulses at the
// falling edge after the synchronized reset is released, once for every reset.
module gls_monitor (
  input wire clk,
  input wire rst_n
);
  integer edges = 0;
  integer released = 0;
  integer releases = 0;
  integer flops_checked = 0;
  reg settled = 1'b0;
  reg check_flops = 1'b0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) released = 0;
    else if (released < 8) released = released + 1;
    if (rst_n === 1'b0 || edges > 0) edges = edges + 1;
    if (edges >= 2) settled = 1'b1;
  end

  always @(negedge clk) begin
    check_flops = 1'b0;
    if (released == 2) begin
      releases = releases + 1;
      check_flops = 1'b1;
    end
  end

  final begin
    if (releases == 0) $error("GLS: the reset was never released, so no flop was checked");
    else if (flops_checked == 0) $error("GLS: no flop with a reset was found in the netlist");
    else $display("GLS: %0d checks of flops with a reset over %0d resets", flops_checked, releases);
  end
endmodule

// FLOP CHECK
// Bound into every flop cell. Synthesis names each flop after its source register and
// the kind of register it was, so the flops that the source resets are those whose kind
// carries an asynchronous reset value ($_DFF_PN0_, $_DFFE_PN1P_, $_DFFSR...). The RTL
// resets only asynchronously. A synchronous set or clear ($_SDFF...) is data logic that
// synthesis folded into a register the source leaves without a reset, so it is not
// checked.
module gls_flop_check (
  input wire QN
);
  reg control;

  function automatic bit resets(string path);
    int start;
    string kind;
    start = -1;
    for (int i = path.len() - 2; i >= 0; i--)
      if (path[i] == "$" && path[i + 1] == "_") begin
        start = i + 2;
        break;
      end
    if (start < 0) return 1'b0;
    kind = path.substr(start, path.len() - 1);
    if (kind.len() >= 5 && kind.substr(0, 4) == "DFFSR") return 1'b1;
    if (kind.len() >= 7 && kind.substr(0, 3) == "DFF_") return kind[6] == "0" || kind[6] == "1";
    if (kind.len() >= 8 && kind.substr(0, 4) == "DFFE_") return kind[7] == "0" || kind[7] == "1";
    return 1'b0;
  endfunction

  initial control = resets($sformatf("%m"));

  always @(posedge u_gls_monitor.check_flops)
    if (control) begin
      u_gls_monitor.flops_checked = u_gls_monitor.flops_checked + 1;
      if (QN !== 1'b0 && QN !== 1'b1) $error("GLS: %m holds %b after reset", QN);
    end
endmodule

// PAYLOAD CHECK
// Each slot of data must be known while its valid is asserted. The first few misses are
// printed in full and the rest are counted.
module gls_payload #(
  parameter SLOTS = 1,
  parameter WIDTH = 1,
  parameter string NAME = ""
) (
  input wire                     clk,
  input wire                     armed,
  input wire [SLOTS-1:0]         valid,
  input wire [SLOTS*WIDTH-1:0]   data
);
  integer misses = 0;

  always @(negedge clk)
    if (armed)
      for (int slot = 0; slot < SLOTS; slot++)
        if (valid[slot] === 1'b1 && $isunknown(data[slot*WIDTH +: WIDTH])) begin
          misses = misses + 1;
          if (misses <= 3)
            $error("GLS: %s slot %0d is unknown while valid: %b", NAME, slot, data[slot*WIDTH +: WIDTH]);
        end

  final
    if (misses > 0) $error("GLS: %s was unknown while valid %0d times", NAME, misses);
endmodule

// PORT CHECK
// Every valid, ready and status output is known once the reset has acted, also during
// later resets. Payloads are checked from the first release of the reset on.
module gls_port_check #(
  parameter ROB_W = 1,
  parameter LQ_IDX_W = 1,
  parameter SQ_IDX_W = 1,
  parameter ASID_W = 1,
  parameter PA_W = 1,
  parameter SRC_W = 1
) (
  input wire clk,
  input wire [1:0] disp_ld_ready,
  input wire [2*LQ_IDX_W-1:0] disp_ld_lq_idx,
  input wire disp_st_ready,
  input wire [SQ_IDX_W-1:0] disp_st_sq_idx,
  input wire [1:0] iss_ld_ready,
  input wire [1:0] ld_rsp_valid,
  input wire [1:0] ld_rsp_thread,
  input wire [2*ROB_W-1:0] ld_rsp_rob,
  input wire [2*LQ_IDX_W-1:0] ld_rsp_lq_idx,
  input wire [3:0] ld_rsp_kind,
  input wire [5:0] ld_rsp_cause,
  input wire [127:0] ld_rsp_data,
  input wire st_iss_ready,
  input wire st_rsp_valid,
  input wire st_rsp_thread,
  input wire [ROB_W-1:0] st_rsp_rob,
  input wire [SQ_IDX_W-1:0] st_rsp_sq_idx,
  input wire [1:0] st_rsp_kind,
  input wire [2:0] st_rsp_cause,
  input wire late_valid,
  input wire late_kind,
  input wire late_thread,
  input wire [ROB_W-1:0] late_rob,
  input wire [LQ_IDX_W-1:0] late_lq_idx,
  input wire [SQ_IDX_W-1:0] late_sq_idx,
  input wire [63:0] late_data,
  input wire ordv_valid,
  input wire ordv_thread,
  input wire [ROB_W-1:0] ordv_rob,
  input wire [1:0] cmt_ld_ready,
  input wire cmt_st_ready,
  input wire sfence_ready,
  input wire ptw_req_valid,
  input wire ptw_req_thread,
  input wire [ASID_W-1:0] ptw_req_asid,
  input wire [26:0] ptw_req_vpn,
  input wire csr_ready,
  input wire csr_rvalid,
  input wire [63:0] csr_rdata,
  input wire acq_valid,
  input wire [1:0] acq_op,
  input wire [PA_W-1:0] acq_addr,
  input wire [SRC_W-1:0] acq_source,
  input wire gnt_ready,
  input wire rel_valid,
  input wire [1:0] rel_op,
  input wire [1:0] rel_param,
  input wire [PA_W-1:0] rel_addr,
  input wire [SRC_W-1:0] rel_source,
  input wire rel_beat,
  input wire [255:0] rel_data,
  input wire prb_ready,
  input wire status_error
);
  wire armed = u_gls_monitor.released >= 2;

  // HANDSHAKES
  wire [22:0] handshakes = {disp_ld_ready, disp_st_ready, iss_ld_ready, ld_rsp_valid, st_iss_ready,
    st_rsp_valid, late_valid, ordv_valid, cmt_ld_ready, cmt_st_ready, sfence_ready, ptw_req_valid,
    csr_ready, csr_rvalid, acq_valid, gnt_ready, rel_valid, prb_ready, status_error};

  always @(negedge clk)
    if (u_gls_monitor.settled && $isunknown(handshakes))
      $error("GLS: a valid, ready or status output is unknown: %b", handshakes);

  // PAYLOADS
  gls_payload #(2, LQ_IDX_W, "disp_ld_lq_idx") u_disp_ld (clk, armed, disp_ld_ready, disp_ld_lq_idx);
  gls_payload #(1, SQ_IDX_W, "disp_st_sq_idx") u_disp_st (clk, armed, disp_st_ready, disp_st_sq_idx);
  gls_payload #(2, 1 + ROB_W + LQ_IDX_W + 2 + 3 + 64, "ld_rsp") u_ld_rsp (clk, armed, ld_rsp_valid,
    {ld_rsp_thread[1], ld_rsp_rob[2*ROB_W-1:ROB_W], ld_rsp_lq_idx[2*LQ_IDX_W-1:LQ_IDX_W],
     ld_rsp_kind[3:2], ld_rsp_cause[5:3], ld_rsp_data[127:64],
     ld_rsp_thread[0], ld_rsp_rob[ROB_W-1:0], ld_rsp_lq_idx[LQ_IDX_W-1:0],
     ld_rsp_kind[1:0], ld_rsp_cause[2:0], ld_rsp_data[63:0]});
  gls_payload #(1, 1 + ROB_W + SQ_IDX_W + 2 + 3, "st_rsp") u_st_rsp (clk, armed, st_rsp_valid,
    {st_rsp_thread, st_rsp_rob, st_rsp_sq_idx, st_rsp_kind, st_rsp_cause});
  gls_payload #(1, 2 + ROB_W + LQ_IDX_W + SQ_IDX_W + 64, "late") u_late (clk, armed, late_valid,
    {late_kind, late_thread, late_rob, late_lq_idx, late_sq_idx, late_data});
  gls_payload #(1, 1 + ROB_W, "ordv") u_ordv (clk, armed, ordv_valid, {ordv_thread, ordv_rob});
  gls_payload #(1, 1 + ASID_W + 27, "ptw_req") u_ptw (clk, armed, ptw_req_valid,
    {ptw_req_thread, ptw_req_asid, ptw_req_vpn});
  gls_payload #(1, 64, "csr_rdata") u_csr (clk, armed, csr_rvalid, csr_rdata);
  gls_payload #(1, 2 + PA_W + SRC_W, "acq") u_acq (clk, armed, acq_valid, {acq_op, acq_addr, acq_source});
  gls_payload #(1, 4 + PA_W + SRC_W + 1, "rel") u_rel (clk, armed, rel_valid,
    {rel_op, rel_param, rel_addr, rel_source, rel_beat});
  gls_payload #(1, 256, "rel_data") u_rel_data (clk, armed, rel_valid, rel_data);
endmodule

// BINDINGS
bind lw_top gls_monitor u_gls_monitor (.clk(clk), .rst_n(rst_n));
bind lw_top gls_port_check #(
  .ROB_W($bits(st_rsp_rob)),
  .LQ_IDX_W($bits(late_lq_idx)),
  .SQ_IDX_W($bits(st_rsp_sq_idx)),
  .ASID_W($bits(ptw_req_asid)),
  .PA_W($bits(acq_addr)),
  .SRC_W($bits(acq_source))
) u_gls_ports (.*);
bind DFFHQNx1_ASAP7_75t_R gls_flop_check u_gls_flop (.QN(QN));
bind DFFHQNx2_ASAP7_75t_R gls_flop_check u_gls_flop (.QN(QN));
bind DFFHQNx3_ASAP7_75t_R gls_flop_check u_gls_flop (.QN(QN));
bind DFFASRHQNx1_ASAP7_75t_R gls_flop_check u_gls_flop (.QN(QN));
