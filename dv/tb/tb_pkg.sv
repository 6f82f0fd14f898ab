// The testbench mixes int arithmetic with the sized encodings of the shared include, so width
// warnings are waived in testbench files.
/* verilator lint_off WIDTH */

package tb_pkg;

`include "lw_defs.vh"

// GEOMETRY
localparam int LQ_N      = 32;
localparam int SQ_N      = 24;
localparam int CSB_TMAX  = 12;
localparam int PA_BITS   = 44;

// ADDRESS MAP
localparam longint unsigned PRIV_BASE0 = 64'h0000_0100_0000;
localparam longint unsigned PRIV_BASE1 = 64'h0000_0200_0000;
localparam longint unsigned SHARE_BASE = 64'h0000_0400_0000;
localparam longint unsigned MONO_BASE  = 64'h0000_0800_0000;  // words read as zero at reset
localparam longint unsigned MONO_END   = 64'h0000_0900_0000;

// COUNTER BLOCK
localparam int ATOMIC_COUNTER  = 12;  // atomics answered on the late port
localparam int SC_FAIL_COUNTER = 13;  // SCs answered 1
localparam int COUNTERS        = 14;

typedef enum int {K_LD, K_ST, K_FENCE, K_LR, K_SC, K_AMO} kind_e;

// RANDOM SOURCE
longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

function automatic void rng_seed(int unsigned seed);
  rng_state = 64'h2545_f491_4f6c_dd1d ^ ({32'h0, seed} * 64'h9e37_79b9_7f4a_7c15);
  if (rng_state == 0) rng_state = 1;
endfunction

function automatic longint unsigned rnd64();
  longint unsigned x;
  x = rng_state;
  x = x ^ (x >> 12);
  x = x ^ (x << 25);
  x = x ^ (x >> 27);
  rng_state = x;
  return x * 64'h2545_f491_4f6c_dd1d;
endfunction

function automatic int rnd(int n);
  longint unsigned r;
  if (n <= 1) return 0;
  r = rnd64() >> 16;
  return int'(r % longint'(n));
endfunction

// BYTE HELPERS
function automatic byte unsigned init_byte(longint unsigned pa);
  longint unsigned h;
  if (pa >= MONO_BASE && pa < MONO_END) return 8'h00;
  h = (pa ^ 64'h5bd1_e995_0000_0000) * 64'h9e37_79b9_7f4a_7c15;
  h = h ^ (h >> 29);
  h = h * 64'hbf58_476d_1ce4_e5b9;
  return h[39:32];
endfunction

function automatic bit [511:0] init_line(longint unsigned line);
  bit [511:0] d;
  for (int i = 0; i < 64; i++) d[i*8 +: 8] = init_byte((line << 6) + longint'(i));
  return d;
endfunction

function automatic bit rob_older(int a, int b);
  int ai, bi, aw, bw;
  ai = a & 127;
  bi = b & 127;
  aw = (a >> 7) & 1;
  bw = (b >> 7) & 1;
  return (ai != bi) && ((ai < bi) == (aw == bw));
endfunction

function automatic bit crosses(longint unsigned a, int size);
  return ((a & 63) + (64'd1 << size)) > 64;
endfunction

function automatic bit overlap(longint unsigned a, int na, longint unsigned b, int nb);
  return (a < b + longint'(nb)) && (b < a + longint'(na));
endfunction

function automatic longint unsigned extend(longint unsigned raw, int size, bit sgn);
  longint unsigned v;
  case (size)
    0: v = sgn ? {{56{raw[7]}}, raw[7:0]} : {56'h0, raw[7:0]};
    1: v = sgn ? {{48{raw[15]}}, raw[15:0]} : {48'h0, raw[15:0]};
    2: v = sgn ? {{32{raw[31]}}, raw[31:0]} : {32'h0, raw[31:0]};
    default: v = raw;
  endcase
  return v;
endfunction

// MEMORY OPERATION
class tb_op;
  static int next_uid = 0;
  int uid;
  kind_e kind;
  bit thr;
  int size;
  bit sgn;
  int amo;
  longint unsigned va;
  longint unsigned data;
  int rob_delta = 1;
  int pipe_pref = -1;

  // runtime state, cleared on re-dispatch
  int inc;
  int rob, lq, sq;
  bit dispatched, committed, excepted;
  int exc_cause;
  bit addr_done;
  int addr_cycle;
  longint unsigned pa;
  bit in_pipe;
  bit has_value;
  longint unsigned value;
  int value_cycle;
  bit wait_late;
  bit stale;
  bit reported;
  bit must_report;     // an ordering hazard requires a report before commit
  string hazard_why;
  int first_issue, last_issue, issues;
  int addr_issue;      // first issue answered past translation
  int value_issue;
  tb_op older_open[$]; // older loads of the thread without a value at the issue that gave this one its own
  tb_op older_at_issue[$];
  int hold_until;
  bit want_issue;
  int want_pipe = -1;
  int rsp_kind, rsp_cause, rsp_cycle, rsp_count;
  int disp_cycle, commit_cycle;
  bit atomic_issued, atomic_done;
  bit atomic_taken;    // store response done seen for the current issue
  int replays;
  int kinds_seen;
  int first_kind, first_cause;

  function new(kind_e k, bit t, longint unsigned a, int sz, longint unsigned d = 0);
    uid = next_uid++;
    kind = k;
    thr = t;
    va = a;
    size = sz;
    data = d;
    clear();
  endfunction

  function void clear();
    rob = -1; lq = -1; sq = -1;
    dispatched = 0; committed = 0; excepted = 0; exc_cause = -1;
    addr_done = 0; addr_cycle = -1000; in_pipe = 0;
    has_value = 0; value = 0; value_cycle = -1; wait_late = 0; stale = 0; reported = 0;
    must_report = 0; hazard_why = "";
    first_issue = -1; last_issue = -1; issues = 0; value_issue = -1; hold_until = 0;
    addr_issue = -1; older_open.delete(); older_at_issue.delete();
    want_issue = 0; rsp_kind = -1; rsp_cause = -1; rsp_cycle = -1; rsp_count = 0;
    disp_cycle = -1; commit_cycle = -1; atomic_issued = 0; atomic_done = 0; replays = 0;
    atomic_taken = 0;
    kinds_seen = 0; first_kind = -1; first_cause = -1;
  endfunction

  function int nbytes();
    return 1 << size;
  endfunction

  function bit is_store_class();
    return kind != K_LD;
  endfunction

  function bit is_atomic();
    return kind == K_LR || kind == K_SC || kind == K_AMO;
  endfunction

  // Atomics must be naturally aligned, other accesses only stay inside a line.
  function bit misaligned();
    if (is_atomic()) return (va & longint'(nbytes() - 1)) != 0;
    return crosses(va, size);
  endfunction

  function bit writes_memory();
    return kind == K_ST || kind == K_SC || kind == K_AMO;
  endfunction

  // LR is translated as a load, SC and AMO as stores.
  function bit store_perm();
    return kind != K_LD && kind != K_LR;
  endfunction
endclass

typedef tb_op tb_op_q[$];

// COVERAGE EVENTS
typedef enum int {CE_LOAD, CE_STORE, CE_ATOMIC_ISSUE, CE_ATOMIC_DONE, CE_ORDV, CE_HAZARD} cov_kind_e;

localparam int FWD_NONE        = 0;  // no own store overlaps
localparam int FWD_SQ_FULL     = 1;
localparam int FWD_SQ_PARTIAL  = 2;
localparam int FWD_CSB_FULL    = 3;  // every byte committed and not known to be written
localparam int FWD_CSB_PARTIAL = 4;

localparam int SC_SUCCESS        = 0;
localparam int SC_NO_RESERVATION = 1;
localparam int SC_OTHER_LINE     = 2;
localparam int SC_PROBE          = 3;
localparam int SC_EVICTION       = 4;
localparam int SC_OTHER_WRITE    = 5;

localparam int ORDV_STORE_LOAD = 0;
localparam int ORDV_HAZARD     = 1;

class tb_cov_ev;
  cov_kind_e kind;
  tb_op op;
  int cycle;
  int issue;
  int rsp;
  int cause;
  int detail;
endclass

// PAGE TABLE ENTRY
typedef struct {
  longint unsigned ppn;
  int level;
  bit [7:0] perm;
  int fault;
} pte_t;

// WRITE INTO THE L1'S COPY OF A LINE, somewhere after since and by now
typedef struct {
  longint unsigned line;
  int since;
  int now;
  bit sure;  // clear for an LR or a failed SC, which may still have dirtied the line
} line_write_t;

// RELEASEDATA OF AN E LINE with no write yet seen after its grant
typedef struct {
  longint unsigned line;
  int grant;
  int cycle;
} clean_release_t;

// LINE EVENTS
// A window in which a line may have been taken away or written, kept to explain order reports.
localparam int EV_PROBE    = 0;  // 0 to 2 as line_taken records them
localparam int EV_EVICT    = 1;
localparam int EV_OTHER_ST = 2;
localparam int EV_REFILL   = 3;  // a refill into the line's set, which may evict it
localparam int EV_ATOMIC   = 4;  // SC or AMO of the other thread written
localparam int L1_SETS     = 64;
localparam int REPORT_WAIT = 64;  // cycles a report may precede the event that explains it

class tb_line_ev;
  longint unsigned line;
  int thr;    // thread whose loads are affected, -1 for both
  int kind;
  int from;
  int to;     // -1 while open
endclass

// REFERENCE MODEL
class tb_model;
  byte unsigned mem[longint unsigned];
  bit [2:0] writers[longint unsigned];
  byte unsigned last0[longint unsigned];
  byte unsigned last1[longint unsigned];
  int mono_writer[longint unsigned];
  longint unsigned mono_max[longint unsigned];
  longint unsigned corr_last[longint unsigned];

  // thread context
  int satp_mode[2];
  int asid[2];
  int priv[2];
  bit sum[2];
  bit mxr[2];
  pte_t pt[longint unsigned];

  // reservations
  bit resv_v[2];
  longint unsigned resv_line[2];
  int resv_at[2];      // cycle of the LR's late answer
  int resv_cut[2];     // first cycle by which the reservation is known to be cleared
  string resv_why[2];
  int resv_cause[2];   // SC_PROBE, SC_EVICTION or SC_OTHER_WRITE
  int wr_thr[$];       // committed stores to a reserved line, not yet known to be written
  longint unsigned wr_line[$];
  int wr_cycle[$];

  // ordering hazards
  longint unsigned hz_line[$];   // line taken away or written
  int hz_thr[$];                 // thread whose loads are affected, -1 for both
  int hz_since[$];               // first cycle the line may have changed
  int hz_now[$];                 // cycle by which it has changed
  int hz_kind[$];                // 0 probe, 1 eviction, 2 other thread's store
  string hz_why[$];
  int undrained[longint unsigned];   // (line << 1) | thread, cycle of the thread's last commit to the line
  int own_commit[longint unsigned];  // (pa << 1) | thread, cycle of the thread's last commit to the byte
  int drained_at[2];
  int beat_last[longint unsigned];   // last grant beat of a line
  bit hazard_check;                  // set by an L2 model that reports its grant beats
  longint unsigned drained_lines[$];  // lines known to be written, for coverage
  int first_undrained[longint unsigned];  // (line << 1) | thread, first commit not known to be written
  line_write_t written[$];
  tb_line_ev line_evs[$];

  function new();
    for (int t = 0; t < 2; t++) begin
      satp_mode[t] = 0; asid[t] = 0; priv[t] = 3; sum[t] = 0; mxr[t] = 0;
    end
    resv_reset();
  endfunction

  function byte unsigned rd(longint unsigned pa);
    if (mem.exists(pa)) return mem[pa];
    return init_byte(pa);
  endfunction

  function bit [2:0] who(longint unsigned pa);
    if (writers.exists(pa)) return writers[pa];
    return 3'b000;
  endfunction

  function void note_writer(int src, longint unsigned pa, int n);
    for (int i = 0; i < n; i++) writers[pa + longint'(i)] = who(pa + longint'(i)) | (3'b001 << src);
  endfunction

  function bit exact(int thr, longint unsigned pa, int n);
    bit [2:0] w;
    for (int i = 0; i < n; i++) begin
      w = who(pa + longint'(i));
      if ((w & ~(3'b001 << thr)) != 0) return 0;
    end
    return 1;
  endfunction

  function longint unsigned rd_raw(longint unsigned pa, int n);
    longint unsigned v;
    v = 0;
    for (int i = 0; i < n; i++) v[i*8 +: 8] = rd(pa + longint'(i));
    return v;
  endfunction

  // MONOTONIC WORDS
  function void mono_declare(longint unsigned wa, int writer);
    mono_writer[wa] = writer;
    mono_max[wa] = 0;
    note_writer(writer, wa, 8);
  endfunction

  function bit is_mono(longint unsigned pa, int n);
    return n == 8 && (pa & 7) == 0 && mono_writer.exists(pa);
  endfunction

  function void mono_seen(longint unsigned wa, longint unsigned v);
    if (!mono_max.exists(wa) || v > mono_max[wa]) mono_max[wa] = v;
  endfunction

  function void vc_write(longint unsigned wa, longint unsigned v);
    for (int i = 0; i < 8; i++) mem[wa + longint'(i)] = v[i*8 +: 8];
    mono_seen(wa, v);
  endfunction

  function void commit_store(tb_op op);
    for (int i = 0; i < op.nbytes(); i++) begin
      mem[op.pa + longint'(i)] = op.data[i*8 +: 8];
      if (op.thr) last1[op.pa + longint'(i)] = op.data[i*8 +: 8];
      else last0[op.pa + longint'(i)] = op.data[i*8 +: 8];
    end
    if (is_mono(op.pa, op.nbytes())) mono_seen(op.pa, op.data);
  endfunction

  // RESERVATIONS
  // The block's events are seen only at the ports, so a reservation counts as cleared
  // only when the clearing event provably fell between the LR and the SC. An event that
  // may have come first is ignored and the SC may then fail or succeed.
  function void resv_reset();
    for (int t = 0; t < 2; t++) begin
      resv_v[t] = 0;
      resv_cut[t] = 1 << 30;
    end
    wr_thr.delete();
    wr_line.delete();
    wr_cycle.delete();
    hazard_reset();
  endfunction

  function void resv_set(int t, longint unsigned pa, int now);
    resv_v[t] = 1;
    resv_line[t] = pa >> 6;
    resv_at[t] = now;
    resv_cut[t] = 1 << 30;
    resv_why[t] = "";
  endfunction

  function void resv_clear(int t);
    resv_v[t] = 0;
    resv_cut[t] = 1 << 30;
  endfunction

  // An event on the line that started after the LR answered and was over by cycle now.
  function void resv_hit(int t, longint unsigned line, int since, int now, string why, int cause);
    if (!resv_v[t] || resv_line[t] != line || since <= resv_at[t] || now >= resv_cut[t]) return;
    resv_cut[t] = now;
    resv_why[t] = why;
    resv_cause[t] = cause;
  endfunction

  // probe answered or ReleaseData presented
  function void line_lost(longint unsigned line, int since, int now, string why, int cause);
    for (int t = 0; t < 2; t++) resv_hit(t, line, since, now, why, cause);
  endfunction

  // SC or AMO of thread t written, issued in cycle since
  function void atomic_written(int t, longint unsigned pa, int since, int now);
    resv_hit(1 - t, pa >> 6, since, now, $sformatf("thread %0d atomic issued in cycle %0d and answered in cycle %0d", t, since, now), SC_OTHER_WRITE);
  endfunction

  function void store_committed(int t, longint unsigned pa, int now);
    if (!resv_v[1 - t] || resv_line[1 - t] != (pa >> 6)) return;
    wr_thr.push_back(t);
    wr_line.push_back(pa >> 6);
    wr_cycle.push_back(now);
  endfunction

  // A FENCE commit or an atomic answer of thread t: its earlier committed stores are written.
  function void thread_drained(int t, int now);
    drained_at[t] = now;
    foreach (undrained[k]) begin
      if (int'(k & 1) != t || undrained[k] >= now) continue;
      if (hazard_check) drained_lines.push_back(k >> 1);
      line_written(k >> 1, first_undrained.exists(k) ? first_undrained[k] : undrained[k], now, 1);
      if (first_undrained.exists(k)) first_undrained.delete(k);
      line_taken(k >> 1, 1 - t, undrained[k], now, 2,
                 $sformatf("thread %0d store to the line committed in cycle %0d and written by cycle %0d", t, undrained[k], now));
      undrained.delete(k);
    end
    for (int i = wr_thr.size() - 1; i >= 0; i--) begin
      if (wr_thr[i] != t || wr_cycle[i] >= now) continue;
      resv_hit(1 - t, wr_line[i], wr_cycle[i], now,
               $sformatf("thread %0d store committed in cycle %0d and written by cycle %0d", t, wr_cycle[i], now), SC_OTHER_WRITE);
      wr_thr.delete(i);
      wr_line.delete(i);
      wr_cycle.delete(i);
    end
  endfunction

  // The failure the rules above explain, or SC_SUCCESS when the SC may succeed.
  function int sc_reason(int t, longint unsigned pa, int issue);
    if (!resv_v[t]) return SC_NO_RESERVATION;
    if (resv_line[t] != (pa >> 6)) return SC_OTHER_LINE;
    if (resv_cut[t] < issue) return resv_cause[t];
    return SC_SUCCESS;
  endfunction

  // Empty when an SC of thread t issued in cycle issue may succeed, else the reason it may not.
  function string sc_refusal(int t, longint unsigned pa, int issue);
    if (!resv_v[t]) return "no reservation since the thread's last SC";
    if (resv_line[t] != (pa >> 6)) return $sformatf("reservation is on line %h", resv_line[t] << 6);
    if (resv_cut[t] < issue) return $sformatf("reservation cleared before the SC issued: %s", resv_why[t]);
    return "";
  endfunction

  // ORDERING HAZARDS
  // The block's own events are known only from the L2 link and the commit port, so a hazard
  // is recorded with the window in which the line may have been taken away or written.
  function void hazard_reset();
    hz_line.delete();
    hz_thr.delete();
    hz_since.delete();
    hz_now.delete();
    hz_kind.delete();
    hz_why.delete();
    undrained.delete();
    own_commit.delete();
    drained_lines.delete();
    first_undrained.delete();
    written.delete();
    line_evs.delete();
    drained_at[0] = -1000;
    drained_at[1] = -1000;
  endfunction

  function tb_line_ev line_event(longint unsigned line, int thr, int kind, int from, int to);
    tb_line_ev e;
    e = new();
    e.line = line; e.thr = thr; e.kind = kind; e.from = from; e.to = to;
    line_evs.push_back(e);
    if (line_evs.size() > 4096) void'(line_evs.pop_front());
    return e;
  endfunction

  function void line_taken(longint unsigned line, int thr, int since, int now, int kind, string why);
    if (!hazard_check) return;
    void'(line_event(line, thr, kind, since, now));
    hz_line.push_back(line);
    hz_thr.push_back(thr);
    hz_since.push_back(since);
    hz_now.push_back(now);
    hz_kind.push_back(kind);
    hz_why.push_back(why);
  endfunction

  function void own_store(int t, longint unsigned pa, int n, int now);
    longint unsigned key;
    key = ((pa >> 6) << 1) | longint'(t);
    if (!first_undrained.exists(key)) first_undrained[key] = now;
    undrained[key] = now;
    for (int i = 0; i < n; i++) own_commit[((pa + longint'(i)) << 1) | longint'(t)] = now;
  endfunction

  // Passed to the L2 model, which judges write-backs by them.
  function void line_written(longint unsigned line, int since, int now, bit sure);
    if (!hazard_check) return;
    written.push_back('{line: line, since: since, now: now, sure: sure});
  endfunction

  // A byte may still sit in the thread's committed store buffer.
  function bit maybe_buffered(int t, longint unsigned pa, int n);
    for (int i = 0; i < n; i++) begin
      longint unsigned k;
      k = ((pa + longint'(i)) << 1) | longint'(t);
      if (own_commit.exists(k) && own_commit[k] >= drained_at[t]) return 1;
    end
    return 0;
  endfunction

  // TRANSLATION
  function void map_page(int thr, longint unsigned va, longint unsigned ppn, bit [7:0] perm, int level = 0, int fault = 0);
    pte_t e;
    longint unsigned key;
    e.ppn = ppn; e.level = level; e.perm = perm; e.fault = fault;
    key = (longint'(thr) << 40) | (longint'(level) << 36) | ((va >> (12 + 9*level)) & ((64'd1 << (27 - 9*level)) - 1));
    pt[key] = e;
  endfunction

  function void unmap_page(int thr, longint unsigned va, int level = 0);
    longint unsigned key;
    key = (longint'(thr) << 40) | (longint'(level) << 36) | ((va >> (12 + 9*level)) & ((64'd1 << (27 - 9*level)) - 1));
    if (pt.exists(key)) pt.delete(key);
  endfunction

  // Walker answer for one VPN, superpage entries looked up after 4 KiB ones.
  function bit walk(int thr, longint unsigned vpn, output pte_t e);
    longint unsigned key;
    for (int lv = 0; lv < 3; lv++) begin
      key = (longint'(thr) << 40) | (longint'(lv) << 36) | (vpn >> (9*lv));
      if (pt.exists(key)) begin
        e = pt[key];
        return 1;
      end
    end
    e.ppn = 0; e.level = 0; e.perm = 0; e.fault = LW_PTW_PAGE;
    return 0;
  endfunction

  // Returns -1 or an exception cause, and the physical address.
  function int translate(int thr, longint unsigned va, bit is_store, output longint unsigned pa);
    pte_t e;
    longint unsigned vpn, top;
    pa = va;
    if (satp_mode[thr] != LW_SATP_SV39 || priv[thr] == LW_PRIV_M) begin
      if ((va >> PA_BITS) != 0) return LW_EXC_ACCESS;
      return -1;
    end
    top = va >> 38;
    if (top != 0 && top != 64'h3ff_ffff) return LW_EXC_PAGE;
    vpn = (va >> 12) & 64'h7ff_ffff;
    void'(walk(thr, vpn, e));
    if (e.fault == LW_PTW_PAGE) return LW_EXC_PAGE;
    if (e.fault == LW_PTW_ACCESS) return LW_EXC_ACCESS;
    if (!e.perm[LW_PTE_V]) return LW_EXC_PAGE;
    if (!e.perm[LW_PTE_A]) return LW_EXC_PAGE;
    if (is_store) begin
      if (!e.perm[LW_PTE_W] || !e.perm[LW_PTE_D]) return LW_EXC_PAGE;
    end else begin
      if (!(e.perm[LW_PTE_R] || (e.perm[LW_PTE_X] && mxr[thr]))) return LW_EXC_PAGE;
    end
    if (priv[thr] == LW_PRIV_U && !e.perm[LW_PTE_U]) return LW_EXC_PAGE;
    if (priv[thr] == LW_PRIV_S && e.perm[LW_PTE_U] && !sum[thr]) return LW_EXC_PAGE;
    if ((e.ppn >> (PA_BITS - 12)) != 0) return LW_EXC_ACCESS;
    case (e.level)
      0: pa = (e.ppn << 12) | (va & 64'hfff);
      1: pa = ((e.ppn >> 9) << 21) | (va & 64'h1f_ffff);
      default: pa = ((e.ppn >> 18) << 30) | (va & 64'h3fff_ffff);
    endcase
    return -1;
  endfunction

  // Program-order value of a load: memory, then every older uncommitted store of the thread.
  function longint unsigned load_value(tb_op ld, ref tb_op robq[$]);
    longint unsigned raw;
    int n;
    n = ld.nbytes();
    raw = rd_raw(ld.pa, n);
    foreach (robq[i]) begin
      if (robq[i] == ld) break;
      if (robq[i].kind == K_ST && robq[i].pa != 64'hffff_ffff_ffff_ffff && !robq[i].excepted) begin
        for (int b = 0; b < n; b++) begin
          longint unsigned a;
          a = ld.pa + longint'(b);
          if (a >= robq[i].pa && a < robq[i].pa + longint'(robq[i].nbytes()))
            raw[b*8 +: 8] = robq[i].data[(a - robq[i].pa)*8 +: 8];
        end
      end
    end
    return extend(raw, ld.size, ld.sgn);
  endfunction
endclass

// L2 ACQUIRE RECORD
class tb_acq;
  int source;
  int op;
  longint unsigned addr;
  longint unsigned line;
  int accept_cycle;
  int due;
  int state;  // 0 waiting, 1 granting, 2 waiting for GrantAck
  int param;
  bit dataless;
  int first_beat_cycle;
  int last_beat_cycle;
  int ack_cycle = -1;
  tb_line_ev ev;
endclass

class tb_probe;
  longint unsigned line;
  int op;
  int exp_op = -1;
  int exp_param = -1;
  int purpose;   // 0 plain, 1 other-core write, 2 final, 3 directed
  longint unsigned word;
  int sent_cycle = -1;
  int answer_op = -1;
  int answer_param = -1;
  int answer_cycle = -1;
  bit forced;
  bit rel_sent;      // ReleaseData of the line already started when the probe went out
  int not_before;    // first cycle the probe may be presented, for directed timing
  int dir_at_send;
  bit acq_at_send;   // an acquire of the line accepted and not yet granted
  int hold_thr = -1; // thread whose LR answered less than 64 cycles before the probe
  tb_line_ev ev;
endclass

// BEHAVIOURAL L2
class tb_l2;
  tb_model m;
  int cycle;

  // sampled pins
  bit s_acq_valid; int s_acq_op; longint unsigned s_acq_addr; int s_acq_source;
  bit s_gnt_ready;
  bit s_rel_valid; int s_rel_op; int s_rel_param; longint unsigned s_rel_addr; int s_rel_source;
  bit s_rel_beat; bit [255:0] s_rel_data;
  bit s_prb_ready;

  // driven pins
  bit d_acq_ready;
  bit d_gnt_valid; int d_gnt_op; int d_gnt_param; int d_gnt_source; bit d_gnt_beat; bit [255:0] d_gnt_data;
  bit d_rel_ready;
  bit d_prb_valid; int d_prb_op; longint unsigned d_prb_addr;

  // state
  bit [511:0] image[longint unsigned];
  int dir[longint unsigned];        // 0 I, 1 S, 2 E or M
  bit granted_ever[longint unsigned];
  tb_acq acqs[$];
  tb_probe prb_q[$];
  tb_probe prb_out[$];
  tb_probe prb_done[$];
  bit rel_pending[longint unsigned];  // ReleaseData seen and not yet acknowledged
  bit rel_started[longint unsigned];
  bit rel_noted[longint unsigned];    // ReleaseData passed to the model as an eviction
  bit held_in_m[longint unsigned];    // granted in M, no ReleaseData or probe answer since
  int rack_src[$];
  int rack_due[$];
  bit rel_src_busy[int];
  longint unsigned rel_src_line[int];
  bit s_rel_ready;

  // receive state for two-beat messages
  bit rx_busy; int rx_op; longint unsigned rx_line; int rx_src; int rx_param; bit [255:0] rx_beat0;

  // grant message in flight
  bit g_busy; int g_kind; tb_acq g_acq; int g_src; int g_beats_left; bit g_beat; bit [511:0] g_line;
  int g_gap;

  // knobs
  int latency = 24;
  int jitter = 0;
  int bp_acq = 0;          // percent of cycles acq_ready is low
  int bp_rel = 0;
  int gap_gnt = 0;         // percent of cycles a new grant message waits
  int gap_prb = 0;
  int beat_gap = 0;        // idle cycles between the two beats of a grant
  int gets_param = 2;      // 1 S, 2 E, 3 M, 0 random
  int rel_block = 0;       // 1 hold every release message, 2 hold ReleaseData only
  int hold_max = 48;       // the L2 must sink releases, so a ReleaseData hold is bounded
  int hold_since = -1;
  bit probe_on_hold = 0;
  int hold_probe_op = LW_PRB_TON;
  tb_probe hold_probe;
  int vc_write_pm = 0;     // per mille per cycle
  int vc_probe_pm = 0;
  int rack_lat = 3;
  int stray_rack_src = -1;  // ReleaseAck for nothing sent, presented when the channel is next free
  bit hold_line[longint unsigned];
  int force_param[longint unsigned];
  longint unsigned vc_words[$];

  // statistics and logs
  int acq_count[longint unsigned];
  int last_acq_op[longint unsigned];
  longint unsigned last_acq_addr[longint unsigned];
  int acq_ops[$];
  longint unsigned acq_lines[$];
  int gnt_beat_cycle[$];
  longint unsigned gnt_beat_line[$];
  int beat_cycle[longint unsigned];   // last grant beat transfer cycle of a line
  int first_beat_cycle[longint unsigned];
  int rack_cycle = -1;                // last ReleaseAck transfer
  bit log_acqs = 0;                   // keep every acquire in acq_log
  tb_acq acq_log[$];
  int rel_data_count[longint unsigned];
  int prb_data_count[longint unsigned];
  int release_seen_valid[longint unsigned];

  // coverage
  bit cov_on;
  tb_probe cov_probes[$];
  bit dirty_known[longint unsigned];  // held in M by a grant or a write seen completed

  // write-back checks
  int data_moved[longint unsigned];   // last grant, ReleaseData or probe answer of a line
  int wb_owed[longint unsigned];      // cycle by which the L1 wrote its copy, nothing moved since
  int e_grant[longint unsigned];      // the line's last move was a GrantData with E, in this cycle
  bit e_written[longint unsigned];    // a write may have followed that grant
  clean_release_t clean_releases[$];

  function new(tb_model mm);
    m = mm;
    m.hazard_check = 1;
    cycle = 0;
    reset_state();
  endfunction

  function void reset_state();
    dir.delete();
    acqs.delete();
    prb_q.delete();
    prb_out.delete();
    rel_pending.delete();
    rel_started.delete();
    rel_noted.delete();
    held_in_m.delete();
    hold_since = -1;
    rack_src.delete();
    rack_due.delete();
    rel_src_busy.delete();
    rel_src_line.delete();
    rx_busy = 0;
    g_busy = 0;
    h_acq_v = 0;
    h_rel_v = 0;
    g_gap = 0;
    d_acq_ready = 0; d_gnt_valid = 0; d_gnt_op = 0; d_gnt_param = 0; d_gnt_source = 0; d_gnt_beat = 0;
    d_gnt_data = '0; d_rel_ready = 0; d_prb_valid = 0; d_prb_op = 0; d_prb_addr = 0;
    release_seen_valid.delete();
    data_moved.delete();
    wb_owed.delete();
    e_grant.delete();
    e_written.delete();
    clean_releases.delete();
  endfunction

  function bit [511:0] rd_line(longint unsigned line);
    if (image.exists(line)) return image[line];
    return init_line(line);
  endfunction

  function byte unsigned rd_byte(longint unsigned pa);
    bit [511:0] d;
    d = rd_line(pa >> 6);
    return d[(pa & 63)*8 +: 8];
  endfunction

  function int get_dir(longint unsigned line);
    if (dir.exists(line)) return dir[line];
    return 0;
  endfunction

  function tb_acq acq_by_line(longint unsigned line);
    foreach (acqs[i]) if (acqs[i].line == line) return acqs[i];
    return null;
  endfunction

  // A source is free again at the last grant beat, only the GrantAck of the line is still owed.
  function tb_acq acq_by_src(int src);
    foreach (acqs[i]) if (acqs[i].source == src && acqs[i].state != 2) return acqs[i];
    return null;
  endfunction

  function bit line_granting(longint unsigned line);
    foreach (acqs[i]) if (acqs[i].line == line && acqs[i].state != 0) return 1;
    return 0;
  endfunction

  function tb_acq acq_waiting(longint unsigned line);
    foreach (acqs[i]) if (acqs[i].line == line && acqs[i].state == 0) return acqs[i];
    return null;
  endfunction

  // An acquire of the line is presented, or taken and not yet fully granted.
  function bit acq_open(longint unsigned line);
    if (s_acq_valid && (s_acq_addr >> 6) == line) return 1;
    foreach (acqs[i]) if (acqs[i].line == line && acqs[i].state != 2) return 1;
    return 0;
  endfunction

  function tb_acq ack_owed(longint unsigned line);
    foreach (acqs[i]) if (acqs[i].line == line && acqs[i].state == 2) return acqs[i];
    return null;
  endfunction

  function tb_probe probe_out_line(longint unsigned line);
    foreach (prb_out[i]) if (prb_out[i].line == line) return prb_out[i];
    return null;
  endfunction

  function bit probe_queued(longint unsigned line);
    foreach (prb_q[i]) if (prb_q[i].line == line) return 1;
    return 0;
  endfunction

  function bit idle();
    return acqs.size() == 0 && prb_q.size() == 0 && prb_out.size() == 0 && !rx_busy && rack_src.size() == 0 && !g_busy;
  endfunction

  longint unsigned trace_line = 64'hffff_ffff_ffff_ffff;

  function void trace(longint unsigned line, string msg);
    if (line == trace_line || trace_line == 0) $display("L2 trace %0d line %h: %s dir %0d", cycle, line << 6, msg, get_dir(line));
  endfunction

  // The link self-check presents faulty sequences on purpose and reads the errors back.
  bit keep_errors = 0;
  string errors[$];

  function void protocol(string msg);
    if (keep_errors) begin
      errors.push_back(msg);
      return;
    end
    $fatal(1, "L2 link protocol: %s (cycle %0d)", msg, cycle);
  endfunction

  function tb_probe push_probe(longint unsigned line, int op, int exp_op = -1, int exp_param = -1, int purpose = 0, bit forced = 0);
    tb_probe p;
    p = new();
    p.line = line; p.op = op; p.exp_op = exp_op; p.exp_param = exp_param; p.purpose = purpose; p.forced = forced;
    prb_q.push_back(p);
    return p;
  endfunction

  // A probe may cross a waiting acquire, never the window between grant and GrantAck.
  function bit probe_allowed(tb_probe p);
    if (!timing_allows_probe(p)) return 0;
    if (line_granting(p.line)) return 0;
    if (g_busy && g_kind != 1 && g_acq.line == p.line) return 0;
    if (probe_out_line(p.line) != null) return 0;
    if (p.forced) return 1;
    if (rx_busy && rx_line == p.line) return 0;
    if (rel_pending.exists(p.line) && p.purpose != 3) return 0;
    return 1;
  endfunction

  function void vc_apply(longint unsigned wa);
    bit [511:0] d;
    longint unsigned v, line;
    line = wa >> 6;
    v = (m.mono_max.exists(wa) ? m.mono_max[wa] : 0) + 1;
    d = rd_line(line);
    d[(wa & 63)*8 +: 64] = v;
    image[line] = d;
    m.vc_write(wa, v);
  endfunction

  function bit line_quiet(longint unsigned line);
    if (line_granting(line)) return 0;
    if (g_busy && g_kind != 1 && g_acq.line == line) return 0;
    if (probe_out_line(line) != null || probe_queued(line)) return 0;
    if (rx_busy && rx_line == line) return 0;
    if (rel_pending.exists(line)) return 0;
    return 1;
  endfunction

  // A sender keeps valid and the same message until the transfer.
  bit h_acq_v; int h_acq_op; longint unsigned h_acq_addr; int h_acq_src;
  bit h_rel_v; int h_rel_op, h_rel_param, h_rel_src; longint unsigned h_rel_addr; bit h_rel_beat; bit [255:0] h_rel_data;

  function void check_held();
    if (h_acq_v && !(s_acq_valid && s_acq_op == h_acq_op && s_acq_addr == h_acq_addr && s_acq_source == h_acq_src))
      protocol("acquire withdrawn or changed before it was taken");
    if (h_rel_v && !(s_rel_valid && s_rel_op == h_rel_op && s_rel_param == h_rel_param && s_rel_addr == h_rel_addr &&
                     s_rel_source == h_rel_src && s_rel_beat == h_rel_beat && s_rel_data == h_rel_data))
      protocol("release message withdrawn or changed before it was taken");
    h_acq_v = s_acq_valid && !d_acq_ready;
    h_acq_op = s_acq_op; h_acq_addr = s_acq_addr; h_acq_src = s_acq_source;
    h_rel_v = s_rel_valid && !s_rel_ready;
    h_rel_op = s_rel_op; h_rel_param = s_rel_param; h_rel_addr = s_rel_addr; h_rel_src = s_rel_source;
    h_rel_beat = s_rel_beat; h_rel_data = s_rel_data;
  endfunction

  // WRITE-BACK CHECKS
  // The reference model reports each store, SC and AMO as a window in which it wrote. A write
  // after the line's last move leaves the L1 owing a write-back, and a ReleaseData of a line
  // granted in E with no write after that grant was owed before it. Writes are known only at
  // the thread's next FENCE or atomic answer, so the second verdict waits for the final drain.
  function void line_moved(longint unsigned line, bit granted_e);
    data_moved[line] = cycle;
    if (wb_owed.exists(line)) wb_owed.delete(line);
    if (e_written.exists(line)) e_written.delete(line);
    if (granted_e) e_grant[line] = cycle;
    else if (e_grant.exists(line)) e_grant.delete(line);
  endfunction

  function void take_writes();
    while (m.written.size() > 0) begin
      line_write_t w;
      w = m.written.pop_front();
      if (w.sure && get_dir(w.line) == 2 && data_moved.exists(w.line) && data_moved[w.line] < w.since)
        wb_owed[w.line] = w.now;
      if (e_grant.exists(w.line) && w.now >= e_grant[w.line]) e_written[w.line] = 1;
      for (int i = clean_releases.size() - 1; i >= 0; i--)
        if (clean_releases[i].line == w.line && w.since <= clean_releases[i].cycle && w.now >= clean_releases[i].grant)
          clean_releases.delete(i);
    end
  endfunction

  function void check_clean_releases();
    foreach (clean_releases[i])
      protocol($sformatf("ReleaseData for line %h first presented in cycle %0d, granted in E in cycle %0d and not written since, so it was owed when the line was acquired",
                         clean_releases[i].line << 6, clean_releases[i].cycle, clean_releases[i].grant));
    clean_releases.delete();
  endfunction

  // OBSERVE ONE CYCLE
  function void observe();
    check_held();
    take_writes();
    // acquire
    if (s_acq_valid && !d_acq_ready) trace(s_acq_addr >> 6, $sformatf("acquire op %0d source %0d presented, not taken", s_acq_op, s_acq_source));
    if (s_acq_valid && d_acq_ready) accept_acquire();

    // release channel
    // The L1 owed this release when it acquired the line, although it had not yet sent it.
    if (s_rel_valid && s_rel_op == LW_REL_DATA && !rel_pending.exists(s_rel_addr >> 6) && acq_open(s_rel_addr >> 6))
      protocol($sformatf("ReleaseData for line %h presented while an acquire of the line is outstanding", s_rel_addr));
    if (s_rel_valid && s_rel_ready) take_release();
    if (s_rel_valid && s_rel_op == LW_REL_DATA) begin
      m.line_lost(s_rel_addr >> 6, cycle, cycle, $sformatf("ReleaseData presented in cycle %0d", cycle), SC_EVICTION);
      if (dirty_known.exists(s_rel_addr >> 6)) dirty_known.delete(s_rel_addr >> 6);
      if (held_in_m.exists(s_rel_addr >> 6)) held_in_m.delete(s_rel_addr >> 6);
      if (!rel_pending.exists(s_rel_addr >> 6)) trace(s_rel_addr >> 6, $sformatf("ReleaseData presented, source %0d", s_rel_source));
      if (!rel_noted.exists(s_rel_addr >> 6)) begin
        rel_noted[s_rel_addr >> 6] = 1;
        if (e_grant.exists(s_rel_addr >> 6) && !e_written.exists(s_rel_addr >> 6))
          clean_releases.push_back('{line: s_rel_addr >> 6, grant: e_grant[s_rel_addr >> 6], cycle: cycle});
        line_moved(s_rel_addr >> 6, 0);
        m.line_taken(s_rel_addr >> 6, -1, cycle, cycle, 1, $sformatf("line evicted, ReleaseData presented in cycle %0d", cycle));
      end
      rel_pending[s_rel_addr >> 6] = 1;
      release_seen_valid[s_rel_addr >> 6] = cycle;
      if (rel_block == 2 && hold_since < 0) begin
        hold_since = cycle;
        if (probe_on_hold) hold_probe = push_probe(s_rel_addr >> 6, hold_probe_op, -1, 0, 3);
      end
    end
    if (rel_block == 2 && hold_since >= 0 && cycle - hold_since >= hold_max) begin
      rel_block = 0;
      hold_since = -1;
    end

    // grant channel
    if (d_gnt_valid && s_gnt_ready) grant_beat_taken();

    // probe channel
    if (d_prb_valid && s_prb_ready) begin
      tb_probe p;
      p = prb_q.pop_front();
      p.sent_cycle = cycle;
      p.ev = m.line_event(p.line, -1, EV_PROBE, cycle, -1);
      p.rel_sent = rel_pending.exists(p.line);
      p.dir_at_send = get_dir(p.line);
      p.acq_at_send = acq_waiting(p.line) != null;
      for (int t = 0; t < 2; t++)
        if (m.resv_v[t] && m.resv_line[t] == p.line && cycle - m.resv_at[t] < 64) p.hold_thr = t;
      trace(p.line, $sformatf("probe op %0d sent", p.op));
      prb_out.push_back(p);
    end
  endfunction

  function void accept_acquire();
    tb_acq a;
    longint unsigned line;
    int d;
    line = s_acq_addr >> 6;
    if ((s_acq_addr >> PA_BITS) != 0) protocol("acquire address out of range");
    if (s_acq_op > 2) protocol($sformatf("acquire op %0d", s_acq_op));
    if (acq_by_src(s_acq_source) != null)
      protocol($sformatf("acquire op %0d for line %h reuses source %0d, still held by line %h (state %0d, accepted cycle %0d)",
                         s_acq_op, line << 6, s_acq_source, acq_by_src(s_acq_source).line << 6,
                         acq_by_src(s_acq_source).state, acq_by_src(s_acq_source).accept_cycle));
    foreach (acqs[i])
      if (acqs[i].line == line && acqs[i].state != 2) protocol($sformatf("second acquire for line %h", line << 6));
    // A started ReleaseData is completed and acknowledged even when a probe crosses it.
    if (rel_pending.exists(line))
      protocol($sformatf("acquire for line %h while its release is pending", line << 6));
    // An M line leaves only by ReleaseData or a probe answer, and the answer may still be on its way.
    if (s_acq_op != LW_ACQ_UPGRADE && held_in_m.exists(line) && probe_out_line(line) == null)
      protocol($sformatf("acquire for line %h granted in M with no ReleaseData", line << 6));
    if (s_acq_op != LW_ACQ_UPGRADE && wb_owed.exists(line) && probe_out_line(line) == null)
      protocol($sformatf("acquire for line %h written by cycle %0d with no ReleaseData or probe answer since",
                         line << 6, wb_owed[line]));
    d = get_dir(line);
    // A line acquired from I that the directory still gives to this L1 was dropped silently.
    if (s_acq_op != LW_ACQ_UPGRADE && d != 0)
      m.line_taken(line, -1, cycle, cycle, 1, $sformatf("clean line dropped, acquired again in cycle %0d", cycle));
    if (s_acq_op == LW_ACQ_UPGRADE && d == 2 && probe_out_line(line) == null)
      protocol($sformatf("Upgrade for line %h held in E or M", line << 6));
    a = new();
    a.source = s_acq_source;
    a.op = s_acq_op;
    a.addr = s_acq_addr;
    a.line = line;
    a.accept_cycle = cycle;
    // The victim may be chosen before the acquire is presented, so the window opens early.
    if (s_acq_op != LW_ACQ_UPGRADE) a.ev = m.line_event(line, -1, EV_REFILL, cycle - REPORT_WAIT, -1);
    a.due = cycle + latency + (jitter > 0 ? rnd(jitter + 1) : 0);
    a.state = 0;
    acqs.push_back(a);
    if (log_acqs) acq_log.push_back(a);
    trace(line, $sformatf("acquire op %0d source %0d", s_acq_op, s_acq_source));
    acq_ops.push_back(s_acq_op);
    acq_lines.push_back(line);
    acq_count[line] = (acq_count.exists(line) ? acq_count[line] : 0) + 1;
    last_acq_op[line] = s_acq_op;
    last_acq_addr[line] = s_acq_addr;
  endfunction

  function void take_release();
    longint unsigned line;
    line = s_rel_addr >> 6;
    trace(line, $sformatf("release op %0d param %0d beat %0d source %0d", s_rel_op, s_rel_param, s_rel_beat, s_rel_source));
    if ((s_rel_addr & 63) != 0) protocol("release address not line aligned");
    if (rx_busy) begin
      if (s_rel_op != rx_op || line != rx_line || s_rel_beat != 1)
        protocol($sformatf("second beat expected for op %0d line %h, got op %0d line %h beat %0d", rx_op, rx_line << 6, s_rel_op, s_rel_addr, s_rel_beat));
      rx_busy = 0;
      if (rx_op == LW_REL_DATA) release_done(line, {s_rel_data, rx_beat0});
      else probe_answer(line, LW_REL_PACKD, rx_param, {s_rel_data, rx_beat0});
      return;
    end
    case (s_rel_op)
      LW_REL_DATA, LW_REL_PACKD: begin
        if (s_rel_beat != 0) protocol("two-beat message starts with beat 1");
        rx_busy = 1; rx_op = s_rel_op; rx_line = line; rx_src = s_rel_source; rx_param = s_rel_param;
        rx_beat0 = s_rel_data;
        if (s_rel_op == LW_REL_DATA) begin
          if (s_rel_param != 0) protocol("ReleaseData with nonzero param");
          if (get_dir(line) != 2) protocol($sformatf("ReleaseData for line %h not held in E or M (dir %0d)", line << 6, get_dir(line)));
          if (rel_src_busy.exists(s_rel_source)) protocol($sformatf("ReleaseData source %0d reused before ReleaseAck", s_rel_source));
          rel_src_busy[s_rel_source] = 1;
          rel_src_line[s_rel_source] = line;
          rel_pending[line] = 1;
          rel_started[line] = 1;
        end
      end
      LW_REL_PACK: probe_answer(line, LW_REL_PACK, s_rel_param, '0);
      LW_REL_GACK: begin
        tb_acq a;
        a = ack_owed(line);
        if (a == null) protocol($sformatf("GrantAck for line %h with no grant finished", line << 6));
        if (a.source != s_rel_source) protocol($sformatf("GrantAck for line %h carries source %0d, the grant used %0d", line << 6, s_rel_source, a.source));
        if (a != null && a.ev != null) a.ev.to = cycle;
        if (a != null) a.ack_cycle = cycle;
        foreach (acqs[i]) if (acqs[i] == a) begin acqs.delete(i); break; end
      end
      default: ;
    endcase
  endfunction

  function void release_done(longint unsigned line, bit [511:0] d);
    if (rel_noted.exists(line)) rel_noted.delete(line);
    image[line] = d;
    dir[line] = 0;
    rel_data_count[line] = (rel_data_count.exists(line) ? rel_data_count[line] : 0) + 1;
    rack_src.push_back(rx_src);
    rack_due.push_back(cycle + rack_lat);
  endfunction

  function void probe_answer(longint unsigned line, int op, int param, bit [511:0] d);
    tb_probe p;
    int dd;
    p = probe_out_line(line);
    if (p == null) protocol($sformatf("probe answer for line %h with no probe outstanding", line << 6));
    dd = get_dir(line);
    if (p.op == LW_PRB_TON && param != 0) protocol($sformatf("toN answered with param %0d", param));
    if (param > 1) protocol($sformatf("probe answer param %0d", param));
    if (op == LW_REL_PACKD && dd != 2) protocol($sformatf("ProbeAckData for line %h not held in E or M", line << 6));
    if (dd == 0 && param != 0 && !p.forced) protocol($sformatf("probe answer keeps S for line %h the L1 does not hold", line << 6));
    if (p.rel_sent && op != LW_REL_PACK)
      $fatal(1, "probe of line %h crossed a started ReleaseData and was answered op %0d, not ProbeAck (cycle %0d)", line << 6, op, cycle);
    if (p.rel_sent && rel_pending.exists(line) && !rel_started.exists(line))
      $fatal(1, "probe of line %h answered before its started ReleaseData was completed (cycle %0d)", line << 6, cycle);
    if (p.exp_op >= 0 && p.exp_op != op) $fatal(1, "probe of line %h answered op %0d, expected %0d (cycle %0d)", line << 6, op, p.exp_op, cycle);
    if (p.exp_param >= 0 && p.exp_param != param) $fatal(1, "probe of line %h answered param %0d, expected %0d (cycle %0d)", line << 6, param, p.exp_param, cycle);
    if (op == LW_REL_PACKD) begin
      image[line] = d;
      prb_data_count[line] = (prb_data_count.exists(line) ? prb_data_count[line] : 0) + 1;
      // dropped release: the queued ReleaseData must never follow
      if (rel_pending.exists(line) && !(rx_busy && rx_line == line)) rel_pending.delete(line);
    end
    if (dd != 0) dir[line] = (param == 1) ? 1 : 0;
    if (held_in_m.exists(line)) held_in_m.delete(line);
    line_moved(line, 0);
    p.answer_op = op; p.answer_param = param; p.answer_cycle = cycle;
    if (p.ev != null) p.ev.to = cycle;
    m.line_lost(line, p.sent_cycle, cycle, $sformatf("probe sent in cycle %0d and answered in cycle %0d", p.sent_cycle, cycle), SC_PROBE);
    if (dirty_known.exists(line)) dirty_known.delete(line);
    if (cov_on) cov_probes.push_back(p);
    if (param == 0)
      m.line_taken(line, -1, p.sent_cycle, cycle, 0, $sformatf("probe op %0d sent in cycle %0d and answered with I in cycle %0d", p.op, p.sent_cycle, cycle));
    foreach (prb_out[i]) if (prb_out[i] == p) begin prb_out.delete(i); break; end
    prb_done.push_back(p);
    if (prb_done.size() > 256) void'(prb_done.pop_front());
    if (p.purpose == 1) vc_apply(p.word);
  endfunction

  function void grant_beat_taken();
    if (g_kind == 1) begin
      // ReleaseAck
      rack_cycle = cycle;
      if (rel_src_busy.exists(g_src)) rel_src_busy.delete(g_src);
      if (rel_src_line.exists(g_src)) begin
        if (rel_pending.exists(rel_src_line[g_src])) rel_pending.delete(rel_src_line[g_src]);
        if (rel_started.exists(rel_src_line[g_src])) rel_started.delete(rel_src_line[g_src]);
        rel_src_line.delete(g_src);
      end
      g_busy = 0;
      return;
    end
    if (g_kind == 2) begin
      g_acq.state = 2;
      dir[g_acq.line] = 2;
      dirty_known[g_acq.line] = 1;
      held_in_m[g_acq.line] = 1;
      line_moved(g_acq.line, 0);
      g_busy = 0;
      return;
    end
    if (g_acq.state == 0) begin
      g_acq.state = 1;
      g_acq.first_beat_cycle = cycle;
      first_beat_cycle[g_acq.line] = cycle;
    end
    trace(g_acq.line, $sformatf("grant beat param %0d", g_acq.param));
    gnt_beat_cycle.push_back(cycle);
    gnt_beat_line.push_back(g_acq.line);
    beat_cycle[g_acq.line] = cycle;
    m.beat_last[g_acq.line] = cycle;
    g_beats_left--;
    if (g_beats_left == 0) begin
      g_acq.state = 2;
      g_acq.last_beat_cycle = cycle;
      dir[g_acq.line] = (g_acq.param == 1) ? 1 : 2;
      granted_ever[g_acq.line] = 1;
      line_moved(g_acq.line, g_acq.param == 2);
      if (g_acq.param == 3) begin
        dirty_known[g_acq.line] = 1;
        held_in_m[g_acq.line] = 1;
      end else begin
        if (dirty_known.exists(g_acq.line)) dirty_known.delete(g_acq.line);
        if (held_in_m.exists(g_acq.line)) held_in_m.delete(g_acq.line);
      end
      g_busy = 0;
    end else begin
      g_beat = !g_beat;
      g_gap = beat_gap;
    end
  endfunction

  // DRIVE NEXT CYCLE
  function void drive();
    d_acq_ready = rnd(100) >= bp_acq;
    d_rel_ready = (rel_block != 1) && (rnd(100) >= bp_rel);
    // a message already started is never withdrawn
    if (!(d_prb_valid && !s_prb_ready)) drive_probe();
    if (!(d_gnt_valid && !s_gnt_ready) || !d_gnt_valid) drive_grant();
    other_cores();
  endfunction

  function void drive_probe();
    d_prb_valid = 0;
    if (prb_q.size() == 0) return;
    if (rnd(100) < gap_prb) return;
    if (!probe_allowed(prb_q[0])) begin
      // let a blocked head wait behind others
      for (int i = 1; i < prb_q.size(); i++)
        if (probe_allowed(prb_q[i])) begin
          tb_probe p;
          p = prb_q[i];
          prb_q.delete(i);
          prb_q.push_front(p);
          break;
        end
      if (!probe_allowed(prb_q[0])) return;
    end
    if (prb_q[0].purpose == 1 && get_dir(prb_q[0].line) == 0 && !prb_q[0].forced) begin
      tb_probe p;
      p = prb_q.pop_front();
      vc_apply(p.word);
      return;
    end
    d_prb_valid = 1;
    d_prb_op = prb_q[0].op;
    d_prb_addr = prb_q[0].line << 6;
  endfunction

  function void drive_grant();
    if (d_gnt_valid && !s_gnt_ready) return;
    d_gnt_valid = 0;
    if (g_busy) begin
      if (g_gap > 0) begin
        g_gap--;
        return;
      end
      present_grant();
      return;
    end
    if (stray_rack_src >= 0) begin
      g_busy = 1; g_kind = 1; g_src = stray_rack_src;
      stray_rack_src = -1;
      present_grant();
      return;
    end
    if (rnd(100) < gap_gnt) return;
    // ReleaseAck first
    foreach (rack_src[i]) begin
      if (rack_due[i] <= cycle) begin
        g_busy = 1; g_kind = 1; g_src = rack_src[i];
        rack_src.delete(i);
        rack_due.delete(i);
        present_grant();
        return;
      end
    end
    foreach (acqs[i]) begin
      tb_acq a;
      a = acqs[i];
      if (a.state != 0 || a.due > cycle) continue;
      if (hold_line.exists(a.line)) continue;
      if (!timing_allows_grant(a)) continue;
      if (line_granting(a.line)) continue;
      if (probe_out_line(a.line) != null) continue;
      if (d_prb_valid && (d_prb_addr >> 6) == a.line) continue;
      start_grant(a);
      present_grant();
      return;
    end
  endfunction

  function void start_grant(tb_acq a);
    int d;
    g_busy = 1;
    g_acq = a;
    g_src = a.source;
    d = get_dir(a.line);
    if (a.op == LW_ACQ_UPGRADE && d == 1) begin
      g_kind = 2;
      a.dataless = 1;
      a.param = 3;
      a.state = 1;
      return;
    end
    g_kind = 0;
    if (a.op == LW_ACQ_GETS) begin
      if (force_param.exists(a.line)) a.param = force_param[a.line];
      else if (gets_param == 0) a.param = 1 + rnd(3);
      else a.param = gets_param;
    end else a.param = 3;
    g_line = rd_line(a.line);
    g_beat = a.addr[5];
    g_beats_left = 2;
  endfunction

  function void present_grant();
    d_gnt_valid = 1;
    d_gnt_source = g_src;
    d_gnt_beat = 0;
    d_gnt_param = 0;
    d_gnt_data = '0;
    case (g_kind)
      1: d_gnt_op = LW_GNT_RACK;
      2: begin d_gnt_op = LW_GNT_GRANT; d_gnt_param = 3; end
      default: begin
        d_gnt_op = LW_GNT_DATA;
        d_gnt_param = g_acq.param;
        d_gnt_beat = g_beat;
        d_gnt_data = g_beat ? g_line[511:256] : g_line[255:0];
      end
    endcase
  endfunction

  function void other_cores();
    if (vc_words.size() > 0 && vc_write_pm > 0 && rnd(1000) < vc_write_pm) begin
      longint unsigned wa, line;
      wa = vc_words[rnd(vc_words.size())];
      line = wa >> 6;
      if (line_quiet(line)) begin
        if (get_dir(line) == 0) vc_apply(wa);
        else begin
          tb_probe p;
          p = new();
          p.line = line; p.op = LW_PRB_TON; p.purpose = 1; p.word = wa;
          prb_q.push_back(p);
        end
      end
    end
    if (vc_probe_pm > 0 && rnd(1000) < vc_probe_pm && dir.num() > 0) begin
      longint unsigned pick;
      int k, n;
      n = rnd(dir.num());
      k = 0;
      foreach (dir[l]) begin
        if (k == n) pick = l;
        k++;
      end
      if (get_dir(pick) != 0 && line_quiet(pick))
        void'(push_probe(pick, rnd(2) ? LW_PRB_TON : LW_PRB_TOS));
    end
  endfunction

  function void probe_everything();
    foreach (granted_ever[l]) void'(push_probe(l, LW_PRB_TON, -1, 0, 2));
  endfunction

  // DIRECTED TIMING HOOKS
  // Used by the store path and corner-case tests only. A cycle named here is the cycle in
  // which the message is first presented on the pins (the drive one edge earlier).
  int grant_not_before[longint unsigned];

  function bit timing_allows_probe(tb_probe p);
    return p.not_before <= cycle + 1;
  endfunction

  function bit timing_allows_grant(tb_acq a);
    return !grant_not_before.exists(a.line) || grant_not_before[a.line] <= cycle + 1;
  endfunction

  function tb_probe probe_at(longint unsigned line, int op, int at);
    tb_probe p;
    p = push_probe(line, op, -1, -1, 3);
    p.not_before = at;
    return p;
  endfunction
endclass

// PAGE WALKER
class tb_ptw;
  tb_model m;
  int cycle;
  bit s_req_valid; int s_req_thread; int s_req_asid; longint unsigned s_req_vpn;
  bit d_req_ready;
  bit d_rsp_valid; int d_rsp_thread; longint unsigned d_rsp_ppn; int d_rsp_level; bit [7:0] d_rsp_perm; int d_rsp_fault;
  int busy[2];
  int due[2];
  pte_t ans[2];
  int lat_min = 4;
  int lat_max = 20;
  int requests[2];
  int hold = 0;

  function new(tb_model mm);
    m = mm;
    reset_state();
  endfunction

  function void reset_state();
    busy[0] = 0; busy[1] = 0;
    d_req_ready = 0; d_rsp_valid = 0;
    d_rsp_thread = 0; d_rsp_ppn = 0; d_rsp_level = 0; d_rsp_perm = 0; d_rsp_fault = 0;
  endfunction

  function void observe();
    if (s_req_valid && d_req_ready) begin
      int t;
      t = s_req_thread;
      if (busy[t]) $fatal(1, "second walk request for thread %0d while one is in flight (cycle %0d)", t, cycle);
      if (s_req_asid != m.asid[t]) $fatal(1, "walk request ASID %h, thread %0d context has %h", s_req_asid, t, m.asid[t]);
      void'(m.walk(t, s_req_vpn, ans[t]));
      busy[t] = 1;
      due[t] = cycle + lat_min + rnd(lat_max - lat_min + 1);
      requests[t]++;
    end
    if (d_rsp_valid) busy[d_rsp_thread] = 0;
  endfunction

  function void drive();
    d_req_ready = rnd(4) != 0;
    d_rsp_valid = 0;
    if (hold) return;
    for (int t = 0; t < 2; t++) begin
      if (busy[t] && due[t] <= cycle) begin
        d_rsp_valid = 1;
        d_rsp_thread = t;
        d_rsp_ppn = ans[t].ppn;
        d_rsp_level = ans[t].level;
        d_rsp_perm = ans[t].perm;
        d_rsp_fault = ans[t].fault;
        return;
      end
    end
  endfunction
endclass

// CONFIGURATION BUS
class tb_csr_req;
  bit write;
  int addr;
  longint unsigned wdata;
  longint unsigned rdata;
  bit done;
  int taken_cycle;
endclass

class tb_csr;
  int cycle;
  bit s_ready; bit s_rvalid; longint unsigned s_rdata;
  bit d_valid; bit d_write; int d_addr; longint unsigned d_wdata;
  tb_csr_req q[$];
  tb_csr_req rd_wait;

  function void reset_state();
    q.delete();
    rd_wait = null;
    d_valid = 0; d_write = 0; d_addr = 0; d_wdata = 0;
  endfunction

  function void observe();
    if (rd_wait != null) begin
      if (!s_rvalid) $fatal(1, "csr_rvalid missing the cycle after a read of %h (cycle %0d)", rd_wait.addr, cycle);
      rd_wait.rdata = s_rdata;
      rd_wait.done = 1;
      rd_wait = null;
    end else if (s_rvalid) $fatal(1, "csr_rvalid without a read (cycle %0d)", cycle);
    if (d_valid && s_ready) begin
      tb_csr_req r;
      r = q.pop_front();
      r.taken_cycle = cycle;
      if (r.write) r.done = 1;
      else rd_wait = r;
    end
  endfunction

  function void drive();
    d_valid = 0;
    if (q.size() == 0) return;
    d_valid = 1;
    d_write = q[0].write;
    d_addr = q[0].addr;
    d_wdata = q[0].wdata;
  endfunction
endclass

`include "tb_core.svh"

endpackage
