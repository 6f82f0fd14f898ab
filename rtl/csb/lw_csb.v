// Committed store buffer with per-thread line entries and the drain into the array.
module lw_csb #(
    parameter CSB_ENTRIES    = 16,
    parameter CSB_THREAD_MAX = 12,
    parameter CSB_IDX_W      = $clog2(CSB_ENTRIES),
    parameter PA_W           = 44,
    parameter SET_W          = 6,
    parameter TAG_W          = PA_W - 6 - SET_W,
    parameter LINE_W         = PA_W - 6
) (
    input wire clk,
    input wire rst_n,

    // COMMIT
    input  wire            cmt_valid,
    input  wire            cmt_thread,
    input  wire [PA_W-1:0] cmt_pa,
    input  wire [     1:0] cmt_size,
    input  wire [    63:0] cmt_data,
    output wire            cmt_ready,
    output wire [     1:0] thread_busy,

    // FORWARDING
    input  wire [       1:0] fwd_valid_s2,
    input  wire [       1:0] fwd_thread_s2,
    input  wire [2*PA_W-1:0] fwd_pa_s2,
    input  wire [       3:0] fwd_size_s2,
    output reg  [      15:0] fwd_mask_s3,
    output reg  [     127:0] fwd_data_s3,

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

    // ATOMIC LOCK
    input wire             lock_valid,
    input wire [SET_W-1:0] lock_set,
    input wire [      2:0] lock_way,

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
    input  wire                 sm_req_ready,
    input  wire                 sm_fill_valid,
    input  wire [CSB_IDX_W-1:0] sm_fill_idx,
    input  wire [          2:0] sm_fill_way,
    output wire                 sm_done_valid,
    output wire [CSB_IDX_W-1:0] sm_done_idx,
    output wire [   LINE_W-1:0] line_chk_line,
    input  wire                 line_chk_busy,

    // OCCUPANCY
    output wire [2*(CSB_IDX_W+1)-1:0] occ
);

  // Only a few of the shared encodings are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = CSB_IDX_W + 1;
  localparam HOLD_W = 3;
  localparam [HOLD_W-1:0] OPEN_HOLD = 3'd4;  // idle cycles before a thread's newest entry may drain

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

  integer                                 bit_i;
  integer                                 search_i;
  integer                                 open_t;
  integer                                 hold_t;
  integer                                 fill_i;
  integer                                 pick_t;
  integer                                 pick_i;
  integer                                 pick_pos;
  integer                                 bank_i;
  integer                                 byte_i;
  integer                                 rbuf_i;
  integer                                 fwd_p;
  integer                                 fwd_i;
  integer                                 fwd_k;
  integer                                 fwd_pos;

  // ENTRY STATE
  reg     [              CSB_ENTRIES-1:0] ent_valid_q;
  reg     [              CSB_ENTRIES-1:0] ent_thread_q;
  reg     [              CSB_ENTRIES-1:0] ent_lock_q;  // owned by the drain engine
  reg     [              CSB_ENTRIES-1:0] ent_miss_q;  // store miss accepted, waiting for the fill
  reg     [              CSB_ENTRIES-1:0] ent_filled_q;
  reg     [            CSB_ENTRIES*3-1:0] ent_fill_way_q;
  reg     [       CSB_ENTRIES*LINE_W-1:0] ent_line_q;
  reg     [CSB_ENTRIES*LW_LINE_BYTES-1:0] ent_mask_q;
  reg     [ CSB_ENTRIES*LW_LINE_BITS-1:0] ent_data_q;

  // DRAIN ENGINE STATE
  reg     [                     DR_W-1:0] dr_state_q;
  reg     [                CSB_IDX_W-1:0] dr_idx_q;
  reg                                     dr_thread_q;
  reg     [                   LINE_W-1:0] dr_line_q;
  reg     [                          2:0] dr_way_q;
  reg                                     dr_fill_q;
  reg                                     dr_upgrade_q;
  reg                                     dr_pin_q;
  reg     [                          7:0] dr_rd_pend_q;
  reg     [                          7:0] dr_rd_wait_q;
  reg     [                          7:0] dr_wr_pend_q;
  reg     [             LW_LINE_BITS-1:0] dr_rbuf_q;
  reg                                     dr_last_thread_q;
  reg     [              2*CSB_IDX_W-1:0] dr_ptr_q;
  wire                                    dr_done;

  // COMMIT DECODE
  wire    [                   LINE_W-1:0] cmt_line;
  wire    [                 LW_OFF_W-1:0] cmt_off;
  reg     [                          7:0] cmt_size_mask;
  wire    [            LW_LINE_BYTES-1:0] cmt_line_mask;
  wire    [             LW_LINE_BITS-1:0] cmt_line_data;
  reg     [             LW_LINE_BITS-1:0] cmt_line_bits;
  reg     [              CSB_ENTRIES-1:0] cmt_hit;
  reg     [                CSB_IDX_W-1:0] cmt_hit_idx;
  reg     [                CSB_IDX_W-1:0] cmt_free_idx;
  reg                                     cmt_free_any;
  reg     [                    CNT_W-1:0] cnt_t0;
  reg     [                    CNT_W-1:0] cnt_t1;
  wire                                    cmt_hit_any;
  wire                                    cmt_hit_lock;
  wire                                    cmt_at_cap;
  wire                                    cmt_fire;
  wire                                    cmt_merge;
  wire                                    cmt_alloc;
  wire    [                CSB_IDX_W-1:0] cmt_idx;

  assign cmt_line = cmt_pa[PA_W-1:LW_OFF_W];
  assign cmt_off  = cmt_pa[LW_OFF_W-1:0];

  always @* begin
    case (cmt_size)
      LW_SIZE_B:   cmt_size_mask = 8'h01;
      LW_SIZE_H:   cmt_size_mask = 8'h03;
      LW_SIZE_W32: cmt_size_mask = 8'h0F;
      default:     cmt_size_mask = 8'hFF;
    endcase
  end

  assign cmt_line_mask = {{(LW_LINE_BYTES - 8) {1'b0}}, cmt_size_mask} << cmt_off;
  assign cmt_line_data = {{(LW_LINE_BITS - 64) {1'b0}}, cmt_data} << {cmt_off, 3'b000};

  always @* begin
    for (bit_i = 0; bit_i < LW_LINE_BYTES; bit_i = bit_i + 1) begin
      cmt_line_bits[8*bit_i+:8] = {8{cmt_line_mask[bit_i]}};
    end
  end

  // ENTRY SEARCH AND COUNTS
  always @* begin
    cmt_hit      = {CSB_ENTRIES{1'b0}};
    cmt_hit_idx  = {CSB_IDX_W{1'b0}};
    cmt_free_idx = {CSB_IDX_W{1'b0}};
    cmt_free_any = 1'b0;
    cnt_t0       = {CNT_W{1'b0}};
    cnt_t1       = {CNT_W{1'b0}};
    for (search_i = CSB_ENTRIES - 1; search_i >= 0; search_i = search_i - 1) begin
      cmt_hit[search_i] = ent_valid_q[search_i] && (ent_thread_q[search_i] == cmt_thread) &&
                   (ent_line_q[search_i*LINE_W+:LINE_W] == cmt_line);
      if (cmt_hit[search_i]) begin
        cmt_hit_idx = search_i[CSB_IDX_W-1:0];
      end
      if (!ent_valid_q[search_i]) begin
        cmt_free_idx = search_i[CSB_IDX_W-1:0];
        cmt_free_any = 1'b1;
      end
      if (ent_valid_q[search_i] && !ent_thread_q[search_i]) begin
        cnt_t0 = cnt_t0 + 1'b1;
      end
      if (ent_valid_q[search_i] && ent_thread_q[search_i]) begin
        cnt_t1 = cnt_t1 + 1'b1;
      end
    end
  end

  assign cmt_hit_any  = |cmt_hit;
  assign cmt_hit_lock = |(cmt_hit & ent_lock_q);
  assign cmt_at_cap   = {{(32 - CNT_W) {1'b0}}, (cmt_thread ? cnt_t1 : cnt_t0)} >= CSB_THREAD_MAX;
  assign cmt_ready    = rst_n && (cmt_hit_any ? !cmt_hit_lock : (cmt_free_any && !cmt_at_cap));
  assign cmt_fire     = cmt_valid && cmt_ready;
  assign cmt_merge    = cmt_fire && cmt_hit_any;
  assign cmt_alloc    = cmt_fire && !cmt_hit_any;
  assign cmt_idx      = cmt_hit_any ? cmt_hit_idx : cmt_free_idx;

  assign thread_busy  = {|(ent_valid_q & ent_thread_q), |(ent_valid_q & ~ent_thread_q)};
  assign occ          = {cnt_t1, cnt_t0};

  // NEWEST ENTRY PER THREAD
  // A thread's newest entry is held back until it has seen no store for a few cycles, so a store
  // stream to one line coalesces instead of waiting behind its own drain.
  reg [            1:0] open_valid_q;
  reg [2*CSB_IDX_W-1:0] open_idx_q;
  reg [   2*HOLD_W-1:0] open_age_q;
  reg [CSB_ENTRIES-1:0] open_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 2'b00;
      open_idx_q   <= {2 * CSB_IDX_W{1'b0}};
      open_age_q   <= {2 * HOLD_W{1'b0}};
    end else begin
      for (open_t = 0; open_t < 2; open_t = open_t + 1) begin
        if (cmt_fire && (cmt_thread == open_t[0])) begin
          open_valid_q[open_t]                    <= 1'b1;
          open_idx_q[open_t*CSB_IDX_W+:CSB_IDX_W] <= cmt_idx;
          open_age_q[open_t*HOLD_W+:HOLD_W]       <= {HOLD_W{1'b0}};
        end else begin
          if (dr_done && (dr_idx_q == open_idx_q[open_t*CSB_IDX_W+:CSB_IDX_W])) begin
            open_valid_q[open_t] <= 1'b0;
          end
          if (open_age_q[open_t*HOLD_W+:HOLD_W] != OPEN_HOLD) begin
            open_age_q[open_t*HOLD_W+:HOLD_W] <= open_age_q[open_t*HOLD_W+:HOLD_W] + 1'b1;
          end
        end
      end
    end
  end

  always @* begin
    open_hold = {CSB_ENTRIES{1'b0}};
    for (hold_t = 0; hold_t < 2; hold_t = hold_t + 1) begin
      if (open_valid_q[hold_t] && (open_age_q[hold_t*HOLD_W+:HOLD_W] != OPEN_HOLD)) begin
        open_hold[open_idx_q[hold_t*CSB_IDX_W+:CSB_IDX_W]] = 1'b1;
      end
    end
  end

  // DRAIN PICK
  reg  [CSB_ENTRIES-1:0] fill_ready;
  reg  [CSB_ENTRIES-1:0] drain_ready;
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
    fill_ready  = ent_valid_q & ent_miss_q & ent_filled_q & ~ent_lock_q;
    drain_ready = ent_valid_q & ~ent_miss_q & ~ent_lock_q & ~open_hold;
    fill_idx    = {CSB_IDX_W{1'b0}};
    fill_any    = 1'b0;
    for (fill_i = CSB_ENTRIES - 1; fill_i >= 0; fill_i = fill_i - 1) begin
      if (fill_ready[fill_i]) begin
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
        if (drain_ready[pick_pos[CSB_IDX_W-1:0]] &&
            (ent_thread_q[pick_pos[CSB_IDX_W-1:0]] == pick_t[0])) begin
          pick_found[pick_t]                    = 1'b1;
          pick_idx[pick_t*CSB_IDX_W+:CSB_IDX_W] = pick_pos[CSB_IDX_W-1:0];
        end
      end
    end
  end

  assign cand_thread    = (&pick_found) ? !dr_last_thread_q : pick_found[1];
  assign cand_found     = |pick_found;
  assign cand_idx       = pick_idx[cand_thread*CSB_IDX_W+:CSB_IDX_W];
  assign cand_line      = ent_line_q[cand_idx*LINE_W+:LINE_W];
  assign cand_probe_set = probe_pin_valid && (probe_pin_set == cand_line[SET_W-1:0]);

  // A store target waits while the atomics unit locks its way, and blocks other drains meanwhile.
  wire fill_locked = lock_valid && (lock_set == ent_line_q[fill_idx*LINE_W+:SET_W]) &&
                     (lock_way == ent_fill_way_q[fill_idx*3+:3]);

  assign dr_idle        = (dr_state_q == DR_IDLE);
  assign dr_take_fill   = dr_idle && fill_any && !fill_locked;
  assign dr_turn        = dr_idle && !fill_any && cand_found;
  assign dr_start       = dr_turn && !line_chk_busy && !cand_probe_set;

  assign line_chk_line  = dr_idle ? cand_line : dr_line_q;

  // LOOKUP
  wire rsp_writable;
  wire rsp_probe_pinned;
  wire rsp_locked;
  wire rsp_take;

  // The pin output depends on this cycle's take, and the atomics unit decides its lock from that
  // pin, so the take checks the lock of the previous cycle. A lock taken now was decided against
  // no pin, which includes no take in this cycle.
  reg             lock_prev_valid_q;
  reg [SET_W-1:0] lock_prev_set_q;
  reg [      2:0] lock_prev_way_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_prev_valid_q <= 1'b0;
    end else begin
      lock_prev_valid_q <= lock_valid;
    end
  end

  always @(posedge clk) begin
    lock_prev_set_q <= lock_set;
    lock_prev_way_q <= lock_way;
  end

  assign mnt_req = dr_start || (dr_state_q == DR_LOOKUP);
  assign mnt_set = dr_start ? cand_line[SET_W-1:0] : dr_line_q[SET_W-1:0];
  assign mnt_tag = dr_start ? cand_line[LINE_W-1:SET_W] : dr_line_q[LINE_W-1:SET_W];

  assign rsp_writable = mnt_rsp_hit && ((mnt_rsp_state == LW_ST_M) || (mnt_rsp_state == LW_ST_E));
  assign rsp_probe_pinned = probe_pin_valid && (probe_pin_set == dr_line_q[SET_W-1:0]) &&
                            (probe_pin_way == mnt_rsp_way);
  assign rsp_locked = lock_prev_valid_q && (lock_prev_set_q == dr_line_q[SET_W-1:0]) &&
                      (lock_prev_way_q == mnt_rsp_way);
  assign rsp_take = (dr_state_q == DR_RESULT) && mnt_rsp_valid && rsp_writable && !rsp_probe_pinned &&
                    !rsp_locked;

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

  assign dr_mask = ent_mask_q[dr_idx_q*LW_LINE_BYTES+:LW_LINE_BYTES];
  assign dr_data = ent_data_q[dr_idx_q*LW_LINE_BITS+:LW_LINE_BITS];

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

  // DRAIN ENGINE
  wire [CSB_IDX_W-1:0] dr_next_idx;
  wire [LINE_W-1:0]    dr_next_line;

  assign dr_next_idx  = dr_take_fill ? fill_idx : cand_idx;
  assign dr_next_line = ent_line_q[dr_next_idx*LINE_W+:LINE_W];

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
      dr_thread_q <= ent_thread_q[dr_next_idx];
    end
    if (dr_take_fill) begin
      dr_way_q <= ent_fill_way_q[fill_idx*3+:3];
    end else if ((dr_state_q == DR_RESULT) && mnt_rsp_valid) begin
      dr_way_q <= mnt_rsp_way;
    end
    for (rbuf_i = 0; rbuf_i < LW_BANKS; rbuf_i = rbuf_i + 1) begin
      if (dr_rd_wait_q[rbuf_i]) begin
        dr_rbuf_q[64*rbuf_i+:64] <= bg_rdata[64*rbuf_i+:64];
      end
    end
  end

  // ENTRY CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q  <= {CSB_ENTRIES{1'b0}};
      ent_lock_q   <= {CSB_ENTRIES{1'b0}};
      ent_miss_q   <= {CSB_ENTRIES{1'b0}};
      ent_filled_q <= {CSB_ENTRIES{1'b0}};
    end else begin
      if (cmt_alloc) begin
        ent_valid_q[cmt_idx]  <= 1'b1;
        ent_miss_q[cmt_idx]   <= 1'b0;
        ent_filled_q[cmt_idx] <= 1'b0;
      end

      if (dr_take_fill || dr_start) begin
        ent_lock_q[dr_next_idx] <= 1'b1;
      end

      if ((dr_state_q == DR_RESULT) && mnt_rsp_valid && !rsp_take) begin
        ent_lock_q[dr_idx_q] <= 1'b0;
      end

      if (dr_state_q == DR_MISS) begin
        ent_lock_q[dr_idx_q] <= 1'b0;
        ent_miss_q[dr_idx_q] <= sm_req_ready;
      end

      if (sm_fill_valid) begin
        ent_filled_q[sm_fill_idx] <= 1'b1;
      end

      if (dr_done) begin
        ent_valid_q[dr_idx_q]  <= 1'b0;
        ent_lock_q[dr_idx_q]   <= 1'b0;
        ent_miss_q[dr_idx_q]   <= 1'b0;
        ent_filled_q[dr_idx_q] <= 1'b0;
      end
    end
  end

  // ENTRY PAYLOAD
  always @(posedge clk) begin
    if (cmt_alloc) begin
      ent_thread_q[cmt_idx]                            <= cmt_thread;
      ent_line_q[cmt_idx*LINE_W+:LINE_W]               <= cmt_line;
      ent_mask_q[cmt_idx*LW_LINE_BYTES+:LW_LINE_BYTES] <= cmt_line_mask;
      ent_data_q[cmt_idx*LW_LINE_BITS+:LW_LINE_BITS]   <= cmt_line_data;
    end else if (cmt_merge) begin
      ent_mask_q[cmt_idx*LW_LINE_BYTES+:LW_LINE_BYTES] <=
          ent_mask_q[cmt_idx*LW_LINE_BYTES+:LW_LINE_BYTES] | cmt_line_mask;
      ent_data_q[cmt_idx*LW_LINE_BITS+:LW_LINE_BITS] <=
          (ent_data_q[cmt_idx*LW_LINE_BITS+:LW_LINE_BITS] & ~cmt_line_bits) |
          (cmt_line_data & cmt_line_bits);
    end
    if (sm_fill_valid) begin
      ent_fill_way_q[sm_fill_idx*3+:3] <= sm_fill_way;
    end
  end

  // FORWARDING
  reg [       LINE_W-1:0] fwd_line;
  reg [     LW_OFF_W-1:0] fwd_off;
  reg [              7:0] fwd_size_mask;
  reg [LW_LINE_BYTES-1:0] fwd_line_mask;
  reg [ LW_LINE_BITS-1:0] fwd_line_data;
  reg [              7:0] fwd_shift_mask;
  reg [             63:0] fwd_shift_data;
  reg [             15:0] fwd_mask_s2;
  reg [            127:0] fwd_data_s2;

  // A commit accepted in the same cycle is merged in, so a load never misses its own latest store.
  always @* begin
    fwd_mask_s2 = 16'h0000;
    fwd_data_s2 = 128'h0;
    for (fwd_p = 0; fwd_p < 2; fwd_p = fwd_p + 1) begin
      fwd_line      = fwd_pa_s2[fwd_p*PA_W+LW_OFF_W+:LINE_W];
      fwd_off       = fwd_pa_s2[fwd_p*PA_W+:LW_OFF_W];
      fwd_line_mask = {LW_LINE_BYTES{1'b0}};
      fwd_line_data = {LW_LINE_BITS{1'b0}};
      case (fwd_size_s2[2*fwd_p+:2])
        LW_SIZE_B:   fwd_size_mask = 8'h01;
        LW_SIZE_H:   fwd_size_mask = 8'h03;
        LW_SIZE_W32: fwd_size_mask = 8'h0F;
        default:     fwd_size_mask = 8'hFF;
      endcase
      for (fwd_i = 0; fwd_i < CSB_ENTRIES; fwd_i = fwd_i + 1) begin
        if (ent_valid_q[fwd_i] && (ent_thread_q[fwd_i] == fwd_thread_s2[fwd_p]) &&
            (ent_line_q[fwd_i*LINE_W+:LINE_W] == fwd_line)) begin
          fwd_line_mask = fwd_line_mask | ent_mask_q[fwd_i*LW_LINE_BYTES+:LW_LINE_BYTES];
          fwd_line_data = fwd_line_data | ent_data_q[fwd_i*LW_LINE_BITS+:LW_LINE_BITS];
        end
      end
      if (cmt_fire && (cmt_thread == fwd_thread_s2[fwd_p]) && (cmt_line == fwd_line)) begin
        fwd_line_mask = fwd_line_mask | cmt_line_mask;
        fwd_line_data = (fwd_line_data & ~cmt_line_bits) | (cmt_line_data & cmt_line_bits);
      end
      for (fwd_k = 0; fwd_k < 8; fwd_k = fwd_k + 1) begin
        fwd_pos = fwd_k + {{(32 - LW_OFF_W) {1'b0}}, fwd_off};
        if (fwd_pos < LW_LINE_BYTES) begin
          fwd_shift_mask[fwd_k]      = fwd_line_mask[fwd_pos[LW_OFF_W-1:0]];
          fwd_shift_data[8*fwd_k+:8] = fwd_line_data[8*fwd_pos[LW_OFF_W-1:0]+:8];
        end else begin
          fwd_shift_mask[fwd_k]      = 1'b0;
          fwd_shift_data[8*fwd_k+:8] = 8'h00;
        end
      end
      fwd_mask_s2[8*fwd_p+:8]   = fwd_valid_s2[fwd_p] ? (fwd_shift_mask & fwd_size_mask) : 8'h00;
      fwd_data_s2[64*fwd_p+:64] = fwd_shift_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_mask_s3 <= 16'h0000;
    end else begin
      fwd_mask_s3 <= fwd_mask_s2;
    end
  end

  always @(posedge clk) begin
    fwd_data_s3 <= fwd_data_s2;
  end

endmodule
