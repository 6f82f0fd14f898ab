// FUNCTIONAL COVERAGE
// Sampled from the events the core and L2 models queue each cycle. Line states are those the
// L2 model knows, with M known only from an M grant or a write the model saw completed.
localparam int SRC_LOAD = 0;
localparam int SRC_STORE = 1;
localparam int SRC_ATOMIC = 2;

localparam int MSHR_PRIMARY = 0;
localparam int MSHR_SECONDARY = 1;
localparam int MSHR_TARGETS_FULL = 2;
localparam int MSHR_REFUSED = 3;

localparam int LINE_MISSING = 0;
localparam int LINE_S = 1;
localparam int LINE_E = 2;
localparam int LINE_M = 3;

localparam int CROSS_NONE = 0;
localparam int CROSS_ACQUIRE = 1;
localparam int CROSS_RELEASE = 2;

covergroup cg_replay with function sample(int c, bit t);
  cause: coverpoint c {
    bins tlb_miss = {LW_RPL_TLB_MISS};
    bins bank = {LW_RPL_BANK};
    bins mshr_quota = {LW_RPL_QUOTA};
    bins order = {LW_RPL_ORDER};
    bins fwd_partial = {LW_RPL_FWD};
    bins busy = {LW_RPL_BUSY};
  }
  thread: coverpoint t;
  x: cross cause, thread;
endgroup

covergroup cg_exception with function sample(int c, int s);
  cause: coverpoint c {
    bins misaligned = {LW_EXC_MISALIGN};
    bins access = {LW_EXC_ACCESS};
    bins page = {LW_EXC_PAGE};
  }
  source: coverpoint s {
    bins load = {SRC_LOAD};
    bins store = {SRC_STORE};
    bins atomic = {SRC_ATOMIC};
  }
  x: cross cause, source;
endgroup

// A byte load is always aligned, so alignment is crossed with the wider sizes only.
covergroup cg_load_shape with function sample(int z, bit g, int a);
  size: coverpoint z {
    bins one = {0};
    bins two = {1};
    bins four = {2};
    bins eight = {3};
  }
  wide: coverpoint z {
    bins two = {1};
    bins four = {2};
    bins eight = {3};
  }
  sign: coverpoint g {
    bins zext = {0};
    bins sext = {1};
  }
  align: coverpoint a {
    bins aligned = {0};
    bins in_line = {1};
    bins crossing = {2};
  }
  size_x_sign: cross size, sign;
  shape: cross wide, sign, align;
endgroup

covergroup cg_forward with function sample(int f, bit t);
  outcome: coverpoint f {
    bins none = {FWD_NONE};
    bins full = {FWD_SQ_FULL};
    bins partial = {FWD_SQ_PARTIAL};
    bins csb_full = {FWD_CSB_FULL};
    bins csb_partial = {FWD_CSB_PARTIAL};
  }
  thread: coverpoint t;
  x: cross outcome, thread;
endgroup

covergroup cg_mshr with function sample(int e, bit t);
  event_kind: coverpoint e {
    bins primary = {MSHR_PRIMARY};
    bins secondary = {MSHR_SECONDARY};
    bins targets_full = {MSHR_TARGETS_FULL};
    bins refused = {MSHR_REFUSED};
  }
  thread: coverpoint t;
  x: cross event_kind, thread;
endgroup

covergroup cg_fill with function sample(bit data);
  beat: coverpoint data {
    bins late = {0};
    bins arrived = {1};
  }
endgroup

covergroup cg_probe with function sample(int o, int s, int c);
  op: coverpoint o {
    bins tos = {LW_PRB_TOS};
    bins ton = {LW_PRB_TON};
  }
  state: coverpoint s {
    bins i = {LINE_MISSING};
    bins s = {LINE_S};
    bins e = {LINE_E};
    bins m = {LINE_M};
  }
  crossing: coverpoint c {
    bins none = {CROSS_NONE};
    bins acquire = {CROSS_ACQUIRE};
    bins release_data = {CROSS_RELEASE};
  }
  op_x_state: cross op, state;
  op_x_crossing: cross op, crossing;
endgroup

covergroup cg_amo with function sample(int f, int z, int s);
  func: coverpoint f {
    bins swap = {LW_AMO_SWAP};
    bins add = {LW_AMO_ADD};
    bins xor_ = {LW_AMO_XOR};
    bins and_ = {LW_AMO_AND};
    bins or_ = {LW_AMO_OR};
    bins min = {LW_AMO_MIN};
    bins max = {LW_AMO_MAX};
    bins minu = {LW_AMO_MINU};
    bins maxu = {LW_AMO_MAXU};
  }
  size: coverpoint z {
    bins word = {2};
    bins double = {3};
  }
  state: coverpoint s {
    bins missing = {LINE_MISSING};
    bins s = {LINE_S};
    bins e = {LINE_E};
    bins m = {LINE_M};
  }
  x: cross func, size, state;
endgroup

covergroup cg_sc with function sample(int o, bit t);
  outcome: coverpoint o {
    bins success = {SC_SUCCESS};
    bins no_reservation = {SC_NO_RESERVATION};
    bins other_line = {SC_OTHER_LINE};
    bins probe = {SC_PROBE};
    bins eviction = {SC_EVICTION};
    bins other_write = {SC_OTHER_WRITE};
  }
  thread: coverpoint t;
  x: cross outcome, thread;
endgroup

covergroup cg_lr_hold with function sample(bit timeout);
  end_kind: coverpoint timeout {
    bins sc_end = {0};
    bins timeout = {1};
  }
endgroup

covergroup cg_order with function sample(int c, bit t);
  cause: coverpoint c {
    bins store_load = {ORDV_STORE_LOAD};
    bins hazard = {ORDV_HAZARD};
  }
  thread: coverpoint t;
  x: cross cause, thread;
endgroup

covergroup cg_hazard with function sample(int k, bit t);
  event_kind: coverpoint k {
    bins probe = {0};
    bins eviction = {1};
    bins store = {2};
  }
  thread: coverpoint t;
  x: cross event_kind, thread;
endgroup

cg_replay     cov_replay = new;
cg_exception  cov_exception = new;
cg_load_shape cov_load_shape = new;
cg_forward    cov_forward = new;
cg_mshr       cov_mshr = new;
cg_fill       cov_fill = new;
cg_probe      cov_probe = new;
cg_amo        cov_amo = new;
cg_sc         cov_sc = new;
cg_lr_hold    cov_lr_hold = new;
cg_order      cov_order = new;
cg_hazard     cov_hazard = new;

// MODEL STATE FOR SAMPLING
int  miss_open[longint unsigned];      // line, issue cycle of the miss that opened it
int  miss_targets[longint unsigned];   // (line << 1) | thread
int  atomic_state[int];                // op uid, line state at issue
int  last_sc_done[2] = '{-1000, -1000};

function automatic int cover_line_state(longint unsigned line);
  case (l2.get_dir(line))
    0: return LINE_MISSING;
    1: return LINE_S;
    default: return l2.dirty_known.exists(line) ? LINE_M : LINE_E;
  endcase
endfunction

// An acquire of the line is presented or not yet fully granted.
function automatic bit acquire_open(longint unsigned line);
  tb_acq a;
  a = l2.acq_by_line(line);
  if (a != null && a.state != 2) return 1;
  return acq_valid && (acq_addr >> 6) == line;
endfunction

function automatic void cover_mshr(tb_op op, int rsp, int cause);
  longint unsigned line, key;
  int t;
  line = op.pa >> 6;
  t = op.thr;
  key = (line << 1) | longint'(t);
  if (rsp == LW_RSP_MISS) begin
    if (miss_open.exists(line) || acquire_open(line)) begin
      cov_mshr.sample(MSHR_SECONDARY, t);
      miss_targets[key] = (miss_targets.exists(key) ? miss_targets[key] : 0) + 1;
    end else begin
      cov_mshr.sample(MSHR_PRIMARY, t);
      miss_open[line] = op.value_issue;
      miss_targets[line << 1] = 0;
      miss_targets[(line << 1) | 1] = 0;
      miss_targets[key] = 1;
    end
  end else if (rsp == LW_RSP_REPLAY && cause == LW_RPL_QUOTA) begin
    if (miss_open.exists(line) && miss_targets.exists(key) && miss_targets[key] >= 7) cov_mshr.sample(MSHR_TARGETS_FULL, t);
    else cov_mshr.sample(MSHR_REFUSED, t);
  end
endfunction

// An MSHR is free again at its last grant beat.
function automatic void close_misses();
  foreach (miss_open[line])
    if (model.beat_last.exists(line) && model.beat_last[line] > miss_open[line] && !acquire_open(line)) begin
      miss_open.delete(line);
      miss_targets.delete(line << 1);
      miss_targets.delete((line << 1) | 1);
    end
endfunction

// A beat taken in cycle t counts as received for a load issued in cycle t-1 or later.
function automatic void cover_fill(tb_op op, int rsp, int issue);
  longint unsigned line;
  int first, last;
  line = op.pa >> 6;
  if (!l2.first_beat_cycle.exists(line)) return;
  first = l2.first_beat_cycle[line];
  last = l2.beat_cycle[line];
  if (first > issue + 1 || (last != first && last <= issue + 1)) return;
  if (rsp == LW_RSP_DATA) cov_fill.sample(1);
  if (rsp == LW_RSP_MISS) cov_fill.sample(0);
endfunction

function automatic int alignment(tb_op op);
  if (crosses(op.va, op.size)) return 2;
  return (op.va & longint'(op.nbytes() - 1)) != 0 ? 1 : 0;
endfunction

function automatic void cover_event(tb_cov_ev ev);
  tb_op op;
  op = ev.op;
  case (ev.kind)
    CE_LOAD: begin
      cov_load_shape.sample(op.size, op.sgn, alignment(op));
      if (ev.rsp == LW_RSP_REPLAY) cov_replay.sample(ev.cause, op.thr);
      if (ev.rsp == LW_RSP_EXC) cov_exception.sample(ev.cause, SRC_LOAD);
      if (ev.detail >= 0) cov_forward.sample(ev.detail, op.thr);
      cover_mshr(op, ev.rsp, ev.cause);
      if (ev.rsp == LW_RSP_DATA || ev.rsp == LW_RSP_MISS) cover_fill(op, ev.rsp, ev.issue);
    end
    CE_STORE:
      if (ev.rsp == LW_RSP_EXC) cov_exception.sample(ev.cause, op.is_atomic() ? SRC_ATOMIC : SRC_STORE);
    CE_ATOMIC_ISSUE:
      atomic_state[op.uid] = cover_line_state(op.pa >> 6);
    CE_ATOMIC_DONE: begin
      if (op.kind == K_AMO && atomic_state.exists(op.uid)) cov_amo.sample(op.amo, op.size, atomic_state[op.uid]);
      if (op.kind == K_SC) begin
        if (ev.detail >= 0) cov_sc.sample(ev.detail, op.thr);
        last_sc_done[op.thr] = ev.cycle;
      end
      if (op.kind != K_LR) l2.dirty_known[op.pa >> 6] = 1;
      if (atomic_state.exists(op.uid)) atomic_state.delete(op.uid);
    end
    CE_ORDV:
      if (ev.detail >= 0) cov_order.sample(ev.detail, op.thr);
    CE_HAZARD:
      cov_hazard.sample(ev.detail, op.thr);
    default: ;
  endcase
endfunction

function automatic void cover_probe(tb_probe p);
  int state, crossing;
  state = p.dir_at_send == 0 ? LINE_MISSING : p.dir_at_send == 1 ? LINE_S : p.answer_op == LW_REL_PACKD ? LINE_M : LINE_E;
  crossing = p.rel_sent ? CROSS_RELEASE : p.acq_at_send ? CROSS_ACQUIRE : CROSS_NONE;
  cov_probe.sample(p.op, state, crossing);
  if (p.hold_thr >= 0) begin
    if (last_sc_done[p.hold_thr] > p.sent_cycle) cov_lr_hold.sample(0);
    else if (p.answer_cycle - p.sent_cycle >= 40) cov_lr_hold.sample(1);
  end
endfunction

function automatic void cover_cycle();
  while (core.cov_q.size() > 0) cover_event(core.cov_q.pop_front());
  while (l2.cov_probes.size() > 0) cover_probe(l2.cov_probes.pop_front());
  while (model.drained_lines.size() > 0) begin
    longint unsigned line;
    line = model.drained_lines.pop_front();
    if (l2.get_dir(line) == 2) l2.dirty_known[line] = 1;
  end
  close_misses();
endfunction
