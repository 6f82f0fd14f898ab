// ATOMIC REFILL AGAINST THE OTHER THREAD'S DRAIN
// The AMO owns the GetM of a missing line while a committed store of the other thread to the
// same line waits behind it. The grant is released 0 to 11 cycles after the store commits.
task automatic t_amo_refill_drain();
  for (int it = 0; it < 48; it++) begin
    longint unsigned x, line;
    tb_op amo, s;
    int at, stt, prior, delay;
    at = it % 2;
    stt = 1 - at;
    delay = (it / 2) % 12;
    x = SHARE_BASE + 64'h60_0000 + longint'(it) * 64;
    line = line_of(x);
    prior = acq_n(x);

    l2.grant_not_before[line] = cyc + 100000;
    amo = atomic(at, K_AMO, x + longint'(8 * (it % 4)), (it % 3 == 0) ? 2 : 3, rnd64(), rnd(9));
    while (acq_n(x) == prior) begin
      @(negedge clk);
      if (amo.excepted || amo.atomic_done) $fatal(1, "amo_refill_drain: %s ended before its acquire", core.opname(amo));
    end
    if (l2.last_acq_op[line] != LW_ACQ_GETM)
      $fatal(1, "amo_refill_drain: the AMO to missing line %h sent acquire op %0d, expected GetM", x, l2.last_acq_op[line]);

    s = st(stt, x + 32 + longint'(8 * (it % 4)), 3, rnd64());
    commit(s);
    wait_cycles(delay);
    l2.grant_not_before[line] = cyc + 1;
    expect_done(amo, "amo_refill_drain");
    void'(fence(stt));
    wait_core_idle("amo_refill_drain");
    l2.grant_not_before.delete(line);
    if (acq_n(x) != prior + 1)
      $fatal(1, "amo_refill_drain: line %h took %0d acquires, expected the AMO's GetM only", x, acq_n(x) - prior);
  end
  $display("amo_refill_drain: 48 AMOs refilled beside the other thread's drain to the same line");
endtask

// TEST TABLE
task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "amo_refill_drain":             t_amo_refill_drain();
    default: found = 0;
  endcase
endtask
