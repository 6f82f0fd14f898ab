// DTLB walk control: one walk per thread, the walker handshake and the kept faults.
module lw_dtlb_walk #(
    parameter ASID_W = 16
) (
    input wire                clk,
    input wire                rst_n,
    input wire [2*ASID_W-1:0] ctx_asid,

    // S2 MISSES
    input wire [  2:0] miss_s2,
    input wire [  2:0] thread_s2,
    input wire [191:0] va_s2,
    input wire [  2:0] fault_take_s2,

    // SFENCE.VMA
    input wire              sfence_fire,
    input wire              sfence_thread,
    input wire              sfence_asid_valid,
    input wire [ASID_W-1:0] sfence_asid,
    input wire              sfence_va_valid,
    input wire [       8:0] sfence_region,      // VPN[2] of the address

    // PAGE WALKER
    output wire              ptw_req_valid,
    input  wire              ptw_req_ready,
    output wire              ptw_req_thread,
    output wire [ASID_W-1:0] ptw_req_asid,
    output wire [      26:0] ptw_req_vpn,
    input  wire              ptw_rsp_valid,
    input  wire              ptw_rsp_thread,
    input  wire [       1:0] ptw_rsp_fault,

    // INSTALL
    output wire              fill_valid,
    output wire              fill_thread,
    output wire [ASID_W-1:0] fill_asid,
    output wire [      26:0] fill_vpn,

    // KEPT FAULTS
    output reg [         1:0] fault_valid,
    output reg [2*ASID_W-1:0] fault_asid,
    output reg [        53:0] fault_vpn,
    output reg [         5:0] fault_cause
);

  // The shared encodings cover every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam THREADS = 2;
  localparam PORTS = 3;
  localparam VPN_W = 27;

  localparam WALK_W = 2;
  localparam WALK_IDLE = 2'd0;
  localparam WALK_QUEUED = 2'd1;  // waiting for ptw_req_ready
  localparam WALK_SENT = 2'd2;
  // A lookup whose CAM read ran in the install cycle misses in S2 although the entry is there.
  // No walk starts in WALK_DONE, so that miss only replays and never installs a second copy.
  localparam WALK_DONE = 2'd3;

  reg  [       WALK_W-1:0] walk_state                              [0:THREADS-1];
  reg  [        VPN_W-1:0] walk_vpn                                [0:THREADS-1];
  reg  [       ASID_W-1:0] walk_asid                               [0:THREADS-1];
  reg  [      THREADS-1:0] walk_stale;
  reg                      owner;

  reg  [      THREADS-1:0] start;
  reg  [THREADS*VPN_W-1:0] start_vpn;
  reg  [      THREADS-1:0] take;
  reg  [      THREADS-1:0] sfence_hit;
  reg  [      THREADS-1:0] queued;

  wire                     accept = ptw_req_valid && ptw_req_ready;
  wire                     rsp_stale;
  wire                     rsp_live;

  // WALK START
  // Only the first missing port of a thread starts a walk. Every other miss of the thread,
  // to the same page or not, replays until the thread is idle again.
  always @(*) begin : start_select
    integer t;
    integer p;
    for (t = 0; t < THREADS; t = t + 1) begin
      start[t]                  = 1'b0;
      start_vpn[t*VPN_W+:VPN_W] = {VPN_W{1'b0}};
      take[t]                   = 1'b0;
      for (p = PORTS - 1; p >= 0; p = p - 1) begin
        if (miss_s2[p] && thread_s2[p] == t[0]) begin
          start[t]                  = walk_state[t] == WALK_IDLE;
          start_vpn[t*VPN_W+:VPN_W] = va_s2[64*p+12+:VPN_W];
        end
        if (fault_take_s2[p] && thread_s2[p] == t[0]) begin
          take[t] = 1'b1;
        end
      end
    end
  end

  // STALE MARKING
  // The walk result's page size is not known yet, so a VA compares on the 1 GiB region only.
  always @(*) begin : stale_match
    integer t;
    for (t = 0; t < THREADS; t = t + 1) begin
      queued[t] = walk_state[t] == WALK_QUEUED;
      sfence_hit[t] = sfence_fire && sfence_thread == t[0] &&
                      (walk_state[t] == WALK_QUEUED || walk_state[t] == WALK_SENT) &&
                      (!sfence_asid_valid || walk_asid[t] == sfence_asid) &&
                      (!sfence_va_valid || walk_vpn[t][26:18] == sfence_region);
    end
  end

  // REQUEST
  assign ptw_req_valid  = queued[owner];
  assign ptw_req_thread = owner;
  assign ptw_req_asid   = walk_asid[owner];
  assign ptw_req_vpn    = walk_vpn[owner];

  // RESPONSE
  assign rsp_stale   = walk_stale[ptw_rsp_thread] || sfence_hit[ptw_rsp_thread];
  assign rsp_live    = ptw_rsp_valid && walk_state[ptw_rsp_thread] == WALK_SENT && !rsp_stale;
  assign fill_valid  = rsp_live && ptw_rsp_fault == LW_PTW_OK;
  assign fill_thread = ptw_rsp_thread;
  assign fill_asid   = walk_asid[ptw_rsp_thread];
  assign fill_vpn    = walk_vpn[ptw_rsp_thread];

  // OWNER OF THE REQUEST PORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner <= 1'b0;
    end else if (accept || (!queued[owner] && queued[!owner])) begin
      owner <= !owner;
    end
  end

  // PER-THREAD STATE
  genvar gt;
  generate
    for (gt = 0; gt < THREADS; gt = gt + 1) begin : g_thread
      wire rsp_here = ptw_rsp_valid && ptw_rsp_thread == gt;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          walk_state[gt] <= WALK_IDLE;
          walk_stale[gt] <= 1'b0;
        end else begin
          case (walk_state[gt])
            WALK_IDLE: begin
              if (start[gt]) begin
                walk_state[gt] <= WALK_QUEUED;
                walk_stale[gt] <= 1'b0;
              end
            end
            WALK_QUEUED: begin
              if (accept && owner == gt) begin
                walk_state[gt] <= WALK_SENT;
              end
              if (sfence_hit[gt]) begin
                walk_stale[gt] <= 1'b1;
              end
            end
            WALK_SENT: begin
              if (rsp_here) begin
                walk_state[gt] <= WALK_DONE;
              end
              if (sfence_hit[gt]) begin
                walk_stale[gt] <= 1'b1;
              end
            end
            default: begin
              walk_state[gt] <= WALK_IDLE;
            end
          endcase
        end
      end

      always @(posedge clk) begin
        if (walk_state[gt] == WALK_IDLE && start[gt]) begin
          walk_vpn[gt]  <= start_vpn[gt*VPN_W+:VPN_W];
          walk_asid[gt] <= ctx_asid[gt*ASID_W+:ASID_W];
        end
      end

      // KEPT FAULT
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fault_valid[gt] <= 1'b0;
        end else if (rsp_here && rsp_live && ptw_rsp_fault != LW_PTW_OK) begin
          fault_valid[gt] <= 1'b1;
        end else if (take[gt] || (sfence_fire && sfence_thread == gt)) begin
          fault_valid[gt] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (rsp_here && rsp_live && ptw_rsp_fault != LW_PTW_OK) begin
          fault_vpn[gt*VPN_W+:VPN_W] <= walk_vpn[gt];
          fault_asid[gt*ASID_W+:ASID_W] <= walk_asid[gt];
          fault_cause[gt*3+:3] <= (ptw_rsp_fault == LW_PTW_PAGE) ? LW_EXC_PAGE : LW_EXC_ACCESS;
        end
      end
    end
  endgenerate

endmodule
