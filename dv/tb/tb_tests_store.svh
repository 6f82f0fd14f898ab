// STORE PATH HELPERS
localparam longint unsigned UTLB_VA = 64'h0000_0020_0000_0000;
localparam longint unsigned UTLB_PA = 64'h0000_0000_01E0_0000;
localparam bit [7:0] PTE_RWD = 8'b1100_0111;    // D A - - - W R V
localparam bit [7:0] PTE_RW_CLEAN = 8'b0100_0111;
localparam bit [7:0] PTE_RO = 8'b1100_0011;

function automatic void sv39_on(int t, int asid);
  model.satp_mode[t] = LW_SATP_SV39;
  model.priv[t] = LW_PRIV_S;
  model.asid[t] = asid;
endfunction

function automatic void sv39_off(int t);
  model.satp_mode[t] = 0;
  model.priv[t] = LW_PRIV_M;
endfunction

task automatic sfence_page(int t, bit va_valid, longint unsigned va);
  tb_sfence f;
  f = new();
  f.thr = t;
  f.va_valid = va_valid;
  f.va = va;
  core.sf_q.push_back(f);
  while (!f.done) @(negedge clk);
endtask

task automatic wait_until_cycle(int c);
  while (cyc < c) @(negedge clk);
endtask

task automatic wait_acquire(longint unsigned a, string what, int limit = 3000);
  int start;
  start = cyc;
  while (l2.acq_by_line(line_of(a)) == null) begin
    @(negedge clk);
    if (cyc - start > limit) $fatal(1, "%s: no acquire for line %h", what, a);
  end
endtask

task automatic wait_committed(tb_op op, string what, int limit = 5000);
  int start;
  start = cyc;
  while (!op.committed) begin
    @(negedge clk);
    if (cyc - start > limit) $fatal(1, "%s: %s not committed in %0d cycles", what, core.opname(op), limit);
  end
endtask

// Acquire ops sent for one line, oldest first.
function automatic string line_ops(longint unsigned a, output int ops[$]);
  string text, name;
  ops.delete();
  text = "";
  foreach (l2.acq_lines[i])
    if (l2.acq_lines[i] == line_of(a)) begin
      ops.push_back(l2.acq_ops[i]);
      case (l2.acq_ops[i])
        LW_ACQ_GETS: name = "GetS";
        LW_ACQ_GETM: name = "GetM";
        default:     name = "Upgrade";
      endcase
      text = (text == "") ? name : {text, " ", name};
    end
  return text;
endfunction

// Take a line back to the L2 and compare its 8-byte word with the model.
task automatic l2_word_matches(longint unsigned pa, string what);
  tb_probe p;
  longint unsigned got, expv;
  if (l2.get_dir(line_of(pa)) != 0) begin
    p = l2.push_probe(line_of(pa), LW_PRB_TON, -1, 0, 3);
    wait_probe(p);
  end
  got = 0;
  for (int b = 0; b < 8; b++) got[b*8 +: 8] = l2.rd_byte(pa + longint'(b));
  expv = model.rd_raw(pa, 8);
  if (got != expv) $fatal(1, "%s: L2 holds %h at %h, the model expects %h", what, got, pa, expv);
endtask

// COMMIT SLOT ORDERING
// A flagged load and a younger store of its thread are presented for commit in one cycle.
// The store must be refused and, after the flush, must never reach memory.
task automatic t_commit_order();
  longint unsigned a, b, expv, seen1;
  tb_op s0, l, s1, r0, r1;
  int start;
  string ld_answer, st_answer;
  a = priv_base(0) + 64'h3_0000;
  b = priv_base(0) + 64'h3_0040;
  warm_lines(0, '{a, b});
  warm_lines(1, '{b});
  core.cmt_order_soft = 1;
  set_manual(0, 1);
  core.auto_commit[0] = 0;
  s0 = st(0, a, 3, 64'h0a0a_0b0b_0c0c_0d0d);
  l = ld(0, a, 3);
  s1 = st(0, b, 3, ~model.rd_raw(b, 8));
  wait_dispatched(s1);

  // stale load, then the younger store, then the older store that flags the load
  issue_now(l, 0);
  issue_now(s1, 0);
  core.hold_flush = 1;
  issue_now(s0, 0);
  start = cyc;
  while (!l.reported) begin
    @(negedge clk);
    if (cyc - start > 16) $fatal(1, "commit_order: %s read before the older store resolved and was not reported", core.opname(l));
  end
  core.auto_commit[0] = 1;
  wait_committed(s0, "commit_order");
  core.auto_commit[0] = 0;

  core.force_cmt_ld = l;
  core.force_cmt_st = s1;
  core.force_cmt_v = 1;
  while (core.force_cmt_v) @(negedge clk);
  ld_answer = "refused";
  st_answer = "refused";
  if (core.force_cmt_ld_ok) ld_answer = "accepted";
  if (core.force_cmt_st_ok) st_answer = "accepted";
  $display("commit_order: cycle %0d, flagged load %s %s, younger store %s %s", core.force_cmt_cycle,
           core.opname(l), ld_answer, core.opname(s1), st_answer);

  // flush from the flagged load, the squashed path is not executed again
  core.drop_flushed[0] = 1;
  core.hold_flush = 0;
  start = cyc;
  while (core.robq[0].size() != 0) begin
    @(negedge clk);
    if (cyc - start > 100) $fatal(1, "commit_order: no flush after the order violation");
  end
  core.drop_flushed[0] = 0;
  set_manual(0, 0);
  core.auto_commit[0] = 1;
  wait_cycles(200);

  // thread 1 first, its loads of thread 0's bytes are not checked by the core model
  expv = model.rd_raw(b, 8);
  r1 = ld(1, b, 3);
  wait_core_idle("other thread load");
  seen1 = r1.value;
  if (core.cmt_order_errors != 0 || seen1 != expv)
    $fatal(1, "commit_order: store commit accepted beside a refused older load in %0d cycle(s), thread 1 reads %h at %h after the flush (memory %h, squashed store %h)",
           core.cmt_order_errors, seen1, b, expv, s1.data);
  r0 = ld(0, b, 3);
  wait_core_idle("own thread load");
  if (r0.value != expv) $fatal(1, "commit_order: thread 0 reads %h at %h after the flush, expected %h", r0.value, b, expv);
  l2_word_matches(b, "commit_order");
  core.cmt_order_soft = 0;
  $display("commit_order: squashed store refused at commit and never visible to either thread or the L2");
endtask

// Random traffic with load and store commits of one thread paired, and reported loads
// presented for commit while their flush waits.
task automatic t_random_c1();
  rt_crossing_pct = 2;
  rt_fence_pct = 0;
  rt_atomic_pct = 0;
  rt_mono_pct = 0;
  rt_share_pct = 0;
  l2.latency = 24;
  l2.jitter = 8;
  l2.bp_acq = 20;
  l2.bp_rel = 20;
  l2.gap_gnt = 20;
  l2.gap_prb = 20;
  rt_setup(1, 2, 0, 0, 0);
  core.commit_pair = 1;
  core.commit_flagged_pct = 100;
  core.flush_delay = 8;
  rt_gen(0, 2500);
  rt_gen(1, 2500);
  wait_core_idle("random traffic");
  $display("random_c1: T0 %0d commits, T1 %0d commits, %0d/%0d order violations, %0d/%0d flushes, %0d acquires",
           core.commits[0], core.commits[1], core.ordv_count[0], core.ordv_count[1],
           core.flush_count[0], core.flush_count[1], l2.acq_ops.size());
  $display("random_c1: %0d stores committed behind loads, %0d loads behind a store, %0d reported loads presented, %0d of them with the next store",
           core.paired_commits, core.store_first_pairs, core.flagged_commits, core.flagged_pairs);
  if (core.paired_commits == 0 || core.store_first_pairs == 0 || core.flagged_pairs == 0)
    $fatal(1, "random_c1: the core never presented a store with the loads ahead of it, loads behind a store, or a reported load with the next store");
  core.commit_pair = 0;
  core.commit_flagged_pct = 0;
  core.flush_delay = 0;
  drain_and_check(1);
endtask

// STORE MICRO-TLB
// A page that neither the micro-TLB nor the DTLB holds: the store replays, a walk follows
// and the store completes. A second page already in the DTLB refills without a walk.
task automatic t_utlb_walk();
  longint unsigned va, vb, pa;
  tb_op s, l, r;
  int walks;
  sv39_on(0, 5);
  va = UTLB_VA + 64'h1_0000;
  vb = UTLB_VA + 64'h2_0000;
  model.map_page(0, va, (UTLB_PA >> 12) + 16, PTE_RWD);
  model.map_page(0, vb, (UTLB_PA >> 12) + 32, PTE_RWD);
  wait_cycles(4);

  walks = ptw.requests[0];
  s = st(0, va + 24, 3, 64'h0123_4567_89ab_cdef);
  void'(fence(0));
  wait_core_idle("store to an unmapped page");
  if (s.first_kind != LW_SRSP_REPLAY || s.first_cause != LW_RPL_TLB_MISS)
    $fatal(1, "utlb_walk: first answer to %s was kind %0d cause %0d, expected replay tlb_miss", core.opname(s), s.first_kind, s.first_cause);
  if (ptw.requests[0] != walks + 1) $fatal(1, "utlb_walk: %0d walks for one store miss, expected 1", ptw.requests[0] - walks);
  if (!s.committed || s.excepted) $fatal(1, "utlb_walk: %s did not complete after its walk", core.opname(s));
  pa = s.pa;

  l = ld(0, vb + 8, 3);
  wait_core_idle("load fills the DTLB");
  walks = ptw.requests[0];
  s = st(0, vb + 8, 3, 64'hfedc_ba98_7654_3210);
  void'(fence(0));
  wait_core_idle("store to a page in the DTLB");
  if (ptw.requests[0] != walks) $fatal(1, "utlb_walk: store to a page held by the DTLB walked again");
  sv39_off(0);
  wait_cycles(4);

  r = ld(1, pa, 3);
  wait_core_idle("other thread reads the store");
  if (r.value != model.rd_raw(pa, 8)) $fatal(1, "utlb_walk: thread 1 reads %h at %h, expected %h", r.value, pa, model.rd_raw(pa, 8));
  $display("utlb_walk: store replayed tlb_miss, one walk, completed at %h, DTLB page refilled without a walk", pa);
endtask

// A page stored to through the micro-TLB is remapped. After SFENCE.VMA of the page, and after
// a change of ASID, the next store must use the new translation.
task automatic t_utlb_sfence();
  longint unsigned va, old_pa, new_pa, asid_pa;
  tb_op s, l, r;
  va = UTLB_VA + 64'h3_0000;
  sv39_on(0, 5);
  model.map_page(0, va, (UTLB_PA >> 12) + 48, PTE_RWD);
  wait_cycles(4);
  for (int i = 0; i < 4; i++) void'(st(0, va + longint'(i) * 8, 3, 64'h1111_0000 + longint'(i)));
  void'(fence(0));
  wait_core_idle("stores through the micro-TLB");
  old_pa = ((UTLB_PA >> 12) + 48) << 12;

  // new translation, SFENCE.VMA of the page
  model.map_page(0, va, (UTLB_PA >> 12) + 49, PTE_RWD);
  new_pa = ((UTLB_PA >> 12) + 49) << 12;
  sfence_page(0, 1, va);
  s = st(0, va + 16, 3, 64'h2222_3333_4444_5555);
  void'(fence(0));
  l = ld(0, va + 16, 3);
  wait_core_idle("store after SFENCE.VMA");
  if (s.pa != new_pa + 16) $fatal(1, "utlb_sfence: model translated the store to %h, expected %h", s.pa, new_pa + 16);

  // new ASID with a different mapping, no SFENCE.VMA
  model.asid[0] = 6;
  model.map_page(0, va, (UTLB_PA >> 12) + 50, PTE_RWD);
  asid_pa = ((UTLB_PA >> 12) + 50) << 12;
  wait_cycles(4);
  s = st(0, va + 40, 3, 64'h6666_7777_8888_9999);
  void'(fence(0));
  wait_core_idle("store after an ASID change");
  sv39_off(0);
  wait_cycles(4);

  // physical view from thread 1
  r = ld(1, new_pa + 16, 3);
  wait_core_idle("new page");
  if (r.value != model.rd_raw(new_pa + 16, 8)) $fatal(1, "utlb_sfence: new page reads %h, expected %h", r.value, model.rd_raw(new_pa + 16, 8));
  r = ld(1, old_pa + 16, 3);
  wait_core_idle("old page");
  if (r.value != model.rd_raw(old_pa + 16, 8)) $fatal(1, "utlb_sfence: old page reads %h after SFENCE.VMA, expected %h", r.value, model.rd_raw(old_pa + 16, 8));
  r = ld(1, asid_pa + 40, 3);
  wait_core_idle("page of the new ASID");
  if (r.value != model.rd_raw(asid_pa + 40, 8)) $fatal(1, "utlb_sfence: page of the new ASID reads %h, expected %h", r.value, model.rd_raw(asid_pa + 40, 8));
  r = ld(1, new_pa + 40, 3);
  wait_core_idle("page of the old ASID");
  if (r.value != model.rd_raw(new_pa + 40, 8)) $fatal(1, "utlb_sfence: page of the old ASID reads %h, expected %h", r.value, model.rd_raw(new_pa + 40, 8));
  $display("utlb_sfence: stores after SFENCE.VMA and after an ASID change used the new translations");
endtask

// Store permission checks: a clean page held by the DTLB, a page that loses D after stores
// filled the micro-TLB, and a read-only page.
task automatic t_utlb_dirty();
  longint unsigned vc, vd, vr;
  tb_op s, l;
  vc = UTLB_VA + 64'h4_0000;
  vd = UTLB_VA + 64'h5_0000;
  vr = UTLB_VA + 64'h6_0000;
  sv39_on(0, 5);
  model.map_page(0, vc, (UTLB_PA >> 12) + 64, PTE_RW_CLEAN);
  model.map_page(0, vd, (UTLB_PA >> 12) + 80, PTE_RWD);
  model.map_page(0, vr, (UTLB_PA >> 12) + 96, PTE_RO);
  wait_cycles(4);

  void'(ld(0, vc + 8, 3));
  wait_core_idle("clean page in the DTLB");
  s = st(0, vc + 8, 3, 64'h0c0c_0c0c_0c0c_0c0c);
  wait_core_idle("store to a clean page");
  if (s.exc_cause != LW_EXC_PAGE || s.committed)
    $fatal(1, "utlb_dirty: store to a page without D answered cause %0d, committed %0d, expected a page fault", s.exc_cause, s.committed);

  s = st(0, vd + 8, 3, 64'h0d0d_0d0d_0d0d_0d0d);
  void'(fence(0));
  wait_core_idle("store to a dirty page");
  if (!s.committed) $fatal(1, "utlb_dirty: store to a page with D did not complete");
  model.map_page(0, vd, (UTLB_PA >> 12) + 80, PTE_RW_CLEAN);
  sfence_page(0, 1, vd);
  s = st(0, vd + 16, 3, 64'h0e0e_0e0e_0e0e_0e0e);
  wait_core_idle("store after D was cleared");
  if (s.exc_cause != LW_EXC_PAGE || s.committed)
    $fatal(1, "utlb_dirty: store to a page that lost D answered cause %0d, committed %0d, expected a page fault", s.exc_cause, s.committed);
  l = ld(0, vd + 8, 3);
  wait_core_idle("load of the page that lost D");
  if (!l.committed) $fatal(1, "utlb_dirty: load of a readable page did not complete");

  void'(ld(0, vr, 3));
  s = st(0, vr + 8, 3, 64'h0f0f_0f0f_0f0f_0f0f);
  wait_core_idle("store to a read-only page");
  if (s.exc_cause != LW_EXC_PAGE || s.committed)
    $fatal(1, "utlb_dirty: store to a read-only page answered cause %0d, committed %0d, expected a page fault", s.exc_cause, s.committed);
  sv39_off(0);
  wait_cycles(4);
  $display("utlb_dirty: stores to a clean page, a page that lost D and a read-only page took page faults");
endtask

// STORE RATE WINDOW
// A rate is taken over the commits of the 800th to the 4,800th store. A shorter run fits
// in the SQ and the store buffer, and would keep one store response per cycle even from a
// store buffer that takes fewer than one store per cycle.
localparam int RATE_FIRST = 800;
localparam int RATE_LAST = 4800;
localparam int RATE_STORES = 4864;

task automatic rate_window(string name, tb_op stores[$], output int lo, output int hi);
  if (stores.size() < RATE_LAST) $fatal(1, "%s: %0d stores, fewer than %0d", name, stores.size(), RATE_LAST);
  foreach (stores[i])
    if (!stores[i].committed) $fatal(1, "%s: store %0d was not committed", name, i + 1);
  lo = stores[RATE_FIRST - 1].commit_cycle;
  hi = stores[RATE_LAST - 1].commit_cycle;
endtask

// SQ EXIT OVER THE WINDOW
// Commits alone can run ahead of the store buffer by the SQ's depth, so the stores that left
// thread 0's SQ are counted too. Its occupancy counter is read in every cycle of the run,
// and a reading taken in cycle c is the occupancy of cycle c, the stores dispatched before
// c that have not left. Less the stores still uncommitted at c, which the testbench knows,
// it gives the committed stores still in the SQ.
tb_csr_req sq_readings[$];
bit sq_reading = 0;

task automatic sq_readings_start();
  sq_readings.delete();
  sq_reading = 1;
  fork
    while (sq_reading) begin
      if (csr.q.size() < 2) begin
        tb_csr_req r;
        r = new();
        r.addr = LW_CSR_CNT_T0 + 8 * LW_CNT_SQ_OCC;
        csr.q.push_back(r);
        sq_readings.push_back(r);
      end
      @(negedge clk);
    end
  join_none
endtask

task automatic sq_readings_stop();
  int start;
  sq_reading = 0;
  start = cyc;
  while (csr.q.size() > 0 || csr.rd_wait != null) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "SQ occupancy readings not answered in 2000 cycles");
  end
endtask

function automatic int committed_in_sq(string name, tb_op stores[$], tb_csr_req r);
  int waiting;
  waiting = 0;
  foreach (stores[i]) if (stores[i].disp_cycle < r.taken_cycle && stores[i].commit_cycle >= r.taken_cycle) waiting++;
  if (r.rdata < waiting)
    $fatal(1, "%s: SQ occupancy %0d in cycle %0d, below the %0d uncommitted stores dispatched before it", name,
           r.rdata, r.taken_cycle, waiting);
  return int'(r.rdata) - waiting;
endfunction

// The window is cycles lo + 1 to hi. Its stores left the SQ between the readings taken in
// cycles lo + 1 and hi + 1. Where a cycle has no reading, the nearest reading inside the
// window is used instead, which can only undercount, and how far the first reading came
// late and the last early is returned.
task automatic sq_exit_window(string name, tb_op stores[$], int lo, int hi, output int left,
                              output int first_late, output int last_early);
  tb_csr_req first, last;
  int commits;
  sq_readings_stop();
  foreach (sq_readings[i]) begin
    if (!sq_readings[i].done) continue;
    if (sq_readings[i].taken_cycle >= lo + 1 && (first == null || sq_readings[i].taken_cycle < first.taken_cycle))
      first = sq_readings[i];
    if (sq_readings[i].taken_cycle <= hi + 1 && (last == null || sq_readings[i].taken_cycle > last.taken_cycle))
      last = sq_readings[i];
  end
  if (first == null || last == null || first.taken_cycle >= last.taken_cycle)
    $fatal(1, "%s: no SQ occupancy readings around cycles %0d and %0d", name, lo + 1, hi + 1);
  first_late = first.taken_cycle - (lo + 1);
  last_early = hi + 1 - last.taken_cycle;
  commits = 0;
  foreach (stores[i]) if (stores[i].commit_cycle >= first.taken_cycle && stores[i].commit_cycle < last.taken_cycle) commits++;
  left = commits - (committed_in_sq(name, stores, last) - committed_in_sq(name, stores, first));
endtask

function automatic string sq_exit_note(int first_late, int last_early);
  if (first_late == 0 && last_early == 0) return "";
  return $sformatf(" (SQ read %0d cycles late and %0d early)", first_late, last_early);
endfunction

// STORE THROUGHPUT
// Stores stream through warm lines (lines = 0) or cycle over 4 or 12 lines held in M, alone
// or beside two bank-disjoint hits per cycle. With sv39 set every access is translated and the
// store pages are in the micro-TLB before the run. The stream wraps over its 50 lines, so the
// stores of the measured window go to lines the run has already written.
task automatic t_store_rate(string name, int nlines, bit with_loads, bit sv39);
  longint unsigned lines[$];
  longint unsigned slines[$];
  longint unsigned lbase, sbase;
  tb_op stores[$];
  int lo, hi, loads, left, first_late, last_early;
  lbase = priv_base(0);
  sbase = priv_base(0) + (nlines == 0 ? 64'h2000 : 64'h1000);
  if (sv39) begin
    sv39_on(0, 7);
    lbase = UTLB_VA + 64'h10_0000;
    sbase = UTLB_VA + 64'h11_0000;
    model.map_page(0, lbase, (UTLB_PA >> 12) + 128, PTE_RWD);
    model.map_page(0, sbase, (UTLB_PA >> 12) + 129, PTE_RWD);
    wait_cycles(4);
  end
  if (with_loads) begin
    for (int i = 0; i < 8; i++) lines.push_back(lbase + longint'(i) * 64);
    warm_lines(0, lines);
  end
  if (nlines == 0) begin
    for (int i = 0; i < 50; i++) slines.push_back(sbase + longint'(i) * 64);
    warm_lines(0, slines);
    if (sv39) make_dirty(0, sbase + 63 * 64, 64'h3333_0000);
  end else begin
    for (int i = 0; i < nlines; i++) slines.push_back(sbase + longint'(i) * 64);
    foreach (slines[i]) make_dirty(0, slines[i], 64'h1111_0000 + longint'(i));
  end
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_max = 0;
  core.keep_data_log = 1;
  core.data_log_cycle.delete();
  core.data_log_thr.delete();
  core.data_log_pipe.delete();
  core.store_log_cycle.delete();
  sq_readings_start();
  for (int i = 0; i < RATE_STORES; i++) begin
    tb_op op;
    longint unsigned sa;
    if (with_loads)
      for (int p = 0; p < 2; p++) begin
        int bank;
        bank = p ? 4 + i % 4 : i % 4;
        op = ld(0, lines[i % 8] + longint'(bank) * 8, 3);
        op.pipe_pref = p;
      end
    sa = (nlines == 0) ? slines[i / 8 % 50] + longint'(i % 8) * 8 : slines[i % nlines] + longint'(i / nlines % 8) * 8;
    stores.push_back(st(0, sa, 3, 64'h5A00_0000 + longint'(i)));
  end
  wait_core_idle("store rate");
  rate_window(name, stores, lo, hi);
  sq_exit_window(name, stores, lo, hi, left, first_late, last_early);
  loads = 0;
  foreach (core.data_log_cycle[i]) if (core.data_log_cycle[i] > lo && core.data_log_cycle[i] <= hi) loads++;
  if (with_loads)
    $display("%s: %0.3f loads/cycle, %0.3f stores/cycle committed and %0.3f (%0d stores) left the SQ over %0d cycles of committed stores %0d to %0d (target 2.0 and 1.0)%s",
             name, real'(loads) / real'(hi - lo), real'(RATE_LAST - RATE_FIRST) / real'(hi - lo),
             real'(left) / real'(hi - lo), left, hi - lo, RATE_FIRST, RATE_LAST, sq_exit_note(first_late, last_early));
  else
    $display("%s: %0.3f stores/cycle committed and %0.3f (%0d stores) left the SQ over %0d cycles of committed stores %0d to %0d (target 1.0)%s",
             name, real'(RATE_LAST - RATE_FIRST) / real'(hi - lo), real'(left) / real'(hi - lo), left, hi - lo, RATE_FIRST,
             RATE_LAST, sq_exit_note(first_late, last_early));
  core.keep_data_log = 0;
  core.burst = 0;
  core.oldest_first = 0;
  core.backoff_max = 3;
  if (sv39) begin
    sv39_off(0);
    wait_cycles(4);
  end
  if (with_loads && (loads < 2 * (hi - lo) || RATE_LAST - RATE_FIRST < hi - lo))
    $fatal(1, "%s: %0d loads and %0d stores in %0d cycles, below two loads and one store per cycle", name, loads,
           RATE_LAST - RATE_FIRST, hi - lo);
  if (!with_loads && RATE_LAST - RATE_FIRST < hi - lo)
    $fatal(1, "%s: %0d stores in %0d cycles, below one store per cycle", name, RATE_LAST - RATE_FIRST, hi - lo);
  if (left < hi - lo)
    $fatal(1, "%s: %0d stores left the SQ in %0d cycles, below one store per cycle", name, left, hi - lo);
endtask

// Thread 0 stores 8-byte words to 12 lines held in M in sets 1, 4, 7 and so on to 34, each
// store to the next line and the same word, moving one word on every 12 stores. Thread 1
// issues two hits per cycle beside it, pipe 0 on banks 0 to 3 and pipe 1 on banks 4 to 7,
// over 4 lines in sets 2, 7, 12 and 17. Thread 1 is given more loads than the stores need,
// so its stream outlasts the measured window.
task automatic t_store_rate_words_loads(string name);
  longint unsigned lines[$];
  longint unsigned slines[$];
  tb_op stores[$];
  int sets[4] = '{2, 7, 12, 17};
  int lo, hi, loads, other, left, first_late, last_early;
  for (int i = 0; i < 4; i++) lines.push_back(priv_base(1) + longint'(sets[i]) * 64);
  warm_lines(1, lines);
  for (int i = 0; i < 12; i++) slines.push_back(priv_base(0) + 64'h10_0040 + longint'(i) * 64'hC0);
  foreach (slines[i]) make_dirty(0, slines[i], 64'h1111_0000 + longint'(i));
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_max = 0;
  core.keep_data_log = 1;
  core.data_log_cycle.delete();
  core.data_log_thr.delete();
  core.data_log_pipe.delete();
  for (int i = 0; i < RATE_STORES + 1000; i++)
    for (int p = 0; p < 2; p++) begin
      tb_op op;
      int bank;
      bank = p ? 4 + i % 4 : i % 4;
      op = ld(1, lines[i % 4] + longint'(bank) * 8, 3);
      op.pipe_pref = p;
    end
  sq_readings_start();
  for (int i = 0; i < RATE_STORES; i++)
    stores.push_back(st(0, slines[i % 12] + longint'(i / 12 % 8) * 8, 3, 64'h5A00_0000 + longint'(i)));
  wait_core_idle("store rate beside the other thread's loads");
  rate_window(name, stores, lo, hi);
  sq_exit_window(name, stores, lo, hi, left, first_late, last_early);

  // the loads must have run through the whole window
  loads = 0;
  other = 0;
  foreach (core.data_log_cycle[i])
    if (core.data_log_cycle[i] > lo && core.data_log_cycle[i] <= hi) begin
      if (core.data_log_thr[i] == 1) loads++;
      else other++;
    end
  if (core.data_log_cycle.size() == 0 || core.data_log_cycle[core.data_log_cycle.size() - 1] <= hi)
    $fatal(1, "%s: the loads ended before the 4,800th store committed", name);
  $display("%s: %0.3f stores/cycle of thread 0 committed and %0.3f (%0d stores) left the SQ, %0.3f loads/cycle of thread 1 over %0d cycles of committed stores %0d to %0d (target 1.0 and 2.0)%s",
           name, real'(RATE_LAST - RATE_FIRST) / real'(hi - lo), real'(left) / real'(hi - lo), left,
           real'(loads) / real'(hi - lo), hi - lo, RATE_FIRST, RATE_LAST, sq_exit_note(first_late, last_early));
  core.keep_data_log = 0;
  core.burst = 0;
  core.oldest_first = 0;
  core.backoff_max = 3;
  if (other != 0) $fatal(1, "%s: %0d load answers of thread 0 in the window", name, other);
  if (loads < 2 * (hi - lo) || RATE_LAST - RATE_FIRST < hi - lo)
    $fatal(1, "%s: %0d stores and %0d loads in %0d cycles, below one store and two loads per cycle", name,
           RATE_LAST - RATE_FIRST, loads, hi - lo);
  if (left < hi - lo)
    $fatal(1, "%s: %0d stores left the SQ in %0d cycles, below one store per cycle", name, left, hi - lo);
endtask

// SECONDARY MISS AT THE LAST GRANT BEAT
// The primary load asks for beat 0, so beat 1 is the last beat. The secondary load needs
// beat 1 and is issued so that its S3, where it meets the MSHR file, falls from three cycles
// before to four cycles after the cycle in which the last beat is taken. The beat can be in
// the array at the earliest in the cycle after it is taken, so offsets 0 and 1 are the two
// cycles around that write.
task automatic t_merge_last_beat();
  int hit_offset[int];
  l2.gap_gnt = 0;
  l2.bp_acq = 0;
  l2.beat_gap = 0;
  l2.latency = 24;
  set_manual(0, 1);
  for (int round = 0; round < 2; round++)
    for (int d = -3; d <= 4; d++) begin
      longint unsigned x;
      tb_op a, b;
      int release_at, g, s3, start;
      string answer;
      x = priv_base(0) + 64'h3_8000 + longint'(round * 8 + d + 3) * 64;
      a = ld(0, x + 8, 3);
      b = ld(0, x + 40, 3);
      wait_dispatched(b);
      l2.hold_line[line_of(x)] = 1;
      issue_now(a, 0);
      wait_acquire(x, "merge_last_beat");
      wait_cycles(l2.latency + 2);

      // the grant is presented in release_at, its last beat taken one cycle later
      release_at = cyc + 10;
      l2.grant_not_before[line_of(x)] = release_at;
      l2.hold_line.delete(line_of(x));
      wait_until_cycle(release_at + d - 3);
      b.want_issue = 1;
      b.want_pipe = round;
      start = cyc;
      while (!b.has_value) begin
        @(negedge clk);
        if (cyc - start > 2000) $fatal(1, "merge_last_beat: %s got no value", core.opname(b));
      end
      wait_core_idle("merge");
      g = l2.beat_cycle[line_of(x)];
      s3 = b.first_issue + 2;
      if (b.first_kind == LW_RSP_MISS) answer = "miss (merged)";
      else if (b.first_kind == LW_RSP_DATA) answer = "data";
      else answer = $sformatf("kind %0d cause %0d", b.first_kind, b.first_cause);
      $display("merge_last_beat: line %h last beat taken in cycle %0d, load issued %0d on pipe %0d, S3 in %0d (%0d after the last beat), answered %s, value %h in cycle %0d",
               x, g, b.first_issue, round, s3, s3 - g, answer, b.value, b.value_cycle);
      if (b.first_kind != LW_RSP_MISS && b.first_kind != LW_RSP_DATA)
        $fatal(1, "merge_last_beat: %s to a line with its fill in flight answered kind %0d cause %0d, expected data or miss",
               core.opname(b), b.first_kind, b.first_cause);
      if (b.value != extend(model.rd_raw(b.pa, 8), 3, 0))
        $fatal(1, "merge_last_beat: %s returned %h, the model expects %h", core.opname(b), b.value, model.rd_raw(b.pa, 8));
      if (l2.acq_count[line_of(x)] != 1)
        $fatal(1, "merge_last_beat: line %h acquired %0d times, the secondary miss did not merge", x, l2.acq_count[line_of(x)]);
      if (b.first_kind == LW_RSP_MISS) hit_offset[s3 - g] = 1;
      else if (!hit_offset.exists(s3 - g)) hit_offset[s3 - g] = 0;
      l2.grant_not_before.delete(line_of(x));
    end
  set_manual(0, 0);
  if (!hit_offset.exists(0) || !hit_offset.exists(1))
    $fatal(1, "merge_last_beat: no secondary load met the MSHR file in the cycle of the last beat or the cycle after");
  if (hit_offset[0] == 0)
    $fatal(1, "merge_last_beat: no secondary load merged in the cycle its beat was taken as the last beat");
  $display("merge_last_beat: a secondary miss merged in the cycle of the last beat, offset 1 answered %s",
           hit_offset[1] ? "miss" : "data");
endtask

// L1 CYCLE MODEL COUNTEREXAMPLES
// A thread-1 store drains while thread 0's GetS for the line is outstanding. Once the GetS
// installs the line, the store must use the line in the array, so it sends Upgrade after an
// S grant and nothing after an E grant, never GetM. The grant is released at a sweep of
// delays after the store's commit.
task automatic t_store_miss_after_load_fill();
  int upgrades, silent;
  upgrades = 0;
  silent = 0;
  for (int k = 0; k < 32; k++) begin
    longint unsigned x;
    tb_op a, s;
    int ops[$];
    string text;
    bit shared;
    shared = (k % 2 == 0);
    x = priv_base(0) + 64'h3_C000 + longint'(k) * 64;
    l2.force_param[line_of(x)] = shared ? 1 : 2;
    l2.hold_line[line_of(x)] = 1;
    a = ld(0, x + 8, 3);
    wait_acquire(x, "store_miss_after_load_fill");
    s = st(1, x + 48, 3, 64'h4d4d_0000_0000_0000 + longint'(k));
    wait_committed(s, "store_miss_after_load_fill");
    if (l2.first_beat_cycle.exists(line_of(x))) $fatal(1, "store_miss_after_load_fill: grant started before the store committed");
    wait_cycles(k / 2 * 2);
    l2.hold_line.delete(line_of(x));
    void'(fence(1));
    wait_core_idle("store after load fill");
    text = line_ops(x, ops);
    $display("store_miss_after_load_fill: line %h granted %s, store committed in cycle %0d, grant released %0d cycles later, acquires: %s",
             x, shared ? "S" : "E", s.commit_cycle, k / 2 * 2, text);
    if (ops.size() == 0 || ops[0] != LW_ACQ_GETS) $fatal(1, "store_miss_after_load_fill: first acquire for %h was not GetS", x);
    foreach (ops[i]) if (i > 0 && ops[i] == LW_ACQ_GETM)
      $fatal(1, "store_miss_after_load_fill: GetM sent for line %h while it was held in %s in the array", x, shared ? "S" : "E");
    if (shared && (ops.size() != 2 || ops[1] != LW_ACQ_UPGRADE))
      $fatal(1, "store_miss_after_load_fill: store to line %h held in S sent %s, expected GetS then Upgrade", x, text);
    if (!shared && ops.size() != 1)
      $fatal(1, "store_miss_after_load_fill: store to line %h held in E sent %s, expected no acquire after the GetS", x, text);
    if (shared) upgrades++;
    else silent++;
    l2_word_matches(x + 48, "store_miss_after_load_fill");
  end
  $display("store_miss_after_load_fill: %0d stores upgraded an S line, %0d wrote an E line without an acquire", upgrades, silent);
endtask

// A byte store drains into a line held in E, which needs a read, merge and write. A probe
// toS is presented at a sweep of offsets from the store's commit. The store must reach the
// L2 either with the probe's data or through a later Upgrade.
task automatic t_probe_during_partial_drain();
  int with_data, without_data;
  with_data = 0;
  without_data = 0;
  l2.gap_prb = 0;
  for (int k = -2; k <= 14; k++) begin
    longint unsigned x;
    tb_op s, l;
    tb_probe p;
    int ops[$];
    string text, answer;
    x = priv_base(0) + 64'h3_E000 + longint'(k + 2) * 64;
    l2.force_param[line_of(x)] = 2;
    warm_lines(0, '{x});
    core.auto_commit[0] = 0;
    s = st(0, x + 3, 0, 64'h00 + longint'(k + 100));
    while (!s.addr_done) @(negedge clk);
    core.auto_commit[0] = 1;
    p = l2.probe_at(line_of(x), LW_PRB_TOS, cyc + 2 + k);
    wait_probe(p);
    void'(fence(0));
    wait_core_idle("partial drain");
    l = ld(0, x, 3);
    wait_core_idle("read back");
    text = line_ops(x, ops);
    answer = "ProbeAck";
    if (p.answer_op == LW_REL_PACKD) answer = "ProbeAckData";
    $display("probe_during_partial_drain: line %h store committed in cycle %0d, probe toS presented %0d (%0d after the commit), answered %s, acquires: %s",
             x, s.commit_cycle, p.sent_cycle, p.sent_cycle - s.commit_cycle, answer, text);
    if (p.answer_op == LW_REL_PACKD) with_data++;
    else begin
      without_data++;
      if (ops.size() < 2) $fatal(1, "probe_during_partial_drain: probe answered ProbeAck from E and the store reached M with no acquire for line %h", x);
    end
    l2_word_matches(x, "probe_during_partial_drain");
  end
  $display("probe_during_partial_drain: %0d probes carried the store, %0d found the line clean", with_data, without_data);
  if (with_data == 0 || without_data == 0)
    $fatal(1, "probe_during_partial_drain: the sweep did not cross the drain's write");
endtask

// A store drains into a line held in S, so it makes an Upgrade, while a miss to another line
// of the same full set chooses a victim at a sweep of offsets from the store's commit. The
// S line is the least recently used way.
task automatic t_victim_takes_upgrade_way();
  int upgrades, evicted;
  upgrades = 0;
  evicted = 0;
  for (int k = -4; k < 20; k++) begin
    longint unsigned x, y, region;
    tb_op s, m, r;
    int ops[$];
    int set, base;
    string text, later;
    set = 12 + k;
    region = priv_base(0) + 64'h40_0000;
    x = set_line(region, set, 0);
    l2.force_param[line_of(x)] = 1;
    warm_lines(0, '{x});
    for (int w = 1; w < 8; w++) warm_lines(0, '{set_line(region, set, w)});
    y = set_line(region, set, 8);

    set_manual(0, 1);
    core.auto_commit[0] = 0;
    s = st(0, x + 8, 3, 64'h7a7a_0000_0000_0000 + longint'(k));
    m = ld(0, y + 16, 3);
    wait_dispatched(m);
    issue_now(s, 0);

    // commit enabled at base + max(0, -offset), miss issue asked at base + max(0, offset)
    base = cyc + 1;
    for (int c = 0; c <= (k < 0 ? -k : k); c++) begin
      wait_until_cycle(base + c);
      if (c == (k < 0 ? -k : 0)) core.auto_commit[0] = 1;
      if (c == (k < 0 ? 0 : k)) begin
        m.want_issue = 1;
        m.want_pipe = 0;
      end
    end
    wait_committed(s, "victim_takes_upgrade_way");
    while (m.first_issue < 0) @(negedge clk);
    set_manual(0, 0);
    void'(fence(0));
    wait_core_idle("victim and upgrade");
    r = ld(0, x + 16, 3);
    wait_core_idle("read back");
    text = line_ops(x, ops);
    later = "hit";
    if (r.first_kind == LW_RSP_MISS) later = "missed";
    $display("victim_takes_upgrade_way: set %0d store committed in cycle %0d, miss issued %0d (%0d after), acquires for the S line: %s, a later load of it %s",
             set, s.commit_cycle, m.first_issue, m.first_issue - s.commit_cycle, text, later);
    foreach (ops[i]) if (ops[i] == LW_ACQ_UPGRADE) upgrades++;
    if (r.first_kind == LW_RSP_MISS || (ops.size() > 1 && ops[1] == LW_ACQ_GETM)) evicted++;
    if (r.value != extend(model.rd_raw(x + 16, 8), 3, 0))
      $fatal(1, "victim_takes_upgrade_way: %s returned %h, the model expects %h", core.opname(r), r.value, model.rd_raw(x + 16, 8));
    l2_word_matches(x + 8, "victim_takes_upgrade_way");
    l2_word_matches(y + 16, "victim_takes_upgrade_way");
  end
  $display("victim_takes_upgrade_way: %0d Upgrades, %0d rounds in which the S line left the set", upgrades, evicted);
  if (upgrades == 0 || evicted == 0) $fatal(1, "victim_takes_upgrade_way: the sweep did not meet both an Upgrade and an eviction of the S line");
endtask

// HOT LINE FENCE
// Thread 1 keeps committing stores to a line X held in M while thread 0 commits one store
// to X and then a FENCE. The store slot is shared, so the test owns the schedule: thread 1
// gets every slot of its period, thread 0 its store's slot and, in the eager runs, the
// slots in between. The cycle HOT_BOUND after the store commit is always given to the
// FENCE, so a FENCE accepted later than that was refused in it.
localparam longint unsigned HOT_BASE = SHARE_BASE + 64'h70_0000;
localparam int HOT_BOUND  = 64;   // cycles from the store commit to the FENCE acceptance
localparam int HOT_WARM   = 48;   // storm cycles before the timed store commits
localparam int HOT_PHASES = 16;
localparam int HOT_STEP   = 5;    // cycles between the store commits of two phases
localparam int HOT_SETS   = 56;   // sets for the hot lines, the rest hold the storm's load lines
localparam int HOT_KINDS  = 4;
localparam int HOT_CAP    = 400;  // storm cycles kept up after the store commit
localparam int HOT_LEAD   = 16;   // cycles before the store commit in which the storm is checked

function automatic string hot_kind_name(int kind);
  case (kind)
    0: return "8-byte stores to the other words";
    1: return "8-byte stores to the timed word";
    2: return "4-byte stores to the low half of every word";
    3: return "1-byte stores to the timed word";
    default: return "8-byte stores walking the line";
  endcase
endfunction

function automatic string hot_mode_name(bit late);
  if (late) return "late";
  return "eager";
endfunction

function automatic string hot_loads_name(bit loads);
  if (loads) return " behind two loads each";
  return "";
endfunction

function automatic string hot_lag_name(int lag, int lag_bank);
  if (lag < 0) return "";
  return $sformatf(", bank %0d held by loads %0d cycles in %0d", lag_bank, lag, lag + 1);
endfunction

// Address and size of storm store i. Kind 2 never fills a word, so each of its drains
// reads the word first.
function automatic void hot_storm_store(int kind, int i, int tword, output int offset, output int size);
  int w;
  case (kind)
    0: begin w = (tword + 1 + i % 7) % 8; size = 3; offset = w * 8; end
    1: begin size = 3; offset = tword * 8; end
    2: begin w = (i * 3) % 8; size = 2; offset = w * 8; end
    3: begin size = 0; offset = tword * 8 + i % 8; end
    default: begin size = 3; offset = (i % 8) * 8; end
  endcase
endfunction

// Word of the storm's load on pipe p ahead of store i. With a lag, pipe 0 reads the lag bank
// in lag loads out of every lag + 1 and pipe 1 never reads it. A drain write of that bank then
// waits for the free cycle or for the arbiter's limit of 8 cycles. The lag cases keep every
// line in ways 0 to 3, so the loads and the drain meet in one macro of the bank.
function automatic int hot_load_word(int lag, int lag_bank, int p, int i);
  int others[6] = '{1, 2, 3, 5, 6, 7};
  if (lag < 0) return p * 4 + i % 4;
  if (p == 1) return (lag_bank + others[i % 6]) % 8;
  if (i % (lag + 1) == lag) return (lag_bank + 4) % 8;
  return lag_bank;
endfunction

// Drops of a thread's entry in D1 for the other thread's entry on its line, as counted by the
// store buffer checker. A build without the bound checkers cannot count them.
function automatic int csb_cross_drops(int t);
`ifdef LW_CHECKERS
  return int'(lw_csb_counts::cross_drops[t]);
`else
  return -1;
`endif
endfunction

task automatic hot_case(int period, int kind, bit late, bit loads, int lag, int phase, int idx, ref string failures[$],
                        output int figure, output int window_turns, output int window_commits, output int drops);
  tb_op ts, tf;
  tb_op storm[$];
  tb_op reads[2][8];
  longint unsigned x;
  int owner[int];
  int tword, tsize, toff, origin, release_at, start, lead_turns, lead_commits, pending, made, oldest, acquires;
  int lag_bank, drops_before;
  bit cut;
  string cut_note;
  x = set_line(HOT_BASE, idx % HOT_SETS, idx / HOT_SETS);
  tword = (idx * 5 + phase) % 8;
  make_dirty(1, x + longint'(((tword + 1) % 8) * 8), rnd64());

  // timed store and FENCE
  tsize = 3 - phase % 4;
  toff = (phase / 4) * ((1 << (3 - tsize)) - 1) * (1 << tsize);
  core.auto_commit[0] = 0;
  core.auto_commit[1] = 0;
  ts = st(0, x + longint'(tword * 8 + toff), tsize, rnd64());
  tf = fence(0);
  start = cyc;
  while (!ts.addr_done) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "hot_line_fence: %s not issued in 2000 cycles", core.opname(ts));
  end

  // Schedule, by the cycle in which a commit driven now is accepted. The store always
  // qualifies, so it commits in release_at, which is checked below.
  made = 0;
  oldest = 0;
  lag_bank = (idx / HOT_PHASES + phase) % 8;
  drops_before = csb_cross_drops(0);
  acquires = l2.acq_ops.size();
  origin = cyc + 2;
  release_at = origin + HOT_WARM + HOT_STEP * phase;
  cut = 0;
  while (!tf.committed) begin
    int label, since;
    bit storm_turn, timed_turn;

    // keep the storm thread supplied
    while (oldest < storm.size() && storm[oldest].committed) oldest++;
    pending = storm.size() - oldest;
    while (!cut && pending < SQ_N + 8) begin
      int offset, size;
      hot_storm_store(kind, made, tword, offset, size);
      if (loads)
        for (int p = 0; p < 2; p++) begin
          tb_op op;
          op = ld(1, set_line(priv_base(1), HOT_SETS + made % (64 - HOT_SETS), 0) +
                  longint'(hot_load_word(lag, lag_bank, p, made) * 8), 3);
          op.pipe_pref = p;
        end
      storm.push_back(st(1, x + longint'(offset), size, rnd64()));
      made++;
      pending++;
    end

    label = cyc + 2;
    since = label > release_at ? label - release_at : -1;
    if (period == 1) storm_turn = since < 0 || (late && since < HOT_BOUND) || (label - origin) % 8 != 0;
    else storm_turn = (label - origin) % period == 0;
    if (since < 0) begin
      timed_turn = label == release_at;
      storm_turn = storm_turn && !timed_turn;
    end else begin
      timed_turn = !storm_turn && (!late || since >= HOT_BOUND);
      if (since == HOT_BOUND || since > HOT_CAP) begin
        storm_turn = 0;
        timed_turn = 1;
      end
      if (since > HOT_CAP) cut = 1;
    end
    core.auto_commit[1] = storm_turn;
    core.auto_commit[0] = timed_turn;
    owner[label] = storm_turn;
    @(negedge clk);
    if (cyc - origin > HOT_CAP + 2000)
      $fatal(1, "hot_line_fence: %s never accepted, also %0d cycles after the storm stopped", core.opname(tf), cyc - origin - HOT_CAP);
  end
  core.auto_commit[0] = 1;
  core.auto_commit[1] = 1;
  figure = tf.commit_cycle - ts.commit_cycle;
  drops = drops_before < 0 ? -1 : csb_cross_drops(0) - drops_before;

  // An acquire would mean a miss, and the bound would not apply.
  if (l2.acq_ops.size() != acquires)
    $fatal(1, "hot_line_fence: %0d acquires sent while the storm ran on line %h, the case needs every access to hit", l2.acq_ops.size() - acquires, x);

  // the schedule must have landed where it was meant to
  if (ts.commit_cycle != release_at)
    $fatal(1, "hot_line_fence: %s accepted in cycle %0d, its slot was %0d", core.opname(ts), ts.commit_cycle, release_at);
  foreach (storm[i])
    if (storm[i].committed && storm[i].commit_cycle <= tf.commit_cycle &&
        (!owner.exists(storm[i].commit_cycle) || owner[storm[i].commit_cycle] != 1))
      $fatal(1, "hot_line_fence: %s accepted in cycle %0d, not a slot of thread 1", core.opname(storm[i]), storm[i].commit_cycle);

  // the storm must be running before and after the store commit
  lead_turns = 0;
  lead_commits = 0;
  window_turns = 0;
  window_commits = 0;
  for (int label = ts.commit_cycle - HOT_LEAD; label < ts.commit_cycle; label++) lead_turns += owner[label];
  for (int label = ts.commit_cycle + 1; label <= tf.commit_cycle && label <= ts.commit_cycle + HOT_BOUND; label++)
    window_turns += owner[label];
  foreach (storm[i]) begin
    if (!storm[i].committed) continue;
    if (storm[i].commit_cycle >= ts.commit_cycle - HOT_LEAD && storm[i].commit_cycle < ts.commit_cycle) lead_commits++;
    if (storm[i].commit_cycle > ts.commit_cycle && storm[i].commit_cycle <= tf.commit_cycle &&
        storm[i].commit_cycle <= ts.commit_cycle + HOT_BOUND)
      window_commits++;
  end
  if (2 * lead_commits < lead_turns)
    $fatal(1, "hot_line_fence: thread 1 committed %0d stores in its %0d slots of the %0d cycles before %s, the storm was not running",
           lead_commits, lead_turns, HOT_LEAD, core.opname(ts));
  if (window_turns >= 4 && 2 * window_commits < window_turns)
    $fatal(1, "hot_line_fence: thread 1 committed %0d stores in its %0d slots between %s and %s, the storm was not running",
           window_commits, window_turns, core.opname(ts), core.opname(tf));

  cut_note = "";
  if (cut) cut_note = $sformatf(", after the storm stopped %0d cycles past the store", HOT_CAP);
  if (figure > HOT_BOUND)
    failures.push_back($sformatf("line %h, %s every %0d cycles%s%s, timed %0d-byte store at word %0d phase %0d, %s FENCE: accepted %0d cycles after the store commit%s",
                                 x, hot_kind_name(kind), period, hot_loads_name(loads), hot_lag_name(lag, lag_bank),
                                 1 << tsize, tword, phase, hot_mode_name(late), figure, cut_note));

  // drain both threads, then read X back from both
  wait_core_idle("hot_line_fence storm");
  void'(fence(0));
  void'(fence(1));
  wait_core_idle("hot_line_fence drain");
  for (int w = 0; w < 8; w++)
    for (int t = 0; t < 2; t++) reads[t][w] = ld(t, x + longint'(w * 8), 3);
  wait_core_idle("hot_line_fence read back");

  // Bytes written by one thread have one final value. Bytes both threads wrote end with
  // either thread's last store, and both threads must read the same one.
  for (int w = 0; w < 8; w++)
    for (int b = 0; b < 8; b++) begin
      longint unsigned pa;
      byte unsigned got0, got1;
      pa = x + longint'(w * 8 + b);
      got0 = reads[0][w].value[b*8 +: 8];
      got1 = reads[1][w].value[b*8 +: 8];
      if (got0 != got1)
        $fatal(1, "hot_line_fence: byte %h reads %h from thread 0 and %h from thread 1", pa, got0, got1);
      if (model.who(pa) == 3'b011) begin
        if (!model.last0.exists(pa) || !model.last1.exists(pa))
          $fatal(1, "hot_line_fence: byte %h written by both threads has no last store of each in the model", pa);
        if (got0 != model.last0[pa] && got0 != model.last1[pa])
          $fatal(1, "hot_line_fence: byte %h reads %h, neither thread's last store (%h, %h)", pa, got0, model.last0[pa], model.last1[pa]);
      end else if (got0 != model.rd(pa))
        $fatal(1, "hot_line_fence: byte %h reads %h, the model expects %h", pa, got0, model.rd(pa));
    end
endtask

task automatic t_hot_line_fence();
  longint unsigned load_lines[$];
  string failures[$];
  int idx, turns_total, commits_total;
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_max = 0;
  for (int s = HOT_SETS; s < 64; s++) load_lines.push_back(set_line(priv_base(1), s, 0));
  warm_lines(1, load_lines);
  idx = 0;
  turns_total = 0;
  commits_total = 0;
  for (int loads = 0; loads < 2; loads++)
  for (int late = 0; late < 2; late++)
    for (int kind = 0; kind < HOT_KINDS; kind++)
      for (int period = 1; period <= 3; period++) begin
        int worst;
        string figures;
        worst = -1;
        figures = "";
        for (int phase = 0; phase < HOT_PHASES; phase++) begin
          int figure, turns, commits, drops;
          hot_case(period, kind, late, loads, -1, phase, idx, failures, figure, turns, commits, drops);
          figures = {figures, $sformatf(" %0d", figure)};
          if (figure > worst) worst = figure;
          turns_total += turns;
          commits_total += commits;
          idx++;
        end
        $display("hot_line_fence: %s FENCE, thread 1 every %0d cycles%s, %s: worst %0d, by phase%s",
                 hot_mode_name(late), period, hot_loads_name(loads), hot_kind_name(kind), worst, figures);
      end
  core.oldest_first = 0;
  core.burst = 0;
  core.backoff_max = 3;
  $display("hot_line_fence: %0d cases, thread 1 committed %0d stores in %0d of its slots inside the windows, %0d cases above the %0d-cycle bound",
           idx, commits_total, turns_total, failures.size(), HOT_BOUND);
  foreach (failures[i]) $display("hot_line_fence: above the bound: %s", failures[i]);
  if (failures.size() > 0)
    $fatal(1, "hot_line_fence: %0d of %0d cases broke the %0d-cycle bound, first: %s", failures.size(), idx, HOT_BOUND, failures[0]);
endtask

// HOT LINE FENCE BESIDE BANK LOADS
// The storm walks all eight words of X, so each of thread 1's entries is full after eight
// commits and ready at once. Its loads keep one bank of X's macro busy, so every drain write
// of X waits for that bank. Thread 1's next entry is then full before the last one is
// written, which is the timing in which, without the hold, thread 0's entry is dropped for
// thread 1's entry turn after turn. A copy of the design without the hold broke the bound only
// with the bank held 12 cycles in 13, so the sweep spans the periods around it.
localparam int HOT_LAGS[7] = '{10, 11, 12, 13, 14, 15, 16};  // cycles in a row the loads hold the bank

task automatic t_hot_line_fence_banks();
  longint unsigned load_lines[$];
  string failures[$];
  int idx, turns_total, commits_total, dropped, drops_total;
  csr_write(LW_CSR_WAY_MASK_T0, 64'h0F);
  csr_write(LW_CSR_WAY_MASK_T1, 64'h0F);
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_max = 0;
  for (int s = HOT_SETS; s < 64; s++) load_lines.push_back(set_line(priv_base(1), s, 0));
  warm_lines(1, load_lines);
  idx = 0;
  turns_total = 0;
  commits_total = 0;
  dropped = 0;
  drops_total = 0;
  for (int late = 0; late < 2; late++)
    foreach (HOT_LAGS[l]) begin
      int worst, cases_dropped;
      string figures;
      worst = -1;
      cases_dropped = 0;
      figures = "";
      for (int phase = 0; phase < HOT_PHASES; phase++) begin
        int figure, turns, commits, drops;
        hot_case(1, HOT_KINDS, late, 1, HOT_LAGS[l], phase, idx, failures, figure, turns, commits, drops);
        if (drops < 0)
          $fatal(1, "hot_line_fence_banks: the store buffer checker is not bound, so its drops cannot be counted");
        figures = {figures, $sformatf(" %0d", figure)};
        if (figure > worst) worst = figure;
        if (drops > 0) cases_dropped++;
        drops_total += drops;
        turns_total += turns;
        commits_total += commits;
        idx++;
      end
      dropped += cases_dropped;
      $display("hot_line_fence_banks: %s FENCE, bank held %0d cycles in %0d: worst %0d, by phase%s, thread 0's entry dropped in %0d cases",
               hot_mode_name(late), HOT_LAGS[l], HOT_LAGS[l] + 1, worst, figures, cases_dropped);
    end
  core.oldest_first = 0;
  core.burst = 0;
  core.backoff_max = 3;
  csr_write(LW_CSR_WAY_MASK_T0, 64'hFF);
  csr_write(LW_CSR_WAY_MASK_T1, 64'hFF);
  $display("hot_line_fence_banks: %0d cases, thread 1 committed %0d stores in %0d of its slots inside the windows, %0d cases above the %0d-cycle bound",
           idx, commits_total, turns_total, failures.size(), HOT_BOUND);
  $display("hot_line_fence_banks: thread 0's entry was dropped for thread 1's entry in %0d of %0d cases, %0d drops in all",
           dropped, idx, drops_total);
  foreach (failures[i]) $display("hot_line_fence_banks: above the bound: %s", failures[i]);
  if (failures.size() > 0)
    $fatal(1, "hot_line_fence_banks: %0d of %0d cases broke the %0d-cycle bound, first: %s", failures.size(), idx, HOT_BOUND, failures[0]);
  if (dropped == 0)
    $fatal(1, "hot_line_fence_banks: thread 0's entry was never dropped for thread 1's entry, the case did not reach the drain timing");
endtask

// TEST TABLE
task automatic run_store_test(string name, output bit found);
  found = 1;
  case (name)
    "commit_order":                 t_commit_order();
    "random_c1":                    t_random_c1();
    "utlb_walk":                    t_utlb_walk();
    "utlb_sfence":                  t_utlb_sfence();
    "utlb_dirty":                   t_utlb_dirty();
    "utlb_store_throughput":        t_store_rate("utlb_store_throughput", 0, 1, 1);
    "store_throughput_4lines":      t_store_rate("store_throughput_4lines", 4, 0, 0);
    "store_throughput_12lines":     t_store_rate("store_throughput_12lines", 12, 0, 0);
    "store_throughput_12lines_loads": t_store_rate("store_throughput_12lines_loads", 12, 1, 0);
    "store_rate_12lines_words_loads": t_store_rate_words_loads("store_rate_12lines_words_loads");
    "merge_last_beat":              t_merge_last_beat();
    "store_miss_after_load_fill":   t_store_miss_after_load_fill();
    "probe_during_partial_drain":   t_probe_during_partial_drain();
    "victim_takes_upgrade_way":     t_victim_takes_upgrade_way();
    "hot_line_fence":               t_hot_line_fence();
    "hot_line_fence_banks":         t_hot_line_fence_banks();
    default: found = 0;
  endcase
endtask
