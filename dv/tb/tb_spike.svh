// SPIKE TRACE REPLAY
// Thread 1 replays the same trace this far above thread 0. Only addresses move, so each
// value Spike gave stays the expected value.
localparam longint unsigned SPIKE_T1_OFFSET = 64'h4000_0000;

tb_op            sp_op[$];
longint unsigned sp_expect[$];
bit              sp_has_value[$];
bit              sp_done[$];
int              sp_index[$];       // operation index in the trace
int              sp_line[$];        // trace line
int              sp_pos[int];       // op uid to queue position
int              sp_values;

function automatic string sp_name(int pos);
  tb_op op;
  op = sp_op[pos];
  return $sformatf("op %0d (trace line %0d) T%0d %s size %0d pa %h", sp_index[pos], sp_line[pos], op.thr,
                   op.kind.name(), op.nbytes(), op.pa);
endfunction

// Loads, AMOs and LR return Spike's rd value, an SC its result. Checked at commit.
function automatic void sp_check_commits(string path);
  while (core.committed_log.size() > 0) begin
    tb_op op;
    int pos;
    op = core.committed_log.pop_front();
    if (!sp_pos.exists(op.uid)) $fatal(1, "spike_replay: committed %s is not from the trace", core.opname(op));
    pos = sp_pos[op.uid];
    if (sp_done[pos]) $fatal(1, "spike_replay: %s: %s committed twice", path, sp_name(pos));
    sp_done[pos] = 1;
    if (sp_has_value[pos]) begin
      if (op.value != sp_expect[pos])
        $fatal(1, "spike_replay: %s: %s returned %h, Spike %h (cycle %0d)", path, sp_name(pos), op.value, sp_expect[pos], cyc);
      sp_values++;
    end
  end
endfunction

function automatic void sp_fill(int threads, longint unsigned lines[$], longint unsigned init_addr[$],
                                longint unsigned init_data[$]);
  for (int t = 0; t < threads; t++) begin
    longint unsigned offset;
    offset = t ? SPIKE_T1_OFFSET : 0;
    foreach (lines[i]) begin
      longint unsigned line;
      line = lines[i] + (offset >> 6);
      l2.image[line] = '0;
      for (int b = 0; b < 64; b++) model.mem[(line << 6) + longint'(b)] = 8'h00;
    end
    foreach (init_addr[i]) begin
      longint unsigned pa;
      bit [511:0] d;
      pa = init_addr[i] + offset;
      d = l2.image[pa >> 6];
      d[(pa & 63)*8 +: 64] = init_data[i];
      l2.image[pa >> 6] = d;
      for (int b = 0; b < 8; b++) model.mem[pa + longint'(b)] = init_data[i][b*8 +: 8];
    end
  end
endfunction

task automatic t_spike_replay();
  string path, text;
  int fd, lineno, count, threads, overtakes, writebacks, start;
  longint unsigned f0, f1, f2, f3, f4;
  longint unsigned init_addr[$];
  longint unsigned init_data[$];
  longint unsigned lines[$];
  bit touched[longint unsigned];
  byte tag[$];
  longint unsigned field[$][5];
  int rec_line[$];

  if (!$value$plusargs("trace=%s", path)) $fatal(1, "spike_replay: no +trace= given");
  threads = 2;
  void'($value$plusargs("trace_threads=%d", threads));
  if (threads < 1 || threads > 2) $fatal(1, "spike_replay: +trace_threads=%0d", threads);

  // READ THE TRACE
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "spike_replay: cannot open %s", path);
  lineno = 0;
  while ($fgets(text, fd) > 0) begin
    byte c;
    lineno++;
    c = text.getc(0);
    if (c == "#" || c == "\n") continue;
    f0 = 0; f1 = 0; f2 = 0; f3 = 0; f4 = 0;
    case (c)
      "I": count = $sscanf(text, "I %h %h", f0, f1) - 2;
      "L": count = $sscanf(text, "L %h %h %h %h", f0, f1, f2, f3) - 4;
      "S": count = $sscanf(text, "S %h %h %h", f0, f1, f2) - 3;
      "F": count = 0;
      "A": count = $sscanf(text, "A %h %h %h %h %h", f0, f1, f2, f3, f4) - 5;
      "R": count = $sscanf(text, "R %h %h %h", f0, f1, f2) - 3;
      "C": count = $sscanf(text, "C %h %h %h %h", f0, f1, f2, f3) - 4;
      default: count = -1;
    endcase
    if (count != 0) $fatal(1, "spike_replay: %s line %0d not understood: %s", path, lineno, text);
    if (c == "I") begin
      init_addr.push_back(f0);
      init_data.push_back(f1);
      continue;
    end
    tag.push_back(c);
    field.push_back('{f0, f1, f2, f3, f4});
    rec_line.push_back(lineno);
  end
  $fclose(fd);
  if (tag.size() == 0) $fatal(1, "spike_replay: %s holds no operations", path);

  // MEMORY IMAGE
  foreach (tag[i]) begin
    longint unsigned a;
    case (tag[i])
      "F": continue;
      "A": a = field[i][2];
      "L": a = field[i][2];
      default: a = field[i][1];
    endcase
    if (!touched.exists(a >> 6)) lines.push_back(a >> 6);
    touched[a >> 6] = 1;
  end
  foreach (init_addr[i])
    if (!touched.exists(init_addr[i] >> 6) || (init_addr[i] & 7) != 0)
      $fatal(1, "spike_replay: %s initial dword at %h is not on a touched line", path, init_addr[i]);
  sp_fill(threads, lines, init_addr, init_data);

  // PROGRAMS
  sp_op.delete(); sp_expect.delete(); sp_has_value.delete(); sp_done.delete();
  sp_index.delete(); sp_line.delete(); sp_pos.delete();
  sp_values = 0;
  for (int t = 0; t < threads; t++) begin
    longint unsigned offset;
    offset = t ? SPIKE_T1_OFFSET : 0;
    foreach (tag[i]) begin
      tb_op op;
      longint unsigned v;
      bit has;
      has = 1;
      case (tag[i])
        "L": begin op = ld(t, field[i][2] + offset, field[i][0], field[i][1][0]); v = field[i][3]; end
        "S": begin op = st(t, field[i][1] + offset, field[i][0], field[i][2]); has = 0; end
        "F": begin op = fence(t); has = 0; end
        "A": begin op = atomic(t, K_AMO, field[i][2] + offset, field[i][1], field[i][3], field[i][0]); v = field[i][4]; end
        "R": begin op = atomic(t, K_LR, field[i][1] + offset, field[i][0], 0); v = field[i][2]; end
        default: begin op = atomic(t, K_SC, field[i][1] + offset, field[i][0], field[i][2]); v = field[i][3]; end
      endcase
      sp_pos[op.uid] = sp_op.size();
      sp_op.push_back(op);
      sp_expect.push_back(has ? v : 0);
      sp_has_value.push_back(has);
      sp_done.push_back(0);
      sp_index.push_back(i);
      sp_line.push_back(rec_line[i]);
    end
  end

  // RUN WITH PERTURBATION
  l2.gets_param = 0;
  l2.jitter = 16;
  l2.bp_acq = 10;
  l2.bp_rel = 10;
  l2.gap_gnt = 10;
  l2.vc_probe_pm = 5;
  core.flush_pm = 2;
  core.backoff_max = 4;
  core.committed_log.delete();
  core.keep_log = 1;
  start = cyc;
  while (core.busy()) begin
    @(negedge clk);
    sp_check_commits(path);
    if (cyc - start > 1000000) $fatal(1, "spike_replay: %s still running after 1000000 cycles", path);
  end
  sp_check_commits(path);
  core.keep_log = 0;
  l2.vc_probe_pm = 0;
  core.flush_pm = 0;
  foreach (sp_op[i]) if (!sp_done[i]) $fatal(1, "spike_replay: %s: %s never committed", path, sp_name(i));

  // OUT-OF-ORDER ISSUE
  writebacks = 0;
  foreach (l2.rel_data_count[l]) writebacks += l2.rel_data_count[l];
  overtakes = 0;
  for (int t = 0; t < threads; t++) begin
    int latest;
    latest = -1;
    foreach (sp_op[i]) begin
      if (sp_op[i].thr != t || sp_op[i].first_issue < 0) continue;
      if (sp_op[i].first_issue < latest) overtakes++;
      if (sp_op[i].first_issue > latest) latest = sp_op[i].first_issue;
    end
  end
  $display("spike_replay: %s: %0d operations on %0d thread(s), %0d values matched Spike, %0d issued ahead of an older operation, %0d order violations",
           path, sp_op.size(), threads, sp_values, overtakes, core.ordv_count[0] + core.ordv_count[1]);
  $display("spike_replay: replays bank %0d, mshr_quota %0d, order %0d, fwd_partial %0d, busy %0d, %0d misses, %0d acquires, %0d write-backs",
           core.rpl[0][LW_RPL_BANK] + core.rpl[1][LW_RPL_BANK], core.rpl[0][LW_RPL_QUOTA] + core.rpl[1][LW_RPL_QUOTA],
           core.rpl[0][LW_RPL_ORDER] + core.rpl[1][LW_RPL_ORDER], core.rpl[0][LW_RPL_FWD] + core.rpl[1][LW_RPL_FWD],
           core.rpl[0][LW_RPL_BUSY] + core.rpl[1][LW_RPL_BUSY], core.misses[0] + core.misses[1], l2.acq_ops.size(),
           writebacks);
  if (overtakes == 0) $fatal(1, "spike_replay: no operation was issued ahead of an older one");
endtask
