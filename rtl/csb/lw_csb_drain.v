// Drain engine of the committed store buffer, one entry at a time.
module lw_csb_drain #(
    parameter CSB_ENTRIES = 16,
    parameter CSB_IDX_W   = $clog2(CSB_ENTRIES),
    parameter SET_W       = 6,
    parameter TAG_W       = 32,
    parameter LINE_W      = 38
) (
    input wire clk,
    input wire rst_n,

    // ENTRIES
    input  wire [                CSB_ENTRIES-1:0] ent_thread,
    input  wire [                CSB_ENTRIES-1:0] ent_drain_ready,
    input  wire [                CSB_ENTRIES-1:0] ent_fill_ready,
    input  wire [              CSB_ENTRIES*3-1:0] ent_fill_way,
    input  wire [         CSB_ENTRIES*LINE_W-1:0] ent_line,
    input  wire [           CSB_ENTRIES*64-1:0] ent_mask,
    input  wire [          CSB_ENTRIES*512-1:0] ent_data,
    output wire                                   take_valid,
    output wire [                  CSB_IDX_W-1:0] take_idx,
    output wire                                   release_valid,
    output wire [                  CSB_IDX_W-1:0] release_idx,
    output wire                                   park_valid,
    output wire [                  CSB_IDX_W-1:0] park_idx,
    output wire                                   free_valid,
    output wire [                  CSB_IDX_W-1:0] free_idx,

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
    output reg  [    511:0] bg_wdata,
    input  wire [      7:0] bg_gnt,
    input  wire [    511:0] bg_rdata,

    // PINS
    output wire             pin_valid,
    output wire [SET_W-1:0] pin_set,
    output wire [      2:0] pin_way,
    input  wire             probe_pin_valid,
    input  wire [SET_W-1:0] probe_pin_set,
    input  wire [      2:0] probe_pin_way,

    // ORDERING NOTIFICATION
    output wire              ntf_valid,
    output wire [LINE_W-1:0] ntf_line,
    output wire [       1:0] ntf_thread_mask,

    // STORE MISSES
    output wire                 sm_req_valid,
    output wire                 sm_req_thread,
    output wire [CSB_IDX_W-1:0] sm_req_idx,
    output wire [   LINE_W-1:0] sm_req_line,
    output wire                 sm_req_upgrade,
    output wire [          2:0] sm_req_way,
    output wire                 sm_done_valid,
    output wire [CSB_IDX_W-1:0] sm_done_idx,
    output wire [   LINE_W-1:0] line_chk_line,
    input  wire                 line_chk_busy
);

  // Only a few of the shared encodings are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // DRAIN STATES
  localparam DR_W = 3;
  localparam DR_IDLE = 3'd0;
  localparam DR_LOOKUP = 3'd1;
  localparam DR_RESULT = 3'd2;
  localparam DR_MISS = 3'd3;
  localparam DR_PREP = 3'd4;
  localparam DR_READ = 3'd5;
  localparam DR_WRITE = 3'd6;
  localparam DR_DONE = 3'd7;

  integer fill_i;
  integer pick_t;
  integer pick_i;
  integer pick_pos;
  integer bank_i;
  integer byte_i;
  integer rbuf_i;

  // ENGINE STATE
  reg     [         DR_W-1:0] dr_state_q;
  reg     [    CSB_IDX_W-1:0] dr_idx_q;
  reg                         dr_thread_q;
  reg     [       LINE_W-1:0] dr_line_q;
  reg     [              2:0] dr_way_q;
  reg                         dr_fill_q;
  reg                         dr_upgrade_q;
  reg                         dr_pin_q;
  reg     [              7:0] dr_rd_pend_q;
  reg     [              7:0] dr_rd_wait_q;
  reg     [              7:0] dr_wr_pend_q;
  reg     [ LW_LINE_BITS-1:0] dr_rbuf_q;
  reg                         dr_last_thread_q;
  reg     [2*CSB_IDX_W-1:0]   dr_ptr_q;
  wire                        dr_done;

  // PICK
  reg  [  CSB_IDX_W-1:0] fill_idx;
  reg                    fill_any;
  reg  [            1:0] pick_found;
  reg  [2*CSB_IDX_W-1:0] pick_idx;
  wire                   cand_thread;
  wire                   cand_found;
  wire [  CSB_IDX_W-1:0] cand_idx;
  wire [     LINE_W-1:0] cand_line;
  wire                   cand_probe_set;
  wire                   dr_idle;
  wire                   dr_take_fill;
  wire                   dr_start;
  wire                   dr_turn;

  always @* begin
    fill_idx = {CSB_IDX_W{1'b0}};
    fill_any = 1'b0;
    for (fill_i = CSB_ENTRIES - 1; fill_i >= 0; fill_i = fill_i - 1) begin
      if (ent_fill_ready[fill_i]) begin
        fill_idx = fill_i[CSB_IDX_W-1:0];
        fill_any = 1'b1;
      end
    end
  end

  // Round-robin from a per-thread pointer, so no entry of a thread waits behind a stream of newer ones.
  always @* begin
    pick_found = 2'b00;
    pick_idx   = {2 * CSB_IDX_W{1'b0}};
    for (pick_t = 0; pick_t < 2; pick_t = pick_t + 1) begin
      for (pick_i = CSB_ENTRIES - 1; pick_i >= 0; pick_i = pick_i - 1) begin
        pick_pos = pick_i + {{(32 - CSB_IDX_W) {1'b0}}, dr_ptr_q[pick_t*CSB_IDX_W+:CSB_IDX_W]};
        if (pick_pos >= CSB_ENTRIES) begin
          pick_pos = pick_pos - CSB_ENTRIES;
        end
        if (ent_drain_ready[pick_pos] && (ent_thread[pick_pos] == pick_t[0])) begin
          pick_found[pick_t]                    = 1'b1;
          pick_idx[pick_t*CSB_IDX_W+:CSB_IDX_W] = pick_pos[CSB_IDX_W-1:0];
        end
      end
    end
  end

  assign cand_thread    = (&pick_found) ? !dr_last_thread_q : pick_found[1];
  assign cand_found     = |pick_found;
  assign cand_idx       = pick_idx[cand_thread*CSB_IDX_W+:CSB_IDX_W];
  assign cand_line      = ent_line[cand_idx*LINE_W+:LINE_W];
  assign cand_probe_set = probe_pin_valid && (probe_pin_set == cand_line[SET_W-1:0]);

  assign dr_idle        = (dr_state_q == DR_IDLE);
  assign dr_take_fill   = dr_idle && fill_any;
  assign dr_turn        = dr_idle && !fill_any && cand_found;
  assign dr_start       = dr_turn && !line_chk_busy && !cand_probe_set;

  assign line_chk_line  = dr_idle ? cand_line : dr_line_q;

  // LOOKUP
  wire rsp_writable;
  wire rsp_probe_pinned;
  wire rsp_take;

  assign mnt_req = dr_start || (dr_state_q == DR_LOOKUP);
  assign mnt_set = dr_start ? cand_line[SET_W-1:0] : dr_line_q[SET_W-1:0];
  assign mnt_tag = dr_start ? cand_line[LINE_W-1:SET_W] : dr_line_q[LINE_W-1:SET_W];

  assign rsp_writable = mnt_rsp_hit && ((mnt_rsp_state == LW_ST_M) || (mnt_rsp_state == LW_ST_E));
  assign rsp_probe_pinned = probe_pin_valid && (probe_pin_set == dr_line_q[SET_W-1:0]) &&
                            (probe_pin_way == mnt_rsp_way);
  assign rsp_take = (dr_state_q == DR_RESULT) && mnt_rsp_valid && rsp_writable && !rsp_probe_pinned;

  // The pin is driven in the result cycle itself so that a victim choice in that cycle already
  // skips the way. E goes to M at the same time, which keeps a later probe lookup from seeing E.
  // A line in S is pinned from the result until its Upgrade is offered, because a silent eviction
  // before the MSHR reserves the way would let the Grant install M over another line's data. While
  // the probe engine pins the way it keeps victims off, and the drain stays off its state write.
  wire rsp_shared;
  wire upgrade_probe_pinned;
  wire upgrade_pin;

  assign rsp_shared = (dr_state_q == DR_RESULT) && mnt_rsp_valid && mnt_rsp_hit &&
                      (mnt_rsp_state == LW_ST_S) && !rsp_probe_pinned;
  assign upgrade_probe_pinned = probe_pin_valid && (probe_pin_set == dr_line_q[SET_W-1:0]) &&
                                (probe_pin_way == dr_way_q);
  assign upgrade_pin = (dr_state_q == DR_MISS) && dr_upgrade_q && !upgrade_probe_pinned;
  assign pin_valid = rsp_take || rsp_shared || upgrade_pin || dr_pin_q;
  assign pin_set = dr_line_q[SET_W-1:0];
  assign pin_way = (rsp_take || rsp_shared) ? mnt_rsp_way : dr_way_q;

  assign stw_valid = rsp_take && (mnt_rsp_state == LW_ST_E);
  assign stw_set = dr_line_q[SET_W-1:0];
  assign stw_way = mnt_rsp_way;
  assign stw_state = LW_ST_M;

  // STORE MISS REQUEST
  assign sm_req_valid = (dr_state_q == DR_MISS);
  assign sm_req_thread = dr_thread_q;
  assign sm_req_idx = dr_idx_q;
  assign sm_req_line = dr_line_q;
  assign sm_req_upgrade = dr_upgrade_q;
  assign sm_req_way = dr_way_q;

  // LINE WRITE
  wire [LW_LINE_BYTES-1:0] dr_mask;
  wire [ LW_LINE_BITS-1:0] dr_data;
  reg  [              7:0] dr_full_banks;
  reg  [              7:0] dr_any_banks;
  reg  [ LW_LINE_BITS-1:0] dr_rword;

  assign dr_mask = ent_mask[dr_idx_q*LW_LINE_BYTES+:LW_LINE_BYTES];
  assign dr_data = ent_data[dr_idx_q*LW_LINE_BITS+:LW_LINE_BITS];

  always @* begin
    for (bank_i = 0; bank_i < LW_BANKS; bank_i = bank_i + 1) begin
      dr_full_banks[bank_i] = &dr_mask[8*bank_i+:8];
      dr_any_banks[bank_i] = |dr_mask[8*bank_i+:8];
      dr_rword[64*bank_i+:64] = dr_rd_wait_q[bank_i] ? bg_rdata[64*bank_i+:64] : dr_rbuf_q[64*bank_i+:64];
    end
    for (byte_i = 0; byte_i < LW_LINE_BYTES; byte_i = byte_i + 1) begin
      bg_wdata[8*byte_i+:8] = dr_mask[byte_i] ? dr_data[8*byte_i+:8] : dr_rword[8*byte_i+:8];
    end
  end

  assign bg_req          = ((dr_state_q == DR_READ) && (|dr_rd_pend_q)) || (dr_state_q == DR_WRITE);
  assign bg_write        = (dr_state_q == DR_WRITE);
  assign bg_thread       = dr_thread_q;
  assign bg_mask         = (dr_state_q == DR_WRITE) ? dr_wr_pend_q : dr_rd_pend_q;
  assign bg_set          = dr_line_q[SET_W-1:0];
  assign bg_way          = dr_way_q;

  // COMPLETION
  assign dr_done         = (dr_state_q == DR_DONE);
  assign ntf_valid       = dr_done;
  assign ntf_line        = dr_line_q;
  assign ntf_thread_mask = dr_thread_q ? 2'b01 : 2'b10;
  assign sm_done_valid   = dr_done && dr_fill_q;
  assign sm_done_idx     = dr_idx_q;

  // ENTRY EVENTS
  wire [CSB_IDX_W-1:0] dr_next_idx;
  wire [LINE_W-1:0]    dr_next_line;

  assign dr_next_idx   = dr_take_fill ? fill_idx : cand_idx;
  assign dr_next_line  = ent_line[dr_next_idx*LINE_W+:LINE_W];

  assign take_valid    = dr_take_fill || dr_start;
  assign take_idx      = dr_next_idx;
  assign release_valid = (dr_state_q == DR_RESULT) && mnt_rsp_valid && !rsp_take;
  assign release_idx   = dr_idx_q;
  assign park_valid    = (dr_state_q == DR_MISS);
  assign park_idx      = dr_idx_q;
  assign free_valid    = dr_done;
  assign free_idx      = dr_idx_q;

  // DRAIN ENGINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_state_q       <= DR_IDLE;
      dr_pin_q         <= 1'b0;
      dr_fill_q        <= 1'b0;
      dr_upgrade_q     <= 1'b0;
      dr_rd_pend_q     <= 8'h00;
      dr_rd_wait_q     <= 8'h00;
      dr_wr_pend_q     <= 8'h00;
      dr_last_thread_q <= 1'b1;
      dr_ptr_q         <= {2 * CSB_IDX_W{1'b0}};
    end else begin
      dr_rd_wait_q <= 8'h00;
      case (dr_state_q)
        DR_IDLE: begin
          if (dr_take_fill) begin
            dr_fill_q  <= 1'b1;
            dr_pin_q   <= 1'b1;
            dr_state_q <= DR_PREP;
          end else if (dr_turn) begin
            dr_last_thread_q <= cand_thread;
            dr_ptr_q[cand_thread*CSB_IDX_W+:CSB_IDX_W] <= cand_idx + 1'b1;
            if (dr_start) begin
              dr_fill_q  <= 1'b0;
              dr_state_q <= mnt_gnt ? DR_RESULT : DR_LOOKUP;
            end
          end
        end

        DR_LOOKUP: begin
          if (mnt_gnt) begin
            dr_state_q <= DR_RESULT;
          end
        end

        DR_RESULT: begin
          if (mnt_rsp_valid) begin
            if (rsp_take) begin
              dr_pin_q   <= 1'b1;
              dr_state_q <= DR_PREP;
            end else if (rsp_writable) begin
              dr_state_q <= DR_IDLE;
            end else begin
              dr_upgrade_q <= mnt_rsp_hit && (mnt_rsp_state == LW_ST_S);
              dr_state_q   <= DR_MISS;
            end
          end
        end

        // Store-miss requests are offered for one cycle only. Holding one could block the fill
        // writes that the MSHRs need to free up, so a refusal returns the entry to the pool.
        DR_MISS: begin
          dr_state_q <= DR_IDLE;
        end

        DR_PREP: begin
          dr_rd_pend_q <= dr_any_banks & ~dr_full_banks;
          dr_wr_pend_q <= dr_any_banks;
          dr_state_q   <= (|(dr_any_banks & ~dr_full_banks)) ? DR_READ : DR_WRITE;
        end

        DR_READ: begin
          dr_rd_pend_q <= dr_rd_pend_q & ~bg_gnt;
          dr_rd_wait_q <= dr_rd_pend_q & bg_gnt;
          if ((dr_rd_pend_q & ~bg_gnt) == 8'h00) begin
            dr_state_q <= DR_WRITE;
          end
        end

        DR_WRITE: begin
          dr_wr_pend_q <= dr_wr_pend_q & ~bg_gnt;
          if ((dr_wr_pend_q & ~bg_gnt) == 8'h00) begin
            dr_state_q <= DR_DONE;
          end
        end

        DR_DONE: begin
          dr_pin_q   <= 1'b0;
          dr_fill_q  <= 1'b0;
          dr_state_q <= DR_IDLE;
        end

        default: begin
          dr_state_q <= DR_IDLE;
        end
      endcase
    end
  end

  // ENGINE DATAPATH
  always @(posedge clk) begin
    if (dr_take_fill || dr_start) begin
      dr_idx_q    <= dr_next_idx;
      dr_line_q   <= dr_next_line;
      dr_thread_q <= ent_thread[dr_next_idx];
    end
    if (dr_take_fill) begin
      dr_way_q <= ent_fill_way[fill_idx*3+:3];
    end else if ((dr_state_q == DR_RESULT) && mnt_rsp_valid) begin
      dr_way_q <= mnt_rsp_way;
    end
    for (rbuf_i = 0; rbuf_i < LW_BANKS; rbuf_i = rbuf_i + 1) begin
      if (dr_rd_wait_q[rbuf_i]) begin
        dr_rbuf_q[64*rbuf_i+:64] <= bg_rdata[64*rbuf_i+:64];
      end
    end
  end

endmodule
