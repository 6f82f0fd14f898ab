// GRANT HOLDING REGISTER
// A fill buffer stays busy until its GrantAck is taken, so four refills granted while the
// L2 model takes no release message leave no fill buffer free.

function automatic int acks_owed(longint unsigned lines[$]);
  int n;
  n = 0;
  foreach (lines[i]) if (l2.ack_owed(line_of(lines[i])) != null) n++;
  return n;
endfunction

task automatic busy_fill_buffers(longint unsigned base, string what, output longint unsigned lines[$]);
  int start;
  lines.delete();
  l2.rel_block = 1;
  for (int i = 0; i < 4; i++) begin
    lines.push_back(base + longint'(i) * 64);
    void'(ld(0, lines[i] + 8, 3));
  end
  start = cyc;
  while (acks_owed(lines) < 4) begin
    @(negedge clk);
    if (cyc - start > 2000) begin
      int accepted;
      accepted = 0;
      foreach (lines[i]) if (l2.acq_count.exists(line_of(lines[i]))) accepted++;
      $fatal(1, "%s: %0d of four refills granted and %0d acquired in 2000 cycles", what, acks_owed(lines), accepted);
    end
  end
endtask

// A miss whose acquire is taken while fill buffers are free and whose grant waits in the
// L2 model until the caller lets it go.
task automatic held_miss(longint unsigned a, string what, output tb_op op);
  int start;
  l2.hold_line[line_of(a)] = 1;
  op = ld(0, a, 3);
  start = cyc;
  while (l2.acq_by_line(line_of(a)) == null) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "%s: no acquire for line %h in 2000 cycles (%s first answered kind %0d cause %0d)",
                                   what, a, core.opname(op), op.first_kind, op.first_cause);
  end
endtask

// Each pass reads the cycle whose edge has just been taken.
task automatic ready_low_for(int cycles, string what);
  repeat (cycles) begin
    @(negedge clk);
    if (l2.s_gnt_ready) $fatal(1, "%s: gnt_ready high in cycle %0d while a held message waits and no fill buffer is free", what, cyc);
  end
endtask

// Open the release channel and return the cycle of the first GrantAck taken. With low set,
// gnt_ready must stay low up to and including that cycle.
task automatic reopen_release(longint unsigned lines[$], bit low, string what, output int freed);
  int start;
  l2.rel_block = 0;
  start = cyc;
  while (1) begin
    @(negedge clk);
    if (low && l2.s_gnt_ready) $fatal(1, "%s: gnt_ready high in cycle %0d while a held message waits and no fill buffer is free", what, cyc);
    if (acks_owed(lines) < 4) break;
    if (cyc - start > 200) $fatal(1, "%s: no GrantAck taken in 200 cycles after the release channel opened", what);
  end
  freed = cyc;
endtask

task automatic wait_first_beat(longint unsigned a, string what, output int taken);
  int start;
  start = cyc;
  while (!l2.first_beat_cycle.exists(line_of(a))) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "%s: no grant beat for line %h", what, a);
  end
  taken = l2.first_beat_cycle[line_of(a)];
endtask

task automatic expect_status(longint unsigned want, string what);
  longint unsigned v;
  csr_read(LW_CSR_STATUS, v);
  if (v != want) $fatal(1, "%s: STATUS reads %h, expected %h", what, v, want);
endtask

function automatic void expect_model_value(tb_op op, string what);
  if (!op.has_value || op.value != model.rd_raw(op.pa, 8))
    $fatal(1, "%s: %s returned %h, the model holds %h", what, core.opname(op), op.value, model.rd_raw(op.pa, 8));
endfunction

// First beat taken into the register, gnt_ready low until the first beat leaves in the
// first cycle with a fill buffer free, second beat taken the cycle after that, loads get
// the model's data.
task automatic t_grant_hold_data();
  longint unsigned busy[$];
  longint unsigned x;
  tb_op a, b, c;
  int first, freed, fb_free, second_due, second, start;
  x = priv_base(0) + 64'hC1_0000;
  held_miss(x + 40, "grant_hold_data", a);
  busy_fill_buffers(priv_base(0) + 64'hC0_0000, "grant_hold_data", busy);
  l2.hold_line.delete(line_of(x));
  wait_first_beat(x, "grant_hold_data", first);
  if (acks_owed(busy) != 4) $fatal(1, "grant_hold_data: a fill buffer was freed before the first beat");
  b = ld(0, x + 48, 3);
  c = ld(0, x + 8, 3);
  ready_low_for(40, "grant_hold_data");
  if (l2.beat_cycle[line_of(x)] != first) $fatal(1, "grant_hold_data: second beat taken in cycle %0d with no fill buffer free", l2.beat_cycle[line_of(x)]);
  if (!b.dispatched || b.first_issue < 0) $fatal(1, "grant_hold_data: the load of the held beat did not issue while it was held");

  // release
  reopen_release(busy, 1, "grant_hold_data", freed);
  fb_free = freed + 1;
  second_due = fb_free + 1;
  ready_low_for(1, "grant_hold_data, cycle the held beat leaves");
  start = cyc;
  while (l2.ack_owed(line_of(x)) == null) begin
    @(negedge clk);
    if (cyc - start > 200) $fatal(1, "grant_hold_data: second beat not taken in 200 cycles after cycle %0d", freed);
  end
  second = l2.beat_cycle[line_of(x)];
  if (second != second_due)
    $fatal(1, "grant_hold_data: GrantAck taken in cycle %0d, fill buffer free in cycle %0d, second beat in cycle %0d, expected %0d",
           freed, fb_free, second, second_due);

  // data
  wait_core_idle("grant_hold_data");
  if (a.value_cycle <= freed || b.value_cycle <= freed)
    $fatal(1, "grant_hold_data: the held beat answered a load in cycle %0d or %0d, before its fill buffer freed after cycle %0d",
           a.value_cycle, b.value_cycle, freed);
  if (c.value_cycle < second) $fatal(1, "grant_hold_data: beat 0 answered a load in cycle %0d before it arrived in cycle %0d", c.value_cycle, second);
  expect_model_value(a, "grant_hold_data");
  expect_model_value(b, "grant_hold_data");
  expect_model_value(c, "grant_hold_data");
  $display("grant_hold_data: first beat in cycle %0d, held to GrantAck in cycle %0d, second beat in cycle %0d", first, freed, second);
endtask

// ReleaseAck taken with every fill buffer busy and the write-back buffer full, gnt_ready
// high the next cycle, and the freed entry takes a further dirty victim within the bound.
task automatic t_grant_hold_rack();
  longint unsigned busy[$];
  longint unsigned base, further;
  int start, taken, pick, bound, seen;
  base = priv_base(0) + 64'hD0_0000;

  // eight dirty lines per thread, in sets 9 and 10
  for (int t = 0; t < 2; t++)
    for (int w = 0; w < 8; w++) void'(st(t, set_line(priv_base(t) + 64'hD0_0000, 9 + t, w), 3, rnd64()));
  void'(fence(0));
  void'(fence(1));
  wait_core_idle("grant_hold_rack dirty lines");
  wait_l2_quiet(8);

  // Stores push four dirty victims out per thread and keep the set dirty. The ReleaseAcks
  // are withheld, so the eight entries stay taken. Thread 1 also misses on four lines whose
  // grants the L2 model keeps back, so they are acquired before the buffer is full. Its
  // loads come after its stores, so they hold up no commit.
  l2.rack_lat = 1 << 24;
  for (int t = 0; t < 2; t++)
    for (int w = 8; w < 12; w++) void'(st(t, set_line(priv_base(t) + 64'hD0_0000, 9 + t, w), 3, rnd64()));
  void'(fence(0));
  for (int i = 0; i < 4; i++) begin
    busy.push_back(priv_base(1) + 64'hE0_0000 + longint'(i) * 64);
    l2.hold_line[line_of(busy[i])] = 1;
    void'(ld(1, busy[i] + 8, 3));
  end
  start = cyc;
  while (l2.rack_src.size() < 8) begin
    @(negedge clk);
    if (cyc - start > 4000) $fatal(1, "grant_hold_rack: %0d of 8 ReleaseData after 4000 cycles", l2.rack_src.size());
  end
  foreach (busy[i])
    if (l2.acq_by_line(line_of(busy[i])) == null) $fatal(1, "grant_hold_rack: line %h not acquired before the write-back buffer filled", busy[i]);
  wait_thread_idle(0, "grant_hold_rack victims");
  if (l2.rack_src.size() != 8) $fatal(1, "grant_hold_rack: %0d ReleaseData outstanding, expected 8", l2.rack_src.size());

  // The four grants fill the fill buffers, their GrantAcks held. Every other acquire must
  // be fully acknowledged first, or its fill buffer would still be busy.
  start = cyc;
  while (l2.acqs.size() != 4 || l2.g_busy || rel_valid) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "grant_hold_rack: %0d acquires still open after 2000 cycles", l2.acqs.size());
  end
  l2.rel_block = 1;
  foreach (busy[i]) l2.hold_line.delete(line_of(busy[i]));
  start = cyc;
  while (acks_owed(busy) < 4) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "grant_hold_rack: %0d of four refills granted in 2000 cycles", acks_owed(busy));
  end

  // A store miss that needs a ninth entry, its grant held back until the ReleaseAck is taken
  further = set_line(base, 9, 12);
  l2.hold_line[line_of(further)] = 1;
  void'(st(0, further, 3, rnd64()));
  void'(fence(0));
  wait_cycles(60);
  if (l2.rack_src.size() != 8) $fatal(1, "grant_hold_rack: a release completed with the write-back buffer full");

  // one ReleaseAck of thread 0
  pick = -1;
  foreach (l2.rack_src[i])
    if (pick < 0 && l2.rel_src_line.exists(l2.rack_src[i]) && (l2.rel_src_line[l2.rack_src[i]] << 6) < PRIV_BASE1) pick = i;
  if (pick < 0) $fatal(1, "grant_hold_rack: no ReleaseData of thread 0 is waiting for its ReleaseAck");
  l2.rack_due[pick] = cyc;
  l2.rack_cycle = -1;
  start = cyc;
  while (l2.rack_cycle < 0) begin
    @(negedge clk);
    if (cyc - start > 100) $fatal(1, "grant_hold_rack: ReleaseAck not taken in 100 cycles");
  end
  taken = l2.rack_cycle;
  if (acks_owed(busy) != 4) $fatal(1, "grant_hold_rack: a fill buffer was free when the ReleaseAck was taken");
  @(negedge clk);
  if (!l2.s_gnt_ready) $fatal(1, "grant_hold_rack: gnt_ready low in cycle %0d, the cycle after the ReleaseAck was taken", taken + 1);

  // Bound: four GrantAcks ahead on the release channel, a full grant latency in case the
  // GetM waited for the entry, two beats, and 64 cycles for the drain and the victim.
  l2.rel_block = 0;
  l2.hold_line.delete();
  bound = 4 + l2.latency + 2 + 64;
  seen = -1;
  start = cyc;
  while (seen < 0) begin
    @(negedge clk);
    foreach (l2.release_seen_valid[l])
      if (l2.release_seen_valid[l] > taken && (l << 6) < PRIV_BASE1) seen = l2.release_seen_valid[l];
    if (cyc - taken > bound) $fatal(1, "grant_hold_rack: no further ReleaseData within %0d cycles of the ReleaseAck in cycle %0d", bound, taken);
  end

  // return the withheld ReleaseAcks
  l2.rack_lat = 3;
  foreach (l2.rack_due[i]) l2.rack_due[i] = cyc;
  wait_core_idle("grant_hold_rack");
  $display("grant_hold_rack: ReleaseAck taken in cycle %0d with gnt_ready high after it, next ReleaseData in cycle %0d (bound %0d)",
           taken, seen, taken + bound);
endtask

// Grant for an Upgrade taken with every fill buffer busy, gnt_ready low and the FENCE
// behind the store waiting until the Grant leaves, the store then reads back.
task automatic t_grant_hold_upgrade();
  longint unsigned busy[$];
  longint unsigned y;
  tb_op s, f, r;
  int granted, freed, start;
  y = priv_base(0) + 64'hC2_0000;
  l2.force_param[line_of(y)] = 1;
  warm_lines(0, '{y});
  busy_fill_buffers(priv_base(0) + 64'hC3_0000, "grant_hold_upgrade", busy);
  s = st(0, y + 16, 3, 64'h3c3c_a5a5_0f0f_9696);
  f = fence(0);
  start = cyc;
  while (l2.ack_owed(line_of(y)) == null) begin
    @(negedge clk);
    if (cyc - start > 2000) $fatal(1, "grant_hold_upgrade: no Grant for line %h", y);
  end
  granted = cyc;
  if (l2.last_acq_op[line_of(y)] != LW_ACQ_UPGRADE) $fatal(1, "grant_hold_upgrade: op %0d sent for an S line", l2.last_acq_op[line_of(y)]);
  if (acks_owed(busy) != 4) $fatal(1, "grant_hold_upgrade: a fill buffer was freed before the Grant");
  ready_low_for(40, "grant_hold_upgrade");
  if (f.committed) $fatal(1, "grant_hold_upgrade: FENCE committed in cycle %0d while the Grant was held", f.commit_cycle);
  reopen_release(busy, 1, "grant_hold_upgrade", freed);
  ready_low_for(1, "grant_hold_upgrade, cycle the held Grant leaves");
  wait_core_idle("grant_hold_upgrade");
  if (f.commit_cycle <= freed) $fatal(1, "grant_hold_upgrade: FENCE committed in cycle %0d, before a fill buffer freed after cycle %0d", f.commit_cycle, freed);
  r = ld(0, y + 16, 3);
  wait_core_idle("grant_hold_upgrade read back");
  expect_model_value(r, "grant_hold_upgrade");
  if (r.value != s.data) $fatal(1, "grant_hold_upgrade: store wrote %h, read back %h", s.data, r.value);
  $display("grant_hold_upgrade: Grant taken in cycle %0d, held to GrantAck in cycle %0d, FENCE in cycle %0d", granted, freed, f.commit_cycle);
endtask

// ReleaseAck for nothing sent, taken with every fill buffer busy: STATUS bit 0 set,
// gnt_ready high the next cycle, then random traffic and the final image are correct.
task automatic t_grant_hold_unexpected();
  longint unsigned busy[$];
  int taken, start, freed;
  busy_fill_buffers(priv_base(0) + 64'hC4_0000, "grant_hold_unexpected", busy);
  expect_status(0, "grant_hold_unexpected before");
  l2.rack_cycle = -1;
  l2.stray_rack_src = 5;
  start = cyc;
  while (l2.rack_cycle < 0) begin
    @(negedge clk);
    if (cyc - start > 100) $fatal(1, "grant_hold_unexpected: stray ReleaseAck not taken in 100 cycles");
  end
  taken = l2.rack_cycle;
  if (acks_owed(busy) != 4) $fatal(1, "grant_hold_unexpected: a fill buffer was free when the ReleaseAck was taken");
  @(negedge clk);
  if (!l2.s_gnt_ready) $fatal(1, "grant_hold_unexpected: gnt_ready low in cycle %0d, the cycle after the stray ReleaseAck", taken + 1);
  wait_cycles(4);
  expect_status(64'h1, "grant_hold_unexpected");
  csr_write(LW_CSR_STATUS, 64'h1);
  reopen_release(busy, 0, "grant_hold_unexpected", freed);

  // traffic afterwards
  rt_setup(3, 10, 0, 0, 0);
  rt_crossing_pct = 0;
  rt_gen(0, 300);
  rt_gen(1, 300);
  wait_core_idle("grant_hold_unexpected traffic");
  expect_status(0, "grant_hold_unexpected after traffic");
  $display("grant_hold_unexpected: stray ReleaseAck taken in cycle %0d, protocol bit set, traffic afterwards clean", taken);
endtask

// Reset while the first beat waits in the register: the held line and the four busy lines
// miss and are acquired again, STATUS stays zero, and loads get the model's data.
task automatic t_grant_hold_reset();
  longint unsigned busy[$];
  longint unsigned x;
  tb_op a, b;
  tb_op again[$];
  int first;
  x = priv_base(0) + 64'hC6_0000;
  held_miss(x + 40, "grant_hold_reset", a);
  busy_fill_buffers(priv_base(0) + 64'hC5_0000, "grant_hold_reset", busy);
  l2.hold_line.delete(line_of(x));
  wait_first_beat(x, "grant_hold_reset", first);
  ready_low_for(10, "grant_hold_reset");

  // reset
  @(posedge clk);
  #3 rst_n = 1'b0;
  repeat (4) @(negedge clk);
  l2.rel_block = 0;
  @(posedge clk);
  rst_n <= 1'b1;
  wait_live();

  // the held line and the busy lines come back through the L2
  b = ld(0, x + 8, 3);
  foreach (busy[i]) again.push_back(ld(0, busy[i] + 16, 3));
  wait_core_idle("grant_hold_reset after reset");
  if (a.first_kind != LW_RSP_MISS) $fatal(1, "grant_hold_reset: load of the held line first answered kind %0d after reset", a.first_kind);
  if (l2.acq_count[line_of(x)] != 2) $fatal(1, "grant_hold_reset: line %h acquired %0d times, expected once before and once after reset", x, l2.acq_count[line_of(x)]);
  foreach (busy[i])
    if (l2.acq_count[line_of(busy[i])] != 2) $fatal(1, "grant_hold_reset: line %h acquired %0d times, expected twice", busy[i], l2.acq_count[line_of(busy[i])]);
  expect_model_value(a, "grant_hold_reset");
  expect_model_value(b, "grant_hold_reset");
  foreach (again[i]) expect_model_value(again[i], "grant_hold_reset");
  expect_status(0, "grant_hold_reset");
  $display("grant_hold_reset: reset with the first beat held since cycle %0d, lines acquired again, STATUS clear", first);
endtask

// ReleaseAck presented in the first cycle after the release is taken then and sets the
// protocol bit, a GetS sent in the first cycles is granted at once and answers the model's data.
task automatic t_grant_after_reset();
  longint unsigned x;
  tb_op a;
  int start;
  bit ready_first;
  x = priv_base(0) + 64'hC7_0000;
  @(posedge clk);
  #3 rst_n = 1'b0;
  repeat (4) @(negedge clk);
  l2.rack_cycle = -1;
  l2.stray_rack_src = 6;
  l2.latency = 0;
  a = ld(0, x + 24, 3);
  @(posedge clk);
  rst_n <= 1'b1;
  wait_live();
  if (cyc != release_cycle + 1) $fatal(1, "grant_after_reset: cycle %0d is not the first after the release in cycle %0d", cyc, release_cycle);
  ready_first = l2.s_gnt_ready;
  start = cyc;
  while (l2.rack_cycle < 0) begin
    @(negedge clk);
    if (cyc - start > 100) $fatal(1, "grant_after_reset: ReleaseAck not taken in 100 cycles");
  end
  wait_core_idle("grant_after_reset");
  l2.latency = 24;
  if (a.first_kind != LW_RSP_MISS) $fatal(1, "grant_after_reset: load of a missing line first answered kind %0d", a.first_kind);
  expect_model_value(a, "grant_after_reset");
  expect_status(64'h1, "grant_after_reset");
  csr_write(LW_CSR_STATUS, 64'h1);
  expect_status(0, "grant_after_reset cleared");

  // every ready is high in the first cycle after the release
  if (!ready_first || l2.rack_cycle != release_cycle + 1)
    $fatal(1, "grant_after_reset: gnt_ready %0d in cycle %0d, the first after the release, and the ReleaseAck presented then taken in cycle %0d",
           ready_first, release_cycle + 1, l2.rack_cycle);
  $display("grant_after_reset: stray ReleaseAck taken in cycle %0d (release %0d), GetS granted from cycle %0d",
           l2.rack_cycle, release_cycle, l2.first_beat_cycle[line_of(x)]);
endtask

task automatic run_grant_test(string name, output bit found);
  found = 1;
  case (name)
    "grant_hold_data":       t_grant_hold_data();
    "grant_hold_rack":       t_grant_hold_rack();
    "grant_hold_upgrade":    t_grant_hold_upgrade();
    "grant_hold_unexpected": t_grant_hold_unexpected();
    "grant_hold_reset":      t_grant_hold_reset();
    "grant_after_reset":     t_grant_after_reset();
    default: found = 0;
  endcase
  if (found) drain_and_check();
endtask
