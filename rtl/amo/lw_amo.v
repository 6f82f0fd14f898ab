// Atomics unit: LR, SC and AMO executed in the L1 one at a time under a line lock.
module lw_amo #(
    parameter PA_W       = 44,
    parameter SET_W      = 6,
    parameter TAG_W      = PA_W - 6 - SET_W,
    parameter LINE_W     = PA_W - 6,
    parameter SQ_ENTRIES = 24,
    parameter SQ_IDX_W   = $clog2(SQ_ENTRIES),
    parameter ROB_W      = 8,
    parameter DRAIN_PINS = 1
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH
    input wire                disp_st_valid,
    input wire                disp_st_ready,
    input wire                disp_st_thread,
    input wire [SQ_IDX_W-1:0] disp_st_sq_idx,
    input wire [         3:0] disp_st_amo_func,

    // ISSUE FROM THE STORE PIPE
    input wire                iss_valid,
    input wire                iss_thread,
    input wire [SQ_IDX_W-1:0] iss_sq_idx,
    input wire [   ROB_W-1:0] iss_rob,
    input wire [         2:0] iss_op,
    input wire [         1:0] iss_size,
    input wire [    PA_W-1:0] iss_pa,
    input wire [        63:0] iss_data,

    input wire [1:0] st_drained,

    // MAINTENANCE LOOKUP
    output wire             mnt_req,
    output wire [SET_W-1:0] mnt_set,
    output wire [TAG_W-1:0] mnt_tag,
    input  wire             mnt_gnt,
    input  wire             mnt_rsp_valid,
    input  wire             mnt_rsp_hit,
    input  wire [      2:0] mnt_rsp_way,
    input  wire [      1:0] mnt_rsp_state,

    // STATE WRITE
    output wire             stw_valid,
    output wire [SET_W-1:0] stw_set,
    output wire [      2:0] stw_way,
    output wire [      1:0] stw_state,

    // BACKGROUND BANK PORT
    output wire             bg_req,
    output wire             bg_write,
    output wire             bg_thread,
    output wire [      7:0] bg_mask,
    output wire [SET_W-1:0] bg_set,
    output wire [      2:0] bg_way,
    output wire [    511:0] bg_wdata,
    input  wire [      7:0] bg_gnt,
    input  wire [    511:0] bg_rdata,

    // DRAIN PINS
    input wire [     DRAIN_PINS-1:0] pin_valid,
    input wire [DRAIN_PINS*SET_W-1:0] pin_set,
    input wire [    DRAIN_PINS*3-1:0] pin_way,

    // PROBE ENGINE
    input wire              prb_busy_valid,
    input wire [LINE_W-1:0] prb_busy_line,

    // LOCK, VICTIM KEEP AND HOLDS
    output wire               lock_valid,
    output wire [  SET_W-1:0] lock_set,
    output wire [        2:0] lock_way,
    output wire               keep_valid,
    output wire [  SET_W-1:0] keep_set,
    output wire [        2:0] keep_way,
    output wire [        1:0] hold_valid,
    output wire [2*LINE_W-1:0] hold_line,

    // STORE MISS
    output wire              sm_req_valid,
    output wire              sm_req_thread,
    output wire [LINE_W-1:0] sm_req_line,
    output wire              sm_req_upgrade,
    output wire [       2:0] sm_req_way,
    input  wire              sm_req_ready,
    input  wire              sm_fill_valid,
    input  wire [       2:0] sm_fill_way,
    output wire              sm_done_valid,
    input  wire              sm_done_ready,

    // ORDERING NOTIFICATIONS (evict, probe, drain, atomic)
    input  wire [         3:0] ntf_valid,
    input  wire [4*LINE_W-1:0] ntf_line,
    input  wire [         7:0] ntf_thread_mask,
    output wire                wr_ntf_valid,
    output wire [  LINE_W-1:0] wr_ntf_line,
    output wire [         1:0] wr_ntf_thread_mask,

    // LATE ANSWER
    output wire                late_req,
    output reg                 late_valid,
    output reg                 late_thread,
    output reg  [   ROB_W-1:0] late_rob,
    output reg  [SQ_IDX_W-1:0] late_sq_idx,
    output reg  [        63:0] late_data,

    // EVENTS
    output wire [1:0] ev_atomic,
    output wire [1:0] ev_sc_fail
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ENGINE STATES
  localparam AM_W = 4;
  localparam AM_IDLE = 4'd0;
  localparam AM_LOOKUP = 4'd1;
  localparam AM_RESULT = 4'd2;
  localparam AM_MISS = 4'd3;
  localparam AM_FILL = 4'd4;
  localparam AM_RELOCK = 4'd5;  // line installed, lock not yet taken
  localparam AM_READ = 4'd6;
  localparam AM_RDATA = 4'd7;
  localparam AM_EXEC = 4'd8;
  localparam AM_WRITE = 4'd9;
  localparam AM_UNLOCK = 4'd10;
  localparam AM_SMDONE = 4'd11;
  localparam AM_LATE = 4'd12;

  integer t;
  integer p;

  // AMO FUNCTION OF EVERY SQ ENTRY
  // Indexed by thread and SQ index, so a few slots past SQ_ENTRIES stay unused.
  reg  [3:0] func_q[0:(2<<SQ_IDX_W)-1];

  always @(posedge clk) begin
    if (disp_st_valid && disp_st_ready) begin
      func_q[{disp_st_thread, disp_st_sq_idx}] <= disp_st_amo_func;
    end
  end

  // ISSUED ATOMIC OF EACH THREAD
  reg  [         1:0] pend_valid_q;
  reg  [SQ_IDX_W-1:0] pend_idx_q   [0:1];
  reg  [   ROB_W-1:0] pend_rob_q   [0:1];
  reg  [         2:0] pend_op_q    [0:1];
  reg  [         3:0] pend_func_q  [0:1];
  reg  [         1:0] pend_size_q  [0:1];
  reg  [    PA_W-1:0] pend_pa_q    [0:1];
  reg  [        63:0] pend_data_q  [0:1];

  // ENGINE
  reg  [    AM_W-1:0] am_state_q;
  reg                 am_thread_q;
  reg                 am_last_q;
  reg  [         2:0] am_way_q;
  reg                 am_upgrade_q;
  reg                 am_filled_q;
  reg                 am_locked_q;
  reg                 am_fail_q;
  reg  [        63:0] am_old_q;
  reg  [        63:0] am_new_q;
  reg  [        63:0] am_result_q;
  reg                 late_sc_fail_q;

  wire [         2:0] cur_op = pend_op_q[am_thread_q];
  /* verilator lint_off UNUSEDSIGNAL */  // an atomic is aligned, so bits 1:0 select nothing
  wire [    PA_W-1:0] cur_pa = pend_pa_q[am_thread_q];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  LINE_W-1:0] cur_line = cur_pa[PA_W-1:LW_OFF_W];
  wire [   SET_W-1:0] cur_set = cur_line[SET_W-1:0];
  wire [         2:0] cur_bank = cur_pa[5:3];
  wire                cur_lr = (cur_op == LW_SOP_LR);
  wire                cur_sc = (cur_op == LW_SOP_SC);

  // RESERVATIONS
  wire [         1:0] resv_valid;
  wire [2*LINE_W-1:0] resv_line;
  wire                lr_set;
  wire                sc_end;

  lw_amo_resv #(
      .LINE_W(LINE_W)
  ) u_resv (
      .clk            (clk),
      .rst_n          (rst_n),
      .lr_valid       (lr_set),
      .lr_thread      (am_thread_q),
      .lr_line        (cur_line),
      .sc_valid       (sc_end),
      .sc_thread      (am_thread_q),
      .ntf_valid      (ntf_valid),
      .ntf_line       (ntf_line),
      .ntf_thread_mask(ntf_thread_mask),
      .prb_busy_valid (prb_busy_valid),
      .prb_busy_line  (prb_busy_line),
      .resv_valid     (resv_valid),
      .resv_line      (resv_line),
      .hold_valid     (hold_valid)
  );

  assign hold_line = resv_line;

  wire resv_ok = resv_valid[am_thread_q] && (resv_line[am_thread_q*LINE_W+:LINE_W] == cur_line);
  wire own_hold = cur_sc && hold_valid[am_thread_q] && resv_ok;

  // START
  wire [1:0] ready_thread = pend_valid_q & st_drained;
  wire       start_thread = (&ready_thread) ? !am_last_q : ready_thread[1];
  wire       start = (am_state_q == AM_IDLE) && (|ready_thread);
  wire       start_sc_fail = !(resv_valid[start_thread] &&
                               (resv_line[start_thread*LINE_W+:LINE_W] == pend_pa_q[start_thread][PA_W-1:LW_OFF_W]));

  // LOCK DECISION
  // A lock is taken only on a way that no drain pin covers and on a line that no probe is working
  // on. The SC of a thread holding its line may lock it while a probe waits for the hold, because
  // that SC ends the hold.
  wire [2:0] try_way = (am_state_q == AM_RESULT) ? mnt_rsp_way : am_way_q;
  reg        pin_hit;

  always @* begin
    pin_hit = 1'b0;
    for (p = 0; p < DRAIN_PINS; p = p + 1) begin
      if (pin_valid[p] && (pin_set[p*SET_W+:SET_W] == cur_set) && (pin_way[p*3+:3] == try_way)) begin
        pin_hit = 1'b1;
      end
    end
  end

  wire prb_on_line = prb_busy_valid && (prb_busy_line == cur_line) && !own_hold;
  wire lock_free = !pin_hit && !prb_on_line;

  wire rsp = (am_state_q == AM_RESULT) && mnt_rsp_valid;
  wire rsp_m = mnt_rsp_hit && (mnt_rsp_state == LW_ST_M);
  wire rsp_e = mnt_rsp_hit && (mnt_rsp_state == LW_ST_E);
  wire rsp_s = mnt_rsp_hit && (mnt_rsp_state == LW_ST_S);
  wire rsp_writable = cur_sc ? (rsp_m && resv_ok) : (rsp_m || rsp_e);
  wire rsp_lock = rsp && rsp_writable && lock_free;
  wire relock = (am_state_q == AM_RELOCK) && lock_free;
  wire lock_take = rsp_lock || relock;

  // READ AND WRITE OF THE WORD
  wire       read_gnt = (am_state_q == AM_READ) && bg_gnt[cur_bank];
  wire       write_gnt = (am_state_q == AM_WRITE) && bg_gnt[cur_bank];
  wire [63:0] rdata_word = bg_rdata[64*cur_bank+:64];

  wire [63:0] alu_new;
  wire [63:0] alu_result;

  lw_amo_alu u_alu (
      .func    (pend_func_q[am_thread_q]),
      .store   (cur_sc),
      .word    (pend_size_q[am_thread_q] == LW_SIZE_W32),
      .upper   (cur_pa[2]),
      .old_word(am_old_q),
      .src     (pend_data_q[am_thread_q]),
      .new_word(alu_new),
      .result  (alu_result)
  );

  // ENGINE STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      am_state_q   <= AM_IDLE;
      am_thread_q  <= 1'b0;
      am_last_q    <= 1'b1;
      am_upgrade_q <= 1'b0;
      am_filled_q  <= 1'b0;
      am_locked_q  <= 1'b0;
      am_fail_q    <= 1'b0;
    end else begin
      case (am_state_q)
        AM_IDLE: begin
          if (start) begin
            am_thread_q <= start_thread;
            am_last_q   <= start_thread;
            am_filled_q <= 1'b0;
            am_fail_q   <= 1'b0;
            if ((pend_op_q[start_thread] == LW_SOP_SC) && start_sc_fail) begin
              am_fail_q  <= 1'b1;
              am_state_q <= AM_LATE;
            end else begin
              am_state_q <= AM_LOOKUP;
            end
          end
        end

        AM_LOOKUP: begin
          if (mnt_gnt) am_state_q <= AM_RESULT;
        end

        AM_RESULT: begin
          if (mnt_rsp_valid) begin
            if (rsp_lock) begin
              am_locked_q <= 1'b1;
              am_state_q  <= AM_READ;
            end else if (cur_sc && !rsp_writable) begin
              am_fail_q  <= 1'b1;
              am_state_q <= AM_LATE;
            end else if (rsp_writable) begin
              am_state_q <= AM_LOOKUP;
            end else begin
              am_upgrade_q <= rsp_s;
              am_state_q   <= AM_MISS;
            end
          end
        end

        // The request is offered for one cycle, like the drain's, and a refusal looks the line up
        // again, since the MSHR holding the line may install it meanwhile.
        AM_MISS: begin
          am_state_q <= sm_req_ready ? AM_FILL : AM_LOOKUP;
        end

        AM_FILL: begin
          if (sm_fill_valid) begin
            am_filled_q <= 1'b1;
            am_state_q  <= AM_RELOCK;
          end
        end

        AM_RELOCK: begin
          if (relock) begin
            am_locked_q <= 1'b1;
            am_state_q  <= AM_READ;
          end
        end

        AM_READ: begin
          if (read_gnt) am_state_q <= AM_RDATA;
        end

        AM_RDATA: begin
          am_state_q <= cur_lr ? AM_UNLOCK : AM_EXEC;
        end

        AM_EXEC: begin
          am_state_q <= AM_WRITE;
        end

        AM_WRITE: begin
          if (write_gnt) am_state_q <= AM_UNLOCK;
        end

        AM_UNLOCK: begin
          am_locked_q <= 1'b0;
          am_state_q  <= am_filled_q ? AM_SMDONE : AM_LATE;
        end

        AM_SMDONE: begin
          if (sm_done_ready) am_state_q <= AM_LATE;
        end

        default: begin
          am_state_q <= AM_IDLE;
        end
      endcase
    end
  end

  // ENGINE DATAPATH
  always @(posedge clk) begin
    if (rsp) begin
      am_way_q <= mnt_rsp_way;
    end else if ((am_state_q == AM_FILL) && sm_fill_valid) begin
      am_way_q <= sm_fill_way;
    end
    if (am_state_q == AM_RDATA) begin
      am_old_q <= rdata_word;
    end
    if (am_state_q == AM_EXEC) begin
      am_new_q <= alu_new;
    end
    if ((am_state_q == AM_EXEC) || (cur_lr && (am_state_q == AM_UNLOCK))) begin
      am_result_q <= cur_sc ? 64'd0 : alu_result;
    end
  end

  // ISSUE SLOTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 2'b00;
    end else begin
      for (t = 0; t < 2; t = t + 1) begin
        if ((am_state_q == AM_LATE) && (am_thread_q == t[0])) begin
          pend_valid_q[t] <= 1'b0;
        end
        if (iss_valid && (iss_thread == t[0])) begin
          pend_valid_q[t] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (iss_valid) begin
      pend_idx_q[iss_thread]  <= iss_sq_idx;
      pend_rob_q[iss_thread]  <= iss_rob;
      pend_op_q[iss_thread]   <= iss_op;
      pend_func_q[iss_thread] <= func_q[{iss_thread, iss_sq_idx}];
      pend_size_q[iss_thread] <= iss_size;
      pend_pa_q[iss_thread]   <= iss_pa;
      pend_data_q[iss_thread] <= iss_data;
    end
  end

  // LOOKUP, STATE AND BANK PORTS
  assign mnt_req   = (am_state_q == AM_LOOKUP);
  assign mnt_set   = cur_set;
  assign mnt_tag   = cur_line[LINE_W-1:SET_W];

  assign stw_valid = rsp_lock && rsp_e;
  assign stw_set   = cur_set;
  assign stw_way   = mnt_rsp_way;
  assign stw_state = LW_ST_M;

  assign bg_req    = (am_state_q == AM_READ) || (am_state_q == AM_WRITE);
  assign bg_write  = (am_state_q == AM_WRITE);
  assign bg_thread = am_thread_q;
  assign bg_mask   = 8'h01 << cur_bank;
  assign bg_set    = cur_set;
  assign bg_way    = am_way_q;
  assign bg_wdata  = {8{am_new_q}};

  // LOCK AND VICTIM KEEP
  // An S way is kept from victim choice from its lookup result until the Upgrade is offered, so
  // the Grant never installs M over a line that took the way meanwhile.
  wire upgrade_keep = (rsp && rsp_s && !cur_sc) || ((am_state_q == AM_MISS) && am_upgrade_q);

  assign lock_valid = am_locked_q || lock_take;
  assign lock_set   = cur_set;
  assign lock_way   = rsp ? mnt_rsp_way : am_way_q;
  assign keep_valid = lock_valid || upgrade_keep;
  assign keep_set   = cur_set;
  assign keep_way   = lock_way;

  // STORE MISS
  assign sm_req_valid   = (am_state_q == AM_MISS);
  assign sm_req_thread  = am_thread_q;
  assign sm_req_line    = cur_line;
  assign sm_req_upgrade = am_upgrade_q;
  assign sm_req_way     = am_way_q;
  assign sm_done_valid  = (am_state_q == AM_SMDONE);

  // RESERVATION UPDATES AND THE WRITE NOTIFICATION
  // The LR sets its reservation while the line is still locked, so no eviction or probe can fall
  // between the read and the set.
  assign lr_set             = (am_state_q == AM_UNLOCK) && cur_lr;
  assign sc_end             = (am_state_q == AM_LATE) && cur_sc;
  assign wr_ntf_valid       = (am_state_q == AM_UNLOCK) && !cur_lr;
  assign wr_ntf_line        = cur_line;
  assign wr_ntf_thread_mask = am_thread_q ? 2'b01 : 2'b10;

  // LATE ANSWER
  // The MSHR file holds its own answer in the cycle the request is raised, so the port is free
  // in the next one.
  assign late_req = (am_state_q == AM_LATE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid     <= 1'b0;
      late_sc_fail_q <= 1'b0;
    end else begin
      late_valid     <= late_req;
      late_sc_fail_q <= late_req && cur_sc && am_fail_q;
    end
  end

  always @(posedge clk) begin
    if (late_req) begin
      late_thread <= am_thread_q;
      late_rob    <= pend_rob_q[am_thread_q];
      late_sq_idx <= pend_idx_q[am_thread_q];
      late_data   <= am_fail_q ? 64'd1 : am_result_q;
    end
  end

  assign ev_atomic  = {late_valid && late_thread, late_valid && !late_thread};
  assign ev_sc_fail = {late_sc_fail_q && late_thread, late_sc_fail_q && !late_thread};

endmodule
