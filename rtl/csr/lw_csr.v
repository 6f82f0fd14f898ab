// Configuration registers, sticky status and per-thread event counters on the CSR bus.
module lw_csr #(
    parameter LQ_IDX_W   = 5,
    parameter SQ_IDX_W   = 5,
    parameter CSB_IDX_W  = 4,
    parameter MSHR_IDX_W = 4
) (
    input wire clk,
    input wire rst_n,

    // CSR BUS
    input  wire        csr_valid,
    input  wire        csr_write,
    input  wire [11:0] csr_addr,
    input  wire [63:0] csr_wdata,
    output wire        csr_ready,
    output reg         csr_rvalid,
    output reg  [63:0] csr_rdata,

    // CONFIGURATION
    output wire [7:0] way_mask_t0,
    output wire [7:0] way_mask_t1,
    output wire [3:0] mshr_floor,
    output wire [1:0] pf_enable,
    output wire [7:0] pf_degree,

    // OCCUPANCY (thread 0 in the low field)
    input wire [  2*(LQ_IDX_W+1)-1:0] lq_occ,
    input wire [  2*(SQ_IDX_W+1)-1:0] sq_occ,
    input wire [ 2*(CSB_IDX_W+1)-1:0] csb_occ,
    input wire [2*(MSHR_IDX_W+1)-1:0] mshr_occ,

    // EVENTS
    input wire [1:0] ld_rsp_valid,
    input wire [1:0] ld_rsp_thread,
    input wire [3:0] ld_rsp_kind,
    input wire [5:0] ld_rsp_cause,
    input wire [1:0] disp_stall,
    input wire [1:0] amo_answer,
    input wire [1:0] sc_fail,
    input wire [1:0] pf_cnt_sent,
    input wire [3:0] pf_cnt_useful,
    input wire [5:0] pf_cnt_drop,

    // ERRORS
    input  wire       err_lsq,
    input  wire [1:0] err_pipe,
    input  wire       err_mshr,
    input  wire       err_protocol,
    output wire       status_error
);

  // Only the CSR map and a few encodings are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EVENTS = LW_CNT_NUM - LW_CNT_RPL_TLB;  // write-to-clear counters per thread
  localparam EV_IDX_W = 4;
  localparam CNT_BITS = 64;
  localparam BLOCK_W = 7;  // counter block span in address bits
  localparam SLOT_W = 5;
  localparam [SLOT_W-1:0] EV_PER_THREAD = EVENTS;
  localparam [EV_IDX_W-1:0] EV_MISSES = LW_CNT_MISSES - LW_CNT_RPL_TLB;
  localparam [EV_IDX_W-1:0] EV_STALL = LW_CNT_DISP_STALL - LW_CNT_RPL_TLB;
  localparam [EV_IDX_W-1:0] EV_ATOMICS = LW_CNT_ATOMICS - LW_CNT_RPL_TLB;
  localparam [EV_IDX_W-1:0] EV_SC_FAIL = LW_CNT_SC_FAIL - LW_CNT_RPL_TLB;
  localparam PF_COUNTERS = 2 * LW_PF_CNT_NUM;
  localparam PF_BLOCK_W = 5;  // prefetch counter block span in address bits
  localparam PF_INC_W = 3;
  localparam [2:0] PF_PER_THREAD = LW_PF_CNT_NUM;

  integer                         pipe_i;
  integer                         clear_i;
  integer                         count_i;
  integer                         stall_t;
  integer                         read_i;
  integer                         pf_i;

  // REGISTERS
  reg     [                  7:0] way_mask_t0_q;
  reg     [                  7:0] way_mask_t1_q;
  reg     [                  3:0] mshr_floor_q;
  reg     [        LW_STAT_W-1:0] status_q;
  reg     [2*EVENTS*CNT_BITS-1:0] event_cnt_q;
  reg     [                  1:0] pf_enable_q;
  reg     [                  7:0] pf_degree_q;

  assign way_mask_t0  = way_mask_t0_q;
  assign way_mask_t1  = way_mask_t1_q;
  assign mshr_floor   = mshr_floor_q;
  assign pf_enable    = pf_enable_q;
  assign pf_degree    = pf_degree_q;
  assign status_error = |status_q;
  assign csr_ready    = rst_n;

  // ADDRESS DECODE
  wire              bus_write;
  wire              bus_read;
  wire              hit_mask_t0;
  wire              hit_mask_t1;
  wire              hit_floor;
  wire              hit_status;
  wire              hit_block;
  wire              block_thread;
  wire [       3:0] block_index;
  wire              hit_counter;
  wire [       3:0] block_event;
  wire [SLOT_W-1:0] block_slot;
  wire              hit_pf_ctrl;
  wire              hit_pf_block;
  wire              pf_block_thread;
  wire [       1:0] pf_block_index;
  wire              hit_pf_counter;
  wire [       2:0] pf_slot;

  assign bus_write = csr_valid && csr_ready && csr_write;
  assign bus_read = csr_valid && csr_ready && !csr_write;
  assign hit_mask_t0 = (csr_addr == LW_CSR_WAY_MASK_T0);
  assign hit_mask_t1 = (csr_addr == LW_CSR_WAY_MASK_T1);
  assign hit_floor = (csr_addr == LW_CSR_MSHR_FLOOR);
  assign hit_status = (csr_addr == LW_CSR_STATUS);
  assign hit_block    = (csr_addr[LW_CSR_ADDR_W-1:BLOCK_W] == LW_CSR_CNT_T0[LW_CSR_ADDR_W-1:BLOCK_W]) ||
                        (csr_addr[LW_CSR_ADDR_W-1:BLOCK_W] == LW_CSR_CNT_T1[LW_CSR_ADDR_W-1:BLOCK_W]);
  assign block_thread = (csr_addr[LW_CSR_ADDR_W-1:BLOCK_W] == LW_CSR_CNT_T1[LW_CSR_ADDR_W-1:BLOCK_W]);
  assign block_index = csr_addr[6:3];
  assign hit_counter = hit_block && (csr_addr[2:0] == 3'b000) && (block_index < LW_CNT_NUM);
  assign block_event = block_index - LW_CNT_RPL_TLB;
  assign block_slot = (block_thread ? EV_PER_THREAD : {SLOT_W{1'b0}}) + {1'b0, block_event};

  assign hit_pf_ctrl = (csr_addr == LW_CSR_PF_CTRL);
  assign hit_pf_block = (csr_addr[LW_CSR_ADDR_W-1:PF_BLOCK_W] == LW_CSR_PF_CNT_T0[LW_CSR_ADDR_W-1:PF_BLOCK_W]) ||
                        (csr_addr[LW_CSR_ADDR_W-1:PF_BLOCK_W] == LW_CSR_PF_CNT_T1[LW_CSR_ADDR_W-1:PF_BLOCK_W]);
  assign pf_block_thread = (csr_addr[LW_CSR_ADDR_W-1:PF_BLOCK_W] == LW_CSR_PF_CNT_T1[LW_CSR_ADDR_W-1:PF_BLOCK_W]);
  assign pf_block_index = csr_addr[4:3];
  assign hit_pf_counter = hit_pf_block && (csr_addr[2:0] == 3'b000) && (pf_block_index < LW_PF_CNT_NUM);
  assign pf_slot = (pf_block_thread ? PF_PER_THREAD : 3'd0) + {1'b0, pf_block_index};

  // EVENT COUNT PER CYCLE
  reg [         1:0] event_inc   [0:2*EVENTS-1];
  reg [EV_IDX_W-1:0] rsp_event;
  reg                rsp_counted;

  always @* begin
    for (clear_i = 0; clear_i < 2 * EVENTS; clear_i = clear_i + 1) begin
      event_inc[clear_i] = 2'd0;
    end
    for (pipe_i = 0; pipe_i < 2; pipe_i = pipe_i + 1) begin
      rsp_counted = 1'b0;
      rsp_event   = {EV_IDX_W{1'b0}};
      if (ld_rsp_valid[pipe_i] && (ld_rsp_kind[2*pipe_i+:2] == LW_RSP_REPLAY) &&
          (ld_rsp_cause[3*pipe_i+:3] <= LW_RPL_BUSY)) begin
        rsp_counted = 1'b1;
        rsp_event   = {1'b0, ld_rsp_cause[3*pipe_i+:3]};
      end else if (ld_rsp_valid[pipe_i] && (ld_rsp_kind[2*pipe_i+:2] == LW_RSP_MISS)) begin
        rsp_counted = 1'b1;
        rsp_event   = EV_MISSES;
      end
      if (rsp_counted) begin
        event_inc[ld_rsp_thread[pipe_i]*EVENTS+rsp_event] =
            event_inc[ld_rsp_thread[pipe_i]*EVENTS+rsp_event] + 2'd1;
      end
    end
    for (stall_t = 0; stall_t < 2; stall_t = stall_t + 1) begin
      if (disp_stall[stall_t]) begin
        event_inc[stall_t*EVENTS+{28'd0, EV_STALL}] = 2'd1;
      end
      if (amo_answer[stall_t]) begin
        event_inc[stall_t*EVENTS+{28'd0, EV_ATOMICS}] = 2'd1;
      end
      if (sc_fail[stall_t]) begin
        event_inc[stall_t*EVENTS+{28'd0, EV_SC_FAIL}] = 2'd1;
      end
    end
  end

  // CONFIGURATION AND STATUS
  wire [LW_STAT_W-1:0] status_set;
  wire [          3:0] degree_in   [0:1];
  wire [          7:0] degree_write;

  // DEGREE clamp
  assign degree_in[0] = csr_wdata[LW_PF_CTRL_DEGREE+:4];
  assign degree_in[1] = csr_wdata[LW_PF_CTRL_THREAD_W+LW_PF_CTRL_DEGREE+:4];
  assign degree_write[3:0] = (degree_in[0] < LW_PF_DEGREE_MIN) ? LW_PF_DEGREE_MIN :
                             (degree_in[0] > LW_PF_DEGREE_MAX) ? LW_PF_DEGREE_MAX : degree_in[0];
  assign degree_write[7:4] = (degree_in[1] < LW_PF_DEGREE_MIN) ? LW_PF_DEGREE_MIN :
                             (degree_in[1] > LW_PF_DEGREE_MAX) ? LW_PF_DEGREE_MAX : degree_in[1];

  assign status_set[LW_STAT_PROTOCOL] = err_protocol || err_mshr;
  assign status_set[LW_STAT_CORE_IF]  = err_lsq || (|err_pipe);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_mask_t0_q <= LW_WAY_MASK_RESET;
      way_mask_t1_q <= LW_WAY_MASK_RESET;
      mshr_floor_q  <= LW_MSHR_FLOOR_RESET;
      status_q      <= {LW_STAT_W{1'b0}};
      pf_enable_q   <= 2'b00;
      pf_degree_q   <= {LW_PF_DEGREE_RESET, LW_PF_DEGREE_RESET};
    end else begin
      if (bus_write && hit_mask_t0) begin
        way_mask_t0_q <= (csr_wdata[7:0] == 8'h00) ? LW_WAY_MASK_RESET : csr_wdata[7:0];
      end
      if (bus_write && hit_mask_t1) begin
        way_mask_t1_q <= (csr_wdata[7:0] == 8'h00) ? LW_WAY_MASK_RESET : csr_wdata[7:0];
      end

      if (bus_write && hit_floor) begin
        mshr_floor_q <= (csr_wdata > {60'd0, LW_MSHR_FLOOR_MAX}) ? LW_MSHR_FLOOR_MAX : csr_wdata[3:0];
      end

      if (bus_write && hit_pf_ctrl) begin
        pf_enable_q <= {csr_wdata[LW_PF_CTRL_THREAD_W+LW_PF_CTRL_EN], csr_wdata[LW_PF_CTRL_EN]};
        pf_degree_q <= degree_write;
      end

      // A new error in the cycle of a clear stays set.
      status_q <= (bus_write && hit_status) ? ((status_q & ~csr_wdata[LW_STAT_W-1:0]) | status_set) :
                                              (status_q | status_set);
    end
  end

  // EVENT COUNTERS
  // The events of a cycle are registered and added in the next cycle, so the wide adders start
  // from flops. A counter's value is its register plus the registered events, which is the
  // adder's output, and reads return that sum.
  reg  [             1:0] event_inc_q[0:2*EVENTS-1];
  reg  [2*EVENTS*CNT_BITS-1:0] event_sum;

  always @* begin
    for (count_i = 0; count_i < 2 * EVENTS; count_i = count_i + 1) begin
      event_sum[count_i*CNT_BITS+:CNT_BITS] = event_cnt_q[count_i*CNT_BITS+:CNT_BITS] +
                                              {{(CNT_BITS - 2) {1'b0}}, event_inc_q[count_i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_cnt_q <= {2 * EVENTS * CNT_BITS{1'b0}};
      for (count_i = 0; count_i < 2 * EVENTS; count_i = count_i + 1) begin
        event_inc_q[count_i] <= 2'd0;
      end
    end else begin
      for (count_i = 0; count_i < 2 * EVENTS; count_i = count_i + 1) begin
        event_inc_q[count_i] <= event_inc[count_i];
        // A write clears the counter, and events of that same cycle are counted after the clear.
        if (bus_write && hit_counter && (block_index >= LW_CNT_RPL_TLB) &&
            (block_slot == count_i[SLOT_W-1:0])) begin
          event_cnt_q[count_i*CNT_BITS+:CNT_BITS] <= {CNT_BITS{1'b0}};
        end else begin
          event_cnt_q[count_i*CNT_BITS+:CNT_BITS] <= event_sum[count_i*CNT_BITS+:CNT_BITS];
        end
      end
    end
  end

  // PREFETCH COUNTERS
  // The increments are registered as for the event counters. Slots are thread-major and in
  // counter order.
  reg [      PF_INC_W-1:0] pf_inc      [0:PF_COUNTERS-1];
  reg [      PF_INC_W-1:0] pf_inc_q    [0:PF_COUNTERS-1];
  reg [PF_COUNTERS*CNT_BITS-1:0] pf_cnt_q;
  reg [PF_COUNTERS*CNT_BITS-1:0] pf_sum;

  always @* begin
    for (pf_i = 0; pf_i < 2; pf_i = pf_i + 1) begin
      pf_inc[pf_i*LW_PF_CNT_NUM+{30'd0, LW_PF_CNT_SENT}]    = {2'b00, pf_cnt_sent[pf_i]};
      pf_inc[pf_i*LW_PF_CNT_NUM+{30'd0, LW_PF_CNT_USEFUL}]  = {1'b0, pf_cnt_useful[2*pf_i+:2]};
      pf_inc[pf_i*LW_PF_CNT_NUM+{30'd0, LW_PF_CNT_DROPPED}] = pf_cnt_drop[3*pf_i+:3];
    end
    for (pf_i = 0; pf_i < PF_COUNTERS; pf_i = pf_i + 1) begin
      pf_sum[pf_i*CNT_BITS+:CNT_BITS] = pf_cnt_q[pf_i*CNT_BITS+:CNT_BITS] +
                                        {{(CNT_BITS - PF_INC_W) {1'b0}}, pf_inc_q[pf_i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_cnt_q <= {PF_COUNTERS * CNT_BITS{1'b0}};
      for (pf_i = 0; pf_i < PF_COUNTERS; pf_i = pf_i + 1) begin
        pf_inc_q[pf_i] <= {PF_INC_W{1'b0}};
      end
    end else begin
      for (pf_i = 0; pf_i < PF_COUNTERS; pf_i = pf_i + 1) begin
        pf_inc_q[pf_i] <= pf_inc[pf_i];
        if (bus_write && hit_pf_counter && (pf_slot == pf_i[2:0])) begin
          pf_cnt_q[pf_i*CNT_BITS+:CNT_BITS] <= {CNT_BITS{1'b0}};
        end else begin
          pf_cnt_q[pf_i*CNT_BITS+:CNT_BITS] <= pf_sum[pf_i*CNT_BITS+:CNT_BITS];
        end
      end
    end
  end

  // READ DATA
  reg [63:0] read_value;

  always @* begin
    read_value = 64'h0;
    if (hit_mask_t0) begin
      read_value = {56'h0, way_mask_t0_q};
    end else if (hit_mask_t1) begin
      read_value = {56'h0, way_mask_t1_q};
    end else if (hit_floor) begin
      read_value = {60'h0, mshr_floor_q};
    end else if (hit_status) begin
      read_value = {{(64 - LW_STAT_W) {1'b0}}, status_q};
    end else if (hit_pf_ctrl) begin
      read_value = {
        48'h0, pf_degree_q[7:4], 3'b000, pf_enable_q[1], pf_degree_q[3:0], 3'b000, pf_enable_q[0]
      };
    end else if (hit_pf_counter) begin
      for (read_i = 0; read_i < PF_COUNTERS; read_i = read_i + 1) begin
        if (pf_slot == read_i[2:0]) begin
          read_value = pf_sum[read_i*CNT_BITS+:CNT_BITS];
        end
      end
    end else if (hit_counter) begin
      case (block_index)
        LW_CNT_LQ_OCC:
        read_value = {{(64 - LQ_IDX_W - 1) {1'b0}}, lq_occ[block_thread*(LQ_IDX_W+1)+:LQ_IDX_W+1]};
        LW_CNT_SQ_OCC:
        read_value = {{(64 - SQ_IDX_W - 1) {1'b0}}, sq_occ[block_thread*(SQ_IDX_W+1)+:SQ_IDX_W+1]};
        LW_CNT_CSB_OCC:
        read_value = {
          {(64 - CSB_IDX_W - 1) {1'b0}}, csb_occ[block_thread*(CSB_IDX_W+1)+:CSB_IDX_W+1]
        };
        LW_CNT_MSHR_OCC:
        read_value = {
          {(64 - MSHR_IDX_W - 1) {1'b0}}, mshr_occ[block_thread*(MSHR_IDX_W+1)+:MSHR_IDX_W+1]
        };
        default: begin
          read_value = 64'h0;
          for (read_i = 0; read_i < 2 * EVENTS; read_i = read_i + 1) begin
            if (block_slot == read_i[SLOT_W-1:0]) begin
              read_value = event_sum[read_i*CNT_BITS+:CNT_BITS];
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rvalid <= 1'b0;
      csr_rdata  <= 64'h0;
    end else begin
      csr_rvalid <= bus_read;
      if (bus_read) begin
        csr_rdata <= read_value;
      end
    end
  end

endmodule
