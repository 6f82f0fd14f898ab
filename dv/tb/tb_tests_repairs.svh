// SC AGAINST A DRAINED STORE
localparam longint unsigned DRAIN_BASE = SHARE_BASE + 64'h50_0000;
localparam int DRAIN_SPAN    = 20;   // store issue from this many cycles before to after the SC issue
localparam int DRAIN_SC_LEAD = 24;   // LR issue to SC issue on a line held in M
localparam int DRAIN_HOLD    = 40;   // LR issue to the release of the held GetM on a missing line

// Outcome of one case, judged by the LR/SC rule on the word's final value.
typedef struct {
  int distance;      // store issue minus SC issue
  bit lr_before;     // the LR read the value from before the store
  bit sc_success;
  bit between;       // the store was written after the LR's read and before the SC's answer
  bit waited_fill;   // the store committed before the first grant beat of the only acquire
  string error;
} drain_case_t;

task automatic drained_store_case(bit missing, int offset, int idx, output drain_case_t r);
  longint unsigned x, a, old, store_data, sc_data, final0, final1;
  tb_op lr, sc, s, f, r0, r1;
  string where;
  int lr_issue, sc_at, store_at, release_at, lr_done, sc_done, start;
  x = set_line(DRAIN_BASE + (missing ? 64'h8_0000 : 64'h0), idx % 64, idx / 64);
  a = x;
  where = missing ? "missing" : "in M";
  r.error = "";
  r.waited_fill = 0;
  r.lr_before = 0;
  r.between = 0;
  if (!missing) make_dirty(0, x + 56, rnd64());
  else l2.hold_line[line_of(x)] = 1;

  // every byte of the three values differs
  old = model.rd_raw(a, 8);
  store_data = old ^ 64'h5555_5555_5555_5555;
  sc_data = old ^ 64'haaaa_aaaa_aaaa_aaaa;

  set_manual(0, 1);
  set_manual(1, 1);
  lr = atomic(1, K_LR, a, 3, 0);
  sc = atomic(1, K_SC, a, 3, sc_data);
  s = st(0, a, 3, store_data);
  f = fence(0);
  wait_dispatched(sc);
  wait_dispatched(f);

  // schedule by issue cycle, a request at a negative edge is issued two cycles later
  ask_issue(lr, 0);
  start = cyc;
  while (lr.last_issue < 0) begin
    @(negedge clk);
    if (cyc - start > 200) $fatal(1, "sc_fail_drained_store: %s not issued", core.opname(lr));
  end
  lr_issue = lr.last_issue;
  if (missing) begin
    release_at = lr_issue + DRAIN_HOLD;
    store_at = release_at + offset;
    sc_at = cyc + 2;
  end else begin
    release_at = -1;
    sc_at = lr_issue + DRAIN_SC_LEAD;
    store_at = sc_at + offset;
  end
  lr_done = -1;
  sc_done = -1;
  fork
    begin
      wait_until_cycle(sc_at - 2);
      ask_issue(sc, 0);
    end
    begin
      wait_until_cycle(store_at - 2);
      ask_issue(s, 0);
    end
    begin
      if (missing) begin
        wait_until_cycle(release_at);
        l2.hold_line.delete(line_of(x));
      end
    end
    begin
      wait_atomic(lr);
      lr_done = core.last_atomic_done[1];
      wait_atomic(sc);
      sc_done = core.last_atomic_done[1];
    end
  join
  wait_committed(f, "sc_fail_drained_store");
  wait_committed(sc, "sc_fail_drained_store");
  set_manual(0, 0);
  set_manual(1, 0);
  if (lr.excepted || sc.excepted) $fatal(1, "sc_fail_drained_store: LR or SC of line %h took an exception", x);

  // final value, read by both threads
  r0 = ld(0, a, 3);
  r1 = ld(1, a, 3);
  wait_value(r0);
  wait_value(r1);
  final0 = r0.value;
  final1 = r1.value;

  r.distance = s.last_issue - sc.last_issue;
  r.sc_success = sc.value == 0;
  if (missing)
    r.waited_fill = acq_n(a) == 1 && l2.first_beat_cycle.exists(line_of(x)) && s.commit_cycle < l2.first_beat_cycle[line_of(x)];
  if (lr.value == old) r.lr_before = 1;
  else if (lr.value == store_data) r.lr_before = 0;
  else begin
    r.error = $sformatf("LR read %h, neither the old value %h nor the store's %h", lr.value, old, store_data);
    return;
  end
  r.between = r.lr_before && f.commit_cycle < sc_done;

  // If the LR read the value from before the store and the SC succeeded, the store is ordered
  // after the SC and its bytes must be the final value. In every other case but an SC that
  // succeeded after the LR read the store, the store's bytes are final as well.
  if (final0 != final1)
    r.error = $sformatf("final word reads %h from thread 0 and %h from thread 1", final0, final1);
  else if (r.sc_success && !r.lr_before) begin
    if (final0 != sc_data)
      r.error = $sformatf("LR read the store's value and the SC succeeded, the word reads %h, not the SC's %h", final0, sc_data);
  end else if (final0 != store_data) begin
    if (r.sc_success && final0 == sc_data)
      r.error = $sformatf("SC succeeded over the store, which was written after the LR's read: the word reads the SC's %h, the store's %h is lost", final0, store_data);
    else
      r.error = $sformatf("SC answered %0d, the word reads %h, expected the store's %h", sc.value, final0, store_data);
  end
  if (r.error != "")
    r.error = $sformatf("line %s %h, store issued %0d cycles from the SC (store commit %0d, FENCE %0d, LR answer %0d, SC issue %0d, SC answer %0d): %s",
                        where, x, r.distance, s.commit_cycle, f.commit_cycle, lr_done, sc.last_issue, sc_done, r.error);
endtask

task automatic t_sc_fail_drained_store();
  string failures[$];
  int idx;
  idx = 0;
  for (int missing = 0; missing < 2; missing++) begin
    string row, outcome, where;
    int between, successes, waited;
    where = missing ? "missing" : "in M";
    row = "";
    between = 0;
    successes = 0;
    waited = 0;
    for (int offset = -DRAIN_SPAN; offset <= DRAIN_SPAN; offset++) begin
      drain_case_t r;
      drained_store_case(missing, offset, idx, r);
      idx++;
      if (r.error != "") failures.push_back(r.error);
      between += r.between;
      successes += r.sc_success;
      waited += r.waited_fill;
      if (r.error != "") outcome = r.sc_success ? "lost" : "error";
      else if (r.sc_success) outcome = "ok";
      else outcome = "fail";
      row = {row, $sformatf(" %0d:%s", r.distance, outcome)};
      if (r.between) row = {row, "*"};
    end
    $display("sc_fail_drained_store: line %s, store issue minus SC issue and SC result (* store written between the LR's read and the SC's answer):%s",
             where, row);
    $display("sc_fail_drained_store: line %s, %0d SCs succeeded, %0d stores written between the LR's read and the SC's answer, %0d stores waited for the LR's fill",
             where, successes, between, waited);
    if (between == 0)
      $fatal(1, "sc_fail_drained_store: line %s, no store was written between the LR's read and the SC's answer", where);
    if (successes == 0 || successes == 2 * DRAIN_SPAN + 1)
      $fatal(1, "sc_fail_drained_store: line %s, %0d of %0d SCs succeeded, the sweep needs both results", where,
             successes, 2 * DRAIN_SPAN + 1);
    if (missing && waited == 0)
      $fatal(1, "sc_fail_drained_store: no store of thread 0 waited in the store buffer for the LR's fill");
  end
  foreach (failures[i]) $display("sc_fail_drained_store: %s", failures[i]);
  if (failures.size() > 0)
    $fatal(1, "sc_fail_drained_store: %0d of %0d cases broke the LR/SC rule, first: %s", failures.size(), idx, failures[0]);
endtask

// FENCE BESIDE THE OTHER THREAD'S STORE BUFFER CAP
localparam longint unsigned CAP_REGION = 64'h5_0000;
localparam int CAP_STORES  = 20;
localparam int CAP_LATENCY = 1500;

task automatic t_fence_other_thread_cap();
  longint unsigned mine[$];
  tb_op storm[$];
  tb_op s, f;
  longint unsigned sq0, csb0, sq1, csb1;
  int c, left, acquires;
  bit done;

  // thread 1 holds four lines in M
  for (int i = 0; i < 4; i++) mine.push_back(set_line(priv_base(1) + CAP_REGION, i, 0));
  foreach (mine[i]) void'(st(1, mine[i] + 8, 3, rnd64()));
  void'(fence(1));
  wait_core_idle("fence_other_thread_cap lines");
  wait_l2_quiet(8);

  // thread 0 fills its store buffer lines with misses, the rest wait committed in its SQ
  l2.latency = CAP_LATENCY;
  for (int i = 0; i < CAP_STORES; i++)
    storm.push_back(st(0, set_line(priv_base(0) + CAP_REGION, 8 + 2 * i, 0) + 16, 3, rnd64()));
  foreach (storm[i]) wait_committed(storm[i], "fence_other_thread_cap");
  wait_cycles(200);
  csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_SQ_OCC, sq0);
  csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_CSB_OCC, csb0);
  if (csb0 != CSB_TMAX || sq0 != CAP_STORES - CSB_TMAX)
    $fatal(1, "fence_other_thread_cap: thread 0 SQ occupancy %0d and CSB occupancy %0d, the case needs %0d and %0d",
           sq0, csb0, CAP_STORES - CSB_TMAX, CSB_TMAX);

  // timed store and FENCE of thread 1
  acquires = acq_n(mine[0]);
  s = st(1, mine[0] + 24, 3, rnd64());
  f = fence(1);
  wait_committed(s, "fence_other_thread_cap");
  c = s.commit_cycle;

  // Only the store and the FENCE are in thread 1's SQ, so a reading of 1 or 0 means the store has left.
  left = -1;
  sq1 = 0;
  csb1 = 0;
  fork
    begin
      while (left < 0 && cyc <= c + HOT_BOUND) begin
        csr_read(LW_CSR_CNT_T1 + 8 * LW_CNT_SQ_OCC, sq1);
        csr_read(LW_CSR_CNT_T1 + 8 * LW_CNT_CSB_OCC, csb1);
        if (sq1 <= 1) left = cyc;
      end
    end
    begin
      while (!f.committed && cyc <= c + HOT_BOUND) @(negedge clk);
    end
  join
  done = f.committed && f.commit_cycle <= c + HOT_BOUND;
  if (acq_n(mine[0]) != acquires)
    $fatal(1, "fence_other_thread_cap: thread 1's line %h was acquired in the window, the bound does not apply", mine[0]);
  if (left < 0 || !done) begin
    csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_SQ_OCC, sq0);
    csr_read(LW_CSR_CNT_T0 + 8 * LW_CNT_CSB_OCC, csb0);
    $display("fence_other_thread_cap: at cycle %0d thread 0 SQ %0d CSB %0d, thread 1 SQ %0d CSB %0d", cyc, sq0, csb0, sq1, csb1);
    if (left < 0)
      $display("fence_other_thread_cap: thread 1's committed store was still in its SQ %0d cycles after its commit, with %0d of its %0d store buffer lines in use",
               HOT_BOUND, csb1, CSB_TMAX);
    if (!done)
      $fatal(1, "fence_other_thread_cap: %s not accepted by cycle %0d, %0d cycles after %s committed to a line held in M",
             core.opname(f), c + HOT_BOUND, HOT_BOUND, core.opname(s));
    $fatal(1, "fence_other_thread_cap: thread 1's committed store did not leave its SQ while its thread had store buffer lines free");
  end
  $display("fence_other_thread_cap: thread 0 at its cap of %0d store buffer lines with %0d stores waiting in its SQ, thread 1's store left its SQ by cycle c+%0d, FENCE accepted in c+%0d (bound %0d)",
           CSB_TMAX, CAP_STORES - CSB_TMAX, left - c, f.commit_cycle - c, HOT_BOUND);
  l2.latency = 24;
endtask

// EXCEPTED LOAD IN A REUSED LQ ENTRY
localparam longint unsigned EXC_OLD   = 64'h72_0010;  // store and the entry's previous load
localparam longint unsigned EXC_OTHER = 64'h72_0080;  // line of the loads that bring the index round
localparam longint unsigned EXC_CROSS = 64'h73_00fb;  // crosses into the next line
localparam longint unsigned EXC_FAULT = 64'h73_00f8;  // on an unmapped page in Sv39

task automatic except_case(int t, bit fault, int pipe, int gap, output int reports);
  tb_op first, s, l;
  int prior, lrob, li, start, planned;
  string what;
  what = fault ? "page fault" : "misaligned";

  // entry i holds a performed load of EXC_OLD, and the LQ index comes round to i again
  set_manual(t, 0);
  core.auto_commit[t] = 1;
  void'(st(t, EXC_OLD + 32, 3, rnd64()));
  first = ld(t, EXC_OLD, 3);
  for (int k = 1; k < LQ_N; k++) void'(ld(t, EXC_OTHER + longint'(8 * (k % 8)), 3));
  wait_thread_idle(t, "except_load_no_report");
  if (!first.has_value) $fatal(1, "except_load_no_report: %s got no data", core.opname(first));
  if (core.next_lq[t] != first.lq) $fatal(1, "except_load_no_report: next LQ index %0d, the case needs %0d", core.next_lq[t], first.lq);

  // store, then the younger load that takes the entry and an exception
  set_manual(t, 1);
  core.auto_commit[t] = 0;
  s = st(t, EXC_OLD, 3, rnd64());
  l = ld(t, fault ? EXC_FAULT : EXC_CROSS, 3);
  wait_dispatched(l);
  if (l.lq != first.lq) $fatal(1, "except_load_no_report: %s given LQ %0d, the case needs %0d", core.opname(l), l.lq, first.lq);
  lrob = l.rob;
  prior = core.ordv_count[t];

  // In Sv39 the first issue replays tlb_miss and walks, and the kept fault answers the next.
  if (fault) begin
    issue_now(l, pipe);
    if (l.excepted || l.rsp_kind != LW_RSP_REPLAY || l.rsp_cause != LW_RPL_TLB_MISS)
      $fatal(1, "except_load_no_report: %s first answered kind %0d cause %0d, expected replay tlb_miss", core.opname(l), l.rsp_kind, l.rsp_cause);
    wait_cycles(48);
  end
  ask_issue(l, pipe);
  start = cyc;
  while (!l.in_pipe) begin
    @(negedge clk);
    if (cyc - start > 200) $fatal(1, "except_load_no_report: %s not issued", core.opname(l));
  end
  li = l.last_issue;
  planned = li + 4 + gap;
  wait_until_cycle(planned - 2);
  ask_issue(s, 0);
  while (s.last_issue < 0 || s.in_pipe) @(negedge clk);
  if (!l.excepted || l.exc_cause != (fault ? LW_EXC_PAGE : LW_EXC_MISALIGN))
    $fatal(1, "except_load_no_report: %s answered kind %0d cause %0d, the case needs the %s exception", core.opname(l), l.rsp_kind, l.rsp_cause, what);
  if (s.last_issue != planned || !s.addr_done)
    $fatal(1, "except_load_no_report: %s issued in cycle %0d with response kind %0d, the case needs done for an issue in cycle %0d",
           core.opname(s), s.last_issue, s.rsp_kind, planned);

  // Reports come from the store's address check, and the excepted load stays unflushed
  // while the store is uncommitted.
  wait_cycles(16);
  reports = core.ordv_count[t] - prior;
  if (reports > 0 && core.last_ordv_rob[t] != lrob)
    $fatal(1, "except_load_no_report: order violation named T%0d rob %0d, neither load of the case", t, core.last_ordv_rob[t]);
  if (reports > 0)
    $display("except_load_no_report: T%0d pipe %0d, %s: %s answered in cycle %0d, %s issued %0d cycles later, reported on the order violation port",
             t, pipe, what, core.opname(l), li + 4, core.opname(s), gap);
  set_manual(t, 0);
  core.auto_commit[t] = 1;
  wait_thread_idle(t, "except_load_no_report");
endtask

task automatic t_except_load_no_report();
  int cases, reported;
  cases = 0;
  reported = 0;
  warm_lines(0, '{EXC_OLD, EXC_OTHER, EXC_CROSS & ~64'h3f, (EXC_CROSS & ~64'h3f) + 64});
  for (int t = 0; t < 2; t++)
    for (int pipe = 0; pipe < 2; pipe++)
      for (int gap = 0; gap < 4; gap++) begin
        int n;
        except_case(t, 0, pipe, gap, n);
        cases++;
        reported += n > 0;
      end
  $display("except_load_no_report: misaligned loads, %0d of %0d cases reported", reported, cases);

  // Sv39, the entry's page mapped one to one and the faulting page unmapped
  for (int t = 0; t < 2; t++) begin
    sv39_on(t, 5 + t);
    model.map_page(t, EXC_OLD, EXC_OLD >> 12, PTE_RWD);
  end
  wait_cycles(4);
  for (int t = 0; t < 2; t++)
    for (int gap = 0; gap < 4; gap++) begin
      int n;
      except_case(t, 1, t, gap, n);
      cases++;
      reported += n > 0;
    end
  for (int t = 0; t < 2; t++) sv39_off(t);
  wait_cycles(4);
  $display("except_load_no_report: %0d of %0d cases with a misaligned or page-faulting load reported", reported, cases);
  if (reported > 0)
    $fatal(1, "except_load_no_report: %0d of %0d loads answered with an exception were reported for a store they do not overlap", reported, cases);
endtask

// TEST TABLE
task automatic run_repairs_test(string name, output bit found);
  found = 1;
  case (name)
    "sc_fail_drained_store": t_sc_fail_drained_store();
    "fence_other_thread_cap": t_fence_other_thread_cap();
    "except_load_no_report": t_except_load_no_report();
    default: begin
      found = 0;
      return;
    end
  endcase
  drain_and_check();
endtask
