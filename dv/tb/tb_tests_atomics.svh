// ATOMIC LIMITS
localparam int HOLD_MAX    = 64;   // LR hold
localparam int LOCK_MAX    = 64;   // line lock of one atomic
localparam int PROBE_SLACK = 32;   // answer of a probe that waits for nothing, testbench allowance
localparam int OP_BUDGET   = 100;  // LR, SC, load, store and release of one critical section

// PROBE WAIT MONITOR
// Pins are sampled at the falling edge, where they hold the values of the next cycle.
int pw_offered[longint unsigned];
longint unsigned pw_line[$];
int pw_offer[$];
int pw_wait[$];

always @(negedge clk) begin
  if (objects_ready && live && rst_cnt >= 3) begin
    if (prb_valid && !pw_offered.exists(prb_addr >> 6)) pw_offered[prb_addr >> 6] = cyc + 1;
    if (rel_valid && (rel_op == LW_REL_PACK || rel_op == LW_REL_PACKD) && pw_offered.exists(rel_addr >> 6)) begin
      pw_line.push_back(rel_addr >> 6);
      pw_offer.push_back(pw_offered[rel_addr >> 6]);
      pw_wait.push_back(cyc + 1 - pw_offered[rel_addr >> 6]);
      pw_offered.delete(rel_addr >> 6);
    end
  end
end

// Worst wait of the probes offered from cycle from on, each checked against bound.
function automatic int probe_waits(int from, int bound, string what, output int count);
  int worst;
  worst = 0;
  count = 0;
  foreach (pw_wait[i]) begin
    if (pw_offer[i] < from) continue;
    count++;
    if (pw_wait[i] > worst) worst = pw_wait[i];
    if (pw_wait[i] > bound)
      $fatal(1, "%s: probe of line %h offered in cycle %0d waited %0d cycles for its answer, bound %0d",
             what, pw_line[i] << 6, pw_offer[i], pw_wait[i], bound);
  end
  return worst;
endfunction

function automatic int probe_record(tb_probe p);
  for (int i = pw_wait.size() - 1; i >= 0; i--)
    if (pw_line[i] == p.line && pw_offer[i] <= p.sent_cycle) return i;
  return -1;
endfunction

function automatic int probe_wait_of(tb_probe p);
  int i;
  i = probe_record(p);
  return i < 0 ? -1 : pw_wait[i];
endfunction

// HELPERS
// An operation is retired when committed, or when its exception was taken.
task automatic wait_retired(tb_op op, string what, int limit = 20000);
  int start;
  start = cyc;
  while (!op.committed && !op.excepted) begin
    @(negedge clk);
    if (cyc - start > limit) $fatal(1, "%s: %s not retired in %0d cycles", what, core.opname(op), limit);
  end
endtask

task automatic expect_done(tb_op op, string what);
  wait_retired(op, what);
  if (op.excepted) $fatal(1, "%s: %s took exception %0d", what, core.opname(op), op.exc_cause);
  if (op.is_atomic() && !op.atomic_done) $fatal(1, "%s: %s committed without a late answer", what, core.opname(op));
endtask

function automatic int acq_n(longint unsigned a);
  return l2.acq_count.exists(a >> 6) ? l2.acq_count[a >> 6] : 0;
endfunction

// Line states ahead of an atomic: 0 missing, 1 S, 2 E, 3 M.
task automatic line_state(int t, longint unsigned line, int state);
  case (state)
    1: begin
      l2.force_param[line_of(line)] = 1;
      warm_lines(t, '{line});
    end
    2: warm_lines(t, '{line});
    3: make_dirty(t, line + 56, rnd64());
    default: ;
  endcase
endtask

// The acquire an atomic must send for its line state.
task automatic expect_acquire(longint unsigned a, int state, int prior, string what);
  int n;
  n = acq_n(a);
  case (state)
    0: if (n != prior + 1 || l2.last_acq_op[line_of(a)] != LW_ACQ_GETM)
         $fatal(1, "%s: atomic to a missing line %h made %0d acquires, last op %0d, expected one GetM", what, a, n - prior, l2.last_acq_op[line_of(a)]);
    1: if (n != prior + 1 || l2.last_acq_op[line_of(a)] != LW_ACQ_UPGRADE)
         $fatal(1, "%s: atomic to an S line %h made %0d acquires, last op %0d, expected one Upgrade", what, a, n - prior, l2.last_acq_op[line_of(a)]);
    default: if (n != prior) $fatal(1, "%s: atomic to a line held in E or M %h made %0d acquires", what, a, n - prior);
  endcase
endtask

// RESERVATIONS
task automatic t_lr_sc_success();
  int idx, ok;
  idx = 0;
  ok = 0;
  core.early_atomic_commit = 1;
  for (int t = 0; t < 2; t++)
    for (int sz = 2; sz < 4; sz++)
      for (int state = 0; state < 4; state++) begin
        longint unsigned x, a;
        tb_op lr, sc, l;
        int prior;
        x = priv_base(t) + 64'hE0_0000 + longint'(idx) * 64;
        a = x + longint'(sz == 2 ? 4 * rnd(14) : 8 * rnd(7));
        line_state(t, x, state);
        prior = acq_n(a);
        lr = atomic(t, K_LR, a, sz, 0);
        sc = atomic(t, K_SC, a, sz, rnd64());
        expect_done(lr, "lr_sc_success");
        expect_done(sc, "lr_sc_success");
        if (sc.value != 0)
          $fatal(1, "lr_sc_success: %s returned %0d right after its LR with nothing in between, state %0d", core.opname(sc), sc.value, state);
        expect_acquire(a, state, prior, "lr_sc_success");
        l = ld(t, a, sz, 1);
        expect_done(l, "lr_sc_success");
        ok++;
        idx++;
      end
  core.early_atomic_commit = 0;
  $display("lr_sc_success: %0d LR/SC pairs succeeded on missing, S, E and M lines, commits refused before the late answer", ok);
endtask

task automatic t_sc_fail_store();
  for (int v = 0; v < 4; v++) begin
    longint unsigned x, a;
    tb_op lr, sc, w, l;
    x = SHARE_BASE + 64'h10_0000 + longint'(v) * 64;
    a = x + 8;
    make_dirty(0, x + 48, rnd64());
    lr = atomic(0, K_LR, a, 3, 0);
    expect_done(lr, "sc_fail_store");
    case (v)
      0: w = st(1, x + 32, 3, rnd64());
      1: w = st(1, x + 63, 0, rnd64());
      2: w = atomic(1, K_AMO, x + 16, 2, rnd64(), LW_AMO_ADD);
      default: w = st(1, x + 64'h1_0040 + 32, 3, rnd64());  // another line in another set
    endcase
    void'(fence(1));
    wait_thread_idle(1, "sc_fail_store");
    sc = atomic(0, K_SC, a, 3, rnd64());
    expect_done(sc, "sc_fail_store");
    if (v < 3 && sc.value != 1)
      $fatal(1, "sc_fail_store: %s returned %0d after thread 1 wrote its line with %s", core.opname(sc), sc.value, core.opname(w));
    if (v == 3 && sc.value != 0)
      $fatal(1, "sc_fail_store: %s failed though thread 1 wrote only another line", core.opname(sc));
    l = ld(0, a, 3);
    expect_done(l, "sc_fail_store");
  end
  $display("sc_fail_store: SC failed after the other thread's store, byte store and AMO to its line, succeeded after a store to another line");
endtask

task automatic t_sc_fail_probe();
  int held;
  l2.bp_rel = 0;
  held = 0;
  for (int v = 0; v < 6; v++) begin
    longint unsigned x, a;
    tb_op lr, sc, l;
    tb_probe p;
    int sz, wait_cycles_seen, bound;
    sz = 2 + v % 2;
    x = priv_base(0) + 64'hE1_0000 + longint'(v) * 64;
    a = x + longint'(8 * v);
    make_dirty(0, x + 56, rnd64());
    lr = atomic(0, K_LR, a, sz, 0);
    if (v < 4) begin
      // the probe is answered before the SC issues
      expect_done(lr, "sc_fail_probe");
      p = l2.push_probe(line_of(x), v < 2 ? LW_PRB_TON : LW_PRB_TOS, -1, -1, 3);
      wait_probe(p);
      sc = atomic(0, K_SC, a, sz, rnd64());
      expect_done(sc, "sc_fail_probe");
      if (sc.value != 1) $fatal(1, "sc_fail_probe: %s returned %0d after a probe of its line", core.opname(sc), sc.value);
    end else begin
      // the probe meets the LR's hold, the SC races it
      sc = atomic(0, K_SC, a, sz, rnd64());
      wait_retired(lr, "sc_fail_probe");
      p = l2.push_probe(line_of(x), v == 4 ? LW_PRB_TON : LW_PRB_TOS, -1, -1, 3);
      wait_probe(p);
      expect_done(sc, "sc_fail_probe");
      if (sc.value == 0) held++;
    end
    // a probe behind the racing SC may also wait for the SC's lock
    bound = HOLD_MAX + PROBE_SLACK + (v < 4 ? 0 : LOCK_MAX);
    wait_cycles_seen = probe_wait_of(p);
    if (wait_cycles_seen < 0) $fatal(1, "sc_fail_probe: no answer seen for the probe of %h", x);
    if (wait_cycles_seen > bound)
      $fatal(1, "sc_fail_probe: probe of %h waited %0d cycles, bound %0d", x, wait_cycles_seen, bound);
    l = ld(0, a, sz, 1);
    expect_done(l, "sc_fail_probe");
  end
  $display("sc_fail_probe: SC failed after toN and toS probes, %0d of 2 SCs racing a probe kept the line through the hold", held);
endtask

task automatic t_sc_fail_evict();
  for (int v = 0; v < 2; v++) begin
    longint unsigned x;
    tb_op lr, sc, l;
    int set, answered, start;
    set = 23 + v;
    x = set_line(priv_base(0) + 64'hE2_0000, set, 0);
    make_dirty(0, x + 8, rnd64());
    lr = atomic(0, K_LR, x + longint'(8 * v), 3 - v, 0);
    expect_done(lr, "sc_fail_evict");
    answered = cyc;
    for (int i = 0; i < 16; i++) void'(ld(1, set_line(priv_base(1) + 64'hE2_0000, set, i), 3));
    start = cyc;
    while (!(l2.release_seen_valid.exists(line_of(x)) && l2.release_seen_valid[line_of(x)] > answered)) begin
      @(negedge clk);
      if (cyc - start > 8000 || (!core.thread_busy(1) && cyc - start > 2000))
        $fatal(1, "sc_fail_evict: 16 refills of thread 1 in set %0d never evicted the reserved line %h", set, x);
    end
    wait_thread_idle(1, "sc_fail_evict");
    sc = atomic(0, K_SC, x + longint'(8 * v), 3 - v, rnd64());
    expect_done(sc, "sc_fail_evict");
    if (sc.value != 1) $fatal(1, "sc_fail_evict: %s returned %0d after its line was evicted by thread 1's refill", core.opname(sc), sc.value);
    l = ld(0, x + longint'(8 * v), 3 - v);
    expect_done(l, "sc_fail_evict");
  end
  $display("sc_fail_evict: SC failed after thread 1's refills evicted the reservation line, in D and W sizes");
endtask

// AMO FUNCTIONS
task automatic t_amo_all();
  int idx;
  idx = 0;
  for (int s = 0; s < 3; s++)
    for (int sz = 2; sz < 4; sz++)
      for (int f = 0; f <= LW_AMO_MAXU; f++) begin
        longint unsigned x, a, old, d;
        tb_op op, l;
        int t, state, prior;
        t = idx % 2;
        state = (s == 2) ? 2 + (idx / 2) % 2 : s;
        x = priv_base(t) + 64'hE4_0000 + longint'(idx) * 64;
        a = x + longint'(sz == 2 ? 4 * rnd(14) : 8 * rnd(7));
        line_state(t, x, state);
        if (state == 3) begin
          // old values of either sign at the word's size
          d = rnd64();
          if (sz == 2) d[31] = idx[2];
          else d[63] = idx[2];
          void'(st(t, a, sz, d));
          void'(fence(t));
          wait_core_idle("amo_all old value");
        end
        old = model.rd_raw(a, 1 << sz);
        d = rnd64();
        // operands of the opposite sign tell signed from unsigned compares apart
        if (idx % 2 == 0) begin
          if (sz == 2) d[31] = !old[31];
          else d[63] = !old[63];
        end
        prior = acq_n(a);
        op = atomic(t, K_AMO, a, sz, d, f);
        expect_done(op, "amo_all");
        expect_acquire(a, state, prior, "amo_all");
        l = ld(t, a, sz, 1);
        expect_done(l, "amo_all");
        idx++;
      end
  $display("amo_all: %0d AMOs, nine functions in W and D on missing, S and hit lines, results and memory match the model", idx);
endtask

// An AMO of one thread and a partial-word store of the other share an 8-byte word.
task automatic t_amo_partial_drain();
  int met;
  met = 0;
  for (int it = 0; it < 32; it++) begin
    longint unsigned x, w, sa;
    tb_op amo, s, la, ls;
    int at, stt, half, ssz, delay;
    at = it % 2;
    stt = 1 - at;
    half = (it / 2) % 2;
    ssz = (it / 4) % 3;
    delay = it % 8;
    x = SHARE_BASE + 64'h20_0000 + longint'(it) * 64;
    w = x + longint'(8 * (it % 7));
    sa = w + longint'(half ? 0 : 4) + longint'(rnd(4 >> ssz) << ssz);
    if ((it / 8) % 2 == 1) begin
      l2.force_param[line_of(x)] = 1;
      warm_lines(stt, '{x});
    end else make_dirty(stt, x + 56, rnd64());
    set_manual(at, 1);
    amo = atomic(at, K_AMO, w + longint'(half ? 4 : 0), 2, rnd64(), rnd(9));
    wait_dispatched(amo);
    s = st(stt, sa, ssz, rnd64());
    commit(s);
    wait_cycles(delay);
    issue_now(amo, 0);
    set_manual(at, 0);
    expect_done(amo, "amo_partial_drain");
    if (amo.last_issue <= s.commit_cycle + 16) met++;
    void'(fence(stt));
    wait_core_idle("amo_partial_drain");
    la = ld(at, w + longint'(half ? 4 : 0), 2);
    ls = ld(stt, sa, ssz);
    expect_done(la, "amo_partial_drain");
    expect_done(ls, "amo_partial_drain");
  end
  if (met < 16) $fatal(1, "amo_partial_drain: only %0d of 32 AMOs issued within 16 cycles of the other thread's store commit", met);
  $display("amo_partial_drain: 32 AMOs against the other thread's partial-word store to the same word, %0d issued within 16 cycles of the store's commit, both updates kept", met);
endtask

// LR/SC LOCK
longint unsigned spin_seen[$];
int spin_retries[2];
int spin_sc_fails[2];
bit spin_done[2];

task automatic spin_thread(int t, longint unsigned lock, longint unsigned counter, int n);
  for (int i = 0; i < n; i++) begin
    tb_op lr, sc, l, rel;
    while (1) begin
      lr = atomic(t, K_LR, lock, 2, 0);
      expect_done(lr, "lrsc_spin_lock");
      if (lr.value != 0) begin
        spin_retries[t]++;
        wait_cycles(rnd(8));
        continue;
      end
      sc = atomic(t, K_SC, lock, 2, 1);
      expect_done(sc, "lrsc_spin_lock");
      if (sc.value == 0) break;
      spin_sc_fails[t]++;
    end
    l = ld(t, counter, 3);
    expect_done(l, "lrsc_spin_lock");
    spin_seen.push_back(l.value);
    void'(st(t, counter, 3, l.value + 1));
    rel = atomic(t, K_AMO, lock, 2, 0, LW_AMO_SWAP);
    expect_done(rel, "lrsc_spin_lock");
    if (rel.value != 1) $fatal(1, "lrsc_spin_lock: thread %0d released a lock that read %0d", t, rel.value);
  end
  spin_done[t] = 1;
endtask

// The prober also stops a run that passes its bound, so a livelock fails early.
task automatic spin_prober(longint unsigned lock, longint unsigned counter, int start, int bound, output int sent);
  sent = 0;
  while (!(spin_done[0] && spin_done[1])) begin
    longint unsigned line;
    tb_probe p;
    wait_cycles(100 + rnd(100));
    if (cyc - start > bound)
      $fatal(1, "lrsc_spin_lock: %0d increments done after %0d cycles, bound %0d", spin_seen.size(), cyc - start, bound);
    line = (rnd(4) == 0) ? line_of(counter) : line_of(lock);
    if (!l2.line_quiet(line) || l2.get_dir(line) == 0) continue;
    p = l2.push_probe(line, rnd(2) ? LW_PRB_TON : LW_PRB_TOS);
    wait_probe(p, 4000);
    sent++;
  end
endtask

task automatic t_lrsc_spin_lock();
  longint unsigned lock, counter;
  int n, start, bound, probes, worst, count, per;
  longint unsigned final_count;
  n = 16;
  lock = SHARE_BASE + 64'h30_0000;
  counter = SHARE_BASE + 64'h30_0040;
  l2.bp_rel = 0;
  void'(st(0, lock, 3, 0));
  void'(st(0, counter, 3, 0));
  void'(fence(0));
  wait_core_idle("lrsc_spin_lock init");
  spin_seen.delete();
  for (int t = 0; t < 2; t++) begin
    spin_retries[t] = 0;
    spin_sc_fails[t] = 0;
    spin_done[t] = 0;
  end
  // Per increment: the other thread's hold and this thread's own, one probe that waits for
  // a hold and a lock, refills of the lock and counter lines, and the five operations.
  per = 2 * HOLD_MAX + (HOLD_MAX + LOCK_MAX + PROBE_SLACK) + 2 * (l2.latency + l2.jitter + PROBE_SLACK) + OP_BUDGET;
  bound = 2 * n * per;
  start = cyc;
  fork
    spin_thread(0, lock, counter, n);
    spin_thread(1, lock, counter, n);
    spin_prober(lock, counter, start, bound, probes);
  join
  if (cyc - start > bound) $fatal(1, "lrsc_spin_lock: %0d increments took %0d cycles, bound %0d", 2 * n, cyc - start, bound);
  worst = probe_waits(start, HOLD_MAX + LOCK_MAX + PROBE_SLACK, "lrsc_spin_lock", count);
  if (probes == 0 || count == 0) $fatal(1, "lrsc_spin_lock: no probe reached the lock or counter line while the threads spun");
  spin_seen.sort();
  foreach (spin_seen[i])
    if (spin_seen[i] != longint'(i))
      $fatal(1, "lrsc_spin_lock: critical sections read the counter values %p, expected each of 0 to %0d once", spin_seen, 2 * n - 1);
  void'(fence(0));
  void'(fence(1));
  wait_core_idle("lrsc_spin_lock fences");
  final_count = 0;
  begin
    tb_op l;
    l = ld(1, counter, 3);
    expect_done(l, "lrsc_spin_lock");
    final_count = l.value;
  end
  if (final_count != longint'(2 * n)) $fatal(1, "lrsc_spin_lock: counter reads %0d after %0d increments", final_count, 2 * n);
  $display("lrsc_spin_lock: %0d increments in %0d cycles (bound %0d), %0d/%0d lock spins, %0d/%0d SC failures, %0d probes, worst wait %0d cycles",
           2 * n, cyc - start, bound, spin_retries[0], spin_retries[1], spin_sc_fails[0], spin_sc_fails[1], probes, worst);
endtask

// PROBE AGAINST A LOCK
task automatic t_probe_locked_line();
  longint unsigned x;
  int met, worst, count, start, busy0;
  int offered;
  x = SHARE_BASE + 64'h40_0000;
  l2.bp_rel = 0;
  met = 0;
  start = cyc;
  busy0 = core.rpl[1][LW_RPL_BUSY];
  for (int it = 0; it < 32; it++) begin
    tb_op amo;
    tb_probe p;
    int r;
    if (it % 4 == 0) make_dirty(0, x + 56, rnd64());
    amo = atomic(0, K_AMO, x + 16, 3, longint'(it + 1), LW_AMO_ADD);
    for (int k = 0; k < 4; k++) void'(ld(1, x + 24 + longint'(8 * k), 3));
    while (!amo.atomic_issued && !amo.atomic_done && !amo.excepted) @(negedge clk);
    wait_cycles(it % 16);
    p = l2.push_probe(line_of(x), (it / 16) ? LW_PRB_TON : LW_PRB_TOS, -1, -1, 3);
    wait_probe(p);
    expect_done(amo, "probe_locked_line");
    wait_core_idle("probe_locked_line");
    r = probe_record(p);
    if (r < 0) $fatal(1, "probe_locked_line: no answer seen for the probe of %h", x);
    // offered while the AMO was between its issue and its answer
    offered = pw_offer[r];
    if (offered > amo.last_issue && offered <= core.last_atomic_done[0]) met++;
  end
  worst = probe_waits(start, LOCK_MAX + PROBE_SLACK, "probe_locked_line", count);
  if (met < 4) $fatal(1, "probe_locked_line: only %0d of 32 probes were offered while the AMO was in flight", met);
  $display("probe_locked_line: %0d probes, %0d offered while the AMO was in flight, worst wait %0d cycles (bound %0d), %0d busy replays",
           count, met, worst, LOCK_MAX + PROBE_SLACK, core.rpl[1][LW_RPL_BUSY] - busy0);
endtask

// EXCEPTIONS
task automatic atomic_case(int t, kind_e k, longint unsigned va, int sz, string what);
  tb_op op;
  longint unsigned pa;
  int e;
  op = atomic(t, k, va, sz, rnd64(), LW_AMO_ADD);
  if (op.misaligned()) e = LW_EXC_MISALIGN;
  else e = model.translate(t, va, op.store_perm(), pa);
  wait_retired(op, what);
  if (e < 0 && (op.excepted || !op.atomic_done))
    $fatal(1, "atomic_exceptions: %s (%s) took exception %0d, none expected", core.opname(op), what, op.exc_cause);
  if (e >= 0 && !(op.excepted && op.exc_cause == e))
    $fatal(1, "atomic_exceptions: %s (%s) ended with exception %0d, expected %0d", core.opname(op), what, op.exc_cause, e);
endtask

task automatic t_atomic_exceptions();
  longint unsigned va, pa;
  kind_e kinds[3] = '{K_LR, K_SC, K_AMO};
  string names[7] = '{"RW page", "read-only page", "D clear", "A clear", "U page in S-mode", "execute-only page", "PPN too wide"};
  bit [7:0] perms[7] = '{8'b1100_0111, 8'b1100_0011, 8'b0100_0111, 8'b1000_0111, 8'b1101_0111, 8'b1100_1001, 8'b1100_0111};

  // misaligned in Bare mode
  for (int sz = 2; sz < 4; sz++)
    foreach (kinds[i]) begin
      atomic_case(0, kinds[i], priv_base(0) + 64'hE5_0000 + longint'(sz == 2 ? 2 : 4), sz, "misaligned");
      atomic_case(1, kinds[i], priv_base(1) + 64'hE5_0000 + 64'h3d - longint'(sz == 2 ? 0 : 4), sz, "misaligned");
    end
  // above the physical width
  foreach (kinds[i]) atomic_case(0, kinds[i], (64'd1 << PA_BITS) + 64'h40, 3, "above PA_W");

  // Sv39, thread 0 in S-mode
  va = 64'h0000_0020_0000_0000;
  pa = priv_base(0) + 64'hE6_0000;
  model.satp_mode[0] = LW_SATP_SV39;
  model.priv[0] = LW_PRIV_S;
  model.asid[0] = 3;
  for (int i = 0; i < 7; i++)
    model.map_page(0, va + longint'(i) * 4096, i == 6 ? 64'h1_0000_0000 : (pa >> 12) + longint'(i), perms[i]);
  wait_cycles(4);
  for (int i = 0; i < 7; i++)
    for (int sz = 2; sz < 4; sz++)
      foreach (kinds[k]) atomic_case(0, kinds[k], va + longint'(i) * 4096 + longint'(64 * (sz * 3 + k)), sz, names[i]);
  // misaligned comes before the page fault
  foreach (kinds[k]) atomic_case(0, kinds[k], va + 4096 + 64'h204, 3, "misaligned on a read-only page");
  // with MXR an LR may read an execute-only page
  model.mxr[0] = 1;
  wait_cycles(4);
  foreach (kinds[k]) atomic_case(0, kinds[k], va + 5 * 4096 + 64'h300 + longint'(8 * k), 3, "execute-only page with MXR");
  model.mxr[0] = 0;
  model.satp_mode[0] = 0;
  model.priv[0] = LW_PRIV_M;
  wait_cycles(4);
  $display("atomic_exceptions: misaligned, access and page faults of LR, SC and AMO match the model's translation");
endtask

// COUNTERS
task automatic t_atomic_counters();
  longint unsigned v;
  for (int round = 0; round < 2; round++) begin
    for (int t = 0; t < 2; t++) begin
      longint unsigned x;
      x = priv_base(t) + 64'hE8_0000 + longint'(round) * 4096;
      for (int i = 0; i < 3 + t; i++) begin
        void'(atomic(t, K_LR, x + longint'(64 * i), 3, 0));
        void'(atomic(t, K_SC, x + longint'(64 * i), 3, rnd64()));
      end
      for (int i = 0; i < 2 + round + t; i++) void'(atomic(t, K_SC, x + 64'h400 + longint'(8 * i), 2, rnd64()));
      for (int i = 0; i < 5; i++) void'(atomic(t, K_AMO, x + 64'h800 + longint'(8 * i), 3, rnd64(), i));
      void'(atomic(t, K_AMO, x + 64'h802, 3, rnd64(), 0));   // misaligned, not answered
    end
    wait_core_idle("atomic_counters");
    check_counters();
    for (int t = 0; t < 2; t++) begin
      int base;
      base = t ? LW_CSR_CNT_T1 : LW_CSR_CNT_T0;
      csr_write(base + 8 * ATOMIC_COUNTER, 64'h0);
      csr_write(base + 8 * SC_FAIL_COUNTER, 64'h5);
      csr_read(base + 8 * ATOMIC_COUNTER, v);
      if (v != 0) $fatal(1, "atomic_counters: thread %0d atomic counter reads %0d after a write", t, v);
      csr_read(base + 8 * SC_FAIL_COUNTER, v);
      if (v != 0) $fatal(1, "atomic_counters: thread %0d SC failure counter reads %0d after a write", t, v);
      core.atomics[t] = 0;
      core.sc_fails[t] = 0;
    end
  end
  $display("atomic_counters: atomics and SC failures per thread read as the model counts and clear on write");
endtask

// RANDOM TRAFFIC WITH ATOMICS
// Atomics go to the thread's own lines or its own half of a shared line, so their values
// stay exact. The other thread's traffic in the other half clears reservations.
function automatic void ra_gen(int t, int n, int atomic_pct, int pair_pct);
  for (int i = 0; i < n; i++) begin
    longint unsigned line, a;
    int sz, lo, span;
    if (rnd(100) >= atomic_pct) begin
      rt_gen(t, 1);
      continue;
    end
    sz = 2 + rnd(2);
    if (rt_share_lines.size() > 0 && rnd(2) == 0) begin
      line = rt_share_lines[rnd(rt_share_lines.size())];
      lo = t ? 32 : 0;
      span = 32;
    end else begin
      line = rt_lines[t][rnd(rt_lines[t].size())];
      lo = 0;
      span = 64;
    end
    a = line + longint'(lo) + longint'(rnd(span >> sz) << sz);
    if (rnd(50) == 0) a = a + longint'(1 << rnd(sz));
    if (rnd(100) < pair_pct) begin
      void'(atomic(t, K_LR, a, sz, 0));
      void'(atomic(t, K_SC, a, sz, rnd64()));
    end else begin
      case (rnd(4))
        0: void'(atomic(t, K_LR, a, sz, 0));
        1: void'(atomic(t, K_SC, a, sz, rnd64()));
        default: void'(atomic(t, K_AMO, a, sz, rnd64(), rnd(9)));
      endcase
    end
  end
endfunction

task automatic random_atomic_run(int mode);
  int n, atomic_pct, pair_pct;
  n = 2500;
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
  if (mode == 1) begin
    rt_setup(6, 10, 8, 0, 0);
    rt_share_pct = 10;
    atomic_pct = 8;
    pair_pct = 50;
    l2.vc_probe_pm = 5;
  end else begin
    rt_setup(2, 12, 8, 8, 1);
    rt_mono_pct = 10;
    rt_share_pct = 20;
    rt_fence_pct = 3;
    atomic_pct = 12;
    pair_pct = 60;
    l2.gets_param = 0;
    l2.jitter = 40;
    l2.bp_acq = 40;
    l2.bp_rel = 40;
    l2.gap_gnt = 40;
    l2.vc_write_pm = 30;
    l2.vc_probe_pm = 20;
    core.flush_pm = 5;
    core.backoff_max = 8;
  end
  ra_gen(0, n, atomic_pct, pair_pct);
  ra_gen(1, n, atomic_pct, pair_pct);
  wait_core_idle("random atomics");
  $display("random: T0 %0d commits, T1 %0d commits, %0d/%0d atomics answered, %0d/%0d SC failures (%0d/%0d required by the model), %0d/%0d order violations, %0d/%0d flushes, %0d acquires",
           core.commits[0], core.commits[1], core.atomics[0], core.atomics[1], core.sc_fails[0], core.sc_fails[1],
           core.sc_must_fail[0], core.sc_must_fail[1],
           core.ordv_count[0], core.ordv_count[1], core.flush_count[0], core.flush_count[1], l2.acq_ops.size());
  if (core.atomics[0] == 0 || core.atomics[1] == 0) $fatal(1, "random atomics: a thread had no atomic answered");
  drain_and_check(1);
endtask
