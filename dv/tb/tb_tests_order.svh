// ORDERING HAZARD TESTS
// Thread t has an older load of line a and a younger load of line b in flight. The younger
// load reads b, then b is taken away or written. With the older load still waiting for its
// fill the younger one must be reported, with the older load already answered nothing may be.
localparam int HAZARD_PROBE = 0;
localparam int HAZARD_EVICT = 1;
localparam int HAZARD_STORE = 2;
localparam int HAZARD_CLEAN = 3;   // clean eviction, seen when the line is acquired again

function automatic string hazard_name(int kind);
  case (kind)
    HAZARD_PROBE: return "order_probe";
    HAZARD_EVICT, HAZARD_CLEAN: return "order_evict";
    default:      return "order_store";
  endcase
endfunction

task automatic hazard_case(int kind, int t, bit older_open, longint unsigned region);
  longint unsigned a, b, c;
  tb_op older, younger;
  tb_probe p;
  string name;
  int u, prior, marks, yrob, start;
  name = hazard_name(kind);
  u = 1 - t;
  a = set_line(region, 3, 0);
  b = set_line(region, 9, 0);
  c = set_line(region, 9, 1);

  // line b held by the L1, in way 0 and dirty for the eviction case
  if (kind == HAZARD_EVICT || kind == HAZARD_CLEAN) begin
    csr_write(LW_CSR_WAY_MASK_T0, 64'h01);
    csr_write(LW_CSR_WAY_MASK_T1, 64'h01);
  end
  if (kind == HAZARD_EVICT) make_dirty(t, b + 8, 64'h0f1e_2d3c_4b5a_6978);
  else warm_lines(t, '{b});
  if (older_open) l2.hold_line[line_of(a)] = 1;
  else warm_lines(t, '{a});

  // older load, then the younger one, neither committed
  core.auto_commit[t] = 0;
  set_manual(t, 1);
  older = ld(t, a + 8, 3);
  younger = ld(t, b + 16, 3);
  wait_dispatched(younger);
  issue_now(older, 0);
  if (older_open ? !older.wait_late : !older.has_value)
    $fatal(1, "%s: older load %s answered kind %0d, the case needs %s", name, core.opname(older), older.rsp_kind,
           older_open ? "a miss" : "data");
  issue_now(younger, 1);
  if (!younger.has_value) $fatal(1, "%s: younger load %s answered kind %0d, not data", name, core.opname(younger), younger.rsp_kind);
  prior = core.ordv_count[t];
  marks = core.hazard_marks[t];
  yrob = younger.rob;

  // take the line away or write it
  case (kind)
    HAZARD_PROBE: begin
      p = l2.push_probe(line_of(b), LW_PRB_TON, -1, 0, 3);
      wait_probe(p);
    end
    HAZARD_EVICT: begin
      void'(ld(u, c + 8, 3));
      start = cyc;
      while (!l2.rel_data_count.exists(line_of(b))) begin
        @(negedge clk);
        if (cyc - start > 4000) $fatal(1, "%s: thread %0d refill in the set of %h did not evict it", name, u, b);
      end
    end
    HAZARD_CLEAN: begin
      tb_op refill, again;
      int acquires;
      acquires = l2.acq_count[line_of(b)];
      refill = ld(u, c + 8, 3);
      wait_value(refill);
      again = ld(u, b + 24, 3);
      wait_value(again);
      if (l2.acq_count[line_of(b)] == acquires)
        $fatal(1, "%s: thread %0d refill in the set of %h did not evict the clean line", name, u, b);
    end
    default: begin
      void'(st(u, b + 40, 3, 64'h8877_6655_4433_2211));
      void'(fence(u));
      wait_thread_idle(u, name);
    end
  endcase
  wait_cycles(16);

  // The block may report before the L2 model sees the event, the victim choice comes first.
  if (older_open && core.hazard_marks[t] == marks && core.ordv_count[t] == prior)
    $fatal(1, "%s: the reference model did not require a report for %s", name, core.opname(younger));
  if (!older_open && core.hazard_marks[t] != marks)
    $fatal(1, "%s: the reference model required a report with the older load performed", name);

  // let the older load complete, then commit
  l2.hold_line.delete();
  set_manual(t, 0);
  core.auto_commit[t] = 1;
  start = cyc;
  while (core.ordv_count[t] == prior && !(younger.committed && younger.rob == yrob)) begin
    @(negedge clk);
    if (cyc - start > 20000) $fatal(1, "%s: younger load rob %0d neither reported nor committed", name, yrob);
  end
  if (older_open) begin
    if (core.ordv_count[t] == prior)
      $fatal(1, "%s: T%0d rob %0d read line %h before it changed while an older load waited, no order violation", name, t, yrob, b);
    if (core.last_ordv_rob[t] != yrob)
      $fatal(1, "%s: order violation named T%0d rob %0d, expected the younger load rob %0d", name, t, core.last_ordv_rob[t], yrob);
  end else if (core.ordv_count[t] != prior)
    $fatal(1, "%s: order violation for T%0d rob %0d with the older load already performed", name, t, core.last_ordv_rob[t]);
  wait_core_idle(name);
  if (kind == HAZARD_EVICT || kind == HAZARD_CLEAN) begin
    csr_write(LW_CSR_WAY_MASK_T0, 64'hFF);
    csr_write(LW_CSR_WAY_MASK_T1, 64'hFF);
  end
  $display("%s%s: T%0d older load %s, %0d order violation(s), last rob %0d, younger rob %0d", name,
           kind == HAZARD_CLEAN ? " (clean line)" : "", t, older_open ? "waiting" : "performed",
           core.ordv_count[t] - prior, core.last_ordv_rob[t], yrob);
endtask

task automatic t_order_hazard(int kind, int first);
  for (int k = 0; k < 2; k++) begin
    int t;
    t = k ^ first;
    hazard_case(kind, t, 1, priv_base(t) + 64'h30_0000 + longint'(kind) * 64'h1_0000);
    hazard_case(kind, t, 0, priv_base(t) + 64'h38_0000 + longint'(kind) * 64'h1_0000);
  end
endtask

// MSHR TARGETS
// Nine loads of one thread to a line whose grant is held. A thread fills at most seven target
// slots of one MSHR, so at most seven may be answered miss and the rest replay mshr_quota.
task automatic t_mshr_targets();
  tb_op lds[$];
  longint unsigned x;
  int misses, quota;
  for (int t = 0; t < 2; t++) begin
    x = priv_base(t) + 64'h3c_0000;
    l2.hold_line[line_of(x)] = 1;
    lds.delete();
    for (int i = 0; i < 9; i++) lds.push_back(ld(t, x + longint'(8 * (i % 8)), 3));
    wait_cycles(300);
    misses = 0;
    quota = 0;
    foreach (lds[i]) begin
      if (lds[i].wait_late) misses++;
      if (lds[i].kinds_seen & (1 << LW_RSP_REPLAY)) quota++;
    end
    $display("mshr_targets: T%0d %0d loads waiting on the held line, %0d replayed", t, misses, quota);
    if (misses > 7) $fatal(1, "mshr_targets: T%0d has %0d loads on one MSHR, at most 7 target slots allowed", t, misses);
    if (quota == 0 || core.rpl[t][LW_RPL_QUOTA] == 0)
      $fatal(1, "mshr_targets: T%0d never replayed mshr_quota with nine loads on one held line", t);
    l2.hold_line.delete();
    wait_core_idle("mshr targets");
  end
endtask

// THREAD 1 RESERVATIONS
// The reservation of thread 1 is cleared by a probe, by thread 0's drained store and by an
// eviction through thread 0's refill, so each SC must answer 1.
task automatic t_sc_fail_thread1();
  for (int v = 0; v < 3; v++) begin
    longint unsigned x, a;
    tb_op lr, sc;
    tb_probe p;
    int start;
    x = set_line(priv_base(1) + 64'h3e_0000, 20 + v, 0);
    a = x + 16;
    if (v == 2) begin
      csr_write(LW_CSR_WAY_MASK_T0, 64'h01);
      csr_write(LW_CSR_WAY_MASK_T1, 64'h01);
    end
    make_dirty(1, x + 48, rnd64());
    lr = atomic(1, K_LR, a, 3, 0);
    expect_done(lr, "sc_fail_thread1");
    case (v)
      0: begin
        p = l2.push_probe(line_of(x), LW_PRB_TON, -1, 0, 3);
        wait_probe(p);
      end
      1: begin
        void'(st(0, x + 32, 3, rnd64()));
        void'(fence(0));
        wait_thread_idle(0, "sc_fail_thread1");
      end
      default: begin
        void'(ld(0, set_line(priv_base(0) + 64'h3e_0000, 20 + v, 1), 3));
        start = cyc;
        while (!l2.release_seen_valid.exists(line_of(x))) begin
          @(negedge clk);
          if (cyc - start > 4000) $fatal(1, "sc_fail_thread1: thread 0 refill did not evict %h", x);
        end
        wait_thread_idle(0, "sc_fail_thread1");
      end
    endcase
    sc = atomic(1, K_SC, a, 3, rnd64());
    expect_done(sc, "sc_fail_thread1");
    if (sc.value != 1) $fatal(1, "sc_fail_thread1: %s returned %0d after case %0d cleared the reservation", core.opname(sc), sc.value, v);
  end
  csr_write(LW_CSR_WAY_MASK_T0, 64'hFF);
  csr_write(LW_CSR_WAY_MASK_T1, 64'hFF);
  $display("sc_fail_thread1: SC of thread 1 failed after a probe, a store of thread 0 and an eviction");
endtask

// AMO ON HIT LINES
// Every function and size on a line held in E and on a line held in M, no acquire for either.
task automatic t_amo_hit_states();
  int idx;
  idx = 0;
  for (int state = 2; state < 4; state++)
    for (int sz = 2; sz < 4; sz++)
      for (int f = 0; f <= LW_AMO_MAXU; f++) begin
        longint unsigned x, a;
        tb_op op;
        int t, prior;
        t = idx % 2;
        x = priv_base(t) + 64'h3f_0000 + longint'(idx) * 64;
        a = x + longint'(sz == 2 ? 4 * rnd(14) : 8 * rnd(7));
        line_state(t, x, state);
        prior = acq_n(a);
        op = atomic(t, K_AMO, a, sz, rnd64(), f);
        expect_done(op, "amo_hit_states");
        expect_acquire(a, state, prior, "amo_hit_states");
        idx++;
      end
  $display("amo_hit_states: %0d AMOs on E and M lines, no acquire", idx);
endtask

// PROBE TOS ACROSS A RELEASE
// A toS probe sent while a started ReleaseData is held must wait for it and answer ProbeAck.
task automatic t_probe_tos_release();
  longint unsigned x;
  tb_probe p;
  bit seen;
  x = set_line(priv_base(0) + 64'h3d_0000, 12, 0);
  make_dirty(0, x + 8, 64'h1357_2468_1357_2468);
  l2.probe_on_hold = 1;
  l2.hold_probe_op = LW_PRB_TOS;
  l2.hold_probe = null;
  l2.rel_block = 2;
  evict_line(x, 0, seen);
  if (!seen || l2.hold_probe == null) $fatal(1, "probe_tos_release: dirty line %h never presented ReleaseData", x);
  p = l2.hold_probe;
  wait_probe(p);
  l2.probe_on_hold = 0;
  l2.hold_probe_op = LW_PRB_TON;
  l2.rel_block = 0;
  wait_core_idle("probe tos release");
  if (!p.rel_sent) $fatal(1, "probe_tos_release: the probe did not cross the held ReleaseData");
  if (p.answer_op != LW_REL_PACK) $fatal(1, "probe_tos_release: probe answered op %0d, not ProbeAck", p.answer_op);
  $display("probe_tos_release: toS sent in cycle %0d across a held ReleaseData, ProbeAck in cycle %0d", p.sent_cycle, p.answer_cycle);
endtask

// TEST TABLE
task automatic run_order_test(string name, output bit found);
  found = 1;
  case (name)
    "order_probe": t_order_hazard(HAZARD_PROBE, 0);
    "order_evict": begin
      t_order_hazard(HAZARD_EVICT, 0);
      t_order_hazard(HAZARD_CLEAN, 0);
    end
    "order_store": t_order_hazard(HAZARD_STORE, 1);
    "mshr_targets": t_mshr_targets();
    "sc_fail_thread1": t_sc_fail_thread1();
    "amo_hit_states": t_amo_hit_states();
    "probe_tos_release": t_probe_tos_release();
    default: begin
      found = 0;
      return;
    end
  endcase
  drain_and_check();
endtask
