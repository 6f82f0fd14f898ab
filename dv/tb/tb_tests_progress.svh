// PROGRESS OF A COMMITTED STORE MISS BEHIND ITS THREAD'S LOAD MISSES
localparam int PROGRESS_LOADS    = 3200;
localparam int PROGRESS_STORE_AT = 200;   // loads ahead of the store
localparam int PROGRESS_SLACK    = 64;    // cycles for the drain's pipeline and its offers again
localparam int MIXED_OPS         = 3200;
localparam int MIXED_STORE_EVERY = 7;
localparam longint unsigned PROGRESS_STORE_REGION = 64'h40_0000;  // above the stream, in the private region

// Core and L2 as in t_refill_mean, with every acquire logged
task automatic progress_setup(bit late_replay);
  stream_setup(late_replay);
  l2.acq_log.delete();
  l2.log_acqs = 1;
endtask

task automatic progress_restore();
  stream_restore();
  l2.log_acqs = 0;
endtask

function automatic bit thread0_line(longint unsigned line);
  return (line << 6) >= PRIV_BASE0 && (line << 6) < PRIV_BASE1;
endfunction

// The store-miss hold gives a refused store miss the first MSHR of its thread that frees,
// and an MSHR frees at the last beat of its grant, which comes before its GrantAck. Every
// MSHR the thread holds during the wait has its acquire taken before the GetM, and its
// GrantAck after the commit. The longest acquire-to-GrantAck time among those acquires
// therefore bounds the wait for a free MSHR, and PROGRESS_SLACK covers the drain reaching
// the store-miss port and offering the store again. Neither term grows with the stream.
function automatic int progress_bound(int commit_at, int getm_at, output int longest, output int open_at_commit);
  longest = 0;
  open_at_commit = 0;
  foreach (l2.acq_log[i]) begin
    tb_acq a;
    a = l2.acq_log[i];
    if (!thread0_line(a.line) || a.accept_cycle >= getm_at || a.ack_cycle < commit_at) continue;
    if (a.ack_cycle - a.accept_cycle > longest) longest = a.ack_cycle - a.accept_cycle;
    if (a.accept_cycle <= commit_at) open_at_commit++;
  end
  return longest + PROGRESS_SLACK;
endfunction

function automatic int getm_cycle(tb_op st);
  foreach (l2.acq_log[i])
    if (l2.acq_log[i].line == st.pa >> 6 && l2.acq_log[i].op == LW_ACQ_GETM) return l2.acq_log[i].accept_cycle;
  return -1;
endfunction

// Every acquire of the run must have its GrantAck before its times are used. The fence at
// the end of each program has already drained the committed stores.
task automatic progress_acks_done(string name);
  wait_l2_quiet(16);
  foreach (l2.acq_log[i])
    if (l2.acq_log[i].ack_cycle < 0)
      $fatal(1, "%s: acquire op %0d of line %h taken in cycle %0d has no GrantAck", name, l2.acq_log[i].op,
             l2.acq_log[i].line << 6, l2.acq_log[i].accept_cycle);
endtask

// Mean refill of the stream from its first dispatch to its last grant beat
function automatic void progress_refill(string name, tb_op loads[$]);
  bit stream_line[longint unsigned];
  int start, last_beat, beats;
  foreach (loads[i]) stream_line[loads[i].pa >> 6] = 1;
  start = loads[0].disp_cycle;
  last_beat = start;
  beats = 0;
  foreach (l2.gnt_beat_cycle[i]) begin
    if (!stream_line.exists(l2.gnt_beat_line[i]) || l2.gnt_beat_cycle[i] < start) continue;
    beats++;
    if (l2.gnt_beat_cycle[i] > last_beat) last_beat = l2.gnt_beat_cycle[i];
  end
  $display("%s: loads refilled %0.2f bytes/cycle from cycle %0d to %0d (for information)", name,
           real'(beats * 32) / real'(last_beat - start + 1), start, last_beat);
endfunction

// ONE STORE IN A MISS STREAM
// Thread 0 loads 8 bytes at byte 8 (i mod 8) of line i of its private region, with an
// 8-byte store to an untouched line after load 199.
task automatic t_store_progress(string name, bit late_replay);
  tb_op loads[$];
  tb_op store;
  longint unsigned base;
  int getm, last_commit, last_acquire, wait_cycles_seen, bound, longest, open_at_commit, replays;

  progress_setup(late_replay);
  base = priv_base(0);
  for (int i = 0; i < PROGRESS_LOADS; i++) begin
    tb_op op;
    if (i == PROGRESS_STORE_AT) store = st(0, base + PROGRESS_STORE_REGION + 8, 3, rnd64());
    op = ld(0, base + longint'(i) * 64 + longint'(i % 8) * 8, 3);
    op.pipe_pref = i % 2;
    loads.push_back(op);
  end
  void'(fence(0));
  wait_core_idle(name);
  progress_acks_done(name);

  // store against the stream
  replays = 0;
  foreach (loads[i]) replays += loads[i].replays;
  last_commit = loads[PROGRESS_LOADS - 1].commit_cycle;
  getm = getm_cycle(store);
  if (getm < 0) $fatal(1, "%s: no GetM for the store's line %h was taken", name, store.pa);
  if (getm < store.commit_cycle)
    $fatal(1, "%s: the GetM for line %h was taken in cycle %0d, before the store committed in cycle %0d", name,
           store.pa, getm, store.commit_cycle);
  wait_cycles_seen = getm - store.commit_cycle;
  bound = progress_bound(store.commit_cycle, getm, longest, open_at_commit);
  $display("%s: store committed in cycle %0d, GetM taken in cycle %0d, wait %0d cycles, bound %0d (longest acquire to GrantAck %0d + %0d), %0d acquires of the thread open at the commit",
           name, store.commit_cycle, getm, wait_cycles_seen, bound, longest, PROGRESS_SLACK, open_at_commit);
  last_acquire = -1;
  foreach (l2.acq_log[i])
    if (l2.acq_log[i].op == LW_ACQ_GETS && l2.acq_log[i].accept_cycle > last_acquire) last_acquire = l2.acq_log[i].accept_cycle;
  $display("%s: last load of the stream committed in cycle %0d, last GetS taken in cycle %0d, %0d replays of the stream, %0d replays mshr_quota",
           name, last_commit, last_acquire, replays, core.rpl[0][LW_RPL_QUOTA]);
  progress_refill(name, loads);
  progress_restore();
  if (late_replay && replays == 0) $fatal(1, "%s: no load of the stream replayed, so the late reissue was never used", name);
  if (getm > last_commit)
    $fatal(1, "%s: the store committed in cycle %0d got its GetM in cycle %0d, after the last load of the stream committed in cycle %0d",
           name, store.commit_cycle, getm, last_commit);
  if (wait_cycles_seen > bound)
    $fatal(1, "%s: the store committed in cycle %0d waited %0d cycles for its GetM, above the bound of %0d", name,
           store.commit_cycle, wait_cycles_seen, bound);
endtask

// STORES SPREAD THROUGH THE STREAM
// One operation in every seven is an 8-byte store to a line of its own, with MSHR_FLOOR 1.
// The entry runs with both prefetchers on.
task automatic t_store_progress_mixed(string name);
  tb_op loads[$];
  tb_op stores[$];
  longint unsigned base, v;
  int worst, worst_bound, worst_store, over, last_commit, slot;

  csr_read(LW_CSR_PF_CTRL, v);
  if ((v & 64'h101) != 64'h101) $fatal(1, "%s: needs both prefetchers on, PF_CTRL reads %h", name, v);
  csr_write(LW_CSR_MSHR_FLOOR, 64'd1);
  csr_read(LW_CSR_MSHR_FLOOR, v);
  if (v != 1) $fatal(1, "%s: MSHR_FLOOR reads %0d after a write of 1", name, v);
  progress_setup(0);

  // one store at a random place in every group of seven operations
  base = priv_base(0);
  for (int k = 0; k < MIXED_OPS; k++) begin
    if (k % MIXED_STORE_EVERY == 0) slot = rnd(MIXED_STORE_EVERY);
    if (k % MIXED_STORE_EVERY == slot) begin
      stores.push_back(st(0, base + PROGRESS_STORE_REGION + longint'(stores.size()) * 64, 3, rnd64()));
    end else begin
      tb_op op;
      op = ld(0, base + longint'(loads.size()) * 64 + longint'(loads.size() % 8) * 8, 3);
      op.pipe_pref = loads.size() % 2;
      loads.push_back(op);
    end
  end
  void'(fence(0));
  wait_core_idle(name);
  progress_acks_done(name);

  // every store against its own bound
  worst = -1;
  worst_bound = 0;
  worst_store = -1;
  over = 0;
  foreach (stores[j]) begin
    int getm, wait_seen, bound, longest, open_at_commit;
    getm = getm_cycle(stores[j]);
    if (getm < 0) $fatal(1, "%s: no GetM for store %0d to line %h was taken", name, j, stores[j].pa);
    if (getm < stores[j].commit_cycle)
      $fatal(1, "%s: the GetM of store %0d was taken in cycle %0d, before its commit in cycle %0d", name, j, getm,
             stores[j].commit_cycle);
    wait_seen = getm - stores[j].commit_cycle;
    bound = progress_bound(stores[j].commit_cycle, getm, longest, open_at_commit);
    if (wait_seen > bound) begin
      if (over < 8)
        $display("%s: store %0d committed in cycle %0d, GetM taken in cycle %0d, wait %0d cycles above the bound of %0d (longest acquire to GrantAck %0d + %0d)",
                 name, j, stores[j].commit_cycle, getm, wait_seen, bound, longest, PROGRESS_SLACK);
      over++;
    end
    if (wait_seen > worst) begin
      worst = wait_seen;
      worst_bound = bound;
      worst_store = j;
    end
  end
  last_commit = loads[loads.size() - 1].commit_cycle;
  $display("%s: %0d stores, longest wait %0d cycles (store %0d, bound %0d), %0d above their bound, last load committed in cycle %0d",
           name, stores.size(), worst, worst_store, worst_bound, over, last_commit);
  $display("%s: %0d replays mshr_quota", name, core.rpl[0][LW_RPL_QUOTA]);
  progress_refill(name, loads);
  progress_restore();
  csr_write(LW_CSR_MSHR_FLOOR, 64'd4);
  if (over > 0) $fatal(1, "%s: %0d of %0d stores waited longer than their bound for the GetM", name, over, stores.size());
endtask

// TEST TABLE
task automatic run_progress_test(string name, output bit found);
  found = 1;
  case (name)
    "store_progress":             t_store_progress(name, 0);
    "store_progress_late_replay": t_store_progress(name, 1);
    "store_progress_mixed":       t_store_progress_mixed(name);
    default: begin
      found = 0;
      return;
    end
  endcase
  drain_and_check();
endtask
