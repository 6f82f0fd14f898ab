module tb_pf;

  // Loop indices and line numbers are kept as int, so their upper bits go unread.
  /* verilator lint_off UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LINE_W = 38;
  localparam int PAGE_W = LINE_W - 6;
  localparam int ENTRIES = LW_PF_ENTRIES;
  localparam int QUEUE = LW_PF_QUEUE;
  localparam int WAIT = LW_PF_WAIT;
  localparam int DEGREE_MAX = int'(LW_PF_DEGREE_MAX);
  localparam int WATCHDOG = 200000;
  localparam int RANDOM_CYCLES = 60000;
  localparam int GAP = 16;  // idle cycles after a spaced event, enough to issue and take 8 lines
  localparam int POOL = 12;  // pages per thread in the random phase
  localparam int STREAMS = 4;  // strided streams per thread in the random phase

  // CLOCK, RESET AND CYCLE WATCHDOG
  logic clk;
  logic rst_n = 1'b1;
  int   cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_pf: watchdog: %0d cycles", cycle);
  end

  // DUT
  logic [         1:0] pf_enable = 2'b00;
  logic [         7:0] pf_degree = {LW_PF_DEGREE_RESET, LW_PF_DEGREE_RESET};
  logic [         1:0] trn_valid = 2'b00;
  logic [         1:0] trn_thread = 2'b00;
  logic [2*LINE_W-1:0] trn_line = '0;
  logic [         1:0] trn_useful = 2'b00;
  logic                req_ready = 1'b0;
  wire                 req_valid;
  wire                 req_thread;
  wire  [  LINE_W-1:0] req_line;
  wire  [         3:0] cnt_useful;
  wire  [         5:0] cnt_drop;

  lw_pf #(
      .LINE_W(LINE_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .pf_enable (pf_enable),
      .pf_degree (pf_degree),
      .trn_valid (trn_valid),
      .trn_thread(trn_thread),
      .trn_line  (trn_line),
      .trn_useful(trn_useful),
      .req_valid (req_valid),
      .req_thread(req_thread),
      .req_line  (req_line),
      .req_ready (req_ready),
      .cnt_useful(cnt_useful),
      .cnt_drop  (cnt_drop)
  );

  // RANDOM STREAM
  // Stimulus draws come from one SplitMix64 stream seeded by +seed, so a run repeats from
  // its seed alone whatever the build options.
  longint unsigned rand_state;

  function automatic longint unsigned mix64(longint unsigned z);
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int unsigned draw();
    longint unsigned value;
    rand_state += 64'h9E37_79B9_7F4A_7C15;
    value = mix64(rand_state);
    return value[63:32];
  endfunction

  function automatic int pick(int n);
    return int'(draw() % n);
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  // COVER COUNTERS
  localparam int C_ALLOC_FREE = 0;
  localparam int C_ALLOC_LRU = 1;
  localparam int C_SAME_LINE = 2;
  localparam int C_RAISE = 3;
  localparam int C_SATURATE = 4;
  localparam int C_NEW_STRIDE = 5;
  localparam int C_LOWER = 6;
  localparam int C_IGNORED = 7;
  localparam int C_USEFUL = 8;
  localparam int C_USEFUL_DISABLED = 9;
  localparam int C_PAIR_PAGE = 10;
  localparam int C_PAIR_PAGES = 11;
  localparam int C_PAIR_THREADS = 12;
  localparam int C_PIPE1_SEES_ALLOC = 13;
  localparam int C_BASE_FRONT = 14;
  localparam int C_BASE_LAST = 15;
  localparam int C_STOP_PAGE = 16;
  localparam int C_STOP_DEGREE = 17;
  localparam int C_PAST_BLOCKED = 18;
  localparam int C_ISSUE_REPLACED = 19;
  localparam int C_DROP_FULL = 20;
  localparam int C_DROP_AGE = 21;
  localparam int C_DROP_ENABLE = 22;
  localparam int C_DROP_TWO = 23;
  localparam int C_TAKE_AT_LIMIT = 24;
  localparam int C_OFFER_BOTH = 25;
  localparam int C_OFFER_NOT_TAKEN = 26;
  localparam int C_TAKE_WITH_FULL_DROP = 27;
  localparam int C_DEGREE = 28;  // issue at DEGREE d counts in C_DEGREE + d - 1
  localparam int COVERS = C_DEGREE + DEGREE_MAX;

  int    cov_count[COVERS];
  string cov_name[COVERS];

  initial begin
    cov_name[C_ALLOC_FREE]          = "event allocates a free entry";
    cov_name[C_ALLOC_LRU]           = "event replaces the LRU entry";
    cov_name[C_SAME_LINE]           = "event with delta 0";
    cov_name[C_RAISE]               = "event raises confidence";
    cov_name[C_SATURATE]            = "event at confidence 3 keeps 3";
    cov_name[C_NEW_STRIDE]          = "event replaces the stride";
    cov_name[C_LOWER]               = "event lowers confidence";
    cov_name[C_IGNORED]             = "event of a disabled thread";
    cov_name[C_USEFUL]              = "useful event";
    cov_name[C_USEFUL_DISABLED]     = "useful event of a disabled thread";
    cov_name[C_PAIR_PAGE]           = "two events, one thread, one page";
    cov_name[C_PAIR_PAGES]          = "two events, one thread, two pages";
    cov_name[C_PAIR_THREADS]        = "two events, two threads";
    cov_name[C_PIPE1_SEES_ALLOC]    = "pipe 1 hits the entry pipe 0 allocated";
    cov_name[C_BASE_FRONT]          = "issue from front";
    cov_name[C_BASE_LAST]           = "issue from last";
    cov_name[C_STOP_PAGE]           = "next line outside the page";
    cov_name[C_STOP_DEGREE]         = "next line beyond DEGREE";
    cov_name[C_PAST_BLOCKED]        = "issue passes a blocked lower entry";
    cov_name[C_ISSUE_REPLACED]      = "issuing entry replaced in its cycle";
    cov_name[C_DROP_FULL]           = "drop, queue full";
    cov_name[C_DROP_AGE]            = "drop, 32 cycles waited";
    cov_name[C_DROP_ENABLE]         = "drop, enable low";
    cov_name[C_DROP_TWO]            = "two drops of one thread in a cycle";
    cov_name[C_TAKE_AT_LIMIT]       = "request taken in its 32nd cycle";
    cov_name[C_OFFER_BOTH]          = "both threads have a head";
    cov_name[C_OFFER_NOT_TAKEN]     = "request offered and not taken";
    cov_name[C_TAKE_WITH_FULL_DROP] = "head taken while a full queue drops";
    for (int d = 1; d <= DEGREE_MAX; d++) cov_name[C_DEGREE+d-1] = $sformatf("issue at DEGREE %0d", d);
    for (int k = 0; k < COVERS; k++) cov_count[k] = 0;
  end

  // REFERENCE MODEL STATE
  logic              m_ev_valid    [2];
  logic              m_ev_thread   [2];
  logic [LINE_W-1:0] m_ev_line     [2];
  logic              m_ev_useful   [2];

  logic              m_valid       [2] [ENTRIES];
  logic [PAGE_W-1:0] m_page        [2] [ENTRIES];
  int                m_last        [2] [ENTRIES];
  int                m_front       [2] [ENTRIES];
  int                m_stride      [2] [ENTRIES];
  int                m_conf        [2] [ENTRIES];
  longint            m_used        [2] [ENTRIES];  // LRU stamp
  longint            m_clock       [2];

  logic [LINE_W-1:0] m_q_line      [2] [  QUEUE];
  int                m_q_wait      [2] [  QUEUE];
  int                m_q_count     [2];
  logic              m_last_taken;

  // REFERENCE MODEL DECISIONS OF THE CYCLE
  logic              x_valid;
  logic              x_thread;
  logic [LINE_W-1:0] x_line;
  logic [       3:0] x_useful;
  logic [       5:0] x_drop;
  logic              x_taken;
  logic              x_issue       [2];
  int                x_index       [2];
  int                x_next        [2];
  logic [LINE_W-1:0] x_issue_line  [2];
  logic              x_issue_drop  [2];
  logic              x_base_front  [2];
  logic              x_stop_page   [2];
  logic              x_stop_degree [2];
  logic              x_past_blocked[2];
  int                x_age_drops   [2];
  int                x_alloc_entry;  // entry allocated by pipe 0's event, or -1

  function automatic logic [LINE_W-1:0] line_at(logic [PAGE_W-1:0] page, int index);
    return {page, 6'(index)};
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < 2; p++) begin
      m_ev_valid[p]  = 1'b0;
      m_ev_thread[p] = 1'b0;
      m_ev_line[p]   = '0;
      m_ev_useful[p] = 1'b0;
    end
    for (int t = 0; t < 2; t++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        m_valid[t][e]  = 1'b0;
        m_page[t][e]   = '0;
        m_last[t][e]   = 0;
        m_front[t][e]  = 0;
        m_stride[t][e] = 0;
        m_conf[t][e]   = 0;
        m_used[t][e]   = 0;
      end
      m_clock[t]   = 0;
      m_q_count[t] = 0;
    end
    m_last_taken = 1'b1;  // thread 0 goes first
  endfunction

  // Issue search of one thread on the table as registered at the start of the cycle. An
  // entry whose next line is outside its page or beyond DEGREE is passed over, and the
  // next entry up is tried.
  function automatic void model_pick(int t, int degree);
    x_issue[t]        = 1'b0;
    x_index[t]        = 0;
    x_next[t]         = 0;
    x_base_front[t]   = 1'b0;
    x_stop_page[t]    = 1'b0;
    x_stop_degree[t]  = 1'b0;
    x_past_blocked[t] = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      int   direction;
      int   base;
      int   next;
      logic from_front;
      if (x_issue[t] || !m_valid[t][e] || m_conf[t][e] < 2 || m_stride[t][e] == 0) continue;
      direction  = (m_stride[t][e] > 0) ? 1 : -1;
      from_front = (m_front[t][e] - m_last[t][e]) * direction >= 0;
      base       = from_front ? m_front[t][e] : m_last[t][e];
      next       = base + m_stride[t][e];
      if (next < 0 || next > 63) begin
        x_stop_page[t] = 1'b1;
        continue;
      end
      if ((next - m_last[t][e]) * direction > degree * m_stride[t][e] * direction) begin
        x_stop_degree[t] = 1'b1;
        continue;
      end
      x_issue[t]        = 1'b1;
      x_index[t]        = e;
      x_next[t]         = next;
      x_base_front[t]   = from_front;
      x_past_blocked[t] = x_stop_page[t] || x_stop_degree[t];
    end
  endfunction

  // Outputs and end-of-cycle decisions from the state and this cycle's inputs
  function automatic void model_evaluate();
    logic has[2];
    int   useful[2];
    logic head_taken;
    int   drops;

    useful = '{0, 0};
    for (int p = 0; p < 2; p++) if (m_ev_valid[p] && m_ev_useful[p]) useful[m_ev_thread[p]]++;
    x_useful = {2'(useful[1]), 2'(useful[0])};

    // output choice
    for (int t = 0; t < 2; t++) has[t] = pf_enable[t] && m_q_count[t] > 0;
    x_valid  = has[0] || has[1];
    x_thread = (has[0] && has[1]) ? !m_last_taken : has[1];
    x_line   = x_valid ? m_q_line[x_thread][0] : '0;
    x_taken  = x_valid && req_ready;

    // issue and drops
    for (int t = 0; t < 2; t++) begin
      x_issue[t]      = 1'b0;
      x_issue_drop[t] = 1'b0;
      x_age_drops[t]  = 0;
      x_issue_line[t] = '0;
      if (!pf_enable[t]) begin
        drops = m_q_count[t];
      end else begin
        head_taken = x_taken && int'(x_thread) == t;
        for (int k = 0; k < m_q_count[t]; k++)
          if (!(k == 0 && head_taken) && m_q_wait[t][k] >= WAIT) x_age_drops[t]++;
        drops = x_age_drops[t];
        model_pick(t, int'(pf_degree[4*t+:4]));
        if (x_issue[t]) begin
          x_issue_line[t] = line_at(m_page[t][x_index[t]], x_next[t]);
          if (m_q_count[t] == QUEUE) begin
            x_issue_drop[t] = 1'b1;
            drops++;
          end
        end
      end
      x_drop[3*t+:3] = 3'(drops);
    end
  endfunction

  // One event applied to a thread's table
  function automatic void model_train(int t, logic [LINE_W-1:0] line, int pipe);
    logic [PAGE_W-1:0] page;
    int                index;
    int                hit;
    int                delta;
    page  = line[LINE_W-1:6];
    index = int'(line[5:0]);
    hit   = -1;
    for (int e = 0; e < ENTRIES; e++) if (m_valid[t][e] && m_page[t][e] == page) hit = e;

    if (hit >= 0) begin
      if (pipe == 1 && hit == x_alloc_entry) cov_count[C_PIPE1_SEES_ALLOC]++;
      delta = index - m_last[t][hit];
      if (delta == 0) begin
        cov_count[C_SAME_LINE]++;
      end else begin
        if (m_stride[t][hit] != 0 && delta == m_stride[t][hit]) begin
          cov_count[(m_conf[t][hit] == 3) ? C_SATURATE : C_RAISE]++;
          if (m_conf[t][hit] < 3) m_conf[t][hit]++;
        end else if (m_conf[t][hit] == 0) begin
          cov_count[C_NEW_STRIDE]++;
          m_stride[t][hit] = delta;
          m_front[t][hit]  = index;
        end else begin
          cov_count[C_LOWER]++;
          m_conf[t][hit]--;
        end
        m_last[t][hit] = index;
      end
    end else begin
      for (int e = ENTRIES - 1; e >= 0; e--) if (!m_valid[t][e]) hit = e;
      if (hit >= 0) begin
        cov_count[C_ALLOC_FREE]++;
      end else begin
        cov_count[C_ALLOC_LRU]++;
        hit = 0;
        for (int e = 1; e < ENTRIES; e++) if (m_used[t][e] < m_used[t][hit]) hit = e;
      end
      if (x_issue[t] && x_index[t] == hit) cov_count[C_ISSUE_REPLACED]++;
      m_valid[t][hit]  = 1'b1;
      m_page[t][hit]   = page;
      m_last[t][hit]   = index;
      m_front[t][hit]  = index;
      m_stride[t][hit] = 0;
      m_conf[t][hit]   = 0;
      if (pipe == 0) x_alloc_entry = hit;
    end
    m_clock[t]++;
    m_used[t][hit] = m_clock[t];
  endfunction

  // State at the end of the cycle
  function automatic void model_commit();
    logic head_taken;
    int   kept;
    logic enabled[2];

    for (int t = 0; t < 2; t++) enabled[t] = pf_enable[t];
    model_cover();
    if (x_taken) m_last_taken = x_thread;

    // queues
    for (int t = 0; t < 2; t++) begin
      if (!enabled[t]) begin
        m_q_count[t] = 0;
        continue;
      end
      head_taken = x_taken && int'(x_thread) == t;
      kept = 0;
      for (int k = 0; k < m_q_count[t]; k++) begin
        if ((k == 0 && head_taken) || m_q_wait[t][k] >= WAIT) continue;
        m_q_line[t][kept] = m_q_line[t][k];
        m_q_wait[t][kept] = m_q_wait[t][k] + 1;
        kept++;
      end
      if (x_issue[t] && !x_issue_drop[t]) begin
        m_q_line[t][kept] = x_issue_line[t];
        m_q_wait[t][kept] = 1;
        kept++;
      end
      m_q_count[t] = kept;
    end

    // Issue moves front first, so an event on the same entry overrides it.
    for (int t = 0; t < 2; t++) if (x_issue[t]) m_front[t][x_index[t]] = x_next[t];

    // events in pipe order
    x_alloc_entry = -1;
    for (int p = 0; p < 2; p++) begin
      if (m_ev_valid[p] && enabled[m_ev_thread[p]]) model_train(int'(m_ev_thread[p]), m_ev_line[p], p);
      if (p == 0 && m_ev_thread[1] != m_ev_thread[0]) x_alloc_entry = -1;
    end

    // event registers
    for (int p = 0; p < 2; p++) begin
      m_ev_valid[p]  = trn_valid[p];
      m_ev_thread[p] = trn_thread[p];
      m_ev_line[p]   = trn_line[p*LINE_W+:LINE_W];
      m_ev_useful[p] = trn_useful[p];
    end
  endfunction

  function automatic void model_cover();
    logic both;
    for (int p = 0; p < 2; p++) begin
      if (!m_ev_valid[p]) continue;
      if (!pf_enable[m_ev_thread[p]]) cov_count[C_IGNORED]++;
      if (m_ev_useful[p]) cov_count[pf_enable[m_ev_thread[p]] ? C_USEFUL : C_USEFUL_DISABLED]++;
    end
    both = m_ev_valid[0] && m_ev_valid[1] && pf_enable[m_ev_thread[0]] && pf_enable[m_ev_thread[1]];
    if (both && m_ev_thread[0] != m_ev_thread[1]) cov_count[C_PAIR_THREADS]++;
    else if (both && m_ev_line[0][LINE_W-1:6] == m_ev_line[1][LINE_W-1:6]) cov_count[C_PAIR_PAGE]++;
    else if (both) cov_count[C_PAIR_PAGES]++;

    if (pf_enable == 2'b11 && m_q_count[0] > 0 && m_q_count[1] > 0) cov_count[C_OFFER_BOTH]++;
    if (x_valid && !req_ready) cov_count[C_OFFER_NOT_TAKEN]++;
    if (x_taken && m_q_wait[x_thread][0] == WAIT) cov_count[C_TAKE_AT_LIMIT]++;
    for (int t = 0; t < 2; t++) begin
      if (!pf_enable[t]) begin
        if (m_q_count[t] > 0) cov_count[C_DROP_ENABLE]++;
        continue;
      end
      if (x_issue[t]) begin
        cov_count[C_DEGREE+int'(pf_degree[4*t+:4])-1]++;
        cov_count[x_base_front[t] ? C_BASE_FRONT : C_BASE_LAST]++;
        if (x_past_blocked[t]) cov_count[C_PAST_BLOCKED]++;
      end
      if (x_stop_page[t]) cov_count[C_STOP_PAGE]++;
      if (x_stop_degree[t]) cov_count[C_STOP_DEGREE]++;
      if (x_issue_drop[t]) cov_count[C_DROP_FULL]++;
      if (x_issue_drop[t] && x_taken && int'(x_thread) == t) cov_count[C_TAKE_WITH_FULL_DROP]++;
      if (x_age_drops[t] > 0) cov_count[C_DROP_AGE]++;
      if (x_age_drops[t] + int'(x_issue_drop[t]) >= 2) cov_count[C_DROP_TWO]++;
    end
  endfunction

  function automatic void model_dump();
    for (int t = 0; t < 2; t++) begin
      for (int e = 0; e < ENTRIES; e++)
        if (m_valid[t][e])
          $display("  model thread %0d entry %0d: page %h last %0d front %0d stride %0d conf %0d lru %0d",
                   t, e, m_page[t][e], m_last[t][e], m_front[t][e], m_stride[t][e], m_conf[t][e],
                   m_used[t][e]);
      for (int k = 0; k < m_q_count[t]; k++)
        $display("  model thread %0d queue %0d: line %h waited %0d", t, k, m_q_line[t][k], m_q_wait[t][k]);
    end
    for (int p = 0; p < 2; p++)
      $display("  model event register %0d: valid %b thread %b line %h useful %b", p, m_ev_valid[p],
               m_ev_thread[p], m_ev_line[p], m_ev_useful[p]);
  endfunction

  // COMPARE AND MONITOR
  int                errors = 0;
  bit                armed;
  bit                trace;
  string             phase = "start";
  logic [LINE_W-1:0] got[2][$];  // requests taken since the last clear
  bit                got_order[$];
  int                drops_seen[2];
  int                useful_seen[2];
  int                max_drops[2];
  int                first_offer[2];
  int                first_drop[2];

  function automatic void mismatch(string what);
    errors++;
    if (errors == 1) model_dump();
    $error("tb_pf: cycle %0d (%s): %s", cycle, phase, what);
  endfunction

  function automatic void compare_outputs();
    if (req_valid !== x_valid)
      mismatch($sformatf("req_valid %b, model %b (model thread %0d line %h)", req_valid, x_valid,
                         x_thread, x_line));
    else if (x_valid && (req_thread !== x_thread || req_line !== x_line))
      mismatch($sformatf("request thread %b line %h, model thread %0d line %h", req_thread,
                         req_line, x_thread, x_line));
    if (cnt_useful !== x_useful)
      mismatch($sformatf("cnt_useful %b, model %b", cnt_useful, x_useful));
    if (cnt_drop !== x_drop) mismatch($sformatf("cnt_drop %b, model %b", cnt_drop, x_drop));
  endfunction

  function automatic void record();
    for (int t = 0; t < 2; t++) begin
      int drops;
      int useful;
      drops  = int'(cnt_drop[3*t+:3]);
      useful = int'(cnt_useful[2*t+:2]);
      drops_seen[t] += drops;
      useful_seen[t] += useful;
      if (drops > max_drops[t]) max_drops[t] = drops;
      if (drops > 0 && first_drop[t] < 0) first_drop[t] = cycle;
    end
    if (req_valid === 1'b1 && first_offer[req_thread] < 0) first_offer[req_thread] = cycle;
    if (req_valid === 1'b1 && req_ready) begin
      got[req_thread].push_back(req_line);
      got_order.push_back(req_thread);
    end
  endfunction

  function automatic void clear_seen();
    for (int t = 0; t < 2; t++) begin
      got[t].delete();
      drops_seen[t]  = 0;
      useful_seen[t] = 0;
      max_drops[t]   = 0;
      first_offer[t] = -1;
      first_drop[t]  = -1;
    end
    got_order.delete();
  endfunction

  function automatic void monitor();
    if (!rst_n) begin
      armed = 1'b1;
      model_reset();
    end
    if (armed) begin
      model_evaluate();
      if (trace)
        $display("%0d rst %b en %b deg %h trn %b/%b/%h/%h/%b rdy %b | req %b %b %h use %b drop %b | model %b %b %h %b %b",
                 cycle, rst_n, pf_enable, pf_degree, trn_valid, trn_thread, trn_line[LINE_W+:LINE_W],
                 trn_line[0+:LINE_W], trn_useful, req_ready, req_valid, req_thread, req_line,
                 cnt_useful, cnt_drop, x_valid, x_thread, x_line, x_useful, x_drop);
      compare_outputs();
      if (rst_n) begin
        record();
        model_commit();
      end
    end
  endfunction

  always @(negedge clk) monitor();

  // STIMULUS
  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic quiet();
    trn_valid  = 2'b00;
    trn_useful = 2'b00;
  endtask

  task automatic event_one(bit thread, logic [LINE_W-1:0] line, bit useful = 1'b0);
    trn_valid  = 2'b01;
    trn_thread = {1'b0, thread};
    trn_line   = {{LINE_W{1'b0}}, line};
    trn_useful = {1'b0, useful};
    tick();
    quiet();
  endtask

  task automatic event_two(bit thread0, logic [LINE_W-1:0] line0, bit thread1, logic [LINE_W-1:0] line1,
                           logic [1:0] useful = 2'b00);
    trn_valid  = 2'b11;
    trn_thread = {thread1, thread0};
    trn_line   = {line1, line0};
    trn_useful = useful;
    tick();
    quiet();
  endtask

  task automatic spaced(bit thread, logic [PAGE_W-1:0] page, int index, bit useful = 1'b0);
    event_one(thread, line_at(page, index), useful);
    tick(GAP);
  endtask

  // Spaced events first, first + stride, ... for count events
  task automatic train(bit thread, logic [PAGE_W-1:0] page, int first, int stride, int count);
    for (int k = 0; k < count; k++) spaced(thread, page, first + k * stride);
  endtask

  task automatic set_degree(int thread, int degree);
    pf_degree[4*thread+:4] = 4'(degree);
  endtask

  task automatic restart(string name);
    phase = name;
    quiet();
    req_ready = 1'b1;
    rst_n = 1'b0;
    tick(2);
    rst_n = 1'b1;
    pf_enable = 2'b11;
    pf_degree = {LW_PF_DEGREE_RESET, LW_PF_DEGREE_RESET};
    clear_seen();
  endtask

  // DIRECTED CHECKS
  logic [LINE_W-1:0] want[$];

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("tb_pf: cycle %0d (%s): %s", cycle, phase, what);
    end
  endfunction

  function automatic void want_run(logic [PAGE_W-1:0] page, int first, int last, int step);
    for (int index = first; step > 0 ? index <= last : index >= last; index += step)
      want.push_back(line_at(page, index));
  endfunction

  // Compares the requests taken from a thread with the wanted list, and clears both.
  function automatic void expect_lines(string what, int thread);
    bit same;
    same = got[thread].size() == want.size();
    for (int k = 0; same && k < want.size(); k++) same = got[thread][k] == want[k];
    if (!same) begin
      errors++;
      $error("tb_pf: cycle %0d (%s): %s: thread %0d took %0d requests, expected %0d", cycle, phase,
             what, thread, got[thread].size(), want.size());
      for (int k = 0; k < got[thread].size() || k < want.size(); k++)
        $display("  %0d: took %h expected %h", k, (k < got[thread].size()) ? got[thread][k] : {LINE_W{1'bx}},
                 (k < want.size()) ? want[k] : {LINE_W{1'bx}});
    end else begin
      $display("%s: %0d requests of thread %0d as expected", what, want.size(), thread);
    end
    got[thread].delete();
    want.delete();
  endfunction

  // Waits for the first request of a thread to be offered, and returns its cycle.
  task automatic wait_offer(int thread, output int when);
    int limit;
    limit = cycle + 100;
    while (first_offer[thread] < 0 && cycle < limit) tick();
    check(first_offer[thread] >= 0, $sformatf("no request of thread %0d offered", thread));
    when = first_offer[thread];
  endtask

  // SEQUENCES
  task automatic seq_strides();
    logic [PAGE_W-1:0] page;

    restart("stride +1 to the page end");
    page = 32'h0001_2345;
    set_degree(0, 4);
    set_degree(1, 6);
    train(0, page, 10, 1, 54);
    want_run(page, 14, 63, 1);
    expect_lines(phase, 0);
    expect_lines(phase, 1);

    restart("stride -1 to the page start");
    page = 32'h8765_4321;
    set_degree(0, 6);
    set_degree(1, 4);
    train(1, page, 50, -1, 51);
    want_run(page, 46, 0, -1);
    expect_lines(phase, 1);
    expect_lines(phase, 0);

    restart("stride +3 at DEGREE 2");
    page = 32'hFFFF_FFFE;
    set_degree(0, 2);
    set_degree(1, 7);
    train(0, page, 1, 3, 21);
    want_run(page, 13, 61, 3);
    expect_lines(phase, 0);

    restart("stride -5 at DEGREE 3");
    page = 32'h0000_0000;
    set_degree(0, 6);
    set_degree(1, 3);
    train(1, page, 60, -5, 13);
    want_run(page, 40, 0, -5);
    expect_lines(phase, 1);
  endtask

  task automatic seq_out_of_order();
    logic [PAGE_W-1:0] page;
    restart("out-of-order events");
    page = 32'h0BAD_F00D;
    train(0, page, 0, 2, 4);
    want_run(page, 8, 14, 2);
    expect_lines("stride +2 trained", 0);
    spaced(0, page, 5);  // against the stride, confidence 1
    spaced(0, page, 8);  // confidence 0, stride kept
    spaced(0, page, 10);
    spaced(0, page, 12);
    want_run(page, 16, 20, 2);
    expect_lines("stride +2 kept through two stray deltas", 0);
    spaced(0, page, 11);
    spaced(0, page, 10);
    spaced(0, page, 13);  // confidence 0, stride becomes +3
    spaced(0, page, 16);
    spaced(0, page, 19);
    want_run(page, 22, 31, 3);
    expect_lines("stride replaced at confidence 0", 0);
  endtask

  task automatic seq_degree();
    for (int d = 1; d <= DEGREE_MAX; d++) begin
      logic [PAGE_W-1:0] page;
      int                t;
      restart($sformatf("DEGREE %0d", d));
      page = 32'h00C0_FFEE ^ 32'(d << 20);
      t    = d % 2;
      set_degree(0, d);
      set_degree(1, d);
      train(t[0], page, 0, 1, 4);
      want_run(page, 4, 3 + d, 1);
      expect_lines(phase, t);
      spaced(t[0], page, 4);
      want_run(page, 4 + d, 4 + d, 1);
      expect_lines($sformatf("DEGREE %0d, one more event", d), t);
      if (d == DEGREE_MAX) begin
        set_degree(t, 2);
        train(t[0], page, 5, 1, 7);
        want_run(page, 13, 13, 1);
        expect_lines("DEGREE lowered from 8 to 2", t);
      end
    end
  endtask

  task automatic seq_lru();
    logic [PAGE_W-1:0] pages[9];
    logic [PAGE_W-1:0] other[8];
    logic [PAGE_W-1:0] fresh;
    pages = '{
        32'h0000_0040,
        32'h8000_0040,
        32'h0000_0041,
        32'h0001_0040,
        32'h0000_0000,
        32'hFFFF_FFFF,
        32'h7FFF_FFFF,
        32'h0000_0140,
        32'h4000_0040
    };

    restart("LRU with nine pages");
    for (int k = 0; k < 8; k++) train(1, pages[k], 8, 1, 3);
    spaced(1, pages[0], 10);  // delta 0, page 0 most recent
    spaced(0, pages[1], 10);  // thread 0 shares no LRU order
    spaced(0, pages[1], 11);
    spaced(1, pages[8], 8);  // replaces page 1
    spaced(1, pages[0], 11);
    spaced(1, pages[2], 11);
    spaced(1, pages[1], 11);  // allocates again over page 3
    spaced(1, pages[3], 11);  // allocates again over page 4
    spaced(1, pages[5], 11);
    want_run(pages[0], 12, 15, 1);
    want_run(pages[2], 12, 15, 1);
    want_run(pages[5], 12, 15, 1);
    expect_lines(phase, 1);
    expect_lines("LRU with nine pages, other thread", 0);

    // An entry replaced in a cycle where it issues
    restart("issuing entry replaced");
    for (int k = 0; k < 7; k++) other[k] = 32'h5000_0000 + 32'(k);
    other[7] = 32'h5000_0100;
    fresh = 32'h6000_0000;
    set_degree(0, 8);
    for (int k = 0; k < 7; k++) spaced(0, other[k], 20);
    train(0, other[7], 0, 1, 3);
    event_one(0, line_at(other[7], 3));  // confidence 2, issues for eight cycles
    event_two(0, line_at(other[0], 20), 0, line_at(other[1], 20));
    event_two(0, line_at(other[2], 20), 0, line_at(other[3], 20));
    event_two(0, line_at(other[4], 20), 0, line_at(other[5], 20));
    event_one(0, line_at(other[6], 20));
    event_one(0, line_at(fresh, 40));  // the issuing entry is now the LRU one
    tick(GAP);
    want_run(other[7], 4, 8, 1);
    expect_lines(phase, 0);
  endtask

  task automatic seq_pairs();
    logic [PAGE_W-1:0] page;
    logic [PAGE_W-1:0] page_b;

    restart("two events on one page");
    page = 32'h0000_7777;
    event_two(0, line_at(page, 10), 0, line_at(page, 11));  // pipe 1 sees pipe 0's new entry
    tick(GAP);
    event_two(0, line_at(page, 12), 0, line_at(page, 13));
    tick(GAP);
    want_run(page, 14, 17, 1);
    expect_lines("two events on one page, trained", 0);
    event_two(0, line_at(page, 15), 0, line_at(page, 14));  // two stray deltas in pipe order
    tick(GAP);
    event_two(0, line_at(page, 15), 0, line_at(page, 16));
    tick(GAP);
    want_run(page, 18, 20, 1);
    expect_lines("two events on one page, pipe order", 0);

    restart("two events on two pages");
    page   = 32'h0000_1000;
    page_b = 32'h0000_1001;
    for (int k = 0; k < 4; k++) begin
      event_two(1, line_at(page, k), 1, line_at(page_b, 63 - k));
      tick(GAP);
    end
    want_run(page, 4, 7, 1);
    want_run(page_b, 59, 56, -1);
    expect_lines(phase, 1);

    restart("two events across threads");
    page = 32'h2222_2222;
    for (int k = 0; k < 4; k++) begin
      event_two(0, line_at(page, k), 1, line_at(page, 20 + 2 * k));
      tick(GAP);
    end
    check(got_order.size() == 8, $sformatf("%0d requests taken, expected 8", got_order.size()));
    for (int k = 0; k < got_order.size(); k++)
      check(got_order[k] == k[0], $sformatf("request %0d from thread %0d, expected round robin from thread 0",
                                             k, got_order[k]));
    want_run(page, 4, 7, 1);
    expect_lines(phase, 0);
    want_run(page, 28, 34, 2);
    expect_lines(phase, 1);

    restart("two events across threads, swapped pipes");
    page = 32'h3333_3333;
    for (int k = 0; k < 4; k++) begin
      event_two(1, line_at(page, 40 - 2 * k), 0, line_at(page, 4 * k));
      tick(GAP);
    end
    want_run(page, 32, 26, -2);
    expect_lines(phase, 1);
    want_run(page, 16, 28, 4);
    expect_lines(phase, 0);
  endtask

  task automatic seq_enable();
    logic [PAGE_W-1:0] page;

    restart("enable cleared with requests queued");
    page = 32'h4444_0000;
    req_ready = 1'b0;
    train(0, page, 0, 1, 3);
    event_one(0, line_at(page, 3));
    tick(8);
    pf_enable[0] = 1'b0;
    tick();
    pf_enable[0] = 1'b1;
    check(drops_seen[0] == 4, $sformatf("%0d requests dropped, expected 4", drops_seen[0]));
    req_ready = 1'b1;
    tick(GAP);
    expect_lines("queue emptied by the enable", 0);
    spaced(0, page, 4);
    want_run(page, 8, 8, 1);
    expect_lines("front kept through the enable", 0);

    restart("events of a disabled thread");
    page = 32'h4444_0001;
    pf_enable = 2'b01;
    for (int k = 0; k < 4; k++) spaced(1, page, k, 1'b1);
    check(useful_seen[1] == 4, $sformatf("%0d useful events counted, expected 4", useful_seen[1]));
    pf_enable = 2'b11;
    tick(GAP);
    expect_lines("no training while disabled", 1);
    train(1, page, 4, 1, 4);
    want_run(page, 8, 11, 1);
    expect_lines("training after the enable", 1);
  endtask

  task automatic seq_wait();
    logic [PAGE_W-1:0] page;
    int                offered;

    restart("requests wait out 32 cycles");
    page = 32'h5555_0000;
    req_ready = 1'b0;
    train(1, page, 10, 1, 3);
    event_one(1, line_at(page, 13));
    tick(60);
    check(drops_seen[1] == 4, $sformatf("%0d requests dropped, expected 4", drops_seen[1]));
    check(first_drop[1] - first_offer[1] == WAIT - 1,
          $sformatf("first drop %0d cycles after the first offer, expected %0d",
                    first_drop[1] - first_offer[1], WAIT - 1));
    expect_lines(phase, 1);

    restart("request taken in its 32nd cycle");
    page = 32'h5555_0001;
    req_ready = 1'b0;
    train(0, page, 20, 1, 3);
    event_one(0, line_at(page, 23));
    wait_offer(0, offered);
    while (cycle < offered + WAIT - 1) tick();
    req_ready = 1'b1;
    tick(GAP);
    want_run(page, 24, 27, 1);
    expect_lines(phase, 0);
    check(drops_seen[0] == 0, $sformatf("%0d requests dropped, expected none", drops_seen[0]));

    restart("request dropped after its 32nd cycle");
    page = 32'h5555_0002;
    req_ready = 1'b0;
    train(0, page, 20, 1, 3);
    event_one(0, line_at(page, 23));
    wait_offer(0, offered);
    while (cycle < offered + WAIT) tick();
    req_ready = 1'b1;
    tick(GAP);
    want_run(page, 25, 27, 1);
    expect_lines(phase, 0);
    check(drops_seen[0] == 1, $sformatf("%0d requests dropped, expected 1", drops_seen[0]));
  endtask

  task automatic seq_full();
    logic [PAGE_W-1:0] page;
    int                offered;

    restart("queue full");
    page = 32'h6666_0000;
    set_degree(0, 8);
    req_ready = 1'b0;
    train(0, page, 0, 1, 4);
    check(drops_seen[0] == 4, $sformatf("%0d requests dropped, expected 4", drops_seen[0]));
    req_ready = 1'b1;
    tick(GAP);
    want_run(page, 4, 7, 1);
    expect_lines(phase, 0);

    restart("queue full while its head is taken");
    page = 32'h6666_0001;
    set_degree(0, 8);
    req_ready = 1'b0;
    train(0, page, 0, 1, 3);
    event_one(0, line_at(page, 3));
    wait_offer(0, offered);
    while (cycle < offered + QUEUE - 1) tick();
    req_ready = 1'b1;
    tick(GAP);
    want_run(page, 4, 7, 1);
    want_run(page, 9, 11, 1);
    expect_lines(phase, 0);
    check(drops_seen[0] == 1, $sformatf("%0d requests dropped, expected 1", drops_seen[0]));

    restart("full drop and age drop in one cycle");
    page = 32'h6666_0002;
    set_degree(1, 8);
    req_ready = 1'b0;
    for (int k = 0; k < 64; k++) event_one(1, line_at(page, k));
    tick(GAP);
    check(max_drops[1] == 2, $sformatf("at most %0d drops in a cycle, expected 2", max_drops[1]));
    tick(2 * WAIT);
    expect_lines(phase, 1);
  endtask

  task automatic seq_reset();
    logic [PAGE_W-1:0] page;

    restart("reset in the middle");
    page = 32'h7777_0000;
    train(1, page, 0, 1, 4);
    train(0, page, 0, 1, 4);  // thread 0 taken last
    want_run(page, 4, 7, 1);
    expect_lines("before the reset", 0);
    want_run(page, 4, 7, 1);
    expect_lines("before the reset", 1);
    req_ready = 1'b0;
    event_two(0, line_at(page, 4), 1, line_at(page, 4));
    tick(6);
    check(got_order.size() == 8, "requests before the reset");

    // Reset falls between clock edges, and events come in the first cycle after it.
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    tick(2);
    rst_n = 1'b1;
    clear_seen();
    req_ready = 1'b1;
    event_two(0, line_at(page, 0), 1, line_at(page, 40), 2'b11);
    tick(GAP);
    check(useful_seen[0] == 1 && useful_seen[1] == 1,
          $sformatf("useful events %0d and %0d, expected 1 and 1", useful_seen[0], useful_seen[1]));
    for (int k = 1; k < 4; k++) begin
      event_two(0, line_at(page, k), 1, line_at(page, 40 + k));
      tick(GAP);
    end
    check(drops_seen[0] == 0 && drops_seen[1] == 0, "requests dropped after the reset");
    check(got_order.size() == 8 && got_order[0] == 1'b0, "thread 0 not first after the reset");
    want_run(page, 4, 7, 1);
    expect_lines("after the reset", 0);
    want_run(page, 44, 47, 1);
    expect_lines("after the reset", 1);
  endtask

  // RANDOM PHASE
  logic [PAGE_W-1:0] pool[2][POOL];
  int                s_page[2][STREAMS];
  int                s_index[2][STREAMS];
  int                s_stride[2][STREAMS];

  function automatic void stream_start(int t, int s);
    s_page[t][s]   = pick(POOL);
    s_stride[t][s] = chance(80) ? 1 + pick(4) : 1 + pick(20);
    if (chance(50)) s_stride[t][s] = -s_stride[t][s];
    s_index[t][s] = pick(64);
  endfunction

  function automatic logic [LINE_W-1:0] random_line(int t);
    int s;
    int kind;
    int index;
    s    = pick(STREAMS);
    kind = pick(100);
    if (kind < 70) begin
      s_index[t][s] += s_stride[t][s];
      if (s_index[t][s] < 0 || s_index[t][s] > 63) begin
        stream_start(t, s);
      end
      index = s_index[t][s];
    end else if (kind < 80) begin
      index = s_index[t][s] + s_stride[t][s] * (2 + pick(2)) + pick(3) - 1;  // ahead of the stream
    end else if (kind < 86) begin
      index = s_index[t][s];
    end else if (kind < 96) begin
      return line_at(pool[t][pick(POOL)], pick(64));
    end else begin
      return LINE_W'({draw(), draw()});
    end
    return line_at(pool[t][s_page[t][s]], index < 0 ? 0 : index > 63 ? 63 : index);
  endfunction

  task automatic seq_random();
    int ready_pct;
    int event_pct;
    int pair_pct;

    restart("random");
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < POOL; k++) pool[t][k] = draw();
      for (int s = 0; s < STREAMS; s++) stream_start(t, s);
    end
    for (int k = 0; k < POOL / 2; k++) pool[1][k] = pool[0][k];  // some pages in both threads
    ready_pct = 100;
    event_pct = 50;
    pair_pct  = 30;

    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if (c % 700 == 0) begin
        case (pick(7))
          0: ready_pct = 100;
          1: ready_pct = 90;
          2: ready_pct = 60;
          3: ready_pct = 30;
          4: ready_pct = 8;
          5: ready_pct = 0;
          default: ready_pct = 100;
        endcase
        event_pct = 20 + pick(81);
        pair_pct  = pick(60);
      end
      if (c % 400 == 0 || chance(1)) set_degree(pick(2), 1 + pick(DEGREE_MAX));
      for (int t = 0; t < 2; t++) begin
        if (pf_enable[t] && pick(1000) < 4) pf_enable[t] = 1'b0;
        else if (!pf_enable[t] && chance(10)) pf_enable[t] = 1'b1;
      end
      if (c == RANDOM_CYCLES / 3 || c == 2 * RANDOM_CYCLES / 3) begin
        @(negedge clk);
        #3;
        rst_n = 1'b0;
        tick(1 + pick(3));
        rst_n = 1'b1;
      end

      req_ready = chance(ready_pct);
      for (int p = 0; p < 2; p++) begin
        bit t;
        if (chance(event_pct)) begin
          t = (p == 1 && chance(pair_pct)) ? trn_thread[0] : pick(2) == 1;
          trn_valid[p]  = 1'b1;
          trn_thread[p] = t;
          trn_line[p*LINE_W+:LINE_W] = random_line(int'(t));
          trn_useful[p] = chance(15);
        end else begin
          // fields of an idle pipe carry junk
          trn_valid[p]  = 1'b0;
          trn_thread[p] = pick(2) == 1;
          trn_line[p*LINE_W+:LINE_W] = LINE_W'({draw(), draw()});
          trn_useful[p] = chance(50);
        end
      end
      tick();
    end
    quiet();
    pf_enable = 2'b11;
    req_ready = 1'b1;
    tick(GAP);
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    bit          missed;
    seed = 32'h5F1D_2A43;
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    rand_state = mix64({32'(seed), 32'h5046_0000});
    $display("tb_pf: seed %0d", seed);
    clear_seen();

    #1 rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;

    seq_strides();
    seq_out_of_order();
    seq_degree();
    seq_lru();
    seq_pairs();
    seq_enable();
    seq_wait();
    seq_full();
    seq_reset();
    seq_random();

    $display("cover counters:");
    missed = 1'b0;
    for (int k = 0; k < COVERS; k++) begin
      $display("  %-40s %0d", cov_name[k], cov_count[k]);
      if (cov_count[k] == 0) missed = 1'b1;
    end
    check(!missed, "a cover counter is zero");
    if (errors != 0) $fatal(1, "tb_pf: %0d errors", errors);
    $display("PASS tb_pf");
    $finish;
  end

endmodule
