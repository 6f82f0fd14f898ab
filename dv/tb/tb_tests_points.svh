// Ask for one issue on a given pipe without waiting for it.
function automatic void ask_issue(tb_op op, int pipe);
  op.want_issue = 1;
  op.want_pipe = pipe;
endfunction

// TARGETS FULL
// Ten loads of one thread meet a line whose grant is held. A thread fills at most TARGETS - 1
// slots of one MSHR, so some of them must replay mshr_quota until the fill.
task automatic t_mshr_targets_full();
  for (int t = 0; t < 2; t++) begin
    longint unsigned x;
    tb_op loads[$];
    int start, missed, refused;
    x = priv_base(t) + 64'h60_0000;
    l2.hold_line[line_of(x)] = 1;
    for (int i = 0; i < 10; i++) loads.push_back(ld(t, x + longint'(4 * i), 2));
    start = cyc;
    while (1) begin
      int n;
      n = 0;
      foreach (loads[i]) if (loads[i].first_kind >= 0) n++;
      if (n == loads.size()) break;
      @(negedge clk);
      if (cyc - start > 3000) $fatal(1, "mshr_targets_full: thread %0d loads not all answered", t);
    end
    wait_cycles(40);
    l2.hold_line.delete(line_of(x));
    wait_core_idle("mshr_targets_full");

    missed = 0;
    refused = 0;
    foreach (loads[i]) begin
      if (loads[i].first_kind == LW_RSP_MISS) missed++;
      if (loads[i].first_kind == LW_RSP_REPLAY && loads[i].first_cause == LW_RPL_QUOTA) refused++;
    end
    $display("mshr_targets_full: thread %0d, %0d of 10 loads merged as targets, %0d refused first", t, missed, refused);
    if (missed > 7) $fatal(1, "mshr_targets_full: thread %0d holds %0d targets of one MSHR, at most 7 allowed", t, missed);
    if (refused == 0) $fatal(1, "mshr_targets_full: thread %0d had no load refused with 10 loads on one line", t);
    if (l2.acq_count[line_of(x)] != 1)
      $fatal(1, "mshr_targets_full: line %h acquired %0d times", x, l2.acq_count[line_of(x)]);
  end
endtask

// VICTIM BESIDE A LOCKED LINE
// Thread 0 runs an AMO on a dirty line while thread 1 misses into the same set, which its
// own lines fill. Two of the thread 1 loads are asked for from 4 cycles before to 11 after
// the AMO.
task automatic t_victim_skips_lock();
  int overlap;
  overlap = 0;
  for (int d = -4; d < 12; d++) begin
    longint unsigned x;
    longint unsigned ways[$];
    tb_op amo;
    tb_op misses[$];
    int set, start, done;
    set = 30 + d + 4;
    x = set_line(priv_base(0) + 64'h70_0000, set, 0);
    make_dirty(0, x, rnd64());
    for (int w = 1; w < 8; w++) ways.push_back(set_line(priv_base(1) + 64'h70_0000, set, w));
    warm_lines(1, ways);

    set_manual(0, 1);
    set_manual(1, 1);
    amo = atomic(0, K_AMO, x + 8, 3, rnd64(), rnd(9));
    for (int k = 0; k < 4; k++) misses.push_back(ld(1, set_line(priv_base(1) + 64'h70_0000, set, 8 + k), 3));
    wait_dispatched(amo);
    wait_dispatched(misses[3]);
    start = cyc;
    if (d < 0) begin
      ask_issue(misses[0], 0);
      ask_issue(misses[1], 1);
      wait_until_cycle(start - d);
      ask_issue(amo, 0);
    end else begin
      ask_issue(amo, 0);
      wait_until_cycle(start + d);
      ask_issue(misses[0], 0);
      ask_issue(misses[1], 1);
    end
    while (amo.want_issue || misses[0].want_issue || misses[1].want_issue) begin
      @(negedge clk);
      if (cyc - start > 2000) $fatal(1, "victim_skips_lock: manual issue not taken");
    end
    set_manual(0, 0);
    set_manual(1, 0);
    while (!amo.atomic_done) begin
      @(negedge clk);
      if (cyc - start > 4000) $fatal(1, "victim_skips_lock: %s got no late answer", core.opname(amo));
    end
    done = cyc;
    expect_done(amo, "victim_skips_lock");
    wait_core_idle("victim_skips_lock");
    $display("victim_skips_lock: AMO issued in cycle %0d and answered in %0d, misses issued in %0d and %0d",
             amo.first_issue, done, misses[0].first_issue, misses[1].first_issue);
    foreach (misses[i])
      if (misses[i].first_issue + 4 >= amo.first_issue && misses[i].first_issue <= done) overlap++;
  end
  $display("victim_skips_lock: %0d thread 1 misses issued from 4 cycles before an AMO of their set to its answer", overlap);
  if (overlap == 0) $fatal(1, "victim_skips_lock: no miss of the set was issued near the AMO");
endtask

task automatic run_points_test(string name, output bit found);
  found = 1;
  case (name)
    "mshr_targets_full": t_mshr_targets_full();
    "victim_skips_lock": t_victim_skips_lock();
    default: found = 0;
  endcase
endtask
