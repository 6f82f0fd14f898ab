// SC WITHOUT A RESERVATION
// No LR runs after reset, so the model refuses every SC below. Line 0 is used because the
// reservation line registers reset to it, and it is first held in M by the thread, because
// an SC to a line that is not writable fails before its reservation is looked at.
task automatic t_sc_no_lr();
  tb_op sc;
  for (int t = 0; t < 2; t++) begin
    line_state(t, 0, 3);
    for (int sz = 2; sz < 4; sz++) begin
      sc = atomic(t, K_SC, longint'(t) * 32 + (sz == 3 ? 16 : 4), sz, rnd64());
      expect_done(sc, "sc_no_lr");
    end
  end
  for (int t = 0; t < 2; t++)
    if (core.sc_must_fail[t] != 2)
      $fatal(1, "sc_no_lr: the model refused %0d SCs of thread %0d, expected 2", core.sc_must_fail[t], t);
  $display("sc_no_lr: SC.W and SC.D to line 0 held in M without an LR on both threads");
endtask

// DISPATCH
task automatic run_mutant_test(string name, output bit found);
  found = 1;
  case (name)
    "sc_no_lr": t_sc_no_lr();
    default: found = 0;
  endcase
  if (found) drain_and_check(1);
endtask
