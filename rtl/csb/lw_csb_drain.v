// Pipelined drain of committed store buffer entries into the array.
module lw_csb_drain #(
    parameter CSB_ENTRIES = 16,
    parameter CSB_IDX_W   = $clog2(CSB_ENTRIES),
    parameter SET_W       = 6,
    parameter TAG_W       = 32,
    parameter LINE_W      = 38,
    parameter PINS        = 4
) (
    input wire clk,
    input wire rst_n,

    // ENTRIES
    input  wire [       CSB_ENTRIES-1:0] ent_thread,
    input  wire [       CSB_ENTRIES-1:0] ent_drain_ready,
    input  wire [       CSB_ENTRIES-1:0] ent_fill_ready,
    input  wire [       CSB_ENTRIES-1:0] ent_hold_ready,
    input  wire [     CSB_ENTRIES*3-1:0] ent_fill_way,
    input  wire [CSB_ENTRIES*LINE_W-1:0] ent_line,
    input  wire [    CSB_ENTRIES*64-1:0] ent_mask,
    input  wire [   CSB_ENTRIES*512-1:0] ent_data,
    input  wire                          merge_valid,
    input  wire [         CSB_IDX_W-1:0] merge_idx,
    input  wire [                  63:0] merge_mask,
    output wire [       CSB_ENTRIES-1:0] take_vec,
    output wire [       CSB_ENTRIES-1:0] close_vec,
    output wire [       CSB_ENTRIES-1:0] release_vec,
    output wire [       CSB_ENTRIES-1:0] park_vec,
    output wire [       CSB_ENTRIES-1:0] free_vec,

    // DROPS
    output wire                          cross_drop,
    output wire                          plain_drop,
    output wire                          drop_thread,
    output wire [         CSB_IDX_W-1:0] drop_idx,
    output wire                          result_lost,
    output wire [         CSB_IDX_W-1:0] result_idx,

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

    // BANK WRITES
    output wire             bg_wr_req,
    output wire             bg_wr_thread,
    output wire [      7:0] bg_wr_mask,
    output wire [SET_W-1:0] bg_wr_set,
    output wire [      2:0] bg_wr_way,
    output wire [    511:0] bg_wr_data,
    input  wire [      7:0] bg_wr_gnt,

    // BANK READS
    output wire             bg_rd_req,
    output wire             bg_rd_thread,
    output wire [      7:0] bg_rd_mask,
    output wire [SET_W-1:0] bg_rd_set,
    output wire [      2:0] bg_rd_way,
    input  wire [      7:0] bg_rd_gnt,
    input  wire [    511:0] bg_rd_data,

    // PINS, VICTIMS AND LOCKS
    output wire [     PINS-1:0] pin_valid,
    output wire [PINS*SET_W-1:0] pin_set,
    output wire [    PINS*3-1:0] pin_way,
    input  wire                 probe_pin_valid,
    input  wire [    SET_W-1:0] probe_pin_set,
    input  wire [          2:0] probe_pin_way,
    input  wire                 inv_valid,
    input  wire [    SET_W-1:0] inv_set,
    input  wire [          2:0] inv_way,
    input  wire                 lock_valid,
    input  wire [    SET_W-1:0] lock_set,
    input  wire [          2:0] lock_way,

    // ORDERING NOTIFICATION
    output reg               ntf_valid,
    output reg  [LINE_W-1:0] ntf_line,
    output wire [       1:0] ntf_thread_mask,

    // STORE MISSES
    output wire                 sm_req_valid,
    output wire                 sm_req_thread,
    output wire [CSB_IDX_W-1:0] sm_req_idx,
    output wire [   LINE_W-1:0] sm_req_line,
    output wire                 sm_req_upgrade,
    output wire [          2:0] sm_req_way,
    input  wire                 sm_req_ready,
    output reg                  sm_done_valid,
    output reg  [CSB_IDX_W-1:0] sm_done_idx,
    output wire [   LINE_W-1:0] line_chk_line,
    input  wire                 line_chk_busy
);

  // Only a few of the shared encodings are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  integer pick_t;
  integer pick_i;
  integer bank_i;
  integer byte_i;
  integer vec_i;

  // STAGE REGISTERS
  // D1 lookup
  reg                     d1_valid_q;
  reg     [CSB_IDX_W-1:0] d1_idx_q;
  reg                     d1_thread_q;
  reg     [   LINE_W-1:0] d1_line_q;
  reg                     d1_fill_q;
  reg     [          2:0] d1_way_q;

  // D2 result
  reg                     d2_valid_q;
  reg     [CSB_IDX_W-1:0] d2_idx_q;
  reg                     d2_thread_q;
  reg     [   LINE_W-1:0] d2_line_q;
  reg                     d2_fill_q;
  reg     [          2:0] d2_way_q;

  // D3 read
  reg                     d3_valid_q;
  reg     [CSB_IDX_W-1:0] d3_idx_q;
  reg                     d3_thread_q;
  reg     [   LINE_W-1:0] d3_line_q;
  reg                     d3_fill_q;
  reg     [          2:0] d3_way_q;
  reg                     d3_first_q;
  reg                     d3_excl_q;  // found in E, goes to M
  reg     [ LW_BANKS-1:0] d3_touch_q;
  reg     [ LW_BANKS-1:0] d3_pend_q;
  reg     [ LW_BANKS-1:0] d3_wait_q;
  reg     [LW_LINE_BITS-1:0] d3_rbuf_q;

  // D4 merge
  reg                     d4_valid_q;
  reg     [CSB_IDX_W-1:0] d4_idx_q;
  reg                     d4_thread_q;
  reg     [   LINE_W-1:0] d4_line_q;
  reg                     d4_fill_q;
  reg     [          2:0] d4_way_q;
  reg     [ LW_BANKS-1:0] d4_touch_q;
  reg     [ LW_BANKS-1:0] d4_wait_q;
  reg     [LW_LINE_BITS-1:0] d4_rbuf_q;

  // D5 write
  reg                     d5_valid_q;
  reg     [CSB_IDX_W-1:0] d5_idx_q;
  reg                     d5_thread_q;
  reg     [   LINE_W-1:0] d5_line_q;
  reg                     d5_fill_q;
  reg     [          2:0] d5_way_q;
  reg     [ LW_BANKS-1:0] d5_pend_q;
  reg     [LW_LINE_BITS-1:0] d5_data_q;

  // Miss stage
  reg                     ms_valid_q;
  reg     [CSB_IDX_W-1:0] ms_idx_q;
  reg                     ms_thread_q;
  reg     [   LINE_W-1:0] ms_line_q;
  reg                     ms_upgrade_q;
  reg     [          2:0] ms_way_q;

  reg                     ntf_thread_q;
  reg                     last_thread_q;
  reg     [CSB_IDX_W-1:0] ptr_q       [0:1];

  // D0 PICK
  reg     [CSB_ENTRIES-1:0] pick_ready;
  reg     [CSB_ENTRIES-1:0] pick_upper;
  reg     [          1:0] pick_found;
  reg     [CSB_IDX_W-1:0] pick_idx    [0:1];

  function [CSB_IDX_W-1:0] lowest_index;
    input [CSB_ENTRIES-1:0] ready;
    integer i;
    begin
      lowest_index = {CSB_IDX_W{1'b0}};
      for (i = CSB_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (ready[i]) lowest_index = i[CSB_IDX_W-1:0];
      end
    end
  endfunction

  // Filled store misses go first, because their MSHR waits for the write before its GrantAck.
  wire [CSB_IDX_W-1:0] fill_idx = lowest_index(ent_fill_ready);
  wire                 fill_any = |ent_fill_ready;

  // Then an entry that holds its line against the other thread
  wire [CSB_IDX_W-1:0] hold_idx = lowest_index(ent_hold_ready);
  wire                 hold_any = |ent_hold_ready;

  // Round robin per thread: the lowest ready entry at or above the pointer, else the lowest.
  always @* begin
    for (pick_t = 0; pick_t < 2; pick_t = pick_t + 1) begin
      for (pick_i = 0; pick_i < CSB_ENTRIES; pick_i = pick_i + 1) begin
        pick_ready[pick_i] = ent_drain_ready[pick_i] && (ent_thread[pick_i] == pick_t[0]);
        pick_upper[pick_i] = pick_ready[pick_i] && (pick_i[CSB_IDX_W-1:0] >= ptr_q[pick_t]);
      end
      pick_found[pick_t] = |pick_ready;
      pick_idx[pick_t]   = (|pick_upper) ? lowest_index(pick_upper) : lowest_index(pick_ready);
    end
  end

  wire                 cand_thread = (&pick_found) ? !last_thread_q : pick_found[1];
  wire                 cand_found = |pick_found;
  wire [CSB_IDX_W-1:0] cand_idx = cand_thread ? pick_idx[1] : pick_idx[0];
  wire [CSB_IDX_W-1:0] d0_idx = fill_any ? fill_idx : hold_any ? hold_idx : cand_idx;
  wire                 d0_found = fill_any || hold_any || cand_found;
  wire                 d1_accept;
  wire                 d0_take = d0_found && d1_accept;

  // D1 LOOKUP
  wire [4:0] d1_same;
  wire [4:0] d1_other;
  wire d1_hazard;
  wire d1_cross;
  wire d1_probe_set;
  wire d1_drop;
  wire d1_advance;

  // An entry of either thread on the same line already past D1 would let a read of one entry
  // pass the write of the other to the same word.
  assign d1_same = {ms_valid_q && (ms_line_q == d1_line_q), d5_valid_q && (d5_line_q == d1_line_q),
                    d4_valid_q && (d4_line_q == d1_line_q), d3_valid_q && (d3_line_q == d1_line_q),
                    d2_valid_q && (d2_line_q == d1_line_q)};
  assign d1_other = {ms_thread_q, d5_thread_q, d4_thread_q, d3_thread_q, d2_thread_q} ^ {5{d1_thread_q}};
  assign d1_hazard = |d1_same;
  assign d1_cross = |(d1_same & d1_other);
  assign d1_probe_set = probe_pin_valid && (probe_pin_set == d1_line_q[SET_W-1:0]);
  assign d1_drop = d1_valid_q && (d1_hazard || (!d1_fill_q && (line_chk_busy || d1_probe_set)));
  assign d1_advance = d1_valid_q && !d1_drop && (d1_fill_q || mnt_gnt);
  assign d1_accept = !d1_valid_q || d1_drop || d1_advance;

  assign mnt_req = d1_valid_q && !d1_fill_q && !d1_drop;
  assign mnt_set = d1_line_q[SET_W-1:0];
  assign mnt_tag = d1_line_q[LINE_W-1:SET_W];
  assign line_chk_line = d1_line_q;

  assign cross_drop  = d1_valid_q && d1_cross;
  assign plain_drop  = d1_drop && !d1_cross;
  assign drop_thread = d1_thread_q;
  assign drop_idx    = d1_idx_q;

  // D2 RESULT
  wire [      2:0] d2_way;
  wire [SET_W-1:0] d2_set = d2_line_q[SET_W-1:0];
  wire             d2_blocked;
  wire             d2_writable;
  wire             d2_shared;
  wire             d2_absent;
  wire             d3_accept;
  wire             d2_take;
  wire             d2_miss;
  wire             d2_drop;

  assign d2_way = d2_fill_q ? d2_way_q : mnt_rsp_way;
  assign d2_blocked = (probe_pin_valid && (probe_pin_set == d2_set) && (probe_pin_way == d2_way)) ||
                      (inv_valid && (inv_set == d2_set) && (inv_way == d2_way)) ||
                      (lock_valid && (lock_set == d2_set) && (lock_way == d2_way));
  assign d2_writable = d2_fill_q ||
                       (mnt_rsp_valid && mnt_rsp_hit && ((mnt_rsp_state == LW_ST_M) || (mnt_rsp_state == LW_ST_E)));
  assign d2_shared = !d2_fill_q && mnt_rsp_valid && mnt_rsp_hit && (mnt_rsp_state == LW_ST_S);
  assign d2_absent = !d2_fill_q && !(mnt_rsp_valid && mnt_rsp_hit);
  assign d2_take = d2_valid_q && d2_writable && !d2_blocked && d3_accept;
  assign d2_miss = d2_valid_q && (d2_absent || (d2_shared && !d2_blocked));
  assign d2_drop = d2_valid_q && !d2_take && !d2_miss;
  assign result_lost = d2_valid_q && (d2_miss || d2_blocked);
  assign result_idx = d2_idx_q;

  // D3 READ
  wire [LW_BANKS-1:0] d3_gnt;
  wire                d3_done;
  wire                d3_locked;
  wire                d4_accept;
  wire                d3_advance;
  reg  [LW_BANKS-1:0] d2_touch;
  reg  [LW_BANKS-1:0] d2_full;
  wire [LW_LINE_BYTES-1:0] d2_mask;

  // D2 closes the entry when it takes the way. A store that merges in that same cycle is still
  // written, so its bytes join the mask here.
  assign d2_mask = ent_mask[d2_idx_q*LW_LINE_BYTES+:LW_LINE_BYTES] |
                   ((merge_valid && (merge_idx == d2_idx_q)) ? merge_mask : {LW_LINE_BYTES{1'b0}});

  always @* begin
    for (bank_i = 0; bank_i < LW_BANKS; bank_i = bank_i + 1) begin
      d2_touch[bank_i] = |d2_mask[8*bank_i+:8];
      d2_full[bank_i]  = &d2_mask[8*bank_i+:8];
    end
  end

  assign d3_locked = lock_valid && (lock_set == d3_line_q[SET_W-1:0]) && (lock_way == d3_way_q);
  assign bg_rd_req = d3_valid_q && (|d3_pend_q) && !d3_locked;
  assign bg_rd_thread = d3_thread_q;
  assign bg_rd_mask = d3_pend_q;
  assign bg_rd_set = d3_line_q[SET_W-1:0];
  assign bg_rd_way = d3_way_q;
  assign d3_gnt = bg_rd_req ? (bg_rd_gnt & d3_pend_q) : {LW_BANKS{1'b0}};
  assign d3_done = ((d3_pend_q & ~d3_gnt) == {LW_BANKS{1'b0}});
  assign d3_advance = d3_valid_q && d3_done && d4_accept;
  assign d3_accept = !d3_valid_q || d3_advance;

  assign stw_valid = d3_valid_q && d3_first_q && d3_excl_q;
  assign stw_set = d3_line_q[SET_W-1:0];
  assign stw_way = d3_way_q;
  assign stw_state = LW_ST_M;

  // Words that arrive while the entry is still in D3
  reg [LW_LINE_BITS-1:0] d3_rword;

  always @* begin
    for (bank_i = 0; bank_i < LW_BANKS; bank_i = bank_i + 1) begin
      d3_rword[64*bank_i+:64] = d3_wait_q[bank_i] ? bg_rd_data[64*bank_i+:64] : d3_rbuf_q[64*bank_i+:64];
    end
  end

  // D4 MERGE
  wire                     d5_accept;
  wire                     d4_advance;
  wire [LW_LINE_BYTES-1:0] d4_mask = ent_mask[d4_idx_q*LW_LINE_BYTES+:LW_LINE_BYTES];
  wire [ LW_LINE_BITS-1:0] d4_data = ent_data[d4_idx_q*LW_LINE_BITS+:LW_LINE_BITS];
  reg  [ LW_LINE_BITS-1:0] d4_rword;
  reg  [ LW_LINE_BITS-1:0] d4_line_data;

  always @* begin
    for (bank_i = 0; bank_i < LW_BANKS; bank_i = bank_i + 1) begin
      d4_rword[64*bank_i+:64] = d4_wait_q[bank_i] ? bg_rd_data[64*bank_i+:64] : d4_rbuf_q[64*bank_i+:64];
    end
    for (byte_i = 0; byte_i < LW_LINE_BYTES; byte_i = byte_i + 1) begin
      d4_line_data[8*byte_i+:8] = d4_mask[byte_i] ? d4_data[8*byte_i+:8] : d4_rword[8*byte_i+:8];
    end
  end

  assign d4_advance = d4_valid_q && d5_accept;
  assign d4_accept = !d4_valid_q || d4_advance;

  // D5 WRITE
  wire [LW_BANKS-1:0] d5_gnt;
  wire                d5_locked;
  wire                d5_done;

  assign d5_locked = lock_valid && (lock_set == d5_line_q[SET_W-1:0]) && (lock_way == d5_way_q);
  assign bg_wr_req = d5_valid_q && !d5_locked;
  assign bg_wr_thread = d5_thread_q;
  assign bg_wr_mask = d5_pend_q;
  assign bg_wr_set = d5_line_q[SET_W-1:0];
  assign bg_wr_way = d5_way_q;
  assign bg_wr_data = d5_data_q;
  assign d5_gnt = bg_wr_req ? (bg_wr_gnt & d5_pend_q) : {LW_BANKS{1'b0}};
  assign d5_done = d5_valid_q && ((d5_pend_q & ~d5_gnt) == {LW_BANKS{1'b0}});
  assign d5_accept = !d5_valid_q || d5_done;

  // MISS STAGE
  assign sm_req_valid = ms_valid_q;
  assign sm_req_thread = ms_thread_q;
  assign sm_req_idx = ms_idx_q;
  assign sm_req_line = ms_line_q;
  assign sm_req_upgrade = ms_upgrade_q;
  assign sm_req_way = ms_way_q;

  // PINS
  assign pin_valid = {ms_valid_q && ms_upgrade_q, d5_valid_q, d4_valid_q, d3_valid_q};
  assign pin_set = {ms_line_q[SET_W-1:0], d5_line_q[SET_W-1:0], d4_line_q[SET_W-1:0], d3_line_q[SET_W-1:0]};
  assign pin_way = {ms_way_q, d5_way_q, d4_way_q, d3_way_q};

  // ENTRY EVENTS
  reg [CSB_ENTRIES-1:0] take_onehot;
  reg [CSB_ENTRIES-1:0] close_onehot;
  reg [CSB_ENTRIES-1:0] release_onehot;
  reg [CSB_ENTRIES-1:0] park_onehot;
  reg [CSB_ENTRIES-1:0] free_onehot;

  always @* begin
    for (vec_i = 0; vec_i < CSB_ENTRIES; vec_i = vec_i + 1) begin
      take_onehot[vec_i] = d0_take && (d0_idx == vec_i[CSB_IDX_W-1:0]);
      close_onehot[vec_i] = d2_take && (d2_idx_q == vec_i[CSB_IDX_W-1:0]);
      release_onehot[vec_i] = (d1_drop && (d1_idx_q == vec_i[CSB_IDX_W-1:0])) ||
                              (d2_drop && (d2_idx_q == vec_i[CSB_IDX_W-1:0])) ||
                              (ms_valid_q && !sm_req_ready && (ms_idx_q == vec_i[CSB_IDX_W-1:0]));
      park_onehot[vec_i] = ms_valid_q && sm_req_ready && (ms_idx_q == vec_i[CSB_IDX_W-1:0]);
      free_onehot[vec_i] = d5_done && (d5_idx_q == vec_i[CSB_IDX_W-1:0]);
    end
  end

  assign take_vec        = take_onehot;
  assign close_vec       = close_onehot;
  assign release_vec     = release_onehot;
  assign park_vec        = park_onehot;
  assign free_vec        = free_onehot;
  assign ntf_thread_mask = ntf_thread_q ? 2'b01 : 2'b10;

  // STAGE CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q    <= 1'b0;
      d2_valid_q    <= 1'b0;
      d3_valid_q    <= 1'b0;
      d3_first_q    <= 1'b0;
      d3_pend_q     <= {LW_BANKS{1'b0}};
      d3_wait_q     <= {LW_BANKS{1'b0}};
      d4_valid_q    <= 1'b0;
      d4_wait_q     <= {LW_BANKS{1'b0}};
      d5_valid_q    <= 1'b0;
      d5_pend_q     <= {LW_BANKS{1'b0}};
      ms_valid_q    <= 1'b0;
      ntf_valid     <= 1'b0;
      sm_done_valid <= 1'b0;
      last_thread_q <= 1'b1;
      ptr_q[0]      <= {CSB_IDX_W{1'b0}};
      ptr_q[1]      <= {CSB_IDX_W{1'b0}};
    end else begin
      // pick
      if (d0_take && !fill_any && !hold_any) begin
        last_thread_q       <= cand_thread;
        ptr_q[cand_thread]  <= cand_idx + 1'b1;
      end
      if (d1_accept) begin
        d1_valid_q <= d0_take;
      end

      // lookup
      d2_valid_q <= d1_advance;

      // result and read
      ms_valid_q <= d2_miss;
      if (d3_accept) begin
        d3_valid_q <= d2_take;
        d3_first_q <= d2_take;
        d3_pend_q  <= d2_touch & ~d2_full;
        d3_wait_q  <= {LW_BANKS{1'b0}};
      end else begin
        d3_first_q <= 1'b0;
        d3_pend_q  <= d3_pend_q & ~d3_gnt;
        d3_wait_q  <= d3_gnt;
      end

      // merge
      if (d4_accept) begin
        d4_valid_q <= d3_advance;
        d4_wait_q  <= d3_advance ? d3_gnt : {LW_BANKS{1'b0}};
      end else begin
        d4_wait_q <= {LW_BANKS{1'b0}};
      end

      // write
      if (d5_accept) begin
        d5_valid_q <= d4_advance;
        d5_pend_q  <= d4_advance ? d4_touch_q : {LW_BANKS{1'b0}};
      end else begin
        d5_pend_q <= d5_pend_q & ~d5_gnt;
      end

      // completion
      ntf_valid     <= d5_done;
      sm_done_valid <= d5_done && d5_fill_q;
    end
  end

  // STAGE PAYLOAD
  always @(posedge clk) begin
    if (d0_take && d1_accept) begin
      d1_idx_q    <= d0_idx;
      d1_thread_q <= ent_thread[d0_idx];
      d1_line_q   <= ent_line[d0_idx*LINE_W+:LINE_W];
      d1_fill_q   <= fill_any;
      d1_way_q    <= ent_fill_way[d0_idx*3+:3];
    end

    if (d1_advance) begin
      d2_idx_q    <= d1_idx_q;
      d2_thread_q <= d1_thread_q;
      d2_line_q   <= d1_line_q;
      d2_fill_q   <= d1_fill_q;
      d2_way_q    <= d1_way_q;
    end

    if (d2_miss) begin
      ms_idx_q     <= d2_idx_q;
      ms_thread_q  <= d2_thread_q;
      ms_line_q    <= d2_line_q;
      ms_upgrade_q <= d2_shared;
      ms_way_q     <= mnt_rsp_way;
    end

    if (d2_take) begin
      d3_idx_q    <= d2_idx_q;
      d3_thread_q <= d2_thread_q;
      d3_line_q   <= d2_line_q;
      d3_fill_q   <= d2_fill_q;
      d3_way_q    <= d2_way;
      d3_excl_q   <= !d2_fill_q && (mnt_rsp_state == LW_ST_E);
      d3_touch_q  <= d2_touch;
    end
    d3_rbuf_q <= d3_rword;

    if (d3_advance) begin
      d4_idx_q    <= d3_idx_q;
      d4_thread_q <= d3_thread_q;
      d4_line_q   <= d3_line_q;
      d4_fill_q   <= d3_fill_q;
      d4_way_q    <= d3_way_q;
      d4_touch_q  <= d3_touch_q;
      d4_rbuf_q   <= d3_rword;
    end else begin
      d4_rbuf_q <= d4_rword;
    end

    if (d4_advance) begin
      d5_idx_q    <= d4_idx_q;
      d5_thread_q <= d4_thread_q;
      d5_line_q   <= d4_line_q;
      d5_fill_q   <= d4_fill_q;
      d5_way_q    <= d4_way_q;
      d5_data_q   <= d4_line_data;
    end

    if (d5_done) begin
      ntf_line     <= d5_line_q;
      ntf_thread_q <= d5_thread_q;
      sm_done_idx  <= d5_idx_q;
    end
  end

endmodule
