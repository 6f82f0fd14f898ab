module tb_csb;

  localparam int CSB_ENTRIES = 16;
  localparam int CSB_THREAD_MAX = 12;
  localparam int CSB_SHARE = CSB_ENTRIES - CSB_THREAD_MAX;
  localparam int SHARE_WINDOW = 64;
  localparam int CSB_IDX_W = 4;
  localparam int PA_W = 44;
  localparam int SET_W = 6;
  localparam int TAG_W = PA_W - 6 - SET_W;
  localparam int LINE_W = PA_W - 6;

  // Lines of the test live in sets 0 to 7 and ways 0 to 3, one home way per line.
  localparam int POOL_SETS = 8;
  localparam int POOL_WAYS = 4;
  localparam int LINES = POOL_SETS * POOL_WAYS;
  localparam int SM_SLOTS = 4;
  localparam int WATCHDOG = 400000;
  localparam int PINS = 4;

  localparam logic [1:0] ST_I = 2'd0;
  localparam logic [1:0] ST_S = 2'd1;
  localparam logic [1:0] ST_E = 2'd2;
  localparam logic [1:0] ST_M = 2'd3;

  logic clk = 1'b0;
  logic rst_n_in = 1'b1;
  logic rst_n;

  // A falling edge at time 1 resets the synchronizer from any initial state.
  initial #1 rst_n_in = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic                       cmt_valid;
  logic                       cmt_thread;
  logic [           PA_W-1:0] cmt_pa;
  logic [                1:0] cmt_size;
  logic [               63:0] cmt_data;
  logic                       cmt_ready;
  logic [                1:0] thread_busy;
  logic [                1:0] fwd_valid_s2;
  logic [                1:0] fwd_thread_s2;
  logic [         2*PA_W-1:0] fwd_pa_s2;
  logic [                3:0] fwd_size_s2;
  logic [               15:0] fwd_mask_s3;
  logic [              127:0] fwd_data_s3;
  logic                       mnt_req;
  logic [          SET_W-1:0] mnt_set;
  logic [          TAG_W-1:0] mnt_tag;
  logic                       mnt_gnt;
  logic                       mnt_rsp_valid;
  logic                       mnt_rsp_hit;
  logic [                2:0] mnt_rsp_way;
  logic [                1:0] mnt_rsp_state;
  logic                       stw_valid;
  logic [          SET_W-1:0] stw_set;
  logic [                2:0] stw_way;
  logic [                1:0] stw_state;
  logic                       bg_wr_req;
  logic                       bg_wr_thread;
  logic [                7:0] bg_wr_mask;
  logic [          SET_W-1:0] bg_wr_set;
  logic [                2:0] bg_wr_way;
  logic [              511:0] bg_wr_data;
  logic [                7:0] bg_wr_gnt;
  logic                       bg_rd_req;
  logic                       bg_rd_thread;
  logic [                7:0] bg_rd_mask;
  logic [          SET_W-1:0] bg_rd_set;
  logic [                2:0] bg_rd_way;
  logic [                7:0] bg_rd_gnt;
  logic [              511:0] bg_rd_data;
  logic [           PINS-1:0] pin_valid;
  logic [     PINS*SET_W-1:0] pin_set;
  logic [         PINS*3-1:0] pin_way;
  logic                       inv_valid;
  logic [          SET_W-1:0] inv_set;
  logic [                2:0] inv_way;
  logic                       lock_valid;
  logic [          SET_W-1:0] lock_set;
  logic [                2:0] lock_way;
  logic                       probe_pin_valid;
  logic [          SET_W-1:0] probe_pin_set;
  logic [                2:0] probe_pin_way;
  logic                       ntf_valid;
  logic [         LINE_W-1:0] ntf_line;
  logic [                1:0] ntf_thread_mask;
  logic                       sm_req_valid;
  logic                       sm_req_thread;
  logic [      CSB_IDX_W-1:0] sm_req_idx;
  logic [         LINE_W-1:0] sm_req_line;
  logic                       sm_req_upgrade;
  logic [                2:0] sm_req_way;
  logic                       sm_req_ready;
  logic                       sm_fill_valid;
  logic [      CSB_IDX_W-1:0] sm_fill_idx;
  logic [                2:0] sm_fill_way;
  logic                       sm_done_valid;
  logic [      CSB_IDX_W-1:0] sm_done_idx;
  logic [         LINE_W-1:0] line_chk_line;
  logic                       line_chk_busy;
  logic [2*(CSB_IDX_W+1)-1:0] occ;

  lw_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n)
  );

  lw_csb #(
      .CSB_ENTRIES   (CSB_ENTRIES),
      .CSB_THREAD_MAX(CSB_THREAD_MAX),
      .CSB_IDX_W     (CSB_IDX_W),
      .PA_W          (PA_W),
      .SET_W         (SET_W),
      .TAG_W         (TAG_W),
      .LINE_W        (LINE_W),
      .PINS          (PINS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmt_valid      (cmt_valid),
      .cmt_thread     (cmt_thread),
      .cmt_pa         (cmt_pa),
      .cmt_size       (cmt_size),
      .cmt_data       (cmt_data),
      .cmt_ready      (cmt_ready),
      .thread_busy    (thread_busy),
      .fwd_valid_s2   (fwd_valid_s2),
      .fwd_thread_s2  (fwd_thread_s2),
      .fwd_pa_s2      (fwd_pa_s2),
      .fwd_size_s2    (fwd_size_s2),
      .fwd_mask_s3    (fwd_mask_s3),
      .fwd_data_s3    (fwd_data_s3),
      .mnt_req        (mnt_req),
      .mnt_set        (mnt_set),
      .mnt_tag        (mnt_tag),
      .mnt_gnt        (mnt_gnt),
      .mnt_rsp_valid  (mnt_rsp_valid),
      .mnt_rsp_hit    (mnt_rsp_hit),
      .mnt_rsp_way    (mnt_rsp_way),
      .mnt_rsp_state  (mnt_rsp_state),
      .stw_valid      (stw_valid),
      .stw_set        (stw_set),
      .stw_way        (stw_way),
      .stw_state      (stw_state),
      .bg_wr_req      (bg_wr_req),
      .bg_wr_thread   (bg_wr_thread),
      .bg_wr_mask     (bg_wr_mask),
      .bg_wr_set      (bg_wr_set),
      .bg_wr_way      (bg_wr_way),
      .bg_wr_data     (bg_wr_data),
      .bg_wr_gnt      (bg_wr_gnt),
      .bg_rd_req      (bg_rd_req),
      .bg_rd_thread   (bg_rd_thread),
      .bg_rd_mask     (bg_rd_mask),
      .bg_rd_set      (bg_rd_set),
      .bg_rd_way      (bg_rd_way),
      .bg_rd_gnt      (bg_rd_gnt),
      .bg_rd_data     (bg_rd_data),
      .pin_valid      (pin_valid),
      .pin_set        (pin_set),
      .pin_way        (pin_way),
      .probe_pin_valid(probe_pin_valid),
      .probe_pin_set  (probe_pin_set),
      .probe_pin_way  (probe_pin_way),
      .inv_valid      (inv_valid),
      .inv_set        (inv_set),
      .inv_way        (inv_way),
      .lock_valid     (lock_valid),
      .lock_set       (lock_set),
      .lock_way       (lock_way),
      .ntf_valid      (ntf_valid),
      .ntf_line       (ntf_line),
      .ntf_thread_mask(ntf_thread_mask),
      .sm_req_valid   (sm_req_valid),
      .sm_req_thread  (sm_req_thread),
      .sm_req_idx     (sm_req_idx),
      .sm_req_line    (sm_req_line),
      .sm_req_upgrade (sm_req_upgrade),
      .sm_req_way     (sm_req_way),
      .sm_req_ready   (sm_req_ready),
      .sm_fill_valid  (sm_fill_valid),
      .sm_fill_idx    (sm_fill_idx),
      .sm_fill_way    (sm_fill_way),
      .sm_done_valid  (sm_done_valid),
      .sm_done_idx    (sm_done_idx),
      .line_chk_line  (line_chk_line),
      .line_chk_busy  (line_chk_busy),
      .occ            (occ)
  );

  // KNOBS
  bit hold_drain;  // line_chk_busy forced high, so no drain starts
  bit hold_banks;  // no bank grants
  bit random_env;  // probes, evictions, load misses, random grants
  int mnt_busy_pct;
  int gnt_pct;
  int sm_ready_pct;
  bit strict_sm;  // state cannot change between lookup and store miss
  int bank_lag;  // cycles a drain bank request waits before its grant
  bit storm_on;  // storm_thread stores to storm_line every storm_gap cycles
  int storm_thread;
  int storm_line;
  int storm_gap;
  bit storm_wide;  // 8-byte stores walking the line, else single bytes

  // LINE POOL
  function automatic logic [LINE_W-1:0] line_addr(int i);
    logic [TAG_W-1:0] tag;
    logic [SET_W-1:0] set;
    tag = TAG_W'(1 + i / POOL_SETS);
    set = SET_W'(i % POOL_SETS);
    return {tag, set};
  endfunction

  function automatic int line_index(logic [LINE_W-1:0] line);
    for (int i = 0; i < LINES; i++) if (line_addr(i) == line) return i;
    return -1;
  endfunction

  function automatic int slot_index(logic [SET_W-1:0] set, logic [2:0] way);
    if (int'(set) >= POOL_SETS || int'(way) >= POOL_WAYS) return -1;
    return int'(way) * POOL_SETS + int'(set);
  endfunction

  function automatic logic [2:0] home_way(int i);
    return 3'(i / POOL_SETS);
  endfunction

  // ARRAY STAND-IN
  logic [1:0] arr_state[LINES];
  logic [511:0] arr_data[LINES];

  // REFERENCE
  // Committed stores not yet written, per thread and line in commit order, and memory in write
  // order. The buffer may split a line's stores into several writes, so a notification retires the
  // shortest prefix of the line's stores that explains the line as written.
  typedef struct {
    logic [63:0]  mask;
    logic [511:0] data;
  } ref_store_t;

  ref_store_t ref_q[2][LINES][$];
  logic [511:0] ref_mem[LINES];

  function automatic int ref_count(int t);
    int n = 0;
    for (int i = 0; i < LINES; i++) if (ref_q[t][i].size() != 0) n++;
    return n;
  endfunction

  function automatic void ref_view(int t, int i, output logic [63:0] mask, output logic [511:0] data);
    mask = '0;
    data = '0;
    foreach (ref_q[t][i][k]) begin
      data = (data & ~expand(ref_q[t][i][k].mask)) | (ref_q[t][i][k].data & expand(ref_q[t][i][k].mask));
      mask = mask | ref_q[t][i][k].mask;
    end
  endfunction

  function automatic bit ref_retire(int t, int i, logic [511:0] line);
    logic [511:0] img;
    img = ref_mem[i];
    foreach (ref_q[t][i][k]) begin
      img = (img & ~expand(ref_q[t][i][k].mask)) | (ref_q[t][i][k].data & expand(ref_q[t][i][k].mask));
      if (img === line) begin
        for (int n = 0; n <= k; n++) void'(ref_q[t][i].pop_front());
        ref_mem[i] = img;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int occ_of(int t);
    return t ? int'(occ[2*CSB_IDX_W+1:CSB_IDX_W+1]) : int'(occ[CSB_IDX_W:0]);
  endfunction

  // Entries in use are not visible at the ports, so they are read from the design.
  function automatic int entries_of(int t);
    return $countones(dut.ent_valid_q & (t ? dut.ent_thread_q : ~dut.ent_thread_q));
  endfunction

  function automatic logic [511:0] expand(logic [63:0] mask);
    logic [511:0] r;
    for (int b = 0; b < 64; b++) r[8*b+:8] = {8{mask[b]}};
    return r;
  endfunction

  // STORE-MISS STAND-IN
  typedef struct {
    bit                   valid;
    bit                   filled;
    bit                   load;    // load miss holding the line, no CSB entry
    int                   line;
    logic [CSB_IDX_W-1:0] idx;
    int                   timer;
  } sm_slot_t;

  sm_slot_t sm_slot[SM_SLOTS];

  function automatic bit line_held(int i);
    for (int s = 0; s < SM_SLOTS; s++) if (sm_slot[s].valid && sm_slot[s].line == i) return 1;
    return 0;
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < SM_SLOTS; s++) if (!sm_slot[s].valid) return s;
    return -1;
  endfunction

  // PROBE, VICTIM AND ATOMIC STAND-INS
  // Each decides from the pins of its own cycle, as the probe engine, victim choice and the
  // atomics unit do, and takes effect at the clock edge.
  bit          probe_active;
  int          probe_line;
  int          probe_timer;
  bit          probe_try;
  int          probe_try_line;
  bit          evict_try;
  int          evict_line;
  bit          lock_active;
  bit          lock_try;
  int          lock_line;
  int          lock_timer;

  function automatic bit pinned_now(int i);
    for (int p = 0; p < PINS; p++)
      if (pin_valid[p] && pin_set[p*SET_W+:SET_W] == SET_W'(i % POOL_SETS) && pin_way[p*3+:3] == home_way(i))
        return 1;
    return 0;
  endfunction

  wire probe_start = probe_try && !pinned_now(probe_try_line);
  wire lock_start = lock_try && !pinned_now(lock_line);

  assign inv_valid = evict_try && !pinned_now(evict_line);
  assign inv_set = SET_W'(evict_line % POOL_SETS);
  assign inv_way = home_way(evict_line);
  assign lock_valid = lock_active || lock_start;
  assign lock_set = SET_W'(lock_line % POOL_SETS);
  assign lock_way = home_way(lock_line);

  // ENVIRONMENT COMBINATIONAL ANSWERS
  logic [31:0] env_rand;
  int          req_line;
  int          wr_age;
  int          rd_age;

  logic [ 7:0] wr_offer;
  logic [ 7:0] rd_offer;
  logic [ 7:0] macro_clash;
  bit          sm_line_free;

  // The macros are one-port, so a read and a write of the same bank and half of the ways
  // cannot both be granted. The write gets the macro when env_rand[30] is set.
  always @* begin
    for (int b = 0; b < 8; b++)
      macro_clash[b] = bg_wr_req && bg_rd_req && bg_wr_mask[b] && bg_rd_mask[b] && (bg_wr_way[2] == bg_rd_way[2]);
  end

  assign mnt_gnt = mnt_req && ((env_rand[6:0] % 7'd100) >= 7'(mnt_busy_pct));
  assign wr_offer = random_env ? (((env_rand[22:16] % 7'd100) >= 7'(gnt_pct)) ? env_rand[15:8] : 8'h00) : 8'hFF;
  assign rd_offer = random_env ? (((env_rand[22:16] % 7'd100) >= 7'(gnt_pct)) ? env_rand[14:7] : 8'h00) : 8'hFF;
  assign bg_wr_gnt = (bg_wr_req && !hold_banks && wr_age >= bank_lag) ?
      (bg_wr_mask & wr_offer & ~(macro_clash & {8{!env_rand[30]}})) : 8'h00;
  assign bg_rd_gnt = (bg_rd_req && !hold_banks && rd_age >= bank_lag) ?
      (bg_rd_mask & rd_offer & ~(macro_clash & {8{env_rand[30]}})) : 8'h00;
  assign line_chk_busy = hold_drain || line_held(line_index(line_chk_line));
  assign req_line = line_index(sm_req_line);
  assign sm_line_free = (req_line >= 0) && !line_held(req_line) && (free_slot() >= 0);
  assign sm_req_ready    = sm_req_valid && sm_line_free && ((env_rand[29:23] % 7'd100) < 7'(sm_ready_pct));
  assign probe_pin_valid = probe_active || probe_start;
  assign probe_pin_set = SET_W'((probe_active ? probe_line : probe_try_line) % POOL_SETS);
  assign probe_pin_way = home_way(probe_active ? probe_line : probe_try_line);

  // STIMULUS STATE
  bit              offer_valid      [2];
  logic [PA_W-1:0] offer_pa         [2];
  logic [     1:0] offer_size       [2];
  logic [    63:0] offer_data       [2];
  int              offer_wait;
  int              work_lines       [2] [4];
  bit              gen_enable       [2];
  int              gen_pct;
  int              fwd_pct;
  bit              cmt_random;

  logic [    15:0] exp_mask_s3;
  logic [   127:0] exp_data_s3;
  bit              exp_valid_s3;

  int              cycle;
  int              n_commits;
  int              n_drains;
  int              n_fills;
  int              n_upgrades;
  int              n_getm;
  int              n_fwd_bytes;
  int              n_commit_waits;
  int              ntf_log          [$];
  int              n_aborts;
  int              n_refusals;
  int              n_rmw_reads;
  int              n_fwd_same_cycle;
  int              n_read_beside_write;
  int              n_victim_drops;
  int              n_second_entries;
  int              n_locks;
  int              n_merge_at_close;
  int              n_cross_drops;
  int              cmt_cycle        [2];
  int              share_refused    [2];  // last refusal below the share
  int              storm_wait;
  int              storm_word;

  task automatic fail(string msg);
    $display(
        "tb_csb: D1 %0d D5 %0d, valid %h lock %h miss %h filled %h, offers %0d %0d, cmt_valid %0d",
        dut.u_drain.d1_valid_q, dut.u_drain.d5_valid_q, dut.ent_valid_q, dut.ent_lock_q, dut.ent_miss_q,
        dut.ent_filled_q, offer_valid[0], offer_valid[1], cmt_valid);
    for (int s = 0; s < SM_SLOTS; s++)
      $display(
          "tb_csb: slot %0d valid %0d filled %0d load %0d line %0d idx %0d timer %0d",
          s,
          sm_slot[s].valid,
          sm_slot[s].filled,
          sm_slot[s].load,
          sm_slot[s].line,
          sm_slot[s].idx,
          sm_slot[s].timer
      );
    $fatal(1, "tb_csb: cycle %0d: %s", cycle, msg);
  endtask

  function automatic void new_offer(int t);
    int i;
    int sz;
    int off;
    if ($urandom_range(99) < 70) i = work_lines[t][$urandom_range(3)];
    else begin
      i = $urandom_range(LINES - 1);
      work_lines[t][$urandom_range(3)] = i;
    end
    sz  = $urandom_range(3);
    off = $urandom_range(63) & ~((1 << sz) - 1);
    offer_valid[t] = 1'b1;
    offer_pa[t]    = {line_addr(i), 6'(off)};
    offer_size[t]  = 2'(sz);
    offer_data[t]  = {$urandom, $urandom};
    // Every byte of a random store changes the line as the thread sees it, so the reference can
    // tell which of a line's stores a write contains.
    begin
      logic [ 63:0] m;
      logic [511:0] d;
      logic [511:0] seen;
      ref_view(t, i, m, d);
      seen = (ref_mem[i] & ~expand(m)) | (d & expand(m));
      for (int k = 0; k < (1 << sz); k++) begin
        while (offer_data[t][8*k+:8] == seen[8*(off+k)+:8]) offer_data[t][8*k+:8] = 8'($urandom);
      end
    end
  endfunction

  // A store of the hot line section. Its bytes differ from the line as its own thread sees it,
  // and from every byte that the other thread has pending or offered there, so the reference
  // cannot retire a store early when the other thread's write lands first.
  function automatic bit pending_byte(int t, int i, int b, logic [7:0] v);
    int o;
    foreach (ref_q[t][i][k]) if (ref_q[t][i][k].mask[b] && ref_q[t][i][k].data[8*b+:8] == v) return 1;
    o = b - int'(offer_pa[t][5:0]);
    return offer_valid[t] && offer_pa[t][PA_W-1:6] == line_addr(i) && o >= 0 && o < (1 << offer_size[t]) &&
        offer_data[t][8*o+:8] == v;
  endfunction

  function automatic void hot_offer(int t, int i, int off, int sz);
    logic [ 63:0] m;
    logic [511:0] d;
    logic [511:0] seen;
    logic [ 63:0] data;
    ref_view(t, i, m, d);
    seen = (ref_mem[i] & ~expand(m)) | (d & expand(m));
    data = {$urandom, $urandom};
    for (int k = 0; k < (1 << sz); k++) begin
      while (data[8*k+:8] == seen[8*(off+k)+:8] || pending_byte(1 - t, i, off + k, data[8*k+:8]))
        data[8*k+:8] = 8'($urandom);
    end
    set_offer(t, i, off, sz, data);
  endfunction

  function automatic void set_offer(int t, int i, int off, int sz, logic [63:0] data);
    offer_valid[t] = 1'b1;
    offer_pa[t]    = {line_addr(i), 6'(off)};
    offer_size[t]  = 2'(sz);
    offer_data[t]  = data;
  endfunction

  // Expected forwarding result from the reference, including a commit of this same cycle.
  function automatic void fwd_expect(int p, output logic [7:0] mask, output logic [63:0] data);
    int           t;
    int           i;
    int           off;
    int           nbytes;
    logic [ 63:0] m;
    logic [511:0] d;
    t      = int'(fwd_thread_s2[p]);
    i      = line_index(fwd_pa_s2[p*PA_W+6+:LINE_W]);
    off    = int'(fwd_pa_s2[p*PA_W+:6]);
    nbytes = 1 << fwd_size_s2[2*p+:2];
    mask   = '0;
    data   = '0;
    if (!fwd_valid_s2[p] || i < 0) return;
    ref_view(t, i, m, d);
    if (cmt_valid && cmt_ready && int'(cmt_thread) == t && cmt_pa[PA_W-1:6] == fwd_pa_s2[p*PA_W+6+:LINE_W]) begin
      logic [ 63:0] cm;
      logic [511:0] cd;
      cm = ({56'h0, 8'((1 << (1 << cmt_size)) - 1)}) << cmt_pa[5:0];
      cd = {448'h0, cmt_data} << (8 * cmt_pa[5:0]);
      d  = (d & ~expand(cm)) | (cd & expand(cm));
      m  = m | cm;
    end
    for (int k = 0; k < 8; k++) begin
      if (k < nbytes && off + k < 64 && m[off+k]) begin
        mask[k]      = 1'b1;
        data[8*k+:8] = d[8*(off+k)+:8];
      end
    end
  endfunction

  // MAIN CLOCKED MODEL
  logic [511:0] rdata_next;

  always @(posedge clk) begin
    logic [ 7:0] em;
    logic [63:0] ed;
    int          t;
    int          i;
    int          s;
    bit          fill_sent;
    bit          p_active;
    int          p_line;
    bit          p_try;
    int          p_try_line;
    bit          e_try;
    int          e_line;
    bit          l_active;
    bit          l_try;
    int          l_line;
    bit          new_line     [2];

    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
    new_line = '{0, 0};

    if (!rst_n) begin
      mnt_rsp_valid <= 1'b0;
      sm_fill_valid <= 1'b0;
      exp_valid_s3  <= 1'b0;
      share_refused = '{-SHARE_WINDOW - 1, -SHARE_WINDOW - 1};
      if (cmt_ready) fail("cmt_ready high in reset");
    end else begin

      // forwarding result of the previous cycle
      if (exp_valid_s3) begin
        for (int p = 0; p < 2; p++) begin
          if (fwd_mask_s3[8*p+:8] !== exp_mask_s3[8*p+:8])
            fail(
                $sformatf(
                "pipe %0d forward mask %h, expected %h", p, fwd_mask_s3[8*p+:8], exp_mask_s3[8*p+:8]
                ));
          for (int k = 0; k < 8; k++) begin
            if (exp_mask_s3[8*p+k] && fwd_data_s3[64*p+8*k+:8] !== exp_data_s3[64*p+8*k+:8])
              fail($sformatf(
                   "pipe %0d forward byte %0d %h, expected %h",
                   p,
                   k,
                   fwd_data_s3[64*p+8*k+:8],
                   exp_data_s3[64*p+8*k+:8]
                   ));
            if (exp_mask_s3[8*p+k]) n_fwd_bytes++;
          end
        end
      end
      // free and notification
      // An entry frees at its last write and is notified in the next cycle, when a load no longer
      // finds it, so the notification is applied before this cycle's forwarding is predicted.
      if (ntf_valid) begin
        if (ntf_thread_mask != 2'b01 && ntf_thread_mask != 2'b10)
          fail("notification mask not one thread");
        t = ntf_thread_mask[0] ? 1 : 0;
        i = line_index(ntf_line);
        if (i < 0 || ref_q[t][i].size() == 0)
          fail("notification for a line the thread has not stored to");
        if (!ref_retire(t, i, arr_data[i]))
          fail($sformatf("line %0d after thread %0d drain matches no prefix of its stores", i, t));
        if (arr_state[i] != ST_M) fail("drained line not in M");
        ntf_log.push_back(t);
        n_drains++;
      end

      for (int p = 0; p < 2; p++) begin
        fwd_expect(p, em, ed);
        exp_mask_s3[8*p+:8]   <= em;
        exp_data_s3[64*p+:64] <= ed;
      end
      exp_valid_s3 <= 1'b1;

      // scenario counts, read from the design only to show what was exercised
      if (dut.u_drain.d2_drop && dut.u_drain.d2_writable) n_aborts++;
      if (sm_req_valid && !sm_req_ready) n_refusals++;
      if (bg_rd_req && bg_rd_gnt != 0) n_rmw_reads++;
      if (bg_rd_gnt != 0 && bg_wr_gnt != 0) n_read_beside_write++;
      if (inv_valid && dut.u_drain.d2_valid_q && !dut.u_drain.d2_fill_q && mnt_rsp_hit &&
          inv_way == mnt_rsp_way && inv_set == dut.u_drain.d2_line_q[SET_W-1:0])
        n_victim_drops++;
      if (cmt_valid && cmt_ready && dut.cmt_after && !dut.cmt_hit_any) n_second_entries++;
      if (cmt_valid && cmt_ready && dut.cmt_hit_any && dut.close_vec[dut.cmt_idx]) n_merge_at_close++;
      if (dut.cross_drop) n_cross_drops++;
      for (int p = 0; p < 2; p++)
      if (fwd_valid_s2[p] && cmt_valid && cmt_ready && fwd_thread_s2[p] == cmt_thread &&
            fwd_pa_s2[p*PA_W+6+:LINE_W] == cmt_pa[PA_W-1:6])
        n_fwd_same_cycle++;

      // commit acceptance rules
      // A commit is refused only when it needs a new entry and none is free, when it needs a new
      // line beyond the thread's cap, or when the thread holds CSB_THREAD_MAX entries or more and
      // the other thread was refused an entry below its share in the last SHARE_WINDOW cycles.
      if (cmt_valid) begin
        automatic bit free_entry;
        automatic bit share_kept;
        t = int'(cmt_thread);
        i = line_index(cmt_pa[PA_W-1:6]);
        free_entry = entries_of(0) + entries_of(1) < CSB_ENTRIES;
        share_kept = entries_of(t) >= CSB_THREAD_MAX && cycle - share_refused[1-t] <= SHARE_WINDOW;
        if (!cmt_ready && free_entry && !share_kept && (occ_of(t) < CSB_THREAD_MAX || ref_q[t][i].size() != 0))
          fail("commit refused with a free entry");
        if (cmt_ready && ref_q[t][i].size() == 0 && occ_of(t) >= CSB_THREAD_MAX)
          fail("commit accepted past the thread cap");
        if (cmt_ready && ref_q[t][i].size() == 0 && !free_entry)
          fail("commit accepted with every entry in use");
        if (!cmt_ready && entries_of(t) < CSB_SHARE) share_refused[t] = cycle;
        if (!cmt_ready) n_commit_waits++;
      end

      // array writes of this cycle
      if (stw_valid) begin
        s = slot_index(stw_set, stw_way);
        if (s < 0) fail("state write outside the pool");
        if (arr_state[s] != ST_E) fail("state write on a line that is not in E");
        if (stw_state != ST_M) fail("state write other than M");
        arr_state[s] = stw_state;
      end
      rdata_next = {16{$urandom}};
      if (bg_rd_req) begin
        s = slot_index(bg_rd_set, bg_rd_way);
        if (s < 0) fail("bank read outside the pool");
        if (lock_valid && s == lock_line) fail("bank read of a locked line");
        for (int b = 0; b < 8; b++) if (bg_rd_gnt[b]) rdata_next[64*b+:64] = arr_data[s][64*b+:64];
      end
      if (bg_wr_req) begin
        s = slot_index(bg_wr_set, bg_wr_way);
        if (s < 0) fail("bank write outside the pool");
        if (lock_valid && s == lock_line) fail("bank write to a locked line");
        for (int b = 0; b < 8; b++) begin
          if (bg_wr_gnt[b]) begin
            if (arr_state[s] != ST_M) fail("bank write to a line not in M");
            arr_data[s][64*b+:64] = bg_wr_data[64*b+:64];
          end
        end
      end
      bg_rd_data <= rdata_next;

      // commit into the reference
      if (cmt_valid && cmt_ready) begin
        logic [63:0] cm;
        t = int'(cmt_thread);
        i = line_index(cmt_pa[PA_W-1:6]);
        cm = ({56'h0, 8'((1 << (1 << cmt_size)) - 1)}) << cmt_pa[5:0];
        if (ref_q[t][i].size() == 0) new_line[t] = 1;
        ref_q[t][i].push_back('{mask: cm, data: ({448'h0, cmt_data} << (8 * cmt_pa[5:0])) & expand(cm)});
        n_commits++;
      end

      // occupancy against the reference: one line each, and one or two entries, per line with stores
      // A freed entry is notified in the next cycle, so this check follows the notification, and
      // it leaves out a line that this cycle's commit opened.
      for (int tt = 0; tt < 2; tt++) begin
        automatic int lines = ref_count(tt) - int'(new_line[tt]);
        if (occ_of(tt) != lines || occ_of(tt) > CSB_THREAD_MAX)
          fail($sformatf("thread %0d occupancy %0d for %0d lines with stores", tt, occ_of(tt), lines));
        if (entries_of(tt) < lines || entries_of(tt) > 2 * lines)
          fail($sformatf("thread %0d holds %0d entries for %0d lines with stores", tt, entries_of(tt), lines));
        if (thread_busy[tt] != (lines != 0)) fail("thread_busy differs from the reference");
      end

      // store-miss handshake
      if (sm_req_valid && sm_req_ready) begin
        s = free_slot();
        i = line_index(sm_req_line);
        if (strict_sm) begin
          if ((arr_state[i] == ST_S) != sm_req_upgrade)
            fail("store miss kind does not match the line state");
          if (arr_state[i] == ST_M || arr_state[i] == ST_E) fail("store miss for a writable line");
        end
        if (sm_req_upgrade && sm_req_way != home_way(i)) fail("upgrade names the wrong way");
        if (sm_req_upgrade) n_upgrades++;
        else n_getm++;
        sm_slot[s] = '{
            valid: 1,
            filled: 0,
            load: 0,
            line: i,
            idx: sm_req_idx,
            timer: $urandom_range(4, 20)
        };
      end
      fill_sent = 0;
      sm_fill_valid <= 1'b0;
      if (sm_done_valid) begin
        automatic bit found = 0;
        for (s = 0; s < SM_SLOTS; s++) begin
          if (sm_slot[s].valid && !sm_slot[s].load && sm_slot[s].filled && sm_slot[s].idx == sm_done_idx) begin
            sm_slot[s].valid = 0;
            found = 1;
          end
        end
        if (!found) fail("sm_done without a filled store miss");
        n_fills++;
      end
      for (s = 0; s < SM_SLOTS; s++) begin
        if (sm_slot[s].valid && !sm_slot[s].filled) begin
          if (sm_slot[s].timer > 0) sm_slot[s].timer--;
          else if (sm_slot[s].load) begin
            arr_state[sm_slot[s].line] = ($urandom_range(1) != 0) ? ST_E : ST_S;
            sm_slot[s].valid = 0;
          end else if (!fill_sent) begin
            arr_state[sm_slot[s].line] = ST_M;
            sm_slot[s].filled = 1;
            fill_sent = 1;
            sm_fill_valid <= 1'b1;
            sm_fill_idx   <= sm_slot[s].idx;
            sm_fill_way   <= home_way(sm_slot[s].line);
          end
        end
      end

      // probes, victims and atomics decided in this cycle
      // The stand-ins change only through nonblocking writes, so the design sees this cycle's
      // values at the clock edge. Local copies carry the new values inside this block.
      p_active = probe_active;
      p_line   = probe_line;
      l_active = lock_active;
      if (inv_valid) arr_state[evict_line] = ST_I;
      if (probe_start) begin
        p_active    = 1;
        p_line      = probe_try_line;
        probe_timer = $urandom_range(1, 6);
      end
      if (l_active) begin
        if (lock_timer > 0) lock_timer--;
        else begin
          // the AMO's write, seen by every later drain of the line
          automatic int k = $urandom_range(63);
          automatic logic [7:0] v = 8'($urandom);
          arr_data[lock_line][8*k+:8] = v;
          ref_mem[lock_line][8*k+:8]  = v;
          l_active = 0;
          n_locks++;
        end
      end else if (lock_start) begin
        l_active   = 1;
        lock_timer = $urandom_range(1, 8);
      end
      e_try = 0;
      p_try = 0;
      l_try = 0;
      e_line = evict_line;
      p_try_line = probe_try_line;
      l_line = lock_line;

      // random probes, evictions, locks and load misses
      if (random_env) begin
        if (p_active) begin
          if (probe_timer > 0) probe_timer--;
          else begin
            if (arr_state[p_line] != ST_I)
              arr_state[p_line] = ($urandom_range(1) != 0) ? ST_S : ST_I;
            p_active = 0;
          end
        end else if ($urandom_range(99) < 10) begin
          i = $urandom_range(LINES - 1);
          if (arr_state[i] != ST_I && !line_held(i) && !(l_active && l_line == i)) begin
            p_try      = 1;
            p_try_line = i;
          end
        end
        if ($urandom_range(99) < 3) begin
          i = $urandom_range(LINES - 1);
          if (arr_state[i] != ST_I && !line_held(i) && !(p_active && p_line == i) &&
              !(p_try && p_try_line == i) && !(l_active && l_line == i)) begin
            e_try  = 1;
            e_line = i;
          end
        end
        if (!l_active && $urandom_range(99) < 3) begin
          i = $urandom_range(LINES - 1);
          if (arr_state[i] == ST_M && !line_held(i) && !(p_active && p_line == i) &&
              !(p_try && p_try_line == i) && !(e_try && e_line == i)) begin
            l_try  = 1;
            l_line = i;
          end
        end
        if ($urandom_range(99) < 2) begin
          i = $urandom_range(LINES - 1);
          s = free_slot();
          if (s >= 0 && arr_state[i] == ST_I && !line_held(i))
            sm_slot[s] = '{
                valid: 1,
                filled: 0,
                load: 1,
                line: i,
                idx: '0,
                timer: $urandom_range(5, 30)
            };
        end
      end

      probe_active   <= p_active;
      probe_line     <= p_line;
      probe_try      <= p_try;
      probe_try_line <= p_try_line;
      evict_try      <= e_try;
      evict_line     <= e_line;
      lock_active    <= l_active;
      lock_try       <= l_try;
      lock_line      <= l_line;

      // maintenance lookup answer reflects this cycle's writes
      mnt_rsp_valid <= 1'b0;
      if (mnt_req && mnt_gnt) begin
        i = line_index({mnt_tag, mnt_set});
        if (i < 0) fail("lookup outside the pool");
        mnt_rsp_valid <= 1'b1;
        mnt_rsp_hit   <= (arr_state[i] != ST_I);
        mnt_rsp_way   <= home_way(i);
        mnt_rsp_state <= arr_state[i];
      end
    end

    env_rand <= $urandom;
    wr_age   <= (bg_wr_req && (bg_wr_gnt & bg_wr_mask) != bg_wr_mask) ? wr_age + 1 : 0;
    rd_age   <= (bg_rd_req && (bg_rd_gnt & bg_rd_mask) != bg_rd_mask) ? rd_age + 1 : 0;

    // commit stimulus
    if (cmt_valid && cmt_ready) begin
      offer_valid[cmt_thread] = 1'b0;
      offer_wait = 0;
      cmt_cycle[cmt_thread] = cycle;
    end else if (cmt_valid) begin
      offer_wait++;
    end
    if (storm_on) begin
      if (storm_wait > 1) storm_wait--;
      else if (!offer_valid[storm_thread]) begin
        if (storm_wide) hot_offer(storm_thread, storm_line, 8 * storm_word, 3);
        else hot_offer(storm_thread, storm_line, 8 * storm_word + $urandom_range(7), 0);
        storm_word = (storm_word + 1) % 8;
        storm_wait = storm_gap;
      end
    end
    if (cmt_random) begin
      for (int tt = 0; tt < 2; tt++)
      if (gen_enable[tt] && !offer_valid[tt] && $urandom_range(99) < gen_pct) new_offer(tt);
    end
    if (!(cmt_valid && !cmt_ready && offer_wait < 3)) begin
      int pick;
      offer_wait = 0;
      pick = $urandom_range(1);
      if (!offer_valid[pick]) pick = 1 - pick;
      if (offer_valid[pick]) begin
        cmt_valid  <= 1'b1;
        cmt_thread <= pick[0];
        cmt_pa     <= offer_pa[pick];
        cmt_size   <= offer_size[pick];
        cmt_data   <= offer_data[pick];
      end else begin
        cmt_valid <= 1'b0;
      end
    end

    // forwarding stimulus
    for (int p = 0; p < 2; p++) begin
      int ln;
      int sz;
      ln = $urandom_range(99) < 60 ? work_lines[$urandom_range(1)][$urandom_range(3)] :
          $urandom_range(LINES - 1);
      sz = $urandom_range(3);
      fwd_valid_s2[p]         <= ($urandom_range(99) < fwd_pct);
      fwd_thread_s2[p]        <= 1'($urandom_range(1));
      fwd_pa_s2[p*PA_W+:PA_W] <= {line_addr(ln), 6'($urandom_range(63) & ~((1 << sz) - 1))};
      fwd_size_s2[2*p+:2]     <= 2'(sz);
    end
  end

  // RESET AND RESYNC
  task automatic apply_reset(int cycles);
    rst_n_in <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int t = 0; t < 2; t++) begin
      offer_valid[t] = 0;
      for (int i = 0; i < LINES; i++) ref_q[t][i].delete();
    end
    for (int i = 0; i < LINES; i++) ref_mem[i] = arr_data[i];
    for (int s = 0; s < SM_SLOTS; s++) sm_slot[s].valid = 0;
    probe_active <= 0;
    probe_try    <= 0;
    evict_try    <= 0;
    lock_active  <= 0;
    lock_try     <= 0;
    rst_n_in <= 1'b1;
    wait (rst_n === 1'b1);
  endtask

  task automatic wait_empty(int limit);
    int n = 0;
    while (thread_busy != 2'b00 || cmt_valid || offer_valid[0] || offer_valid[1]) begin
      @(posedge clk);
      n++;
      if (n > limit) fail("store buffer did not drain");
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic offer_and_wait(int t, int i, int off, int sz, logic [63:0] data);
    int n = 0;
    set_offer(t, i, off, sz, data);
    while (offer_valid[t]) begin
      @(posedge clk);
      n++;
      if (n > 2000) fail("directed commit never accepted");
    end
  endtask

  task automatic check_memory();
    for (int i = 0; i < LINES; i++)
      if (arr_data[i] !== ref_mem[i]) fail($sformatf("final image of line %0d differs", i));
  endtask

  task automatic set_state(int i, logic [1:0] st);
    arr_state[i] = st;
  endtask

  // TEST SEQUENCE
  initial begin
    cycle        = 0;
    hold_drain   = 0;
    hold_banks   = 0;
    random_env   = 0;
    mnt_busy_pct = 0;
    gnt_pct      = 0;
    sm_ready_pct = 100;
    strict_sm    = 1;
    bank_lag     = 0;
    wr_age       = 0;
    rd_age       = 0;
    storm_on     = 0;
    gen_pct      = 0;
    fwd_pct      = 60;
    cmt_random   = 0;
    cmt_valid    = 0;
    fwd_valid_s2 = '0;
    env_rand     = 0;
    exp_valid_s3 = 0;
    gen_enable   = '{1, 1};
    offer_valid  = '{0, 0};
    offer_wait   = 0;
    process::self().srandom(32'h1e3a_5c07);
    for (int i = 0; i < LINES; i++) begin
      arr_data[i]  = {16{$urandom}};
      ref_mem[i]   = arr_data[i];
      arr_state[i] = (i % 4 == 3) ? ST_I : (i % 4 == 2) ? ST_S : (i % 4 == 1) ? ST_E : ST_M;
    end
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LINES; i++) ref_q[t][i].delete();
      for (int w = 0; w < 4; w++) work_lines[t][w] = w * 5 + t;
    end
    for (int s = 0; s < SM_SLOTS; s++) sm_slot[s].valid = 0;
    probe_active   = 0;
    probe_line     = 0;
    probe_try      = 0;
    probe_try_line = 0;
    evict_try      = 0;
    evict_line     = 0;
    lock_active    = 0;
    lock_try       = 0;
    lock_line      = 0;

    set_offer(0, 0, 8, 3, 64'h0123_4567_89ab_cdef);
    repeat (3) @(posedge clk);
    rst_n_in <= 1'b1;
    wait (rst_n === 1'b1);

    // A commit in the first cycle after reset
    @(posedge clk);
    #1;
    if (offer_valid[0]) fail("first commit after reset not accepted at once");
    wait_empty(500);

    // COALESCING AND OWN-THREAD FORWARDING
    hold_drain = 1;
    for (int k = 0; k < 8; k++) offer_and_wait(0, 0, 8 * k + (k % 3), 0, 64'(8'h10 + k));
    for (int k = 0; k < 3; k++) offer_and_wait(0, 4, 8 * k, 3, {$urandom, $urandom});
    offer_and_wait(1, 8, 0, 2, 64'hfeed_beef);
    repeat (2) @(posedge clk);
    if (entries_of(0) != 2 || entries_of(1) != 1 || occ_of(0) != 2 || occ_of(1) != 1)
      fail("stores did not coalesce");
    repeat (200) @(posedge clk);
    if (n_fwd_bytes == 0) fail("no forwarded byte was seen");
    hold_drain = 0;
    wait_empty(500);

    // COMMIT BEHIND A DRAINING ENTRY
    // The line's first entry waits for its banks in the write stage. Later stores to the line
    // open a second entry at once, and the second entry's byte 3 is the one left in the line.
    hold_banks = 1;
    offer_and_wait(0, 4, 3, 0, 64'h5a);
    repeat (12) @(posedge clk);
    begin
      automatic int waits = n_commit_waits;
      offer_and_wait(0, 4, 3, 0, 64'h77);
      offer_and_wait(0, 4, 5, 0, 64'ha5);
      if (n_commit_waits != waits) fail("commit waited on a draining entry");
    end
    repeat (2) @(posedge clk);
    if (entries_of(0) != 2 || occ_of(0) != 1) fail("second entry for the draining line not opened");
    repeat (20) @(posedge clk);
    if (entries_of(0) != 2) fail("second entry drained before the first");
    hold_banks = 0;
    wait_empty(500);
    if (arr_data[4][8*3+:8] !== 8'h77 || arr_data[4][8*5+:8] !== 8'ha5)
      fail("entries of one line written out of commit order");
    check_memory();

    // A LINE STORED TO WITHOUT PAUSE STILL DRAINS
    // Thread 0 stores to line 12 every few cycles, never idle for the hold time. Its entry must
    // still drain within the hold's lifetime, so the stores reach the array while the stream runs.
    begin
      automatic int drains = n_drains;
      for (int k = 0; k < 60; k++) begin
        offer_and_wait(0, 12, 8 * (k % 8), 0, 64'(k + 1));
        @(posedge clk);
      end
      if (n_drains - drains < 2) fail("an entry under a steady store stream never drained");
    end
    wait_empty(500);
    check_memory();

    // DRAIN FAIRNESS
    hold_drain = 1;
    for (int k = 0; k < 6; k++) begin
      offer_and_wait(0, 8 * (k % 4) + (k / 4) * 4, 0, 3, {$urandom, $urandom});
      offer_and_wait(1, 8 * (k % 4) + (k / 4) * 4 + 1, 16, 3, {$urandom, $urandom});
    end
    ntf_log.delete();
    hold_drain = 0;
    wait_empty(2000);
    if (ntf_log.size() != 12) fail("fairness run drained the wrong number of entries");
    for (int k = 1; k < 12; k++)
    if (ntf_log[k] == ntf_log[k-1]) fail("drain did not alternate threads");

    // THREAD CAP STALLS ONLY THAT THREAD
    hold_drain = 1;
    for (int k = 0; k < CSB_THREAD_MAX; k++) offer_and_wait(0, k, 0, 0, 64'(k));
    set_offer(0, 20, 0, 0, 64'h77);
    repeat (10) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      automatic int n = 0;
      set_offer(1, 24 + k, 0, 0, 64'(k));
      while (offer_valid[1]) begin
        @(posedge clk);
        if (++n > 50) fail("thread 1 blocked by thread 0 at its cap");
      end
    end
    if (!offer_valid[0]) fail("thread 0 passed its cap");
    hold_drain = 0;
    wait_empty(2000);

    // SECOND ENTRIES AT THE CAP AND THE OTHER THREAD'S SHARE
    // Lines 0 and 1 of thread 0 close and wait for their writes, so thread 0 opens second
    // entries for them beside 9 more lines, 13 entries for 11 lines. Thread 1 takes the last
    // three entries and is refused a fourth. When one write is let through, the freed entry
    // stays for thread 1, because thread 0 still holds CSB_THREAD_MAX entries.
    hold_banks = 1;
    offer_and_wait(0, 0, 0, 3, {$urandom, $urandom});
    offer_and_wait(0, 1, 0, 3, {$urandom, $urandom});
    repeat (24) @(posedge clk);
    if ($countones(dut.ent_closed_q) != 2) fail("lines 0 and 1 not both closed behind the held write");
    hold_drain = 1;
    for (int k = 2; k <= 10; k++) offer_and_wait(0, k, 0, 3, {$urandom, $urandom});
    for (int k = 0; k < 2; k++) begin
      automatic int n = 0;
      set_offer(0, k, 8, 3, {$urandom, $urandom});
      while (offer_valid[0]) begin
        @(posedge clk);
        if (++n > 50) fail($sformatf("thread 0 refused a second entry with %0d entries for %0d lines", entries_of(0), occ_of(0)));
      end
    end
    repeat (2) @(posedge clk);
    if (occ_of(0) != 11 || entries_of(0) != 13)
      fail($sformatf("thread 0 holds %0d lines in %0d entries, expected 11 in 13", occ_of(0), entries_of(0)));
    for (int k = 24; k <= 26; k++) offer_and_wait(1, k, 0, 3, {$urandom, $urandom});
    set_offer(1, 27, 0, 3, {$urandom, $urandom});
    repeat (8) @(posedge clk);
    if (!offer_valid[1]) fail("thread 1 took an entry with none free");
    offer_valid[1] = 0;
    // The bank hold changes by nonblocking writes in this section, together with the design's
    // registers, so a write stage waiting at the clock edge is not granted in that same edge.
    repeat (4) @(posedge clk);
    hold_banks <= 0;
    @(posedge clk);
    hold_banks <= 1;
    repeat (2) @(posedge clk);
    if (entries_of(0) != 12 || entries_of(1) != 3)
      fail($sformatf("one write let through left %0d and %0d entries", entries_of(0), entries_of(1)));
    set_offer(0, 11, 0, 3, {$urandom, $urandom});
    repeat (20) @(posedge clk);
    if (!offer_valid[0]) fail("thread 0 took the entry kept for thread 1");
    begin
      automatic int n = 0;
      set_offer(1, 27, 0, 3, {$urandom, $urandom});
      while (offer_valid[1]) begin
        @(posedge clk);
        if (++n > 10) fail("thread 1 below its share not given the free entry");
      end
    end
    hold_banks <= 0;
    hold_drain <= 0;
    wait_empty(2000);
    check_memory();

    // STORE MISSES BY GETM AND UPGRADE
    set_state(2, ST_S);
    set_state(3, ST_I);
    offer_and_wait(0, 2, 12, 1, 64'hcafe);
    offer_and_wait(1, 3, 40, 3, 64'h1111_2222_3333_4444);
    offer_and_wait(1, 3, 1, 0, 64'h99);
    wait_empty(2000);
    if (n_upgrades == 0 || n_getm == 0) fail("store misses of both kinds not seen");
    check_memory();

    // HOT LINE SHARED BY BOTH THREADS
    // One thread stores to line 16 every 1 to 4 cycles while the other commits a single store
    // to it, over 16 phases and bank grant delays of 0 to 3 cycles. Without the hold, 8-byte
    // stores in every cycle with bank grant delays of 5 cycles starve the single store, so that
    // case runs over 64 phases and delays of 3 to 6.
    // The interface specification allows 64 cycles from the core's commit to the thread's next
    // FENCE, and the SQ hand-off may use 2 of them, so the single store must be written and its
    // thread idle within 62 cycles of its commit here. Once the single entry has been dropped for
    // the storming thread's entry, only that entry may still write the line first. Before the
    // drop, the single entry waits out the newest-entry hold, in which at most two storming
    // entries finish, so at most three storming writes of the line may come between the single
    // store's commit and its write.
    set_state(16, ST_M);
    begin
      automatic int worst = 0;
      automatic int worst_writes = 0;
      automatic int drops = n_cross_drops;
      for (int st = 0; st < 2; st++) begin
        for (int gap = 1; gap <= 4; gap++) begin
          for (int wide = 0; wide < 2; wide++) begin
            for (int lead = 0; lead < ((gap == 1 && wide == 1) ? 64 : 16); lead++) begin
              automatic bit dense = (gap == 1 && wide == 1);
              automatic int lone = 1 - st;
              automatic int n = 0;
              automatic int storm_writes = 0;
              automatic int first_ntf = ntf_log.size();
              bank_lag     = dense ? 3 + lead / 16 : lead / 4;
              storm_thread = st;
              storm_line   = 16;
              storm_gap    = gap;
              storm_wide   = wide[0];
              storm_wait   = 1;
              storm_word   = 0;
              storm_on     = 1;
              repeat (20 + lead % 16) @(posedge clk);
              hot_offer(lone, 16, 8 * (lead % 8) + 3, 0);
              while (offer_valid[lone]) begin
                @(posedge clk);
                if (++n > 200) fail("single store on the hot line never committed");
              end
              first_ntf = ntf_log.size();
              #1;
              while (thread_busy[lone] && cycle - cmt_cycle[lone] <= 62) begin
                @(posedge clk);
                #1;
              end
              n = cycle - cmt_cycle[lone];
              if (thread_busy[lone] || n > 62)
                fail($sformatf("thread %0d store to the hot line not written within 62 cycles, storm every %0d, bank lag %0d",
                               lone, gap, bank_lag));
              for (int k = first_ntf; k < ntf_log.size(); k++) if (ntf_log[k] == st) storm_writes++;
              if (storm_writes > 3)
                fail($sformatf("storming thread %0d wrote the hot line %0d times ahead of the single store",
                               st, storm_writes));
              if (n > worst) worst = n;
              if (storm_writes > worst_writes) worst_writes = storm_writes;
              storm_on = 0;
              bank_lag = 0;
              wait_empty(500);
            end
          end
        end
      end
      check_memory();
      if (n_cross_drops == drops) fail("hot line runs never dropped an entry for the other thread");
      $display("tb_csb: hot line, single store written at most %0d cycles after its commit, %0d storming writes ahead of it, %0d drops for the other thread",
               worst, worst_writes, n_cross_drops - drops);
    end

    // RANDOM TRAFFIC
    strict_sm    = 0;
    random_env   = 1;
    mnt_busy_pct = 20;
    gnt_pct      = 30;
    sm_ready_pct = 60;
    gen_pct      = 50;
    cmt_random   = 1;
    repeat (60000) @(posedge clk);

    // RESET IN MID-TRAFFIC
    apply_reset(3);
    repeat (30000) @(posedge clk);
    cmt_random = 0;
    wait_empty(20000);
    random_env = 0;
    repeat (50) @(posedge clk);
    check_memory();

    if (n_commits < 1000 || n_drains < 300 || n_fills < 10)
      fail($sformatf(
           "too little traffic: %0d commits, %0d drains, %0d fills", n_commits, n_drains, n_fills));
    if (n_aborts == 0 || n_refusals == 0 || n_rmw_reads == 0 || n_fwd_same_cycle == 0 ||
        n_read_beside_write == 0 || n_victim_drops == 0 || n_second_entries == 0 || n_locks == 0 ||
        n_merge_at_close == 0)
      fail($sformatf(
           "scenario not reached: %0d dropped results, %0d refusals, %0d RMW reads, %0d same-cycle forwards, %0d reads beside writes, %0d victim drops, %0d second entries, %0d locks, %0d merges at close",
           n_aborts,
           n_refusals,
           n_rmw_reads,
           n_fwd_same_cycle,
           n_read_beside_write,
           n_victim_drops,
           n_second_entries,
           n_locks,
           n_merge_at_close
           ));
    $display("tb_csb: %0d reads beside writes, %0d victim drops, %0d second entries, %0d locks, %0d merges at close",
             n_read_beside_write, n_victim_drops, n_second_entries, n_locks, n_merge_at_close);
    $display(
        "tb_csb: %0d dropped results, %0d store-miss refusals, %0d RMW reads, %0d same-cycle forwards",
        n_aborts, n_refusals, n_rmw_reads, n_fwd_same_cycle);
    $display(
        "tb_csb: %0d commits, %0d drains, %0d store-miss fills (%0d upgrades, %0d GetM), %0d forwarded bytes",
        n_commits, n_drains, n_fills, n_upgrades, n_getm, n_fwd_bytes);
    $display("PASS tb_csb");
    $finish;
  end

endmodule
