// PREFETCHER REGISTER ACCESS
// PF_CTRL as the register keeps a written value
function automatic longint unsigned pf_ctrl_kept(longint unsigned w);
  longint unsigned d0, d1;
  d0 = (w >> 4) & 15;
  d1 = (w >> 12) & 15;
  if (d0 == 0) d0 = 1;
  else if (d0 > 8) d0 = 8;
  if (d1 == 0) d1 = 1;
  else if (d1 > 8) d1 = 8;
  return (w & 64'h101) | (d0 << 4) | (d1 << 12);
endfunction

task automatic pf_write(longint unsigned w, string what);
  longint unsigned v;
  csr_write(LW_CSR_PF_CTRL, w);
  csr_read(LW_CSR_PF_CTRL, v);
  if (v != pf_ctrl_kept(w)) $fatal(1, "%s: PF_CTRL reads %h after a write of %h, expected %h", what, v, w, pf_ctrl_kept(w));
endtask

task automatic pf_counters(int t, output longint unsigned sent, output longint unsigned useful, output longint unsigned dropped);
  int base;
  base = t ? LW_CSR_PF_CNT_T1 : LW_CSR_PF_CNT_T0;
  csr_read(base + 8 * LW_PF_CNT_SENT, sent);
  csr_read(base + 8 * LW_PF_CNT_USEFUL, useful);
  csr_read(base + 8 * LW_PF_CNT_DROPPED, dropped);
endtask

task automatic pf_report(string what);
  longint unsigned s, u, d;
  for (int t = 0; t < 2; t++) begin
    pf_counters(t, s, u, d);
    $display("%s: thread %0d prefetches sent %0d, useful %0d, dropped %0d", what, t, s, u, d);
  end
endtask

// Thread 1 issues no load in these tests, so its prefetcher has nothing to train on.
task automatic pf_thread1_silent(string what);
  longint unsigned s, u, d;
  pf_counters(1, s, u, d);
  if (s != 0 || u != 0 || d != 0)
    $fatal(1, "%s: thread 1 issued no load, yet its counters read sent %0d, useful %0d, dropped %0d", what, s, u, d);
endtask

// ACQUIRE LOG
// A GetS is unclaimed when no load to its line had been issued and was still without its
// value in the cycle the acquire was taken. No directed test here flushes a load, so only
// a prefetch can send an unclaimed GetS.
int              pf_scan_next;
bit              pf_watching;
longint unsigned pf_get_line[$];
int              pf_get_cycle[$];
bit              pf_get_free[$];

// stream under test, for the page and distance rule of unclaimed GetS
tb_op            pf_stream[$];
bit              pf_stream_on;
int              pf_stream_dir;
int              pf_stream_degree;
int              pf_stream_next;
string           pf_stream_what;

function automatic bit pf_claimed(longint unsigned line);
  for (int t = 0; t < 2; t++)
    foreach (core.robq[t][i]) begin
      tb_op op;
      op = core.robq[t][i];
      if (op.kind == K_LD && (op.pa >> 6) == line && op.first_issue >= 0 && (!op.has_value || op.value_cycle >= cyc))
        return 1;
    end
  return 0;
endfunction

// Farthest line of the stream issued so far. Loads issue nearly in order, and none lies
// more than the LQ's depth beyond the oldest one not yet issued.
function automatic bit pf_stream_front(output longint unsigned front);
  bit any;
  while (pf_stream_next < pf_stream.size() && pf_stream[pf_stream_next].first_issue >= 0) pf_stream_next++;
  any = pf_stream_next > 0;
  front = any ? pf_stream[pf_stream_next - 1].pa >> 6 : 0;
  for (int i = pf_stream_next; i < pf_stream.size() && i < pf_stream_next + 2 * LQ_N; i++) begin
    longint unsigned l;
    if (pf_stream[i].first_issue < 0) continue;
    l = pf_stream[i].pa >> 6;
    if (!any || (pf_stream_dir > 0 ? l > front : l < front)) front = l;
    any = 1;
  end
  return any;
endfunction

// A prefetch lies ahead of the lines loaded so far, at most DEGREE lines beyond them and
// in their page. Lines already loaded stay in the cache while the stream is this short.
function automatic void pf_stream_check(longint unsigned line);
  longint unsigned front;
  if (!pf_stream_front(front))
    $fatal(1, "%s: unclaimed GetS for line %h before any load of the stream issued (cycle %0d)", pf_stream_what, line << 6, cyc);
  if ((line >> 6) != (front >> 6))
    $fatal(1, "%s: unclaimed GetS for line %h outside the page of the stream's front line %h (cycle %0d)",
           pf_stream_what, line << 6, front << 6, cyc);
  if (pf_stream_dir > 0 ? !(line > front && line - front <= pf_stream_degree) : !(line < front && front - line <= pf_stream_degree))
    $fatal(1, "%s: unclaimed GetS for line %h, the stream's front is line %h, DEGREE %0d (cycle %0d)",
           pf_stream_what, line << 6, front << 6, pf_stream_degree, cyc);
endfunction

function automatic void pf_scan();
  while (pf_scan_next < l2.acq_lines.size()) begin
    if (l2.acq_ops[pf_scan_next] == LW_ACQ_GETS) begin
      longint unsigned line;
      bit free;
      line = l2.acq_lines[pf_scan_next];
      free = !pf_claimed(line);
      pf_get_line.push_back(line);
      pf_get_cycle.push_back(cyc);
      pf_get_free.push_back(free);
      if (free && pf_stream_on) pf_stream_check(line);
    end
    pf_scan_next++;
  end
endfunction

// The scan runs in a process of its own, so a test's wait fork does not wait for it.
task automatic pf_watch();
  pf_scan_next = l2.acq_lines.size();
  pf_watching = 1;
endtask

always @(negedge clk) if (pf_watching) pf_scan();

// GetS in the log from entry from on, all or unclaimed only
function automatic int pf_gets_since(int from, bit free_only);
  int n;
  n = 0;
  for (int i = from; i < pf_get_line.size(); i++) if (!free_only || pf_get_free[i]) n++;
  return n;
endfunction

function automatic bit pf_line_free_get(longint unsigned line, int from);
  for (int i = from; i < pf_get_line.size(); i++) if (pf_get_line[i] == line && pf_get_free[i]) return 1;
  return 0;
endfunction

task automatic pf_wait_free_get(longint unsigned a, int from, string what, int limit = 3000);
  int start;
  start = cyc;
  while (!pf_line_free_get(line_of(a), from)) begin
    @(negedge clk);
    if (cyc - start > limit) $fatal(1, "%s: no prefetch GetS for line %h in %0d cycles", what, a, limit);
  end
endtask

// Four misses to lines 0 to 3 of a page, which the prefetcher follows with line 4. Each
// waits for the one before, because loads issued out of order give no steady stride.
task automatic pf_train4(longint unsigned page);
  for (int i = 0; i < 4; i++) begin
    tb_op op;
    op = ld(0, page + longint'(i) * 64, 3);
    wait_value(op);
  end
endtask

// DENSE STREAMS
// One thread loads every 8-byte word of a region in order. The rate is counted over the
// middle three quarters of the loads' value cycles.
task automatic pf_stream_run(longint unsigned base, int lines, int dir, int degree, string what,
                             output real rate, output int gets, output int free_gets);
  int first, n, lo, hi, cnt;
  int vc[$];
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_max = 0;
  pf_stream.delete();
  pf_stream_next = 0;
  pf_stream_dir = dir;
  pf_stream_degree = degree;
  pf_stream_what = what;
  pf_stream_on = 1;
  first = pf_get_line.size();
  n = lines * 8;
  for (int i = 0; i < n; i++) begin
    int k;
    k = dir > 0 ? i : n - 1 - i;
    pf_stream.push_back(ld(0, base + longint'(k) * 8, 3));
  end
  wait_core_idle(what);
  wait_l2_quiet(64);
  pf_stream_on = 0;
  foreach (pf_stream[i]) vc.push_back(pf_stream[i].value_cycle);
  vc.sort();
  lo = vc[n / 8];
  hi = vc[n - n / 8 - 1];
  cnt = 0;
  foreach (vc[i]) if (vc[i] >= lo && vc[i] <= hi) cnt++;
  rate = real'(cnt) / real'(hi - lo + 1);
  gets = pf_gets_since(first, 0);
  free_gets = pf_gets_since(first, 1);
  core.oldest_first = 0;
  core.burst = 0;
  core.backoff_max = 3;
endtask

// Sent, useful and unclaimed GetS of one run of thread 0, against the bounds of the counters.
function automatic void pf_judge_counts(string what, longint unsigned sent, longint unsigned useful, int gets, int free_gets);
  if (sent < free_gets)
    $fatal(1, "%s: sent counter rose by %0d, below the %0d GetS that no load was waiting for", what, sent, free_gets);
  if (sent > gets) $fatal(1, "%s: sent counter rose by %0d, above the %0d GetS on the link", what, sent, gets);
  if (useful > sent) $fatal(1, "%s: useful counter rose by %0d, above the %0d prefetches sent", what, useful, sent);
endfunction

task automatic t_pf_dense_stream();
  real off_rate, on_rate;
  int off_gets, off_free, on_gets, on_free;
  longint unsigned s0, u0, d0, s1, u1, d1;
  pf_stream_run(priv_base(0) + 64'h20_0000, 1024, 1, 8, "pf_dense_stream off", off_rate, off_gets, off_free);
  $display("pf_dense_stream: %0.3f loads/cycle with the prefetcher off, %0d GetS", off_rate, off_gets);
  if (off_free != 0) $fatal(1, "pf_dense_stream: %0d GetS with no load waiting while both enables were clear", off_free);
  pf_counters(0, s0, u0, d0);
  if (s0 != 0 || u0 != 0 || d0 != 0)
    $fatal(1, "pf_dense_stream: thread 0 counters read sent %0d, useful %0d, dropped %0d with the prefetcher off", s0, u0, d0);
  pf_write(64'h8181, "pf_dense_stream");
  pf_stream_run(priv_base(0) + 64'h30_0000, 1024, 1, 8, "pf_dense_stream on", on_rate, on_gets, on_free);
  pf_counters(0, s1, u1, d1);
  pf_thread1_silent("pf_dense_stream");
  $display("pf_dense_stream: %0.3f loads/cycle with the prefetcher off, %0.3f on at DEGREE 8, ratio %0.2f (target at least 1.5)",
           off_rate, on_rate, on_rate / off_rate);
  $display("pf_dense_stream: %0d GetS off, %0d GetS on of which %0d with no load waiting, sent %0d, useful %0d, dropped %0d",
           off_gets, on_gets, on_free, s1 - s0, u1 - u0, d1 - d0);
  pf_judge_counts("pf_dense_stream", s1 - s0, u1 - u0, on_gets, on_free);
  if (u1 == u0) $fatal(1, "pf_dense_stream: useful counter did not rise");
  if (on_rate < 1.5 * off_rate)
    $fatal(1, "pf_dense_stream: %0.3f loads/cycle on against %0.3f off, below 1.5 times", on_rate, off_rate);
endtask

task automatic t_pf_negative_stride();
  real rate;
  int gets, free_gets;
  longint unsigned s, u, d;
  pf_write(64'h4061, "pf_negative_stride");
  pf_stream_run(priv_base(0) + 64'h40_0000, 1024, -1, 6, "pf_negative_stride", rate, gets, free_gets);
  pf_counters(0, s, u, d);
  pf_thread1_silent("pf_negative_stride");
  $display("pf_negative_stride: %0.3f loads/cycle at DEGREE 6, %0d GetS of which %0d with no load waiting, sent %0d, useful %0d, dropped %0d",
           rate, gets, free_gets, s, u, d);
  pf_judge_counts("pf_negative_stride", s, u, gets, free_gets);
  if (free_gets == 0) $fatal(1, "pf_negative_stride: no GetS ahead of the descending stream");
  if (u == 0) $fatal(1, "pf_negative_stride: useful counter did not rise");
endtask

// VICTIM CHOSEN WHILE A PREFETCH LOOKS IT UP
// Thread 0 allocates into way 0 only, so the miss to Y must evict the dirty line X of the
// same set. Lines 8 to 11 of X's page train the prefetcher towards X (DEGREE 1), and Y's
// issue is swept from well before to after the last training load.
task automatic t_pf_victim_same_cycle();
  int seen_free;
  csr_write(LW_CSR_WAY_MASK_T0, 64'h01);
  pf_write(64'h4011, "pf_victim_same_cycle");
  seen_free = 0;
  for (int d = -34; d <= 10; d++) begin
    longint unsigned page, x, y, v;
    tb_op train[4];
    tb_op ly, lx;
    int c0, first, rel0, t3, y_issue, reports;
    page = priv_base(0) + 64'h50_0000 + longint'(d + 34) * 4096;
    x = page + 12 * 64;
    y = priv_base(0) + 64'h58_0000 + longint'(d + 34) * 4096 + 12 * 64;
    make_dirty(0, x + 8, 64'hD1D1_0000 + longint'(d + 34));
    rel0 = l2.rel_data_count.exists(line_of(x)) ? l2.rel_data_count[line_of(x)] : 0;
    first = pf_get_line.size();
    reports = core.ordv_count[0];
    set_manual(0, 1);
    for (int i = 0; i < 4; i++) train[i] = ld(0, page + longint'(8 + i) * 64, 3);
    ly = ld(0, y, 3);
    wait_dispatched(ly);
    c0 = cyc + 40;
    for (int c = c0 - 34; c <= c0 + 14; c++) begin
      wait_until_cycle(c);
      for (int i = 0; i < 4; i++) if (c == c0 + i) begin train[i].want_issue = 1; train[i].want_pipe = 0; end
      if (c == c0 + 3 + d) begin ly.want_issue = 1; ly.want_pipe = 1; end
    end
    while (ly.first_issue < 0 || train[3].first_issue < 0) @(negedge clk);
    t3 = train[3].first_issue;
    y_issue = ly.first_issue;
    set_manual(0, 0);
    wait_core_idle("victim sweep");
    wait_l2_quiet(16);
    if (pf_line_free_get(line_of(x), first)) seen_free++;
    if (l2.rel_data_count[line_of(x)] != rel0 + 1)
      $fatal(1, "pf_victim_same_cycle: dirty line %h left %0d times by ReleaseData after the miss to %h, expected once",
             x, l2.rel_data_count[line_of(x)] - rel0, y);
    lx = ld(0, x + 8, 3);
    wait_value(lx);
    v = model.rd_raw(x + 8, 8);
    if (lx.value != v) $fatal(1, "pf_victim_same_cycle: line %h reads %h after its eviction, the model expects %h", x, lx.value, v);
    // A prefetch of X that evicts Y before the older training loads have their values gets
    // Y reported on the order violation port, as for any eviction.
    $display("pf_victim_same_cycle: miss to Y issued %0d cycles after the last training load, X prefetched again %0s, %0d order reports",
             y_issue - t3, pf_line_free_get(line_of(x), first) ? "yes" : "no", core.ordv_count[0] - reports);
  end
  csr_write(LW_CSR_WAY_MASK_T0, 64'hFF);
  $display("pf_victim_same_cycle: 45 offsets, X fetched back by a prefetch after its write-back in %0d", seen_free);
endtask

// DEMAND LOAD MEETS A PREFETCH MSHR AT ITS LAST BEAT
// The load needs the beat that comes last and is placed from three cycles before to four
// after the cycle that beat is taken, as in merge_last_beat.
task automatic t_pf_merge_install();
  int seen[int];
  longint unsigned s0, u0, d0, s1, u1, d1;
  l2.gap_gnt = 0;
  l2.bp_acq = 0;
  l2.beat_gap = 0;
  l2.latency = 24;
  pf_write(64'h4011, "pf_merge_install");
  for (int round = 0; round < 2; round++)
    for (int d = -3; d <= 4; d++) begin
      longint unsigned page, p, off;
      tb_op b;
      int first, release_at, g, s3, start;
      page = priv_base(0) + 64'h60_0000 + longint'(round * 8 + d + 3) * 4096;
      p = page + 4 * 64;
      pf_counters(0, s0, u0, d0);
      first = pf_get_line.size();
      l2.hold_line[line_of(p)] = 1;
      pf_train4(page);
      pf_wait_free_get(p, first, "pf_merge_install");
      wait_cycles(l2.latency + 2);
      // the critical beat is named by bit 5 of the acquire, so the other beat is the last
      off = l2.last_acq_addr[line_of(p)][5] ? 8 : 40;
      set_manual(0, 1);
      b = ld(0, p + off, 3);
      wait_dispatched(b);
      release_at = cyc + 10;
      l2.grant_not_before[line_of(p)] = release_at;
      l2.hold_line.delete(line_of(p));
      wait_until_cycle(release_at + d - 3);
      b.want_issue = 1;
      b.want_pipe = round;
      while (b.first_issue < 0) @(negedge clk);
      set_manual(0, 0);
      wait_value(b, 2000);
      wait_core_idle("merge install");
      wait_l2_quiet(8);
      g = l2.beat_cycle[line_of(p)];
      s3 = b.first_issue + 2;
      pf_counters(0, s1, u1, d1);
      $display("pf_merge_install: line %h last beat taken in cycle %0d, load on pipe %0d with S3 %0d after it, answered kind %0d, useful +%0d",
               p, g, round, s3 - g, b.first_kind, u1 - u0);
      if (s3 <= g && b.first_kind != LW_RSP_MISS)
        $fatal(1, "pf_merge_install: %s met the fill %0d cycles after its last beat and was answered kind %0d cause %0d, expected miss",
               core.opname(b), s3 - g, b.first_kind, b.first_cause);
      if (s3 > g && b.first_kind != LW_RSP_DATA && !(b.first_kind == LW_RSP_REPLAY && b.first_cause == LW_RPL_BANK))
        $fatal(1, "pf_merge_install: %s met the line %0d cycles after its last beat and was answered kind %0d cause %0d, expected data",
               core.opname(b), s3 - g, b.first_kind, b.first_cause);
      if (b.value != model.rd_raw(b.pa, 8))
        $fatal(1, "pf_merge_install: %s returned %h, the model expects %h", core.opname(b), b.value, model.rd_raw(b.pa, 8));
      if (l2.acq_count[line_of(p)] != 1)
        $fatal(1, "pf_merge_install: line %h acquired %0d times, the load did not use the prefetch", p, l2.acq_count[line_of(p)]);
      if (u1 - u0 != 1) $fatal(1, "pf_merge_install: useful counter rose by %0d for the one load of the prefetched line", u1 - u0);
      seen[s3 - g] = 1;
      l2.grant_not_before.delete(line_of(p));
    end
  if (!seen.exists(0) || !seen.exists(1))
    $fatal(1, "pf_merge_install: no load met the prefetch MSHR in the cycle of its last beat or the cycle after");
endtask

// PROBE CROSSING A PREFETCH ACQUIRE
// The line is in I when the probe comes, so the answer is ProbeAck keeping I.
task automatic t_pf_probe_cross(int op, string what);
  longint unsigned s0, u0, d0, s1, u1, d1;
  pf_write(64'h4011, what);
  for (int k = 0; k < 4; k++) begin
    longint unsigned page, p;
    tb_probe pr;
    tb_op b;
    int first;
    page = priv_base(0) + 64'h68_0000 + longint'(op) * 64'h4_0000 + longint'(k) * 4096;
    p = page + 4 * 64;
    pf_counters(0, s0, u0, d0);
    first = pf_get_line.size();
    l2.hold_line[line_of(p)] = 1;
    pf_train4(page);
    pf_wait_free_get(p, first, what);
    pr = l2.push_probe(line_of(p), op, LW_REL_PACK, 0, 3);
    wait_probe(pr);
    if (!pr.acq_at_send) $fatal(1, "%s: probe of line %h was not sent while the prefetch GetS waited", what, p);
    if (pr.answer_op != LW_REL_PACK || pr.answer_param != 0)
      $fatal(1, "%s: probe of line %h in I answered op %0d param %0d, expected ProbeAck keeping I", what, p, pr.answer_op, pr.answer_param);
    l2.hold_line.delete(line_of(p));
    wait_l2_quiet(8);
    if (l2.ack_owed(line_of(p)) != null || l2.acq_by_line(line_of(p)) != null)
      $fatal(1, "%s: prefetch GetS for line %h not granted and acknowledged after the probe", what, p);
    b = ld(0, p + 16, 3);
    wait_value(b);
    wait_core_idle(what);
    pf_counters(0, s1, u1, d1);
    $display("%s: probe answered in cycle %0d, GetS sent in cycle %0d, load after the grant answered kind %0d, useful +%0d",
             what, pr.answer_cycle, pr.sent_cycle, b.first_kind, u1 - u0);
    if (b.value != model.rd_raw(b.pa, 8)) $fatal(1, "%s: %s returned %h, the model expects %h", what, core.opname(b), b.value, model.rd_raw(b.pa, 8));
    if (b.first_kind != LW_RSP_DATA) $fatal(1, "%s: load of the granted prefetched line %h answered kind %0d, expected data", what, p, b.first_kind);
    if (u1 - u0 != 1) $fatal(1, "%s: useful counter rose by %0d for the one load of the prefetched line", what, u1 - u0);
    if (l2.acq_count[line_of(p)] != 1) $fatal(1, "%s: line %h acquired %0d times", what, p, l2.acq_count[line_of(p)]);
  end
endtask

// FLOOR RESERVE REFUSES THREAD 0'S PREFETCHES
// Thread 1 misses without pause and holds the cap of 12 MSHRs, which leaves 4 free, the
// floor reserve of thread 0. Thread 0 trains its prefetcher with four demand misses, and
// its prefetch requests are refused. A refused prefetch must not open thread 0's fair-share
// window, which would hold thread 1 to 8 MSHRs.
int pf_t1_out_min;
int pf_t1_out_max;

function automatic int pf_t1_outstanding();
  int n;
  n = 0;
  foreach (l2.acqs[i])
    if (l2.acqs[i].state != 2 && (l2.acqs[i].line << 6) >= PRIV_BASE1 && (l2.acqs[i].line << 6) < SHARE_BASE) n++;
  return n;
endfunction

task automatic t_pf_reserve_refusal();
  longint unsigned s0, u0, d0, s1, u1, d1, dstart;
  bit watching;
  pf_write(64'h4081, "pf_reserve_refusal");
  l2.latency = 48;
  l2.jitter = 0;
  core.backoff_max = 0;
  // Oldest first, so a freed MSHR goes to the head load and the LQ never fills with answered
  // loads behind a replaying one, which would starve the stream of new misses.
  core.oldest_first = 1;
  for (int i = 0; i < 1500; i++) void'(ld(1, priv_base(1) + 64'h70_0000 + longint'(i) * 64, 3));
  pf_t1_out_max = 0;
  watching = 1;
  fork
    while (watching) begin
      int n;
      @(negedge clk);
      n = pf_t1_outstanding();
      if (n < pf_t1_out_min) pf_t1_out_min = n;
      if (n > pf_t1_out_max) pf_t1_out_max = n;
    end
  join_none
  wait_cycles(600);
  if (pf_t1_out_max != 12) $fatal(1, "pf_reserve_refusal: thread 1 reached %0d acquires outstanding, not its cap of 12", pf_t1_out_max);
  pf_counters(0, s0, u0, dstart);
  for (int k = 0; k < 3; k++) begin
    pf_counters(0, s0, u0, d0);
    pf_t1_out_min = 100;
    pf_train4(priv_base(0) + 64'h70_0000 + longint'(k) * 4096);
    wait_cycles(300);
    pf_counters(0, s1, u1, d1);
    $display("pf_reserve_refusal: burst %0d, thread 1 kept at least %0d acquires outstanding, thread 0 sent %0d and dropped %0d",
             k, pf_t1_out_min, s1 - s0, d1 - d0);
    if (pf_t1_out_min <= 8)
      $fatal(1, "pf_reserve_refusal: thread 1 fell to %0d acquires outstanding after thread 0's prefetches were refused", pf_t1_out_min);
    if (!core.thread_busy(1)) $fatal(1, "pf_reserve_refusal: thread 1's stream ended before burst %0d was judged", k);
  end
  watching = 0;
  if (d1 == dstart) $fatal(1, "pf_reserve_refusal: thread 0's dropped counter did not rise, no prefetch was refused");
  wait_core_idle("thread 1 stream");
  l2.latency = 24;
  core.backoff_max = 3;
  core.oldest_first = 0;
endtask

// CLEARING THE ENABLE
// The stream pauses, PF_CTRL is cleared and thread 0's MSHR occupancy is read in the next
// cycle. Every prefetch acquire after the write comes from an MSHR held at that read.
task automatic t_pf_enable_clear();
  tb_csr_req wr, occ, sent0, drop0;
  longint unsigned s1, u1, d1, s2, u2, d2;
  int first, start, after, after_sent;
  l2.latency = 60;
  pf_write(64'h4081, "pf_enable_clear");
  pf_stream.delete();
  pf_stream_next = 0;
  pf_stream_dir = 1;
  pf_stream_degree = 8;
  pf_stream_what = "pf_enable_clear";
  pf_stream_on = 1;
  first = pf_get_line.size();
  for (int i = 0; i < 400; i++) pf_stream.push_back(ld(0, priv_base(0) + 64'h78_0000 + longint'(i) * 16, 3));
  start = cyc;
  while (pf_gets_since(first, 1) < 6) begin
    @(negedge clk);
    if (cyc - start > 5000) $fatal(1, "pf_enable_clear: the stream drew no prefetch GetS");
  end
  set_manual(0, 1);
  wr = new();
  wr.write = 1;
  wr.addr = LW_CSR_PF_CTRL;
  wr.wdata = 64'h4040;
  occ = new();
  occ.addr = LW_CSR_CNT_T0 + 8 * LW_CNT_MSHR_OCC;
  sent0 = new();
  sent0.addr = LW_CSR_PF_CNT_T0 + 8 * LW_PF_CNT_SENT;
  drop0 = new();
  drop0.addr = LW_CSR_PF_CNT_T0 + 8 * LW_PF_CNT_DROPPED;
  csr.q.push_back(wr);
  csr.q.push_back(occ);
  csr.q.push_back(sent0);
  csr.q.push_back(drop0);
  while (!drop0.done) @(negedge clk);
  if (occ.taken_cycle != wr.taken_cycle + 1) $fatal(1, "pf_enable_clear: occupancy read %0d cycles after the write", occ.taken_cycle - wr.taken_cycle);
  after = pf_get_line.size();
  while (after > first && pf_get_cycle[after - 1] > wr.taken_cycle) after--;
  wait_cycles(100);
  pf_counters(0, s1, u1, d1);
  set_manual(0, 0);
  wait_core_idle("stream after the write");
  wait_l2_quiet(64);
  pf_stream_on = 0;
  pf_counters(0, s2, u2, d2);
  after_sent = s2 - sent0.rdata;
  $display("pf_enable_clear: write taken in cycle %0d with %0d MSHRs held, %0d GetS with no load waiting after it, sent +%0d, dropped %0d then %0d",
           wr.taken_cycle, occ.rdata, pf_gets_since(after, 1), after_sent, drop0.rdata, d2);
  if (pf_gets_since(after, 1) > occ.rdata)
    $fatal(1, "pf_enable_clear: %0d GetS with no load waiting after the write, thread 0 held %0d MSHRs", pf_gets_since(after, 1), occ.rdata);
  if (after_sent > occ.rdata) $fatal(1, "pf_enable_clear: sent counter rose by %0d after the write, thread 0 held %0d MSHRs", after_sent, occ.rdata);
  if (s2 != s1 || d2 != d1)
    $fatal(1, "pf_enable_clear: counters moved with the enable clear: sent %0d to %0d, dropped %0d to %0d", s1, s2, d1, d2);
  if (d2 < drop0.rdata) $fatal(1, "pf_enable_clear: dropped counter fell from %0d to %0d", drop0.rdata, d2);
  l2.latency = 24;
endtask

// RESET WITH PREFETCHES OUTSTANDING
task automatic t_pf_reset_mid();
  tb_csr_req r[$];
  tb_op a;
  int first, start;
  longint unsigned expv[7];
  l2.latency = 150;
  pf_write(64'h8181, "pf_reset_mid");
  first = pf_get_line.size();
  for (int t = 0; t < 2; t++)
    for (int i = 0; i < 960; i++) void'(ld(t, priv_base(t) + 64'h7C_0000 + longint'(i) * 8, 3));
  start = cyc;
  while (1) begin
    int waiting;
    @(negedge clk);
    waiting = 0;
    for (int i = first; i < pf_get_line.size(); i++)
      if (pf_get_free[i] && l2.acq_waiting(pf_get_line[i]) != null) waiting++;
    if (waiting >= 2) break;
    if (cyc - start > 5000) $fatal(1, "pf_reset_mid: never two prefetch GetS outstanding at once");
  end
  @(posedge clk);
  #3 rst_n = 1'b0;
  repeat (4) @(negedge clk);
  l2.latency = 24;
  a = ld(0, priv_base(0) + 64'h7D_0000, 3);
  expv[0] = 64'h4040;
  for (int i = 1; i < 7; i++) expv[i] = 0;
  for (int i = 0; i < 7; i++) begin
    tb_csr_req q;
    q = new();
    q.addr = i == 0 ? LW_CSR_PF_CTRL : (i < 4 ? LW_CSR_PF_CNT_T0 : LW_CSR_PF_CNT_T1) + 8 * ((i - 1) % 3);
    r.push_back(q);
  end
  @(posedge clk);
  core.prog[0].delete();
  core.prog[1].delete();
  core.prog[0].push_back(a);
  foreach (r[i]) csr.q.push_back(r[i]);
  rst_n <= 1'b1;
  wait_live();
  if (core.first_accept_cycle != release_cycle + 1)
    $fatal(1, "pf_reset_mid: dispatch in the first cycle after reset not taken (release %0d, first accept %0d)", release_cycle, core.first_accept_cycle);
  while (!r[6].done) @(negedge clk);
  if (r[0].taken_cycle != release_cycle + 1) $fatal(1, "pf_reset_mid: CSR read in the first cycle after reset not taken");
  foreach (r[i])
    if (r[i].rdata != expv[i]) $fatal(1, "pf_reset_mid: register %h reads %h after reset, expected %h", r[i].addr, r[i].rdata, expv[i]);
  wait_value(a);
  $display("pf_reset_mid: load dispatched in cycle %0d after the release in %0d, issued in %0d, answered kind %0d in %0d",
           a.disp_cycle, release_cycle, a.first_issue, a.first_kind, a.rsp_cycle);
  if (a.rsp_cycle != a.first_issue + 4)
    $fatal(1, "pf_reset_mid: load issued in cycle %0d answered in cycle %0d", a.first_issue, a.rsp_cycle);

  // prefetching again after the reset, judged by the L2 model
  pf_write(64'h8181, "pf_reset_mid");
  first = pf_get_line.size();
  for (int t = 0; t < 2; t++)
    for (int i = 0; i < 256; i++) void'(ld(t, priv_base(t) + 64'h7E_0000 + longint'(i) * 8, 3));
  wait_core_idle("stream after reset");
  wait_l2_quiet(64);
  $display("pf_reset_mid: %0d GetS after the reset, %0d with no load waiting", pf_gets_since(first, 0), pf_gets_since(first, 1));
  if (pf_gets_since(first, 1) == 0) $fatal(1, "pf_reset_mid: no prefetch GetS after the reset");
endtask

// RANDOM TRAFFIC WITH BOTH PREFETCHERS ON
task automatic t_random_pf(int mode);
  longint unsigned w, s[2], u[2], d[2];
  int gets;
  string what;
  what = $sformatf("random_pf%0d", mode);
  w = 64'h0101 | (longint'(1 + rnd(8)) << 4) | (longint'(1 + rnd(8)) << 12);
  pf_write(w, what);
  $display("%s: PF_CTRL %h", what, w);
  random_run(mode);
  gets = 0;
  foreach (l2.acq_ops[i]) if (l2.acq_ops[i] == LW_ACQ_GETS) gets++;
  for (int t = 0; t < 2; t++) begin
    pf_counters(t, s[t], u[t], d[t]);
    $display("%s: thread %0d sent %0d, useful %0d, dropped %0d", what, t, s[t], u[t], d[t]);
    if (u[t] > s[t]) $fatal(1, "%s: thread %0d useful counter %0d above its %0d prefetches sent", what, t, u[t], s[t]);
  end
  if (s[0] + s[1] > gets) $fatal(1, "%s: %0d prefetches sent, above the %0d GetS on the link", what, s[0] + s[1], gets);
endtask

task automatic run_pf_test(string name, output bit found);
  found = 1;
  case (name)
    "pf_dense_stream":      t_pf_dense_stream();
    "pf_negative_stride":   t_pf_negative_stride();
    "pf_victim_same_cycle": t_pf_victim_same_cycle();
    "pf_merge_install":     t_pf_merge_install();
    "pf_probe_cross_ton":   t_pf_probe_cross(LW_PRB_TON, "pf_probe_cross_ton");
    "pf_probe_cross_tos":   t_pf_probe_cross(LW_PRB_TOS, "pf_probe_cross_tos");
    "pf_reserve_refusal":   t_pf_reserve_refusal();
    "pf_enable_clear":      t_pf_enable_clear();
    "pf_reset_mid":         t_pf_reset_mid();
    "random_pf1":           t_random_pf(1);
    "random_pf2":           t_random_pf(2);
    "random_pf3":           t_random_pf(3);
    "random_pf4":           t_random_pf(4);
    default: found = 0;
  endcase
  if (!found) return;
  pf_watching = 0;
  if (name.substr(0, 6) != "random_") drain_and_check(0);
endtask
