// L2 LINK SELF-CHECK
// A spare L2 model is driven with fixed link sequences and no block behind it. It keeps its
// protocol errors instead of stopping the run, and each case must give exactly the error named.

function automatic tb_l2 link_model();
  tb_model m;
  tb_l2 s;
  m = new();
  s = new(m);
  s.keep_errors = 1;
  s.latency = 30;
  s.rack_lat = 20;
  s.s_gnt_ready = 1;
  s.s_prb_ready = 1;
  s.drive();
  return s;
endfunction

function automatic void link_acquire(tb_l2 s, int op, longint unsigned line, int source);
  s.s_acq_valid = 1;
  s.s_acq_op = op;
  s.s_acq_addr = line << 6;
  s.s_acq_source = source;
endfunction

function automatic void link_release(tb_l2 s, int op, longint unsigned line, int source, bit beat);
  s.s_rel_valid = 1;
  s.s_rel_op = op;
  s.s_rel_param = 0;
  s.s_rel_addr = line << 6;
  s.s_rel_source = source;
  s.s_rel_beat = beat;
  s.s_rel_data = op == LW_REL_GACK || op == LW_REL_PACK ? '0 : {8{32'(line) ^ {31'd0, beat}}};
endfunction

// One clock edge with the pins set since the last one, then the pins go idle.
function automatic void link_cycle(tb_l2 s);
  s.cycle++;
  s.s_rel_ready = s.d_rel_ready;
  s.observe();
  s.drive();
  s.s_acq_valid = 0;
  s.s_rel_valid = 0;
endfunction

function automatic void link_idle(tb_l2 s, int n);
  repeat (n) link_cycle(s);
endfunction

function automatic void link_wait_granted(tb_l2 s, longint unsigned line, string what);
  for (int i = 0; i < 200; i++) begin
    if (s.ack_owed(line) != null) return;
    link_cycle(s);
  end
  $fatal(1, "l2_link_checks: %s, line %h was not granted", what, line << 6);
endfunction

function automatic void link_two_beats(tb_l2 s, int op, longint unsigned line, int source);
  link_release(s, op, line, source, 0);
  link_cycle(s);
  link_release(s, op, line, source, 1);
  link_cycle(s);
endfunction

function automatic void link_release_data(tb_l2 s, longint unsigned line, int source);
  link_two_beats(s, LW_REL_DATA, line, source);
endfunction

// The line ends granted with its GrantAck sent.
function automatic void link_hold_line(tb_l2 s, int op, longint unsigned line, int source, string what);
  link_acquire(s, op, line, source);
  link_cycle(s);
  link_wait_granted(s, line, what);
  link_release(s, LW_REL_GACK, line, source, 0);
  link_cycle(s);
endfunction

function automatic tb_probe link_probe_out(tb_l2 s, longint unsigned line);
  tb_probe p;
  p = s.push_probe(line, LW_PRB_TON, -1, -1, 3);
  link_idle(s, 2);
  if (s.probe_out_line(line) != p) $fatal(1, "l2_link_checks: the probe of line %h was not sent", line << 6);
  return p;
endfunction

function automatic bit text_has(string text, string part);
  for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1;
  return 0;
endfunction

function automatic void link_expect(tb_l2 s, string what, string part);
  string seen;
  seen = "";
  foreach (s.errors[i]) seen = {seen, "\n  ", s.errors[i]};
  if (part == "") begin
    if (s.errors.size() != 0) $fatal(1, "l2_link_checks: %s is legal, the L2 model flagged:%s", what, seen);
  end else if (s.errors.size() != 1 || !text_has(s.errors[0], part)) begin
    $fatal(1, "l2_link_checks: %s must give one error naming \"%s\", the L2 model gave %0d:%s",
           what, part, s.errors.size(), seen);
  end
  $display("l2_link_checks: %s: %s", what, part == "" ? "no error" : s.errors[0]);
endfunction

task automatic t_l2_link_checks();
  tb_l2 s;
  tb_acq a;
  tb_probe p;
  longint unsigned x;
  int since;
  x = 64'h3_0000 >> 6;

  // LEGAL SEQUENCES
  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 1, "GetS granted");
  link_idle(s, 4);
  if (s.acqs.size() != 0 || s.get_dir(x) != 2) $fatal(1, "l2_link_checks: line %h did not end granted in E", x << 6);
  link_expect(s, "GetS granted and acknowledged", "");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "line dropped clean");
  link_idle(s, 3);
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_wait_granted(s, x, "GetS of a line dropped clean");
  link_expect(s, "GetS of a line dropped clean", "");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETM, x, 2, "line written back");
  link_release_data(s, x, 5);
  link_idle(s, s.rack_lat + 4);
  if (s.rel_pending.exists(x)) $fatal(1, "l2_link_checks: ReleaseData of line %h was not acknowledged", x << 6);
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_expect(s, "GetS of a line granted in M, after the ReleaseAck", "");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETM, x, 2, "line probed away");
  p = link_probe_out(s, x);
  link_two_beats(s, LW_REL_PACKD, x, 0);
  if (p.answer_op != LW_REL_PACKD) $fatal(1, "l2_link_checks: the probe of line %h was not answered", x << 6);
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_expect(s, "GetS of a line granted in M, after ProbeAckData", "");

  // The probe answer gives the M copy up, and it may reach the L2 after the acquire.
  s = link_model();
  link_hold_line(s, LW_ACQ_GETM, x, 2, "probe crossing the acquire");
  void'(link_probe_out(s, x));
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_two_beats(s, LW_REL_PACKD, x, 0);
  link_wait_granted(s, x, "GetS crossing a probe of the M line");
  link_expect(s, "GetS of a line granted in M, crossing a probe answered with ProbeAckData", "");

  // TWO ACQUIRES OF ONE LINE
  s = link_model();
  link_acquire(s, LW_ACQ_GETS, x, 1);
  link_cycle(s);
  link_acquire(s, LW_ACQ_GETS, x, 2);
  link_cycle(s);
  link_expect(s, "second GetS while the first waits", "second acquire for line");

  s = link_model();
  s.latency = 2;
  link_acquire(s, LW_ACQ_GETS, x, 1);
  link_cycle(s);
  a = s.acq_by_line(x);
  for (int i = 0; i < 200 && a.state == 0; i++) link_cycle(s);
  if (a.state != 1) $fatal(1, "l2_link_checks: the grant of line %h was not caught between its beats", x << 6);
  link_acquire(s, LW_ACQ_GETM, x, 2);
  link_cycle(s);
  link_expect(s, "GetM between the beats of a GetS grant", "second acquire for line");

  // ACQUIRE WHILE THE RELEASE IS OWED
  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "release sent");
  link_release_data(s, x, 5);
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_expect(s, "GetS before the ReleaseAck", "while its release is pending");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "release crossed by a probe");
  link_release_data(s, x, 5);
  void'(link_probe_out(s, x));
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_expect(s, "GetS before the ReleaseAck, a probe of the line out", "while its release is pending");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "release not sent");
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_release_data(s, x, 5);
  link_expect(s, "GetS of an E line before its ReleaseData", "presented while an acquire of the line is outstanding");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "release in the acquire's cycle");
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_release_data(s, x, 5);
  link_expect(s, "GetS in the cycle of the ReleaseData", "presented while an acquire of the line is outstanding");

  // A presented acquire that the L2 has not taken counts as sent.
  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "release behind a refused acquire");
  s.d_acq_ready = 0;
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  s.d_acq_ready = 0;
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_release(s, LW_REL_DATA, x, 5, 0);
  link_cycle(s);
  link_expect(s, "GetS held back by the L2, then the ReleaseData", "presented while an acquire of the line is outstanding");

  // The ReleaseData comes after the new grant, so only the M state shows the release owed.
  s = link_model();
  link_hold_line(s, LW_ACQ_GETM, x, 2, "M line released late");
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_wait_granted(s, x, "GetS of an M line");
  link_release_data(s, x, 5);
  link_expect(s, "GetS of a line granted in M, its ReleaseData after the grant", "granted in M with no ReleaseData");

  s = link_model();
  s.gets_param = 1;
  link_hold_line(s, LW_ACQ_GETS, x, 2, "line held in S");
  link_hold_line(s, LW_ACQ_UPGRADE, x, 2, "line upgraded");
  link_acquire(s, LW_ACQ_GETM, x, 3);
  link_cycle(s);
  link_expect(s, "GetM of a line upgraded to M, no ReleaseData", "granted in M with no ReleaseData");

  // WRITES INTO A LINE GRANTED IN E
  // The reference model's write windows are given by hand here.
  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "E line written");
  s.m.line_written(x, s.cycle, s.cycle + 1, 1);
  link_idle(s, 2);
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_expect(s, "GetS of an E line written since its grant, no ReleaseData", "with no ReleaseData or probe answer since");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "E line written and released");
  s.m.line_written(x, s.cycle, s.cycle + 1, 1);
  link_idle(s, 2);
  link_release_data(s, x, 5);
  link_idle(s, s.rack_lat + 4);
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  s.check_clean_releases();
  link_expect(s, "GetS of an E line written since its grant, after its ReleaseAck", "");

  // A window that opens before the grant may belong to the copy before it.
  s = link_model();
  since = s.cycle;
  link_hold_line(s, LW_ACQ_GETS, x, 2, "E line written across its grant");
  s.m.line_written(x, since, s.cycle, 1);
  link_idle(s, 2);
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_expect(s, "GetS of an E line whose write window opens before its grant", "");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "E line under an LR");
  s.m.line_written(x, s.cycle, s.cycle + 1, 0);
  link_idle(s, 2);
  link_acquire(s, LW_ACQ_GETS, x, 3);
  link_cycle(s);
  link_expect(s, "GetS of an E line after an LR or a failed SC", "");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "E line released unwritten");
  link_release_data(s, x, 5);
  link_idle(s, s.rack_lat + 4);
  s.check_clean_releases();
  link_expect(s, "ReleaseData of an E line not written since its grant", "not written since");

  s = link_model();
  link_hold_line(s, LW_ACQ_GETS, x, 2, "E line released, its write known later");
  since = s.cycle;
  link_release_data(s, x, 5);
  link_idle(s, s.rack_lat + 4);
  s.m.line_written(x, since, s.cycle, 1);
  link_cycle(s);
  s.check_clean_releases();
  link_expect(s, "ReleaseData of an E line written after its grant, the write known after the release", "");
endtask

task automatic run_link_test(string name, output bit found);
  found = 1;
  case (name)
    "l2_link_checks": t_l2_link_checks();
    default: found = 0;
  endcase
  if (found) drain_and_check();
endtask
