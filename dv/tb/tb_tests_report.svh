// PROBE ACROSS A LOAD REPLAYED BEHIND A FENCE
// Thread 0 has a missing older load, a FENCE and a load of line A, which replays order until
// the FENCE commits. A toN probe of A is placed at each distance of the sweep, and the same
// rounds run without the FENCE, where the younger load reads A at once.
localparam longint unsigned NOREAD_LINE = 64'h760_0000;  // line A, held in the cache
localparam longint unsigned NOREAD_MISS = 64'h770_0040;  // older loads, one line per round
localparam int NOREAD_LATENCY = 80;
localparam int NOREAD_STEPS   = 48;
localparam int NOREAD_STEP    = 2;

typedef struct {
  int order_replays;   // younger load answered replay order
  int met;             // a replay order issue in the pipe while the probe was out
  int reports;
} noread_count_t;

task automatic noread_round(bit with_fence, int distance, int idx, inout noread_count_t n);
  tb_op older, younger;
  tb_probe p;
  int issues[$];
  int seen, prior, start;
  bit met;

  warm_lines(0, '{NOREAD_LINE});
  prior = core.ordv_count[0];
  older = ld(0, NOREAD_MISS + longint'(idx) * 4096, 3);
  if (with_fence) void'(fence(0));
  younger = ld(0, NOREAD_LINE + longint'(8 * (idx % 8)), 3);
  wait_dispatched(younger);
  p = l2.probe_at(line_of(NOREAD_LINE), LW_PRB_TON, cyc + distance);

  // issue cycle of every order replay of the younger load
  seen = -1;
  start = cyc;
  while (core.thread_busy(0) || p.answer_cycle < 0) begin
    @(negedge clk);
    if (younger.rsp_cycle >= 0 && younger.rsp_cycle != seen) begin
      seen = younger.rsp_cycle;
      if (younger.rsp_kind == LW_RSP_REPLAY && younger.rsp_cause == LW_RPL_ORDER) issues.push_back(younger.last_issue);
    end
    if (cyc - start > 20000) $fatal(1, "report_replay_probe: round %0d still busy after 20000 cycles", idx);
  end
  wait_l2_quiet(8);

  met = 0;
  foreach (issues[i])
    if (issues[i] <= p.answer_cycle && issues[i] + 4 >= p.sent_cycle) met = 1;
  if (!older.committed) $fatal(1, "report_replay_probe: round %0d older load %s not committed", idx, core.opname(older));
  n.order_replays += issues.size();
  n.met += met;
  n.reports += core.ordv_count[0] - prior;
endtask

task automatic t_report_replay_probe();
  noread_count_t fenced, plain;
  int latency, pipe_prior, unjudged_prior;
  if (!core.report_rules) $fatal(1, "report_replay_probe: needs +report_rules, the reference model judges the reports");
  fenced = '{default: 0};
  plain = '{default: 0};
  latency = l2.latency;
  l2.latency = NOREAD_LATENCY;
  pipe_prior = core.pipe_reports[0];
  unjudged_prior = core.unjudged_reports[0];
  for (int k = 0; k < NOREAD_STEPS; k++) begin
    noread_round(1, k * NOREAD_STEP, 2 * k, fenced);
    noread_round(0, k * NOREAD_STEP, 2 * k + 1, plain);
  end
  l2.latency = latency;
  $display("report_replay_probe: with the FENCE %0d rounds, %0d order replays, %0d probes met a replaying issue, %0d reports",
           NOREAD_STEPS, fenced.order_replays, fenced.met, fenced.reports);
  $display("report_replay_probe: without the FENCE %0d rounds, %0d reports; %0d reports of a load in the pipe answered data",
           NOREAD_STEPS, plain.reports, core.pipe_reports[0] - pipe_prior);

  // The sweep must reach the window, or the model had nothing to judge.
  if (fenced.order_replays == 0) $fatal(1, "report_replay_probe: the younger load never replayed order behind the FENCE");
  if (fenced.met == 0) $fatal(1, "report_replay_probe: no probe of the sweep was out while the younger load replayed order");
  if (core.unjudged_reports[0] != unjudged_prior)
    $fatal(1, "report_replay_probe: %0d reports of a load in the pipe were flushed before the answer that judges them",
           core.unjudged_reports[0] - unjudged_prior);
endtask

// TEST TABLE
task automatic run_report_test(string name, output bit found);
  found = 1;
  case (name)
    "report_replay_probe": t_report_replay_probe();
    default: begin
      found = 0;
      return;
    end
  endcase
  drain_and_check();
endtask
