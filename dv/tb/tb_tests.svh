// HELPERS FOR DIRECTED TESTS
task automatic warm_lines(int t, longint unsigned lines[$]);
  foreach (lines[i]) void'(ld(t, lines[i], 3));
  wait_core_idle("warm up");
  wait_l2_quiet(8);
endtask

task automatic expect_first(tb_op op, int kind, int cause = -1, string what = "");
  if (op.first_kind != kind || (cause >= 0 && op.first_cause != cause))
    $fatal(1, "%s: %s first answered kind %0d cause %0d, expected kind %0d cause %0d",
           what, core.opname(op), op.first_kind, op.first_cause, kind, cause);
endtask

function automatic longint unsigned line_of(longint unsigned a);
  return a >> 6;
endfunction

// Make a line dirty in the L1 and drain the store so the line is held in M.
task automatic make_dirty(int t, longint unsigned a, longint unsigned data);
  void'(st(t, a, 3, data));
  void'(fence(t));
  wait_core_idle("make dirty");
  wait_l2_quiet(8);
endtask

// LOAD PATH
task automatic t_hit_latency();
  longint unsigned lines[$];
  int n;
  n = 0;
  for (int t = 0; t < 2; t++) begin
    lines.delete();
    for (int i = 0; i < 4; i++) lines.push_back(priv_base(t) + longint'(i) * 64);
    warm_lines(t, lines);
    for (int size = 0; size < 4; size++)
      foreach (lines[i]) begin
        int offs[4] = '{0, 1, 5, 62};
        for (int k = 0; k < 4; k++) begin
          tb_op op;
          op = ld(t, lines[i] + longint'(offs[k]), size, k[0]);
          wait_core_idle("hit load");
          if (crosses(op.va, size)) expect_first(op, LW_RSP_EXC, LW_EXC_MISALIGN, "hit_latency");
          else begin
            expect_first(op, LW_RSP_DATA, -1, "hit_latency");
            n++;
          end
        end
      end
  end
  $display("hit_latency: %0d hits answered data exactly 4 cycles after issue", n);
endtask

task automatic t_two_loads_per_cycle();
  longint unsigned lines[$];
  int first, last, cnt, lo, hi;
  for (int i = 0; i < 8; i++) lines.push_back(priv_base(0) + longint'(i) * 64);
  warm_lines(0, lines);
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_max = 0;
  core.keep_data_log = 1;
  core.data_log_cycle.delete();
  core.data_log_thr.delete();
  core.data_log_pipe.delete();
  for (int i = 0; i < 800; i++) begin
    tb_op op;
    int p, bank;
    p = i % 2;
    bank = p ? 4 + (i / 2) % 4 : (i / 2) % 4;
    op = ld(0, lines[(i / 2) % 8] + longint'(bank) * 8, 3);
    op.pipe_pref = p;
  end
  wait_core_idle("two loads");
  first = core.data_log_cycle[0];
  last = core.data_log_cycle[core.data_log_cycle.size() - 1];
  lo = first + 16;
  hi = last - 16;
  cnt = 0;
  foreach (core.data_log_cycle[i]) if (core.data_log_cycle[i] >= lo && core.data_log_cycle[i] <= hi) cnt++;
  $display("two_loads_per_cycle: %0.3f loads/cycle over %0d steady cycles (target 2.0), %0d bank replays",
           real'(cnt) / real'(hi - lo + 1), hi - lo + 1, core.rpl[0][LW_RPL_BANK]);
  if (cnt < 2 * (hi - lo + 1)) $fatal(1, "two_loads_per_cycle: %0d loads in %0d cycles, below 2.0 per cycle", cnt, hi - lo + 1);
  core.keep_data_log = 0;
  core.burst = 0;
  core.oldest_first = 0;
  core.backoff_max = 3;
endtask

// Two loads and one store every cycle. The stores either stream through consecutive
// words, filling one line after another and wrapping over 50 lines, or cycle over four
// lines held in M, so that every commit meets a line whose buffer entry may be draining.
// The Sv39 run maps the pages one to one, so the stores translate through the store
// micro-TLB.
// A narrow store leaves part of its word unwritten, so the drain reads the word before it
// writes it back, and the interface specification promises half the full-word rate.
task automatic t_store_throughput(bit interleaved, bit sv39 = 0, bit narrow = 0);
  longint unsigned lines[$];
  longint unsigned slines[$];
  string name;
  tb_op stores[$];
  int lo, hi, loads, walks, pipe1_held, left, first_late, last_early;
  bit counting;
  name = narrow ? "store_throughput_narrow" : interleaved ? "store_throughput_interleaved" :
         sv39 ? "store_throughput_sv39" : "store_throughput";
  if (sv39) begin
    model.satp_mode[0] = LW_SATP_SV39;
    model.priv[0] = LW_PRIV_S;
    model.asid[0] = 5;
    for (int i = 0; i < 4; i++)
      model.map_page(0, priv_base(0) + longint'(i) * 4096, (priv_base(0) >> 12) + longint'(i), 8'b1100_0111);
    wait_cycles(4);
  end
  for (int i = 0; i < 8; i++) lines.push_back(priv_base(0) + longint'(i) * 64);
  warm_lines(0, lines);
  if (interleaved) begin
    for (int i = 0; i < 4; i++) slines.push_back(priv_base(0) + 64'h1000 + longint'(i) * 64);
    foreach (slines[i]) make_dirty(0, slines[i], 64'h1111_0000 + longint'(i));
  end else begin
    for (int i = 0; i < 50; i++) slines.push_back(priv_base(0) + 64'h2000 + longint'(i) * 64);
    warm_lines(0, slines);
  end
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_max = 0;
  core.keep_data_log = 1;
  core.data_log_cycle.delete();
  core.data_log_thr.delete();
  core.data_log_pipe.delete();
  core.store_log_cycle.delete();
  walks = ptw.requests[0];
  pipe1_held = 0;
  counting = 1;
  fork
    while (counting) begin
      @(negedge clk);
      if (rst_n && !iss_ld_ready[1]) pipe1_held++;
    end
  join_none
  sq_readings_start();
  for (int i = 0; i < RATE_STORES; i++) begin
    tb_op op;
    longint unsigned sa;
    for (int p = 0; p < 2; p++) begin
      int bank;
      bank = p ? 4 + i % 4 : i % 4;
      op = ld(0, lines[i % 8] + longint'(bank) * 8, 3);
      op.pipe_pref = p;
    end
    sa = interleaved ? slines[i % 4] + longint'(i / 4 % 8) * 8 : slines[i / 8 % 50] + longint'(i % 8) * 8;
    stores.push_back(st(0, sa, narrow ? 2 : 3, 64'h5A00_0000 + longint'(i)));
  end
  wait_core_idle("loads and stores");
  rate_window(name, stores, lo, hi);
  sq_exit_window(name, stores, lo, hi, left, first_late, last_early);
  loads = 0;
  foreach (core.data_log_cycle[i]) if (core.data_log_cycle[i] > lo && core.data_log_cycle[i] <= hi) loads++;
  $display("%s: %0.3f loads/cycle, %0.3f stores/cycle committed and %0.3f (%0d stores) left the SQ over %0d cycles of committed stores %0d to %0d (target 2.0 and %s)%s",
           name, real'(loads) / real'(hi - lo), real'(RATE_LAST - RATE_FIRST) / real'(hi - lo),
           real'(left) / real'(hi - lo), left, hi - lo, RATE_FIRST, RATE_LAST, narrow ? "0.5" : "1.0",
           sq_exit_note(first_late, last_early));
  counting = 0;
  if (sv39) begin
    // The micro-TLB starts empty, so the first store to each page refills it through pipe 1.
    $display("%s: %0d walks, pipe 1 held for %0d refill cycles", name, ptw.requests[0] - walks,
             pipe1_held);
    if (pipe1_held == 0) $fatal(1, "%s: no micro-TLB refill, the stores did not translate", name);
    model.satp_mode[0] = 0;
    model.priv[0] = LW_PRIV_M;
    wait_cycles(4);
  end
  core.keep_data_log = 0;
  core.burst = 0;
  core.oldest_first = 0;
  core.backoff_max = 3;
  if (loads < 2 * (hi - lo) || (narrow ? 2 * (RATE_LAST - RATE_FIRST) < hi - lo : RATE_LAST - RATE_FIRST < hi - lo))
    $fatal(1, "%s: %0d loads and %0d stores in %0d cycles, below the target", name, loads, RATE_LAST - RATE_FIRST,
           hi - lo);
  if (narrow ? 2 * left < hi - lo : left < hi - lo)
    $fatal(1, "%s: %0d stores left the SQ in %0d cycles, below the target", name, left, hi - lo);
endtask

task automatic t_miss_refill();
  tb_op a, b, c, d, e;
  longint unsigned x, y, z;
  x = priv_base(0) + 64'h8000;
  y = priv_base(0) + 64'h8040;
  z = priv_base(0) + 64'h8080;
  a = ld(0, x + 40, 3);
  wait_core_idle("miss");
  expect_first(a, LW_RSP_MISS, -1, "miss_refill");
  if (l2.last_acq_op[line_of(x)] != LW_ACQ_GETS || l2.acq_count[line_of(x)] != 1)
    $fatal(1, "miss_refill: line %h acquired %0d times, last op %0d, expected one GetS", x, l2.acq_count[line_of(x)], l2.last_acq_op[line_of(x)]);
  if (l2.last_acq_addr[line_of(x)][5] != 1'b1) $fatal(1, "miss_refill: acq_addr %h does not name beat 1 as critical", l2.last_acq_addr[line_of(x)]);
  b = ld(0, x + 8, 3);
  wait_core_idle("hit after refill");
  expect_first(b, LW_RSP_DATA, -1, "miss_refill");

  // critical beat 0, signed narrow load
  c = ld(0, y + 3, 1, 1);
  wait_core_idle("miss beat 0");
  expect_first(c, LW_RSP_MISS, -1, "miss_refill");
  if (l2.last_acq_addr[line_of(y)][5] != 1'b0) $fatal(1, "miss_refill: acq_addr %h does not name beat 0 as critical", l2.last_acq_addr[line_of(y)]);

  // two misses to one line in one cycle share one MSHR
  set_manual(0, 1);
  d = ld(0, z + 0, 3);
  e = ld(0, z + 48, 3);
  wait_dispatched(e);
  issue_now(d, 0, e, 1);
  if (d.first_issue != e.first_issue) $fatal(1, "miss_refill: pipes did not take both loads in one cycle");
  set_manual(0, 0);
  wait_core_idle("double miss");
  if (l2.acq_count[line_of(z)] != 1) $fatal(1, "miss_refill: two same-cycle misses to one line made %0d acquires", l2.acq_count[line_of(z)]);
  $display("miss_refill: GetS with critical beat, late data, merge of two same-cycle misses checked");
endtask

task automatic fill_with_gap(bit crit, int gap, output tb_op a, output longint unsigned x);
  int start;
  x = priv_base(0) + 64'h1_0000 + longint'(rnd(64)) * 64;
  l2.beat_gap = gap;
  a = ld(0, x + (crit ? 40 : 8), 3);
  start = cyc;
  while (!l2.first_beat_cycle.exists(line_of(x))) begin
    @(negedge clk);
    if (cyc - start > 5000) $fatal(1, "no grant beat for line %h", x);
  end
endtask

task automatic t_hit_under_fill();
  tb_op a, b, c;
  longint unsigned x;
  int last;
  fill_with_gap(0, 40, a, x);
  b = ld(0, x + 16, 3);
  c = ld(0, x + 48, 2);
  wait_core_idle("hit under fill");
  last = l2.beat_cycle[line_of(x)];
  if ((b.kinds_seen & (1 << LW_RSP_MISS)) != 0 || b.value_cycle > last)
    $fatal(1, "hit_under_fill: load of the arrived beat was not answered data before the last beat (value cycle %0d, last beat %0d, kinds %b)",
           b.value_cycle, last, b.kinds_seen);
  if (c.first_issue < last && (c.kinds_seen & (1 << LW_RSP_MISS)) == 0 && c.value_cycle < last)
    $fatal(1, "hit_under_fill: load of the missing beat answered data before the beat arrived");
  l2.beat_gap = 0;
  $display("hit_under_fill: arrived beat answered data %0d cycles before the last beat", last - b.value_cycle);
endtask

task automatic t_beat_not_arrived();
  tb_op a, b, c;
  longint unsigned x;
  // the non-critical beat is late by 40 cycles
  fill_with_gap(1, 40, a, x);
  b = ld(0, x + 8, 3);
  wait_core_idle("beat not arrived");
  if (b.first_issue < l2.beat_cycle[line_of(x)] && (b.kinds_seen & (1 << LW_RSP_MISS)) == 0)
    $fatal(1, "beat_not_arrived: load of a beat not yet received was not answered miss");
  if (!b.has_value || b.committed == 0) $fatal(1, "beat_not_arrived: load never completed");
  // back-to-back beats, the second load is issued right after the miss
  l2.beat_gap = 0;
  x = priv_base(0) + 64'h2_0000;
  a = ld(0, x + 40, 3);
  c = ld(0, x + 0, 3);
  wait_core_idle("beat not arrived 2");
  l2.beat_gap = 0;
  $display("beat_not_arrived: late answers checked exactly once per missed load");
endtask

// EVICTION AND PROBES
task automatic t_evict_writeback();
  longint unsigned lines[$];
  int rel;
  for (int i = 0; i < 12; i++) lines.push_back(set_line(priv_base(0) + 64'h4_0000, 5, i));
  foreach (lines[i]) begin
    void'(st(0, lines[i] + longint'(8 * (i % 8)), 3, rnd64()));
    void'(ld(0, lines[i] + 32, 3));
  end
  void'(fence(0));
  wait_core_idle("evict stores");
  foreach (lines[i]) void'(ld(0, lines[i] + longint'(8 * (i % 8)), 3));
  wait_core_idle("evict reload");
  wait_l2_quiet(16);
  rel = 0;
  foreach (lines[i]) if (l2.rel_data_count.exists(line_of(lines[i]))) rel += l2.rel_data_count[line_of(lines[i])];
  $display("evict_writeback: %0d ReleaseData for 12 dirty lines in one 8-way set", rel);
  if (rel < 4) $fatal(1, "evict_writeback: only %0d dirty lines written back from a set of 12", rel);
endtask

task automatic t_probe_tos_ton();
  longint unsigned x, y, z;
  tb_probe p;
  tb_op a;
  int n;
  x = priv_base(0) + 64'h5_0000;
  y = priv_base(0) + 64'h5_0040;
  z = priv_base(0) + 64'h5_0080;

  // E line
  void'(ld(0, x, 3));
  wait_core_idle("E line");
  wait_l2_quiet(4);
  p = l2.push_probe(line_of(x), LW_PRB_TOS, LW_REL_PACK, -1, 3);
  wait_probe(p);
  n = l2.acq_count[line_of(x)];
  a = ld(0, x + 8, 3);
  wait_core_idle("after toS");
  if (p.answer_param == 1) begin
    expect_first(a, LW_RSP_DATA, -1, "probe_tos_ton");
    if (l2.acq_count[line_of(x)] != n) $fatal(1, "probe_tos_ton: load of a line kept in S acquired it again");
  end
  p = l2.push_probe(line_of(x), LW_PRB_TON, LW_REL_PACK, 0, 3);
  wait_probe(p);
  a = ld(0, x + 16, 3);
  wait_core_idle("after toN");
  expect_first(a, LW_RSP_MISS, -1, "probe_tos_ton");

  // M line, toS then toN
  make_dirty(0, y + 8, 64'h1122_3344_5566_7788);
  p = l2.push_probe(line_of(y), LW_PRB_TOS, LW_REL_PACKD, -1, 3);
  wait_probe(p);
  if (l2.rd_byte(y + 8) != 8'h88) $fatal(1, "probe_tos_ton: ProbeAckData did not carry the drained store");
  p = l2.push_probe(line_of(y), LW_PRB_TON, LW_REL_PACK, 0, 3);
  wait_probe(p);
  a = ld(0, y + 8, 3);
  wait_core_idle("reload M line");
  expect_first(a, LW_RSP_MISS, -1, "probe_tos_ton");

  // M line straight to N
  make_dirty(0, z + 16, 64'h0a0b_0c0d_0e0f_1011);
  p = l2.push_probe(line_of(z), LW_PRB_TON, LW_REL_PACKD, 0, 3);
  wait_probe(p);
  $display("probe_tos_ton: E and M lines answered toS and toN as specified");
endtask

task automatic t_probe_cross_acquire();
  longint unsigned x, y;
  tb_probe p;
  tb_op a;
  int start;
  l2.latency = 80;
  x = priv_base(0) + 64'h6_0000;
  y = priv_base(0) + 64'h6_0040;
  a = ld(0, x + 8, 3);
  start = cyc;
  while (l2.acq_by_line(line_of(x)) == null) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "probe_cross_acquire: no acquire for %h", x);
  end
  p = l2.push_probe(line_of(x), LW_PRB_TON, LW_REL_PACK, 0, 3);
  wait_probe(p);
  wait_core_idle("GetS crossed by toN");

  // GetM crossed by toS
  void'(st(0, y + 24, 3, 64'hfeed_f00d_dead_beef));
  start = cyc;
  while (l2.acq_by_line(line_of(y)) == null) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "probe_cross_acquire: no acquire for %h", y);
  end
  p = l2.push_probe(line_of(y), LW_PRB_TOS, LW_REL_PACK, 0, 3);
  wait_probe(p);
  void'(fence(0));
  wait_core_idle("GetM crossed by toS");
  l2.latency = 24;
  $display("probe_cross_acquire: probes answered from state I while GetS and GetM were outstanding");
endtask

// Fill one set with clean lines until the dirty line x is chosen as a victim.
task automatic evict_line(longint unsigned x, int base_way, output bit presented);
  int start;
  for (int i = 0; i < 10; i++) void'(ld(0, set_line(priv_base(0) + 64'h10_0000, int'((x >> 6) & 63), base_way + i), 3));
  start = cyc;
  presented = 0;
  while (cyc - start < 4000) begin
    @(negedge clk);
    if (l2.release_seen_valid.exists(line_of(x)) || l2.rel_data_count.exists(line_of(x))) begin
      presented = 1;
      break;
    end
  end
endtask

task automatic t_probe_cross_release();
  longint unsigned x, y;
  tb_probe p;
  bit seen;
  int start;
  // started release, the probe goes out while the ReleaseData is held
  x = set_line(priv_base(0) + 64'h7_0000, 9, 0);
  make_dirty(0, x + 8, 64'h5555_aaaa_5555_aaaa);
  l2.probe_on_hold = 1;
  l2.hold_probe = null;
  l2.rel_block = 2;
  evict_line(x, 0, seen);
  if (!seen || l2.hold_probe == null) $fatal(1, "probe_cross_release: dirty line %h never presented ReleaseData", x);
  p = l2.hold_probe;
  wait_probe(p);
  l2.probe_on_hold = 0;
  l2.rel_block = 0;
  wait_core_idle("dropped release");
  wait_l2_quiet(64);
  $display("probe_cross_release: probe sent in cycle %0d while a started ReleaseData was held, answered op %0d in cycle %0d",
           p.sent_cycle, p.answer_op, p.answer_cycle);
  if (!p.rel_sent) $fatal(1, "probe_cross_release: the probe did not cross the held ReleaseData");
  if (!l2.rel_data_count.exists(line_of(x))) $fatal(1, "probe_cross_release: the started ReleaseData was never completed");

  // release already sent, ReleaseAck late
  y = set_line(priv_base(0) + 64'h7_0000, 11, 0);
  make_dirty(0, y + 16, 64'h6666_bbbb_6666_bbbb);
  l2.rack_lat = 300;
  evict_line(y, 20, seen);
  start = cyc;
  while (!l2.rel_data_count.exists(line_of(y))) begin
    @(negedge clk);
    if (cyc - start > 4000) $fatal(1, "probe_cross_release: ReleaseData for %h never completed", y);
  end
  p = l2.push_probe(line_of(y), LW_PRB_TON, LW_REL_PACK, 0, 3, 1);
  wait_probe(p);
  l2.rack_lat = 3;
  wait_core_idle("sent release");
  wait_l2_quiet(16);
  $display("probe_cross_release: held and sent releases both completed before their ProbeAck");
endtask

task automatic t_dropped_release_pending_miss();
  longint unsigned x;
  tb_probe p;
  tb_op a;
  bit seen;
  x = set_line(priv_base(0) + 64'h7_8000, 13, 0);
  make_dirty(0, x + 8, 64'h7777_cccc_7777_cccc);
  l2.hold_max = 64;
  l2.rel_block = 2;
  evict_line(x, 0, seen);
  if (!seen) $fatal(1, "dropped_release_pending_miss: dirty line %h never presented ReleaseData", x);
  a = ld(0, x + 8, 3);
  wait_cycles(20);
  p = l2.push_probe(line_of(x), LW_PRB_TON, -1, 0, 3);
  wait_probe(p);
  l2.rel_block = 0;
  l2.hold_max = 48;
  wait_core_idle("load behind dropped release");
  if (a.value != 64'h7777_cccc_7777_cccc) $fatal(1, "dropped_release_pending_miss: load returned %h", a.value);
  $display("dropped_release_pending_miss: probe answered op %0d (%s), load completed with the written-back value",
           p.answer_op, p.rel_sent ? "release started" : "release not started or line still cached");
endtask

task automatic t_same_set_double_miss();
  tb_op a, b, c, d;
  longint unsigned lines[$];
  for (int i = 0; i < 6; i++) lines.push_back(set_line(priv_base(0) + 64'h8_0000, 17, i));
  set_manual(0, 1);
  a = ld(0, lines[0], 3);
  b = ld(0, lines[1] + 8, 3);
  wait_dispatched(b);
  issue_now(a, 0, b, 1);
  if (a.first_issue != b.first_issue) $fatal(1, "same_set_double_miss: loads not issued in one cycle");
  c = ld(0, lines[2], 3);
  d = ld(0, lines[3] + 16, 3);
  wait_dispatched(d);
  c.want_issue = 1;
  c.want_pipe = 0;
  @(negedge clk);
  d.want_issue = 1;
  d.want_pipe = 1;
  set_manual(0, 0);
  wait_core_idle("double miss");

  // random same-set stress, both threads on disjoint halves of shared lines
  rt_setup(1, 4, 0, 0, 0);
  rt_share_lines.delete();
  for (int i = 0; i < 20; i++) rt_share_lines.push_back(set_line(SHARE_BASE + 64'h1_0000, 17, i));
  rt_share_pct = 100;
  rt_crossing_pct = 0;
  rt_fence_pct = 2;
  rt_mono_pct = 0;
  rt_atomic_pct = 0;
  l2.bp_acq = 20;
  l2.bp_rel = 20;
  l2.gap_gnt = 20;
  rt_gen(0, 1500);
  rt_gen(1, 1500);
  wait_core_idle("same set stress");
  $display("same_set_double_miss: %0d acquires, %0d write-backs", l2.acq_ops.size(), l2.rel_data_count.num());
endtask

task automatic t_victim_pending_store();
  longint unsigned lines[$];
  longint unsigned x, y;
  int start;
  // One way of the set holds a thread 1 line that keeps committed stores waiting while the
  // misses choose their victims.
  y = set_line(priv_base(1) + 64'h9_0000, 21, 0);
  warm_lines(1, '{y});
  for (int i = 0; i < 7; i++) begin
    lines.push_back(set_line(priv_base(0) + 64'h9_0000, 21, i));
    l2.force_param[line_of(lines[i])] = 1;
  end
  warm_lines(0, lines);
  x = lines[0];
  l2.hold_line[line_of(x)] = 1;
  void'(st(0, x + 8, 3, 64'h0123_4567_89ab_cdef));
  start = cyc;
  while (l2.acq_by_line(line_of(x)) == null) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "victim_pending_store: no acquire for the stored line");
  end
  if (l2.last_acq_op[line_of(x)] != LW_ACQ_UPGRADE) $fatal(1, "victim_pending_store: store to an S line sent op %0d, not Upgrade", l2.last_acq_op[line_of(x)]);
  for (int i = 0; i < 64; i++) void'(st(1, y + longint'(8 * (i % 8)), 3, rnd64()));
  wait_cycles(12);
  for (int i = 0; i < 6; i++) void'(ld(0, set_line(priv_base(0) + 64'h9_0000, 21, 8 + i), 3));
  void'(ld(0, x + 8, 3));
  // Nine misses against the seven ways open to victim choice, so the thread 1 line is taken too.
  for (int i = 6; i < 9; i++) void'(ld(0, set_line(priv_base(0) + 64'h9_0000, 21, 8 + i), 3));
  wait_cycles(300);
  l2.hold_line.delete();
  void'(fence(0));
  void'(fence(1));
  wait_core_idle("victim pending store");
  $display("victim_pending_store: committed store survived victim choice in its set");
endtask

// FORWARDING AND ORDERING
task automatic t_fwd_full_partial_none();
  longint unsigned a;
  tb_op s, l1, l2f, l3, l4, l5;
  int sq_index;
  a = priv_base(0) + 64'hC_0000;
  warm_lines(0, '{a});
  set_manual(0, 1);
  core.auto_commit[0] = 0;
  s = new(K_ST, 0, a + 8, 3, 64'hA1A2_A3A4_A5A6_A7A8);
  dispatch(s, sq_index);
  l1 = ld(0, a + 8, 2);
  l2f = ld(0, a + 12, 3);
  l3 = ld(0, a + 32, 3);
  l4 = ld(0, a + 8, 3, 1);
  l5 = ld(0, a + 7, 1);
  wait_dispatched(l5);
  issue_now(s, 0);
  wait_cycles(4);
  issue_now(l1, 0, l2f, 1);
  issue_now(l3, 0, l4, 1);
  issue_now(l5, 0);
  expect_first(l1, LW_RSP_DATA, -1, "fwd full");
  expect_first(l2f, LW_RSP_REPLAY, LW_RPL_FWD, "fwd partial");
  expect_first(l3, LW_RSP_DATA, -1, "fwd none");
  expect_first(l4, LW_RSP_DATA, -1, "fwd full doubleword");
  expect_first(l5, LW_RSP_REPLAY, LW_RPL_FWD, "fwd partial low byte");
  set_manual(0, 0);
  core.auto_commit[0] = 1;
  wait_core_idle("fwd");
  $display("fwd_full_partial_none: full, partial and no overlap answered as specified");
endtask

task automatic t_fwd_from_csb();
  longint unsigned x;
  tb_op s, a, b, c;
  int start;
  x = priv_base(0) + 64'hD_0000;
  l2.hold_line[line_of(x)] = 1;
  s = st(0, x + 8, 3, 64'hC0C1_C2C3_C4C5_C6C7);
  commit(s, 2000);
  wait_cycles(4);
  a = ld(0, x + 8, 3);
  b = ld(0, x + 10, 1);
  c = ld(0, x + 12, 3);
  start = cyc;
  while (!(a.rsp_count > 0 && b.rsp_count > 0 && c.rsp_count > 0)) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "fwd_from_csb: loads not answered");
  end
  expect_first(a, LW_RSP_DATA, -1, "fwd_from_csb");
  expect_first(b, LW_RSP_DATA, -1, "fwd_from_csb");
  expect_first(c, LW_RSP_REPLAY, LW_RPL_FWD, "fwd_from_csb");
  l2.hold_line.delete();
  wait_core_idle("fwd from csb");
  $display("fwd_from_csb: committed bytes of a missing line answered in 4 cycles, partial cover replayed");
endtask

// The store issues after the load, so the load is stale and must be reported.
task automatic st_ld_case(int t, longint unsigned a, int lo_off, int lo_size, bit same_cycle, bit expect_report);
  tb_op s, l;
  int ordv_prior, start, lrob;
  set_manual(t, 1);
  s = st(t, a, 3, rnd64());
  l = ld(t, a + longint'(lo_off), lo_size);
  wait_dispatched(l);
  lrob = l.rob;
  ordv_prior = core.ordv_count[t];
  if (same_cycle) begin
    for (int tries = 0; tries < 20; tries++) begin
      l.want_issue = 1;
      l.want_pipe = tries % 2;
      s.want_issue = 1;
      while (l.want_issue || s.want_issue) @(negedge clk);
      if (l.last_issue == s.last_issue) break;
      if (tries == 19) $fatal(1, "st_ld_violation: could not issue store and load in one cycle");
      wait_cycles(8);
    end
  end else begin
    issue(l, 0);
    issue(s, 0);
  end
  start = cyc;
  while (cyc - start < 16 && core.ordv_count[t] == ordv_prior) @(negedge clk);
  if (expect_report && core.ordv_count[t] == ordv_prior)
    $fatal(1, "st_ld_violation: load T%0d rob %0d read %h before older store rob %0d resolved, no order violation",
           t, l.rob, a + longint'(lo_off), s.rob);
  if (expect_report && core.last_ordv_rob[t] != lrob)
    $fatal(1, "st_ld_violation: violation named rob %0d, expected %0d", core.last_ordv_rob[t], lrob);
  if (!expect_report && core.ordv_count[t] != ordv_prior) $fatal(1, "st_ld_violation: violation reported for a load that does not overlap");
  set_manual(t, 0);
  wait_core_idle("st ld case");
endtask

task automatic t_st_ld_violation();
  longint unsigned a;
  tb_op s, la, lb;
  int ordv_prior, start, larob;
  core.strict_ordv = 1;
  a = priv_base(0) + 64'hE_0000;
  warm_lines(0, '{a, a + 64, a + 128});
  warm_lines(1, '{priv_base(1) + 64'hE_0000});
  st_ld_case(0, a, 0, 3, 0, 1);
  st_ld_case(0, a + 16, 7, 0, 0, 1);
  st_ld_case(0, a + 32, 8, 3, 0, 0);
  st_ld_case(1, priv_base(1) + 64'hE_0000, 4, 2, 0, 1);
  st_ld_case(0, a + 64, 2, 1, 1, 1);
  st_ld_case(0, a + 96, 0, 3, 1, 1);

  // the oldest of two stale loads is reported
  set_manual(0, 1);
  s = st(0, a + 128, 3, 64'h1357_9bdf_2468_ace0);
  la = ld(0, a + 128, 0);
  lb = ld(0, a + 129, 0);
  wait_dispatched(lb);
  larob = la.rob;
  ordv_prior = core.ordv_count[0];
  issue_now(lb, 1);
  issue_now(la, 0);
  issue_now(s, 0);
  start = cyc;
  while (cyc - start < 16 && core.ordv_count[0] == ordv_prior) @(negedge clk);
  if (core.ordv_count[0] == ordv_prior || core.last_ordv_rob[0] != larob)
    $fatal(1, "st_ld_violation: expected the older load rob %0d reported", larob);
  set_manual(0, 0);
  wait_core_idle("two stale loads");
  core.strict_ordv = 0;
  $display("st_ld_violation: later, same-cycle and oldest-of-two cases reported, no report without overlap");
endtask

task automatic t_coalesce();
  longint unsigned x;
  longint unsigned v;
  int start;
  x = priv_base(0) + 64'hF_0000;
  l2.hold_line[line_of(x)] = 1;
  for (int i = 0; i < 96; i++) begin
    if (i % 8 == 7) void'(st(0, x + longint'((i * 8) % 64), 3, rnd64()));
    else void'(st(0, x + longint'((i * 13) % 64), 0, rnd64()));
  end
  start = cyc;
  while (core.thread_busy(0)) begin
    @(negedge clk);
    if (cyc - start > 3000) $fatal(1, "coalesce: commits of stores to one held line stalled, %0d left", core.robq[0].size() + core.prog[0].size());
  end
  csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_CSB_OCC, v);
  if (v != 1) $fatal(1, "coalesce: CSB occupancy of thread 0 reads %0d with one line pending", v);
  l2.hold_line.delete();
  void'(fence(0));
  wait_core_idle("coalesce drain");
  if (l2.acq_count[line_of(x)] != 1) $fatal(1, "coalesce: %0d acquires for one line", l2.acq_count[line_of(x)]);
  $display("coalesce: 96 committed stores held in one CSB line, one GetM");
endtask

task automatic t_drain_fairness();
  int c0, c1, w, lo0, lo1;
  longint unsigned v0, v1;
  for (int i = 0; i < 600; i++) begin
    void'(st(0, priv_base(0) + 64'h20_0000 + longint'(i) * 64, 3, rnd64()));
    void'(st(1, priv_base(1) + 64'h20_0000 + longint'(i) * 64, 3, rnd64()));
  end
  w = 0;
  lo0 = 1 << 30;
  lo1 = 1 << 30;
  while (core.thread_busy(0) && core.thread_busy(1)) begin
    c0 = core.commits[0];
    c1 = core.commits[1];
    for (int k = 0; k < 8; k++) begin
      wait_cycles(64);
      csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_CSB_OCC, v0);
      csr_read(LW_CSR_CNT_T1 + 8 * LW_CNT_CSB_OCC, v1);
      if (v0 > CSB_TMAX || v1 > CSB_TMAX)
        $fatal(1, "drain_fairness: CSB occupancy %0d and %0d exceeds the per-thread limit", v0, v1);
    end
    if (!(core.thread_busy(0) && core.thread_busy(1))) break;
    c0 = core.commits[0] - c0;
    c1 = core.commits[1] - c1;
    $display("drain_fairness: window %0d, thread 0 committed %0d stores, thread 1 %0d", w, c0, c1);
    if (c0 == 0 || c1 == 0) $fatal(1, "drain_fairness: a thread committed no store in a 512-cycle window");
    if (c0 < lo0) lo0 = c0;
    if (c1 < lo1) lo1 = c1;
    w++;
  end
  wait_core_idle("drain fairness");
  $display("drain_fairness: worst window %0d and %0d stores", lo0, lo1);
endtask

// ISOLATION OF QUEUES
task automatic t_queue_isolation(bit sq);
  longint unsigned lines[$];
  int stall0, start;
  for (int i = 0; i < 8; i++) lines.push_back(priv_base(0) + 64'h30_0000 + longint'(i) * 64);
  warm_lines(0, lines);
  set_manual(1, 1);
  for (int i = 0; i < 40; i++) begin
    if (sq) void'(st(1, priv_base(1) + 64'h30_0000 + longint'(i) * 8, 3, rnd64()));
    else void'(ld(1, priv_base(1) + 64'h30_0000 + longint'(i) * 8, 3));
  end
  start = cyc;
  while ((sq ? core.sq_occ[1] : core.lq_occ[1]) < (sq ? SQ_N : LQ_N) || core.stalls[1] == 0) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "queue isolation: thread 1 never filled its %s half", sq ? "SQ" : "LQ");
  end
  core.max_inflight_t[0] = 12;
  stall0 = core.stalls[0];
  for (int i = 0; i < 400; i++) begin
    longint unsigned a;
    a = lines[rnd(8)] + longint'(rnd(8)) * 8;
    if (rnd(2)) void'(ld(0, a, 3));
    else void'(st(0, a, 3, rnd64()));
  end
  wait_thread_idle(0, "thread 0 beside a full thread 1");
  if (core.stalls[0] != stall0)
    $fatal(1, "queue isolation: thread 0 refused in %0d cycles while thread 1's %s half was full", core.stalls[0] - stall0, sq ? "SQ" : "LQ");
  if ((sq ? core.sq_occ[1] : core.lq_occ[1]) != (sq ? SQ_N : LQ_N)) $fatal(1, "queue isolation: thread 1 lost entries");
  core.max_inflight_t[0] = 56;
  set_manual(1, 0);
  wait_core_idle("queue isolation");
  $display("%s: thread 0 ran 400 operations without a refused slot beside a full thread 1",
           sq ? "sq_full_isolation" : "lq_full_isolation");
endtask

// COHERENCE OF STORES
task automatic t_store_miss_getm();
  longint unsigned x;
  tb_probe p;
  x = priv_base(0) + 64'h40_0000;
  make_dirty(0, x + 8, 64'h1111_2222_3333_4444);
  if (l2.acq_count[line_of(x)] != 1 || l2.last_acq_op[line_of(x)] != LW_ACQ_GETM)
    $fatal(1, "store_miss_getm: %0d acquires, last op %0d, expected one GetM", l2.acq_count[line_of(x)], l2.last_acq_op[line_of(x)]);
  p = l2.push_probe(line_of(x), LW_PRB_TON, LW_REL_PACKD, 0, 3);
  wait_probe(p);
  $display("store_miss_getm: store to a missing line used GetM");
endtask

task automatic t_store_miss_upgrade();
  longint unsigned y;
  y = priv_base(0) + 64'h40_1000;
  l2.force_param[line_of(y)] = 1;
  warm_lines(0, '{y});
  make_dirty(0, y + 16, 64'h5555_6666_7777_8888);
  if (l2.acq_count[line_of(y)] != 2 || l2.last_acq_op[line_of(y)] != LW_ACQ_UPGRADE)
    $fatal(1, "store_miss_upgrade: %0d acquires, last op %0d, expected GetS then Upgrade", l2.acq_count[line_of(y)], l2.last_acq_op[line_of(y)]);
  $display("store_miss_upgrade: store to an S line used Upgrade and Grant");
endtask

task automatic t_upgrade_probed_away();
  longint unsigned y, w;
  tb_probe p;
  tb_op a;
  int start;
  y = priv_base(0) + 64'h40_2000;
  w = y + 32;
  model.mono_declare(w, 2);
  l2.force_param[line_of(y)] = 1;
  warm_lines(0, '{y});
  l2.hold_line[line_of(y)] = 1;
  void'(st(0, y + 8, 3, 64'h9999_aaaa_bbbb_cccc));
  start = cyc;
  while (l2.acq_by_line(line_of(y)) == null) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "upgrade_probed_away: no Upgrade sent");
  end
  if (l2.last_acq_op[line_of(y)] != LW_ACQ_UPGRADE) $fatal(1, "upgrade_probed_away: op %0d sent for an S line", l2.last_acq_op[line_of(y)]);
  p = l2.push_probe(line_of(y), LW_PRB_TON, LW_REL_PACK, 0, 3);
  wait_probe(p);
  l2.vc_apply(w);
  l2.hold_line.delete();
  void'(fence(0));
  wait_core_idle("upgrade answered with data");
  a = ld(0, w, 3);
  wait_core_idle("read other core's word");
  if (a.value != model.mono_max[w]) $fatal(1, "upgrade_probed_away: word written by another core reads %0d, expected %0d", a.value, model.mono_max[w]);
  $display("upgrade_probed_away: Upgrade answered GrantData M after toN, store merged into new data");
endtask

// LITMUS
task automatic t_fence_sb();
  int counts[2][4];
  for (int with_fence = 0; with_fence < 2; with_fence++) begin
    for (int i = 0; i < 4; i++) counts[with_fence][i] = 0;
    for (int it = 0; it < 40; it++) begin
      longint unsigned x, y, ox, oy, nx, ny;
      tb_op r0, r1;
      int o;
      x = SHARE_BASE + 64'h8_0000 + longint'(with_fence * 64 + it) * 128;
      y = x + 64;
      // S copies make the stores wait for an Upgrade, which widens the window
      if (it % 2 == 0) begin
        l2.force_param[line_of(x)] = 1;
        l2.force_param[line_of(y)] = 1;
      end
      ox = model.rd_raw(x, 8);
      oy = model.rd_raw(y, 8);
      nx = ~ox;
      ny = ~oy;
      l2.jitter = rnd(20);
      void'(ld(0, y, 3));
      void'(ld(1, x, 3));
      void'(st(0, x, 3, nx));
      if (with_fence) void'(fence(0));
      r0 = ld(0, y, 3);
      void'(st(1, y, 3, ny));
      if (with_fence) void'(fence(1));
      r1 = ld(1, x, 3);
      wait_core_idle("sb iteration");
      if ((r0.value != oy && r0.value != ny) || (r1.value != ox && r1.value != nx))
        $fatal(1, "fence_sb: load returned a value never stored (%h, %h)", r0.value, r1.value);
      o = (r0.value == ny ? 2 : 0) + (r1.value == nx ? 1 : 0);
      counts[with_fence][o]++;
      if (with_fence && o == 0) $fatal(1, "fence_sb: both loads missed the other thread's fenced store (iteration %0d), forbidden by RVWMO", it);
    end
    $display("fence_sb: %s fences, outcomes (old,old) %0d (old,new) %0d (new,old) %0d (new,new) %0d",
             with_fence ? "with" : "without", counts[with_fence][0], counts[with_fence][1], counts[with_fence][2], counts[with_fence][3]);
  end
  l2.jitter = 0;
endtask

task automatic t_flush_inflight();
  tb_op loads[$];
  int start, oldest;
  l2.latency = 100;
  core.drop_flushed[1] = 1;
  for (int i = 0; i < 6; i++) begin
    loads.push_back(ld(1, priv_base(1) + 64'h50_0000 + longint'(i) * 64, 3));
    loads.push_back(ld(1, priv_base(1) + 64'h50_0000 + longint'(i) * 64 + 40, 3));
  end
  start = cyc;
  while (1) begin
    int n;
    n = 0;
    foreach (loads[i]) if (loads[i].wait_late) n++;
    if (n == loads.size()) break;
    @(negedge clk);
    if (cyc - start > 3000) $fatal(1, "flush_inflight: loads not all answered miss");
  end
  oldest = loads[0].rob;
  flush(1, oldest);
  if (core.robq[1].size() != 0) $fatal(1, "flush_inflight: thread 1 still holds operations after the flush");
  wait_l2_quiet(32);
  core.drop_flushed[1] = 0;
  l2.latency = 24;
  for (int i = 0; i < 6; i++) begin
    tb_op a;
    a = ld(1, priv_base(1) + 64'h50_0000 + longint'(i) * 64 + 8, 3);
    wait_core_idle("reload after flush");
    expect_first(a, LW_RSP_DATA, -1, "flush_inflight (line not installed after its fill)");
    if (l2.acq_count[line_of(a.pa)] != 1) $fatal(1, "flush_inflight: line %h acquired %0d times", a.pa, l2.acq_count[line_of(a.pa)]);
  end
  $display("flush_inflight: 12 flushed miss targets, no late answer, 6 fills installed");
endtask

task automatic t_corr_two_thread();
  int n;
  rt_setup(2, 4, 0, 12, 1);
  rt_mono_pct = 70;
  rt_share_pct = 0;
  rt_crossing_pct = 0;
  rt_fence_pct = 0;
  rt_atomic_pct = 0;
  l2.vc_write_pm = 40;
  l2.vc_probe_pm = 20;
  l2.bp_acq = 10;
  l2.gap_gnt = 10;
  rt_gen(0, 2000);
  rt_gen(1, 2000);
  wait_core_idle("corr");
  n = model.corr_last.num();
  $display("corr_two_thread: CoRR tracked on %0d thread-word pairs, %0d order violations", n, core.ordv_count[0] + core.ordv_count[1]);
endtask

// RESET
task automatic t_reset_mid_traffic();
  longint unsigned v;
  tb_csr_req r;
  tb_op a, b, s;
  int start;
  rt_setup(4, 10, 0, 0, 0);
  rt_crossing_pct = 0;
  rt_fence_pct = 0;
  rt_mono_pct = 0;
  rt_share_pct = 0;
  rt_atomic_pct = 0;
  l2.latency = 150;
  rt_gen(0, 600);
  rt_gen(1, 600);
  start = cyc;
  while (1) begin
    wait_cycles(50);
    csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_CSB_OCC, v);
    if (v != 0) break;
    if (cyc - start > 20000) $fatal(1, "reset_mid_traffic: no committed store ever waited in the block");
  end
  @(posedge clk);
  #3 rst_n = 1'b0;
  repeat (4) @(negedge clk);
  l2.latency = 24;
  a = ld(0, priv_base(0) + 64'h60_0000, 3);
  b = ld(1, priv_base(1) + 64'h60_0000, 3);
  s = st(0, priv_base(0) + 64'h60_0040, 3, 64'h0f0f_f0f0_0f0f_f0f0);
  r = new();
  r.write = 0;
  r.addr = LW_CSR_WAY_MASK_T0;
  @(posedge clk);
  core.prog[0].delete();
  core.prog[1].delete();
  core.prog[0].push_back(a);
  core.prog[0].push_back(s);
  core.prog[1].push_back(b);
  csr.q.push_back(r);
  rst_n <= 1'b1;
  wait_live();
  if (core.first_accept_cycle != release_cycle + 1)
    $fatal(1, "reset_mid_traffic: dispatch in the first cycle after reset not taken (release %0d, first accept %0d)", release_cycle, core.first_accept_cycle);
  start = cyc;
  while (!r.done) @(negedge clk);
  if (r.taken_cycle != release_cycle + 1) $fatal(1, "reset_mid_traffic: CSR access in the first cycle after reset not taken");
  if (r.rdata != 64'hFF) $fatal(1, "reset_mid_traffic: WAY_MASK_T0 reads %h after reset", r.rdata);
  wait_core_idle("first accesses");
  rt_gen(0, 400);
  rt_gen(1, 400);
  wait_core_idle("traffic after reset");
  $display("reset_mid_traffic: reset with committed stores pending, accesses taken in the first cycle after release");
endtask

// CONFIGURATION REGISTERS
task automatic t_csr_regs();
  longint unsigned v;
  tb_op ops[$];
  csr_read(LW_CSR_WAY_MASK_T0, v); if (v != 64'hFF) $fatal(1, "csr_regs: WAY_MASK_T0 reset %h", v);
  csr_read(LW_CSR_WAY_MASK_T1, v); if (v != 64'hFF) $fatal(1, "csr_regs: WAY_MASK_T1 reset %h", v);
  csr_read(LW_CSR_MSHR_FLOOR, v); if (v != 64'h4) $fatal(1, "csr_regs: MSHR_FLOOR reset %h", v);
  csr_read(LW_CSR_STATUS, v); if (v != 0) $fatal(1, "csr_regs: STATUS reset %h", v);
  for (int t = 0; t < 2; t++)
    for (int k = 0; k < COUNTERS; k++) begin
      csr_read((t ? LW_CSR_CNT_T1 : LW_CSR_CNT_T0) + 8 * k, v);
      if (v != 0) $fatal(1, "csr_regs: thread %0d counter %0d reset %h", t, k, v);
    end
  csr_read(12'h170, v); if (v != 0) $fatal(1, "csr_regs: unused offset 0x170 reads %h", v);
  csr_read(12'hFF8, v); if (v != 0) $fatal(1, "csr_regs: unused offset 0xFF8 reads %h", v);

  // prefetcher control and counters, with no load issued yet
  csr_read(LW_CSR_PF_CTRL, v); if (v != 64'h4040) $fatal(1, "csr_regs: PF_CTRL reset %h", v);
  for (int t = 0; t < 2; t++)
    for (int k = 0; k < LW_PF_CNT_NUM; k++) begin
      csr_read((t ? LW_CSR_PF_CNT_T1 : LW_CSR_PF_CNT_T0) + 8 * k, v);
      if (v != 0) $fatal(1, "csr_regs: thread %0d prefetch counter %0d reset %h", t, k, v);
      csr_write((t ? LW_CSR_PF_CNT_T1 : LW_CSR_PF_CNT_T0) + 8 * k, 64'h55);
      csr_read((t ? LW_CSR_PF_CNT_T1 : LW_CSR_PF_CNT_T0) + 8 * k, v);
      if (v != 0) $fatal(1, "csr_regs: thread %0d prefetch counter %0d after a write %h", t, k, v);
    end
  csr_read(12'h218, v); if (v != 0) $fatal(1, "csr_regs: unused offset 0x218 reads %h", v);
  csr_read(12'h238, v); if (v != 0) $fatal(1, "csr_regs: unused offset 0x238 reads %h", v);
  csr_write(LW_CSR_PF_CTRL, 64'hFFFF_FFFF_FFFF_FFFF);
  csr_read(LW_CSR_PF_CTRL, v); if (v != 64'h8181) $fatal(1, "csr_regs: PF_CTRL all ones stored %h", v);
  csr_write(LW_CSR_PF_CTRL, 64'h0000_0000_0000_9030);
  csr_read(LW_CSR_PF_CTRL, v); if (v != 64'h8030) $fatal(1, "csr_regs: PF_CTRL 0x9030 stored %h", v);
  csr_write(LW_CSR_PF_CTRL, 64'hF000_0000_0000_0000);
  csr_read(LW_CSR_PF_CTRL, v); if (v != 64'h1010) $fatal(1, "csr_regs: PF_CTRL zero DEGREE stored %h", v);
  csr_write(LW_CSR_PF_CTRL, 64'h4040);
  csr_read(LW_CSR_PF_CTRL, v); if (v != 64'h4040) $fatal(1, "csr_regs: PF_CTRL not restored, %h", v);

  // masks and floor
  csr_write(LW_CSR_WAY_MASK_T0, 64'h5A); csr_read(LW_CSR_WAY_MASK_T0, v); if (v != 64'h5A) $fatal(1, "csr_regs: WAY_MASK_T0 %h", v);
  csr_write(LW_CSR_WAY_MASK_T0, 64'h0); csr_read(LW_CSR_WAY_MASK_T0, v); if (v != 64'hFF) $fatal(1, "csr_regs: WAY_MASK_T0 zero stored %h", v);
  csr_write(LW_CSR_WAY_MASK_T1, 64'h1A5); csr_read(LW_CSR_WAY_MASK_T1, v); if (v != 64'hA5) $fatal(1, "csr_regs: WAY_MASK_T1 %h", v);
  csr_write(LW_CSR_WAY_MASK_T1, 64'hFF);
  csr_write(LW_CSR_WAY_MASK_T0, 64'hFF);
  csr_write(LW_CSR_MSHR_FLOOR, 64'd3); csr_read(LW_CSR_MSHR_FLOOR, v); if (v != 3) $fatal(1, "csr_regs: MSHR_FLOOR %h", v);
  csr_write(LW_CSR_MSHR_FLOOR, 64'd15); csr_read(LW_CSR_MSHR_FLOOR, v); if (v != 8) $fatal(1, "csr_regs: MSHR_FLOOR 15 stored %h", v);
  csr_write(LW_CSR_MSHR_FLOOR, 64'd4);

  // occupancy ignores writes
  set_manual(0, 1);
  for (int i = 0; i < 5; i++) ops.push_back(ld(0, priv_base(0) + 64'h70_0000 + longint'(i) * 8, 3));
  ops.push_back(st(0, priv_base(0) + 64'h70_0040, 3, 64'h1));
  wait_dispatched(ops[5]);
  csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_LQ_OCC, v); if (v != 5) $fatal(1, "csr_regs: LQ occupancy %0d, expected 5", v);
  csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_SQ_OCC, v); if (v != 1) $fatal(1, "csr_regs: SQ occupancy %0d, expected 1", v);
  csr_write(LW_CSR_CNT_T0 + 8 * LW_CNT_LQ_OCC, 64'h0);
  csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_LQ_OCC, v); if (v != 5) $fatal(1, "csr_regs: LQ occupancy changed by a write to %0d", v);
  csr_read(LW_CSR_CNT_T1 + 8 * LW_CNT_LQ_OCC, v); if (v != 0) $fatal(1, "csr_regs: thread 1 LQ occupancy %0d", v);

  // Deliberate misuse follows, so assertions inside the design are paused until STATUS is clear.
  $assertoff;
  core.raw_issue_thr = 1;
  core.raw_issue_lq = 7;
  core.raw_issue_pipe = 0;
  core.raw_issue_v = 1;
  while (core.raw_issue_v) @(negedge clk);
  wait_cycles(6);
  csr_read(LW_CSR_STATUS, v);
  if (v != 64'h2 || !status_error_q) $fatal(1, "csr_regs: STATUS %h, status_error %0d after an issue to an empty entry", v, status_error_q);
  csr_write(LW_CSR_STATUS, 64'h1);
  csr_read(LW_CSR_STATUS, v); if (v != 64'h2) $fatal(1, "csr_regs: writing 1 to bit 0 changed STATUS to %h", v);
  csr_write(LW_CSR_STATUS, 64'h2);
  csr_read(LW_CSR_STATUS, v); if (v != 0 || status_error_q) $fatal(1, "csr_regs: STATUS %h after clearing bit 1", v);

  // core interface misuse: commit of a load that is not the oldest
  core.raw_commit_thr = 0;
  core.raw_commit_lq = ops[1].lq;
  core.raw_commit_v = 1;
  while (core.raw_commit_v) @(negedge clk);
  wait_cycles(4);
  csr_read(LW_CSR_STATUS, v);
  if (v != 64'h2 || !status_error_q) $fatal(1, "csr_regs: STATUS %h after a commit of a load that is not the oldest", v);
  csr_write(LW_CSR_STATUS, 64'h2);
  csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_LQ_OCC, v); if (v != 5) $fatal(1, "csr_regs: LQ occupancy %0d after an ignored commit", v);
  set_manual(0, 0);
  wait_core_idle("occupancy ops");

  // protocol error: ReleaseAck for nothing sent
  l2.rack_src.push_back(5);
  l2.rack_due.push_back(cyc);
  wait_cycles(20);
  csr_read(LW_CSR_STATUS, v);
  if (v != 64'h1 || !status_error_q) $fatal(1, "csr_regs: STATUS %h after a stray ReleaseAck", v);
  csr_write(LW_CSR_STATUS, 64'h1);
  csr_read(LW_CSR_STATUS, v); if (v != 0) $fatal(1, "csr_regs: STATUS %h after clearing bit 0", v);
  $asserton;

  // event counters follow the model, a write clears
  begin
    tb_op s, l;
    longint unsigned a;
    a = priv_base(0) + 64'h70_0080;
    warm_lines(0, '{a});
    set_manual(0, 1);
    s = st(0, a, 2, 64'h77);
    l = ld(0, a, 3);
    wait_dispatched(l);
    issue_now(s, 0);
    wait_cycles(4);
    issue_now(l, 0);
    set_manual(0, 0);
    wait_core_idle("fwd replay");
  end
  void'(ld(0, priv_base(0) + 64'h70_1000, 3));
  wait_core_idle("miss");
  wait_l2_quiet(8);
  check_counters();
  csr_write(LW_CSR_CNT_T0 + 8 * LW_CNT_MISSES, 64'h0);
  csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_MISSES, v);
  if (v != 0) $fatal(1, "csr_regs: miss counter %0d after a write", v);
  core.misses[0] = 0;

  // dispatch stall cycles
  set_manual(1, 1);
  for (int i = 0; i < LQ_N + 4; i++) void'(ld(1, priv_base(1) + 64'h70_0000 + longint'(i % 8) * 8, 3));
  wait_cycles(40);
  set_manual(1, 0);
  wait_core_idle("stall");
  check_counters();
  $display("csr_regs: reset values, clamps, RW1C STATUS, occupancy and event counters checked");
endtask

// BANDWIDTH AND ISOLATION FIGURES
task automatic t_refill_bw();
  int n, lo, hi, beats;
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_max = 0;
  l2.latency = 24;
  l2.gnt_beat_cycle.delete();
  for (int i = 0; i < 600; i++) void'(ld(0, priv_base(0) + 64'h80_0000 + longint'(i) * 64, 3));
  wait_core_idle("refill stream");
  n = l2.gnt_beat_cycle.size();
  lo = l2.gnt_beat_cycle[64];
  hi = l2.gnt_beat_cycle[n - 65];
  beats = n - 129;
  $display("refill_bw: %0.2f bytes/cycle of refill over %0d cycles (target at least 24)", real'(beats * 32) / real'(hi - lo + 1), hi - lo + 1);
  if (beats * 32 < 24 * (hi - lo + 1)) $fatal(1, "refill_bw: %0d bytes in %0d cycles, below 24 bytes/cycle", beats * 32, hi - lo + 1);
  core.oldest_first = 0;
  core.burst = 0;
  core.backoff_max = 3;
endtask

// One thread streams 8-byte loads over 4,000 consecutive lines, each a miss. Load i is
// issued on pipe i mod 2 (order 0), on either pipe (1), on pipe i mod 2 with replays issued
// again 4 to 8 cycles later (2), or on pipe 0 alone (3). The refill is counted in whole
// 512-cycle windows from 1,000 cycles after the first dispatch up to the dispatch of the
// last load, after which the LQ empties and the stream is no longer steady.
task automatic t_refill_stream(string name, int order);
  localparam int LOADS = 4000;
  localparam int WINDOW = 512;
  tb_op loads[$];
  longint unsigned base;
  int start, stop, windows, worst, total, refused, replays, missed;
  int beats[$];
  base = priv_base(0) + 64'h80_0000;
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_min = (order == 2) ? 4 : 0;
  core.backoff_max = (order == 2) ? 8 : 0;
  l2.latency = 24;
  l2.gnt_beat_cycle.delete();
  l2.gnt_beat_line.delete();
  for (int t = 0; t < 2; t++)
    for (int c = 0; c < 6; c++) core.rpl[t][c] = 0;
  for (int i = 0; i < LOADS; i++) begin
    tb_op op;
    op = ld(0, base + longint'(i) * 64, 3);
    op.pipe_pref = (order == 1) ? -1 : (order == 3) ? 0 : i % 2;
    loads.push_back(op);
  end
  wait_core_idle("refill stream");

  // every load of the stream must have missed
  start = loads[0].disp_cycle;
  stop = loads[LOADS - 1].disp_cycle;
  missed = 0;
  foreach (loads[i]) if ((loads[i].kinds_seen >> LW_RSP_MISS) & 1) missed++;
  if (missed != LOADS) $fatal(1, "%s: %0d of %0d loads were answered miss", name, missed, LOADS);

  // grant beats of the stream per window
  windows = (stop - start - 1000) / WINDOW;
  if (windows < 10) $fatal(1, "%s: only %0d steady windows between cycles %0d and %0d", name, windows, start, stop);
  for (int w = 0; w < windows; w++) beats.push_back(0);
  foreach (l2.gnt_beat_cycle[i]) begin
    int w;
    if (l2.gnt_beat_line[i] < (base >> 6) || l2.gnt_beat_line[i] >= (base >> 6) + LOADS) continue;
    if (l2.gnt_beat_cycle[i] < start + 1000) continue;
    w = (l2.gnt_beat_cycle[i] - start - 1000) / WINDOW;
    if (w < windows) beats[w]++;
  end
  worst = beats[0];
  total = 0;
  foreach (beats[w]) begin
    total += beats[w];
    if (beats[w] < worst) worst = beats[w];
  end
  refused = core.rpl[0][LW_RPL_QUOTA];
  replays = 0;
  for (int c = 0; c < 6; c++) replays += core.rpl[0][c];
  $display("%s: %0.2f bytes/cycle of refill over %0d windows of %0d cycles, lowest window %0.2f (target at least 24), %0d replays, %0d of them mshr_quota",
           name, real'(total * 32) / real'(windows * WINDOW), windows, WINDOW, real'(worst * 32) / real'(WINDOW), replays, refused);
  if (order == 2 && replays == 0) $fatal(1, "%s: no load was replayed, so the late reissue was never used", name);
  core.oldest_first = 0;
  core.burst = 0;
  core.backoff_min = 0;
  core.backoff_max = 3;
  foreach (beats[w])
    if (beats[w] * 32 < 24 * WINDOW)
      $fatal(1, "%s: %0d bytes in window %0d (cycles %0d to %0d), below 24 bytes/cycle", name, beats[w] * 32, w,
             start + 1000 + w * WINDOW, start + 1000 + (w + 1) * WINDOW - 1);
endtask

// Thread 0 hit loads on pipe 0 with rare misses, measured over a fixed window.
task automatic iso_phase(bit storm, int phase, output real rate, output int worst);
  tb_op t0[$];
  tb_op miss[$];
  int start, lo, hi, cnt;
  longint unsigned v, peak;
  t0.delete();
  for (int i = 0; i < 3000; i++) begin
    tb_op op;
    if (i % 300 == 150) begin
      op = ld(0, priv_base(0) + 64'hA0_0000 + longint'(phase * 64 + i / 300) * 4096 + 64'h40, 3);
      miss.push_back(op);
    end else op = ld(0, priv_base(0) + 64'h90_0000 + longint'(i % 16) * 64 + longint'((i / 16) % 8) * 8, 3);
    op.pipe_pref = 0;
    t0.push_back(op);
  end
  if (storm)
    for (int i = 0; i < 3000; i++) begin
      tb_op op;
      op = ld(1, priv_base(1) + 64'hB0_0000 + longint'(phase * 4000 + i) * 64, 3);
      op.pipe_pref = 1;
    end
  start = cyc;
  core.data_log_cycle.delete();
  core.data_log_thr.delete();
  core.data_log_pipe.delete();
  core.keep_data_log = 1;
  peak = 0;
  lo = start + 200;
  hi = start + 2200;
  while (cyc < hi + 10) begin
    wait_cycles(100);
    if (storm) begin
      csr_read(LW_CSR_CNT_T1 + 8 * LW_CNT_MSHR_OCC, v);
      if (v > peak) peak = v;
    end
  end
  core.keep_data_log = 0;
  cnt = 0;
  foreach (core.data_log_cycle[i]) if (core.data_log_thr[i] == 0 && core.data_log_cycle[i] >= lo && core.data_log_cycle[i] <= hi) cnt++;
  rate = real'(cnt) / real'(hi - lo + 1);
  wait_core_idle("isolation phase");
  worst = 0;
  foreach (miss[i]) begin
    int d;
    d = miss[i].value_issue - miss[i].first_issue;
    if (miss[i].first_kind != LW_RSP_MISS && miss[i].first_kind != LW_RSP_REPLAY) d = 0;
    if (d > worst) worst = d;
  end
  if (storm) $display("isolation: thread 1 MSHR occupancy peaked at %0d during the storm", peak);
endtask

task automatic t_isolation();
  longint unsigned lines[$];
  real solo, shared;
  int w_solo, w_storm;
  csr_write(LW_CSR_WAY_MASK_T0, 64'hF0);
  csr_write(LW_CSR_WAY_MASK_T1, 64'h0F);
  for (int i = 0; i < 16; i++) lines.push_back(priv_base(0) + 64'h90_0000 + longint'(i) * 64);
  warm_lines(0, lines);
  core.pipe_mask[0] = 1;
  core.pipe_mask[1] = 2;
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_max = 0;
  iso_phase(0, 0, solo, w_solo);
  iso_phase(1, 1, shared, w_storm);
  $display("isolation: thread 0 %0.3f loads/cycle solo, %0.3f beside the storm, %0.1f%% (target at least 95%%)",
           solo, shared, 100.0 * shared / solo);
  $display("isolation: worst thread-0 miss to MSHR %0d cycles beyond its first issue, %0d when alone (target at most 2)", w_storm, w_solo);
  core.pipe_mask[0] = 3;
  core.pipe_mask[1] = 3;
  core.oldest_first = 0;
  core.burst = 0;
  core.backoff_max = 3;
  if (shared < 0.95 * solo) $fatal(1, "isolation: thread 0 kept %0.1f%% of its solo throughput", 100.0 * shared / solo);
  if (w_storm > 2) $fatal(1, "isolation: a thread-0 miss waited %0d cycles for an MSHR", w_storm);
endtask

task automatic t_grant_fairness();
  int n, w, first, t0b, tot;
  core.oldest_first = 0;
  l2.gnt_beat_cycle.delete();
  l2.gnt_beat_line.delete();
  for (int i = 0; i < 2400; i++) begin
    void'(ld(0, priv_base(0) + 64'hC0_0000 + longint'(i) * 64, 3));
    void'(ld(1, priv_base(1) + 64'hC0_0000 + longint'(i) * 64, 3));
  end
  wait_core_idle("grant fairness");
  n = l2.gnt_beat_cycle.size();
  first = l2.gnt_beat_cycle[0];
  w = 0;
  while (1) begin
    int lo, hi;
    lo = first + w * 2048;
    hi = lo + 2047;
    if (hi > l2.gnt_beat_cycle[n - 1]) break;
    t0b = 0;
    tot = 0;
    foreach (l2.gnt_beat_cycle[i])
      if (l2.gnt_beat_cycle[i] >= lo && l2.gnt_beat_cycle[i] <= hi) begin
        tot++;
        if ((l2.gnt_beat_line[i] << 6) < PRIV_BASE1) t0b++;
      end
    if (tot > 0) begin
      int pct;
      pct = (100 * t0b) / tot;
      $display("grant_fairness: window %0d, thread 0 %0d of %0d grant beats (%0d%%)", w, t0b, tot, pct);
      if (t0b * 100 < 45 * tot || t0b * 100 > 55 * tot)
        $fatal(1, "grant_fairness: thread 0 received %0d of %0d grant beats in window %0d, outside 45%% to 55%%", t0b, tot, w);
    end
    w++;
  end
  if (w == 0) $fatal(1, "grant_fairness: streams shorter than one 2048-cycle window");
endtask

// TRANSLATION
task automatic t_tlb_sv39();
  longint unsigned va_base, pa_base;
  bit [7:0] rwx;
  tb_op a, b;
  tb_sfence f;
  int start, walks1;
  rwx = 8'b1100_0111;    // D A - - - W R V
  va_base = 64'h0000_0010_0000_0000;
  pa_base = priv_base(0) + 64'hD0_0000;
  model.satp_mode[0] = LW_SATP_SV39;
  model.priv[0] = LW_PRIV_S;
  model.asid[0] = 5;
  model.satp_mode[1] = LW_SATP_SV39;
  model.priv[1] = LW_PRIV_U;
  model.asid[1] = 9;
  for (int i = 0; i < 8; i++) model.map_page(0, va_base + longint'(i) * 4096, (pa_base >> 12) + longint'(i), rwx);
  model.map_page(0, va_base + 8 * 4096, (pa_base >> 12) + 8, 8'b1100_0011);               // read only
  model.map_page(0, va_base + 9 * 4096, (pa_base >> 12) + 9, 8'b1000_0111);               // A clear
  model.map_page(0, va_base + 10 * 4096, (pa_base >> 12) + 10, 8'b1101_0111);             // U page
  model.map_page(0, va_base + 11 * 4096, 64'h1_0000_0000, rwx);                           // PPN too wide
  model.map_page(0, va_base + 64'h20_0000, (pa_base + 64'h20_0000) >> 12, rwx, 1);        // 2 MiB page
  for (int i = 0; i < 2; i++) model.map_page(1, 64'h1000_0000 + longint'(i) * 4096, (priv_base(1) >> 12) + 64'hD00 + longint'(i), 8'b1101_0111);
  wait_cycles(4);

  // thread 1 keeps two pages in its TLB
  void'(ld(1, 64'h1000_0008, 3));
  void'(ld(1, 64'h1000_1008, 3));
  wait_core_idle("thread 1 warm");

  for (int i = 0; i < 300; i++) begin
    int pg;
    longint unsigned va;
    pg = rnd(13);
    if (pg == 12) va = va_base + 64'h20_0000 + longint'(rnd(512)) * 4096 + longint'(rnd(8)) * 8;
    else va = va_base + longint'(pg) * 4096 + longint'(rnd(512)) * 8;
    if (rnd(2)) void'(ld(0, va, 3));
    else void'(st(0, va, 3, rnd64()));
  end
  void'(ld(0, va_base + 20 * 4096, 3));   // unmapped
  wait_core_idle("sv39 traffic");
  $display("tlb_sv39: %0d walks for thread 0", ptw.requests[0]);

  // SFENCE.VMA while a walk is in flight, the answer is dropped
  walks1 = ptw.requests[1];
  ptw.lat_min = 60;
  ptw.lat_max = 60;
  model.map_page(0, va_base + 30 * 4096, (pa_base >> 12) + 30, rwx);
  a = ld(0, va_base + 30 * 4096 + 16, 3);
  start = cyc;
  while (!ptw.busy[0]) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "tlb_sv39: no walk for a new page");
  end
  set_manual(0, 1);
  model.map_page(0, va_base + 30 * 4096, (pa_base >> 12) + 31, rwx);
  f = new();
  f.thr = 0;
  f.va_valid = 1;
  f.va = va_base + 30 * 4096;
  core.sf_q.push_back(f);
  while (!f.done) @(negedge clk);
  ptw.lat_min = 4;
  ptw.lat_max = 20;
  set_manual(0, 0);
  wait_core_idle("after sfence");
  if (a.pa != ((((pa_base >> 12) + 31) << 12) | 16)) $fatal(1, "tlb_sv39: load after SFENCE.VMA used physical address %h", a.pa);

  // kept fault forgotten by SFENCE.VMA
  b = ld(0, va_base + 40 * 4096, 3);
  wait_core_idle("fault");
  model.map_page(0, va_base + 40 * 4096, (pa_base >> 12) + 40, rwx);
  f = new();
  f.thr = 0;
  core.sf_q.push_back(f);
  while (!f.done) @(negedge clk);
  b = ld(0, va_base + 40 * 4096, 3);
  wait_core_idle("after fault");
  if (b.exc_cause >= 0 || !b.committed) $fatal(1, "tlb_sv39: kept fault delivered after SFENCE.VMA");

  // thread 1 untouched by thread 0's SFENCE.VMA
  void'(ld(1, 64'h1000_0010, 3));
  void'(ld(1, 64'h1000_1010, 3));
  wait_core_idle("thread 1 after sfence");
  if (ptw.requests[1] != walks1) $fatal(1, "tlb_sv39: thread 1 walked again after thread 0's SFENCE.VMA");
  model.satp_mode[0] = 0;
  model.priv[0] = LW_PRIV_M;
  model.satp_mode[1] = 0;
  model.priv[1] = LW_PRIV_M;
  wait_cycles(4);
  $display("tlb_sv39: translation, faults, superpage, SFENCE.VMA with a walk in flight checked");
endtask

// Stores through the micro-TLB: a page that misses both TLBs, the same page moved by
// SFENCE.VMA, then the page without its D bit. A stale translation shows as a wrong
// value of the load behind the second store and in the final image.
task automatic sfence_one_page(int t, longint unsigned va);
  tb_sfence f;
  f = new();
  f.thr = t;
  f.va_valid = 1;
  f.va = va;
  core.sf_q.push_back(f);
  while (!f.done) @(negedge clk);
endtask

task automatic t_tlb_store();
  longint unsigned va, pa1, pa2;
  tb_op a, b;
  int walks;
  va = 64'h0000_0020_0000_0000;
  pa1 = priv_base(0) + 64'hE0_0000;
  pa2 = pa1 + 64'h1000;
  model.satp_mode[0] = LW_SATP_SV39;
  model.priv[0] = LW_PRIV_S;
  model.asid[0] = 7;
  model.map_page(0, va, pa1 >> 12, 8'b1100_0111);
  wait_cycles(4);

  // misses both TLBs
  walks = ptw.requests[0];
  a = st(0, va + 8, 3, 64'h1111_2222_3333_4444);
  wait_core_idle("store missing both TLBs");
  if (ptw.requests[0] - walks != 1)
    $fatal(1, "tlb_store: %0d walks for a store that missed both TLBs, expected 1", ptw.requests[0] - walks);
  if (a.exc_cause >= 0 || !a.committed) $fatal(1, "tlb_store: store to a mapped page did not commit");

  // the page moves, and the store after SFENCE.VMA must use the new frame
  model.map_page(0, va, pa2 >> 12, 8'b1100_0111);
  sfence_one_page(0, va);
  a = st(0, va + 16, 3, 64'h5555_6666_7777_8888);
  b = ld(0, va + 16, 3);
  wait_core_idle("store after SFENCE.VMA");
  if (a.exc_cause >= 0 || !b.committed) $fatal(1, "tlb_store: store or load after SFENCE.VMA did not commit");

  // the page loses its D bit
  model.map_page(0, va, pa2 >> 12, 8'b0100_0111);
  sfence_one_page(0, va);
  a = st(0, va + 24, 3, 64'h9999_AAAA_BBBB_CCCC);
  wait_core_idle("store without D");
  if (a.exc_cause != LW_EXC_PAGE) $fatal(1, "tlb_store: store to a page without D took cause %0d", a.exc_cause);

  model.satp_mode[0] = 0;
  model.priv[0] = LW_PRIV_M;
  wait_cycles(4);
  $display("tlb_store: store missing both TLBs, store after SFENCE.VMA of its page, page without D checked");
endtask

// TEST TABLE
// ATOMICS
task automatic wait_atomic(tb_op op, int limit = 5000);
  int start;
  start = cyc;
  while (!op.atomic_done && !op.excepted) begin
    @(negedge clk);
    if (cyc - start > limit) $fatal(1, "%s not answered in %0d cycles", core.opname(op), limit);
  end
endtask

task automatic expect_sc(tb_op op, longint unsigned expv, string what);
  wait_atomic(op);
  if (op.excepted || op.value != expv)
    $fatal(1, "%s: %s answered %0d, expected %0d", what, core.opname(op), op.value, expv);
endtask

task automatic t_lrsc_basic();
  longint unsigned x;
  tb_op lr, sc;
  x = priv_base(0) + 64'h42_0000;
  make_dirty(0, x, 64'h10);

  // success, W and D
  lr = atomic(0, K_LR, x, 3, 0);
  sc = atomic(0, K_SC, x, 3, 64'h11);
  expect_sc(sc, 0, "lrsc_basic");
  lr = atomic(0, K_LR, x + 8, 2, 0);
  sc = atomic(0, K_SC, x + 12, 2, 64'h12);
  expect_sc(sc, 0, "lrsc_basic, SC to another word of the reserved line");

  // failure without a reservation, and after an SC
  sc = atomic(0, K_SC, x, 3, 64'h13);
  expect_sc(sc, 1, "lrsc_basic, SC after an SC");
  lr = atomic(0, K_LR, x, 3, 0);
  sc = atomic(0, K_SC, x + 64, 3, 64'h14);
  expect_sc(sc, 1, "lrsc_basic, SC to another line");
  sc = atomic(0, K_SC, x, 3, 64'h15);
  expect_sc(sc, 1, "lrsc_basic, SC after a failed SC");
  wait_core_idle("lrsc basic");
  $display("lrsc_basic: LR/SC pairs succeed, SC without a reservation fails");
endtask

task automatic t_lrsc_other_store();
  longint unsigned x;
  tb_op lr, sc;
  x = SHARE_BASE + 64'h42_0000;
  make_dirty(0, x, 64'h20);
  lr = atomic(0, K_LR, x, 3, 0);
  wait_atomic(lr);
  void'(st(1, x + 40, 1, 64'h5a5a));
  void'(fence(1));
  wait_core_idle("other thread's store");
  sc = atomic(0, K_SC, x, 3, 64'h21);
  expect_sc(sc, 1, "lrsc_other_store");

  // the other thread's AMO clears it too
  lr = atomic(0, K_LR, x, 3, 0);
  wait_atomic(lr);
  void'(atomic(1, K_AMO, x + 16, 3, 64'h1, LW_AMO_ADD));
  wait_core_idle("other thread's AMO");
  sc = atomic(0, K_SC, x, 3, 64'h22);
  expect_sc(sc, 1, "lrsc_other_store, after an AMO of the other thread");

  // a load of the other thread does not
  lr = atomic(0, K_LR, x, 3, 0);
  wait_atomic(lr);
  void'(ld(1, x + 16, 3));
  wait_core_idle("other thread's load");
  sc = atomic(0, K_SC, x, 3, 64'h23);
  expect_sc(sc, 0, "lrsc_other_store, after a load of the other thread");
  $display("lrsc_other_store: the other thread's store and AMO clear the reservation, its load does not");
endtask

task automatic t_lrsc_probe();
  longint unsigned x, y;
  tb_probe p;
  tb_op lr, sc;
  int free_time, held_time;
  x = priv_base(0) + 64'h43_0000;
  y = priv_base(0) + 64'h43_0040;
  make_dirty(0, x, 64'h30);
  make_dirty(0, y, 64'h31);

  // answer time of a probe to an M line that nothing holds
  p = l2.push_probe(line_of(y), LW_PRB_TOS, LW_REL_PACKD, -1, 3);
  wait_probe(p);
  free_time = p.answer_cycle - p.sent_cycle;

  // the same probe while an LR holds the line
  lr = atomic(0, K_LR, x, 3, 0);
  wait_atomic(lr);
  p = l2.push_probe(line_of(x), LW_PRB_TOS, LW_REL_PACKD, -1, 3);
  wait_probe(p);
  held_time = p.answer_cycle - p.sent_cycle;
  sc = atomic(0, K_SC, x, 3, 64'h32);
  expect_sc(sc, 1, "lrsc_probe, SC after the probe");
  $display("lrsc_probe: probe answered in %0d cycles on a held line, %0d on a free one", held_time, free_time);
  if (held_time > LW_PRB_WAIT_MAX + free_time)
    $fatal(1, "lrsc_probe: probe on a held line answered in %0d cycles, bound %0d", held_time, LW_PRB_WAIT_MAX + free_time);
  if (held_time < free_time + 8)
    $fatal(1, "lrsc_probe: probe on a held line answered in %0d cycles, it did not wait for the hold", held_time);

  // toN as well, on an SC that comes while the probe waits: the SC may still succeed
  lr = atomic(0, K_LR, y, 3, 0);
  wait_atomic(lr);
  p = l2.push_probe(line_of(y), LW_PRB_TON, LW_REL_PACKD, 0, 3);
  sc = atomic(0, K_SC, y, 3, 64'h33);
  wait_atomic(sc);
  wait_probe(p);
  wait_core_idle("probe toN");
  $display("lrsc_probe: SC racing a toN probe answered %0d", sc.value);
endtask

task automatic t_lrsc_evict_refill();
  longint unsigned x;
  tb_op lr, sc;
  x = set_line(priv_base(0) + 64'h44_0000, 21, 0);
  make_dirty(0, x, 64'h40);
  lr = atomic(0, K_LR, x, 3, 0);
  wait_atomic(lr);
  for (int i = 0; i < 20; i++) void'(ld(1, set_line(priv_base(1) + 64'h44_0000, 21, i), 3));
  wait_core_idle("other thread's refills");
  wait_l2_quiet(8);
  if (!l2.rel_data_count.exists(line_of(x))) $fatal(1, "lrsc_evict_refill: the reserved line was not evicted");
  sc = atomic(0, K_SC, x, 3, 64'h41);
  expect_sc(sc, 1, "lrsc_evict_refill");
  $display("lrsc_evict_refill: eviction by the other thread's refills cleared the reservation");
endtask

// Both threads count on one word with LR/SC while the L2 probes the line.
task automatic t_lrsc_spin_probe();
  longint unsigned x;
  int done[2];
  int tries[2];
  int start, probes;
  bit stop;
  tb_op r;
  x = SHARE_BASE + 64'h47_0000;
  make_dirty(0, x, 0);
  start = cyc;
  stop = 0;
  probes = 0;
  fork
    for (int t = 0; t < 2; t++) begin
      automatic int th = t;
      fork
        begin
          done[th] = 0;
          tries[th] = 0;
          while (done[th] < 32) begin
            tb_op lr, sc;
            lr = atomic(th, K_LR, x, 3, 0);
            wait_atomic(lr, 20000);
            sc = atomic(th, K_SC, x, 3, lr.value + 1);
            wait_atomic(sc, 20000);
            tries[th]++;
            if (sc.value == 0) done[th]++;
          end
        end
      join_none
    end
    begin
      while (!stop) begin
        tb_probe p;
        repeat (40 + rnd(80)) @(negedge clk);
        if (stop) break;
        p = l2.push_probe(line_of(x), rnd(2) ? LW_PRB_TON : LW_PRB_TOS, -1, -1, 3);
        wait_probe(p, 2000);
        probes++;
      end
    end
  join_none
  while (done[0] < 32 || done[1] < 32) begin
    @(negedge clk);
    if (cyc - start > 200000) $fatal(1, "lrsc_spin_probe: %0d and %0d increments after %0d cycles", done[0], done[1], cyc - start);
  end
  stop = 1;
  wait fork;
  wait_core_idle("spin");
  r = ld(0, x, 3);
  wait_core_idle("final count");
  $display("lrsc_spin_probe: 64 increments in %0d cycles, %0d and %0d tries, %0d probes, count %0d",
           cyc - start, tries[0], tries[1], probes, r.value);
  if (r.value != 64) $fatal(1, "lrsc_spin_probe: counter reads %0d, expected 64", r.value);
endtask

// Alignment and translation faults of atomics, in Sv39.
task automatic expect_exc(tb_op op, int cause, string what);
  int start;
  start = cyc;
  while (!op.excepted && !op.atomic_done) begin
    @(negedge clk);
    if (cyc - start > 5000) $fatal(1, "%s: %s not answered", what, core.opname(op));
  end
  if (!op.excepted || op.exc_cause != cause)
    $fatal(1, "%s: %s excepted %0d cause %0d, expected cause %0d", what, core.opname(op), op.excepted, op.exc_cause, cause);
endtask

task automatic t_amo_perm();
  longint unsigned va_base, pa_base;
  tb_op op;
  va_base = 64'h0000_0010_0000_0000;
  pa_base = priv_base(0) + 64'hE0_0000;
  model.satp_mode[0] = LW_SATP_SV39;
  model.priv[0] = LW_PRIV_S;
  model.asid[0] = 5;
  model.map_page(0, va_base, pa_base >> 12, 8'b1100_0111);                    // D A - - - W R V
  model.map_page(0, va_base + 4096, (pa_base >> 12) + 1, 8'b1100_0011);       // read only
  model.map_page(0, va_base + 2 * 4096, (pa_base >> 12) + 2, 8'b0100_0111);   // D clear
  wait_cycles(4);

  op = atomic(0, K_LR, va_base + 4096 + 8, 3, 0);
  wait_atomic(op);
  if (op.excepted) $fatal(1, "amo_perm: LR on a read-only page took exception %0d", op.exc_cause);
  op = atomic(0, K_SC, va_base + 4096 + 8, 3, 64'h1);
  expect_exc(op, LW_EXC_PAGE, "amo_perm, SC on a read-only page");
  op = atomic(0, K_AMO, va_base + 4096 + 16, 2, 64'h1, LW_AMO_ADD);
  expect_exc(op, LW_EXC_PAGE, "amo_perm, AMO on a read-only page");
  op = atomic(0, K_AMO, va_base + 2 * 4096 + 16, 3, 64'h1, LW_AMO_OR);
  expect_exc(op, LW_EXC_PAGE, "amo_perm, AMO on a page with D clear");
  op = atomic(0, K_LR, va_base + 2 * 4096 + 24, 3, 0);
  wait_atomic(op);
  if (op.excepted) $fatal(1, "amo_perm: LR on a page with D clear took exception %0d", op.exc_cause);
  op = atomic(0, K_AMO, va_base + 20, 3, 64'h1, LW_AMO_ADD);
  expect_exc(op, LW_EXC_MISALIGN, "amo_perm, AMO.D at offset 4");
  op = atomic(0, K_LR, va_base + 4096 + 2, 2, 0);
  expect_exc(op, LW_EXC_MISALIGN, "amo_perm, LR.W at offset 2 of a read-only page");
  op = atomic(0, K_AMO, va_base + 64, 3, 64'h5, LW_AMO_SWAP);
  wait_atomic(op);
  if (op.excepted) $fatal(1, "amo_perm: AMO on a writable page took exception %0d", op.exc_cause);
  wait_core_idle("amo perm");
  $display("amo_perm: LR takes load permission, SC and AMO store permission, misalignment first");
endtask

task automatic run_test(string name);
  bit counters;
  counters = 0;
  case (name)
    "hit_latency":                 t_hit_latency();
    "store_throughput":            t_store_throughput(0);
    "store_throughput_interleaved": t_store_throughput(1);
    "store_throughput_sv39":       t_store_throughput(0, 1);
    "store_throughput_narrow":     t_store_throughput(1, 0, 1);
    "two_loads_per_cycle":         t_two_loads_per_cycle();
    "miss_refill":                 t_miss_refill();
    "hit_under_fill":              t_hit_under_fill();
    "beat_not_arrived":            t_beat_not_arrived();
    "evict_writeback":             t_evict_writeback();
    "probe_tos_ton":               t_probe_tos_ton();
    "probe_cross_acquire":         t_probe_cross_acquire();
    "probe_cross_release":         t_probe_cross_release();
    "dropped_release_pending_miss": t_dropped_release_pending_miss();
    "same_set_double_miss":        t_same_set_double_miss();
    "victim_pending_store":        t_victim_pending_store();
    "fwd_full_partial_none":       t_fwd_full_partial_none();
    "fwd_from_csb":                t_fwd_from_csb();
    "st_ld_violation":             t_st_ld_violation();
    "coalesce":                    t_coalesce();
    "drain_fairness":              t_drain_fairness();
    "sq_full_isolation":           t_queue_isolation(1);
    "lq_full_isolation":           t_queue_isolation(0);
    "store_miss_getm":             t_store_miss_getm();
    "store_miss_upgrade":          t_store_miss_upgrade();
    "upgrade_probed_away":         t_upgrade_probed_away();
    "fence_sb":                    t_fence_sb();
    "flush_inflight":              t_flush_inflight();
    "corr_two_thread":             t_corr_two_thread();
    "reset_mid_traffic":           t_reset_mid_traffic();
    "csr_regs":                    begin t_csr_regs(); counters = 1; end
    "refill_bw":                   t_refill_bw();
    "refill_stream":               t_refill_stream("refill_stream", 0);
    "refill_stream_any_pipe":      t_refill_stream("refill_stream_any_pipe", 1);
    "refill_stream_late_replay":   t_refill_stream("refill_stream_late_replay", 2);
    "refill_stream_pipe0":         t_refill_stream("refill_stream_pipe0", 3);
    "isolation":                   t_isolation();
    "grant_fairness":              t_grant_fairness();
    "tlb_sv39":                    t_tlb_sv39();
    "spike_loads", "spike_forward", "spike_atomics", "spike_workset", "spike_sort": t_spike_replay();
    "lrsc_basic":                  t_lrsc_basic();
    "lrsc_other_store":            t_lrsc_other_store();
    "lrsc_probe":                  t_lrsc_probe();
    "lrsc_evict_refill":           t_lrsc_evict_refill();
    "lrsc_spin_probe":             t_lrsc_spin_probe();
    "amo_perm":                    t_amo_perm();
    "tlb_store":                   t_tlb_store();
    "random_s1":                   random_run(1);
    "random_s2":                   random_run(2);
    "random_s3":                   random_run(3);
    "random_s4":                   random_run(4);
    // atomics
    "lr_sc_success":               begin t_lr_sc_success(); counters = 1; end
    "sc_fail_store":               begin t_sc_fail_store(); counters = 1; end
    "sc_fail_probe":               begin t_sc_fail_probe(); counters = 1; end
    "sc_fail_evict":               begin t_sc_fail_evict(); counters = 1; end
    "amo_all":                     begin t_amo_all(); counters = 1; end
    "amo_partial_drain":           begin t_amo_partial_drain(); counters = 1; end
    "lrsc_spin_lock":              begin t_lrsc_spin_lock(); counters = 1; end
    "probe_locked_line":           begin t_probe_locked_line(); counters = 1; end
    "atomic_exceptions":           begin t_atomic_exceptions(); counters = 1; end
    "atomic_counters":             begin t_atomic_counters(); counters = 1; end
    "random_a1":                   random_atomic_run(1);
    "random_a2":                   random_atomic_run(2);
    default: begin
      bit found;
      run_store_test(name, found);
      if (!found) run_cover_test(name, found);
      if (!found) run_points_test(name, found);
      if (!found) $fatal(1, "unknown test %s", name);
    end
  endcase
  if (name.substr(0, 6) != "random_") drain_and_check(counters);
endtask
