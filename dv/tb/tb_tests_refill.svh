// MEAN REFILL OF ONE THREAD'S MISS STREAM
localparam int MEAN_LOADS  = 4000;
localparam int MEAN_WINDOW = 512;
localparam int MEAN_TARGET = 24;    // bytes per cycle

// Issue orders of the stream
localparam int MEAN_ALTERNATE = 0;  // load i on pipe i mod 2
localparam int MEAN_ANY_PIPE  = 1;
localparam int MEAN_PIPE0     = 2;

// A core that issues the oldest ready load of each pipe at once and commits as data arrives,
// against an L2 that offers the first grant beat 24 cycles after the acquire
task automatic stream_setup(bit late_replay);
  core.oldest_first = 1;
  core.burst = 1;
  core.backoff_min = late_replay ? 4 : 0;
  core.backoff_max = late_replay ? 8 : 0;
  for (int t = 0; t < 2; t++) begin
    core.disp_pct[t] = 100;
    core.issue_pct[t] = 100;
    core.commit_pct[t] = 100;
    for (int c = 0; c < 6; c++) core.rpl[t][c] = 0;
  end
  l2.latency = 24;
  l2.jitter = 0;
  l2.beat_gap = 0;
  l2.bp_acq = 0;
  l2.bp_rel = 0;
  l2.gap_gnt = 0;
  l2.gap_prb = 0;
  l2.gnt_beat_cycle.delete();
  l2.gnt_beat_line.delete();
endtask

task automatic stream_restore();
  core.oldest_first = 0;
  core.burst = 0;
  core.backoff_min = 0;
  core.backoff_max = 3;
endtask

// Thread 0 loads 8 bytes from each of 4,000 consecutive lines, at byte 8 (i mod 8) of line i.
// The rate is taken over 512-cycle windows from the first dispatch to the last grant beat
// of the stream, leaving out the first and the last window.
task automatic t_refill_mean(string name, int order, bit late_replay);
  tb_op loads[$];
  bit stream_line[longint unsigned];
  longint unsigned base;
  int start, last_beat, windows, worst, worst_window, total, missed, replays, refused;
  int beats[$];

  base = priv_base(0);
  stream_setup(late_replay);

  // the stream
  for (int i = 0; i < MEAN_LOADS; i++) begin
    tb_op op;
    op = ld(0, base + longint'(i) * 64 + longint'(i % 8) * 8, 3);
    op.pipe_pref = (order == MEAN_ANY_PIPE) ? -1 : (order == MEAN_PIPE0) ? 0 : i % 2;
    loads.push_back(op);
  end
  wait_core_idle(name);

  // every load missed at least once
  missed = 0;
  replays = 0;
  foreach (loads[i]) begin
    if ((loads[i].kinds_seen >> LW_RSP_MISS) & 1) missed++;
    replays += loads[i].replays;
    stream_line[loads[i].pa >> 6] = 1;
  end
  refused = core.rpl[0][LW_RPL_QUOTA];
  if (missed != MEAN_LOADS) $fatal(1, "%s: %0d of %0d loads were answered miss", name, missed, MEAN_LOADS);
  if (stream_line.num() != MEAN_LOADS) $fatal(1, "%s: the stream covers %0d lines, not %0d", name, stream_line.num(), MEAN_LOADS);
  if (late_replay && replays == 0) $fatal(1, "%s: no load of the stream replayed, so the late reissue was never used", name);

  // grant beats of the stream per window
  start = loads[0].disp_cycle;
  last_beat = -1;
  foreach (l2.gnt_beat_cycle[i])
    if (stream_line.exists(l2.gnt_beat_line[i]) && l2.gnt_beat_cycle[i] > last_beat) last_beat = l2.gnt_beat_cycle[i];
  if (last_beat < start) $fatal(1, "%s: no grant beat of the stream after its first dispatch in cycle %0d", name, start);
  windows = (last_beat - start) / MEAN_WINDOW + 1;
  if (windows < 12) $fatal(1, "%s: the stream spans only %0d windows of %0d cycles", name, windows, MEAN_WINDOW);
  for (int w = 0; w < windows; w++) beats.push_back(0);
  foreach (l2.gnt_beat_cycle[i]) begin
    if (!stream_line.exists(l2.gnt_beat_line[i]) || l2.gnt_beat_cycle[i] < start) continue;
    beats[(l2.gnt_beat_cycle[i] - start) / MEAN_WINDOW]++;
  end

  // mean of the inner windows
  total = 0;
  worst = beats[1];
  worst_window = 1;
  for (int w = 1; w < windows - 1; w++) begin
    total += beats[w];
    if (beats[w] < worst) begin
      worst = beats[w];
      worst_window = w;
    end
  end
  $display("%s: mean %0.2f bytes/cycle of refill over %0d windows of %0d cycles, lowest window %0.2f (window %0d, cycles %0d to %0d), target at least %0d",
           name, real'(total * 32) / real'((windows - 2) * MEAN_WINDOW), windows - 2, MEAN_WINDOW,
           real'(worst * 32) / real'(MEAN_WINDOW), worst_window, start + worst_window * MEAN_WINDOW,
           start + (worst_window + 1) * MEAN_WINDOW - 1, MEAN_TARGET);
  $display("%s: %0d loads answered miss, %0d replays of the stream, %0d replays mshr_quota", name, missed, replays, refused);

  stream_restore();
  if (total * 32 < MEAN_TARGET * (windows - 2) * MEAN_WINDOW)
    $fatal(1, "%s: %0d bytes in %0d windows of %0d cycles, a mean below %0d bytes/cycle", name, total * 32, windows - 2,
           MEAN_WINDOW, MEAN_TARGET);
endtask

// TEST TABLE
task automatic run_refill_test(string name, output bit found);
  found = 1;
  case (name)
    "refill_mean":             t_refill_mean(name, MEAN_ALTERNATE, 0);
    "refill_mean_any_pipe":    t_refill_mean(name, MEAN_ANY_PIPE, 0);
    "refill_mean_pipe0":       t_refill_mean(name, MEAN_PIPE0, 0);
    "refill_mean_late_replay": t_refill_mean(name, MEAN_ALTERNATE, 1);
    default: begin
      found = 0;
      return;
    end
  endcase
  drain_and_check();
endtask
