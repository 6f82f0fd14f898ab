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

// TEST TABLE
task automatic run_repairs_test(string name, output bit found);
  found = 1;
  case (name)
    "sc_fail_drained_store": t_sc_fail_drained_store();
    default: begin
      found = 0;
      return;
    end
  endcase
  drain_and_check();
endtask
