// PENDING RESPONSE
class tb_pend;
  tb_op op;
  int inc;
  int due;
  int issue_cycle;
  int pipe;
  int squashed_at = -1;
  bit none;            // issue to an empty entry, no response allowed
  int exp_exc = -1;    // cause that must come
  bit fault_tlb_ok;
  bit tlb_ok;
  bit order_must;
  bit order_may;
  int fwd_must;        // 1 data from the store, 2 replay fwd_partial
  tb_op fwd_store;
  bit fwd_ok;
  int csb_bytes;       // bytes committed by the thread and not known to be written
  int report_cycle = -1;  // an order report named the load while this issue was in the pipe
  string report_what;
endclass

class tb_report_wait;
  bit thr;
  longint unsigned line;
  int read_at;
  int last_open;
  int deadline;
  string what;
endclass

class tb_squashed;
  bit thr;
  bit is_ld;
  int lq, sq, rob, cycle;
endclass

class tb_st_rec;
  bit thr;
  int rob;
  longint unsigned pa;
  int n;
  int cycle;
endclass

// An issued atomic, from its issue to its answer, for the busy replay check.
class tb_atomic_window;
  longint unsigned line;
  int issue;
  int done = -1;
  tb_op op;
endclass

class tb_sfence;
  bit thr;
  bit asid_valid;
  int asid;
  bit va_valid;
  longint unsigned va;
  bit done;
  int done_cycle;
endclass

// CORE BUS-FUNCTIONAL MODEL
class tb_core;
  tb_model m;
  int cycle;

  tb_op prog[2][$];
  tb_op robq[2][$];
  tb_pend lpend[2][$];
  tb_pend spend[$];
  tb_squashed hist[$];
  tb_st_rec st_log[$];
  tb_op disp_list[2][$];
  int next_rob[2], next_lq[2], next_sq[2];
  int lq_occ[2], sq_occ[2];
  int lq_freed[2][$];
  int last_fence_commit[2];
  int last_atomic_done[2];
  tb_atomic_window windows[$];

  // knobs
  longint unsigned trace_pa = 64'hffff_ffff_ffff_ffff;
  bit auto_dispatch[2], auto_issue[2], auto_commit[2];
  int disp_pct[2], issue_pct[2], commit_pct[2];
  int pipe_mask[2];
  bit oldest_first;
  int backoff_min;
  int backoff_max;
  int flush_pm;
  int max_inflight;
  int max_inflight_t[2];
  bit drop_flushed[2];
  bit burst;
  bit strict_ordv;
  bit report_rules;  // +report_rules: judge every order report
  bit strict_lq_ready;
  bit early_atomic_commit;  // present an atomic's commit before its late answer
  bit hold_flush;
  int offset_mode;     // 0 random split, 1 zero offset

  // commit pairing, off in the original tests so their random streams are unchanged
  bit commit_pair;           // a store commits with the loads next to it in program order
  int commit_flagged_pct;    // percent of chances to present a reported head load
  bit cmt_order_soft;        // record a slot order breach instead of failing at once
  int cmt_order_errors;
  int cmt_order_cycle;
  tb_op cmt_order_op;
  bit force_cmt_v;
  tb_op force_cmt_ld, force_cmt_st;
  int force_cmt_cycle;
  bit force_cmt_ld_ok, force_cmt_st_ok;
  int paired_commits, flagged_commits, flagged_pairs, store_first_pairs;
  int flush_delay;           // extra cycles between a report and its flush

  // flush requests
  bit freq_v[2]; int freq_rob[2]; int freq_at[2]; bit freq_trap[2];
  bit flushing[2];
  bit cur_flush_trap;

  // raw drives for misuse tests
  bit raw_issue_v; int raw_issue_thr; int raw_issue_lq; int raw_issue_pipe;
  bit raw_commit_v; int raw_commit_thr; int raw_commit_lq;
  bit raw_commit_now;

  tb_sfence sf_q[$];

  // statistics
  longint unsigned rpl[2][6];
  longint unsigned misses[2];
  longint unsigned stalls[2];
  longint unsigned atomics[2];
  longint unsigned sc_fails[2];
  int sc_must_fail[2];   // SCs the reservation rules required to fail
  longint unsigned rsp_data[2];
  longint unsigned rsp_total[2];
  int ordv_count[2];
  int last_ordv_rob[2];
  int hazard_marks[2];       // loads the ordering rule required to be reported
  int hazard_reports[2];     // reports that named such a load
  int pipe_reports[2];       // reports of a load in the pipe whose issue was answered data
  int unjudged_reports[2];   // reports of a load in the pipe whose issue was flushed first
  tb_report_wait report_waits[$];  // reports waiting for a line event
  tb_op rep_op[$];           // recent reports not yet explained
  longint unsigned rep_line[$];
  int rep_value[$];
  int rep_cycle[$];
  int first_accept_cycle;
  int flush_count[2];
  int late_count[2];
  int commits[2];
  int data_log_cycle[$];
  int data_log_thr[$];
  int data_log_pipe[$];
  int store_log_cycle[$];
  bit keep_data_log;
  tb_op committed_log[$];
  bit keep_log;
  int last_progress;

  // coverage events, taken by the testbench each cycle
  bit cov_on;
  tb_cov_ev cov_q[$];

  // sampled pins
  bit [1:0] s_disp_ld_ready; bit [9:0] s_disp_ld_lq_idx; bit s_disp_st_ready; bit [4:0] s_disp_st_sq_idx;
  bit [1:0] s_iss_ld_ready;
  bit [1:0] s_ld_rsp_valid; bit [1:0] s_ld_rsp_thread; bit [15:0] s_ld_rsp_rob; bit [9:0] s_ld_rsp_lq_idx;
  bit [3:0] s_ld_rsp_kind; bit [5:0] s_ld_rsp_cause; bit [127:0] s_ld_rsp_data;
  bit s_st_iss_ready; bit s_st_rsp_valid; bit s_st_rsp_thread; bit [7:0] s_st_rsp_rob; bit [4:0] s_st_rsp_sq_idx;
  bit [1:0] s_st_rsp_kind; bit [2:0] s_st_rsp_cause;
  bit s_late_valid; bit s_late_kind; bit s_late_thread; bit [7:0] s_late_rob; bit [4:0] s_late_lq_idx;
  bit [4:0] s_late_sq_idx; bit [63:0] s_late_data;
  bit s_ordv_valid; bit s_ordv_thread; bit [7:0] s_ordv_rob;
  bit [1:0] s_cmt_ld_ready; bit s_cmt_st_ready;
  bit s_sfence_ready;

  // driven pins
  bit [1:0] d_disp_ld_valid; bit [1:0] d_disp_ld_thread; bit [15:0] d_disp_ld_rob; bit [3:0] d_disp_ld_size;
  bit [1:0] d_disp_ld_signed;
  bit d_disp_st_valid; bit d_disp_st_thread; bit [7:0] d_disp_st_rob; bit [2:0] d_disp_st_op;
  bit [3:0] d_disp_st_amo_func; bit [1:0] d_disp_st_size; bit [1:0] d_disp_st_pos;
  bit [1:0] d_iss_ld_valid; bit [1:0] d_iss_ld_thread; bit [9:0] d_iss_ld_lq_idx; bit [127:0] d_iss_ld_base;
  bit [23:0] d_iss_ld_offset;
  bit d_st_iss_valid; bit d_st_iss_thread; bit [4:0] d_st_iss_sq_idx; bit [63:0] d_st_iss_base;
  bit [11:0] d_st_iss_offset; bit [63:0] d_st_iss_data;
  bit [1:0] d_cmt_ld_valid; bit [1:0] d_cmt_ld_thread; bit [9:0] d_cmt_ld_lq_idx;
  bit d_cmt_st_valid; bit d_cmt_st_thread; bit [4:0] d_cmt_st_sq_idx;
  bit d_flush_valid; bit d_flush_thread; bit [7:0] d_flush_rob;
  bit d_sfence_valid; bit d_sfence_thread; bit d_sfence_asid_valid; bit [15:0] d_sfence_asid;
  bit d_sfence_va_valid; bit [63:0] d_sfence_va;

  // slots of the cycle being driven
  tb_op disp_slot[3];
  tb_op iss_slot[2];
  tb_op st_slot;
  tb_op cmt_slot[3];

  function new(tb_model mm);
    m = mm;
    for (int t = 0; t < 2; t++) begin
      auto_dispatch[t] = 1; auto_issue[t] = 1; auto_commit[t] = 1;
      disp_pct[t] = 100; issue_pct[t] = 100; commit_pct[t] = 100;
      pipe_mask[t] = 3;
    end
    oldest_first = 0;
    backoff_min = 0;
    backoff_max = 3;
    flush_pm = 0;
    max_inflight = 56;
    report_rules = $test$plusargs("report_rules");
    max_inflight_t[0] = 56;
    max_inflight_t[1] = 56;
    drop_flushed[0] = 0;
    drop_flushed[1] = 0;
    burst = 0;
    strict_ordv = 0;
    strict_lq_ready = 1;
    early_atomic_commit = 0;
    hold_flush = 0;
    offset_mode = 0;
    keep_log = 0;
    keep_data_log = 0;
    commit_pair = 0;
    commit_flagged_pct = 0;
    cmt_order_soft = 0;
    cmt_order_errors = 0;
    force_cmt_v = 0;
    paired_commits = 0;
    flagged_commits = 0;
    flagged_pairs = 0;
    store_first_pairs = 0;
    flush_delay = 0;
    reset_state();
    clear_stats();
  endfunction

  function void clear_stats();
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < 6; c++) rpl[t][c] = 0;
      misses[t] = 0; stalls[t] = 0; rsp_data[t] = 0; rsp_total[t] = 0;
      atomics[t] = 0; sc_fails[t] = 0; sc_must_fail[t] = 0;
      hazard_marks[t] = 0; hazard_reports[t] = 0;
      pipe_reports[t] = 0; unjudged_reports[t] = 0;
    end
  endfunction

  function void reset_state();
    for (int t = 0; t < 2; t++) begin
      next_rob[t] = 0; next_lq[t] = 0; next_sq[t] = 0;
      lq_occ[t] = 0; sq_occ[t] = 0;
      lq_freed[t].delete();
      robq[t].delete();
      lpend[t].delete();
      disp_list[t].delete();
      freq_v[t] = 0; flushing[t] = 0;
      last_fence_commit[t] = -1000; last_atomic_done[t] = -1000;
    end
    m.resv_reset();
    windows.delete();
    spend.delete();
    hist.delete();
    st_log.delete();
    sf_q.delete();
    raw_issue_v = 0; raw_commit_v = 0;
    first_accept_cycle = -1;
    idle_pins();
  endfunction

  // Drop every in-flight operation after a reset, the core re-executes them.
  function void on_reset();
    tb_op re[$];
    for (int t = 0; t < 2; t++) begin
      re.delete();
      for (int i = 0; i < robq[t].size(); i++) begin
        tb_op op;
        op = robq[t][i];
        op.inc++;
        op.clear();
        re.push_back(op);
      end
      for (int i = re.size() - 1; i >= 0; i--) prog[t].push_front(re[i]);
    end
    reset_state();
    clear_stats();
  endfunction

  function void idle_pins();
    d_disp_ld_valid = 0; d_disp_ld_thread = 0; d_disp_ld_rob = 0; d_disp_ld_size = 0; d_disp_ld_signed = 0;
    d_disp_st_valid = 0; d_disp_st_thread = 0; d_disp_st_rob = 0; d_disp_st_op = 0; d_disp_st_amo_func = 0;
    d_disp_st_size = 0; d_disp_st_pos = 0;
    d_iss_ld_valid = 0; d_iss_ld_thread = 0; d_iss_ld_lq_idx = 0; d_iss_ld_base = 0; d_iss_ld_offset = 0;
    d_st_iss_valid = 0; d_st_iss_thread = 0; d_st_iss_sq_idx = 0; d_st_iss_base = 0; d_st_iss_offset = 0;
    d_st_iss_data = 0;
    d_cmt_ld_valid = 0; d_cmt_ld_thread = 0; d_cmt_ld_lq_idx = 0;
    d_cmt_st_valid = 0; d_cmt_st_thread = 0; d_cmt_st_sq_idx = 0;
    d_flush_valid = 0; d_flush_thread = 0; d_flush_rob = 0;
    d_sfence_valid = 0; d_sfence_thread = 0; d_sfence_asid_valid = 0; d_sfence_asid = 0;
    d_sfence_va_valid = 0; d_sfence_va = 0;
    for (int i = 0; i < 3; i++) begin disp_slot[i] = null; cmt_slot[i] = null; end
    iss_slot[0] = null; iss_slot[1] = null; st_slot = null;
    raw_commit_now = 0;
  endfunction

  function bit busy();
    return prog[0].size() != 0 || prog[1].size() != 0 || robq[0].size() != 0 || robq[1].size() != 0 ||
           lpend[0].size() != 0 || lpend[1].size() != 0 || spend.size() != 0;
  endfunction

  function bit thread_busy(int t);
    return prog[t].size() != 0 || robq[t].size() != 0;
  endfunction

  function void fail(string msg);
    $fatal(1, "core model: %s (cycle %0d)", msg, cycle);
  endfunction

  function string opname(tb_op op);
    return $sformatf("T%0d rob %0d %s va %h size %0d", op.thr, op.rob, op.kind.name(), op.va, op.nbytes());
  endfunction

  function bit sv39(int t);
    return m.satp_mode[t] == LW_SATP_SV39 && m.priv[t] != LW_PRIV_M;
  endfunction

  function void push(tb_op op);
    longint unsigned pa;
    int e;
    e = m.translate(op.thr, op.va, op.store_perm(), pa);
    op.pa = (e < 0) ? pa : op.va;
    if (op.writes_memory() && e < 0 && !op.misaligned()) m.note_writer(op.thr, op.pa, op.nbytes());
    prog[op.thr].push_back(op);
  endfunction

  // OBSERVE ONE CYCLE
  function void observe();
    check_hazards();
    settle_reports(0);
    for (int p = 0; p < 2; p++) check_load_rsp(p);
    check_store_rsp();
    check_late();
    check_ordv();
    take_dispatch();
    take_commit();
    take_issue();
    take_sfence();
    if (d_flush_valid) do_flush(d_flush_thread, d_flush_rob, cur_flush_trap);
  endfunction

  function void cov_push(cov_kind_e kind, tb_op op, int detail, int rsp = -1, int cause = -1, int issue = -1);
    tb_cov_ev ev;
    ev = new();
    ev.kind = kind;
    ev.op = op;
    ev.cycle = cycle;
    ev.issue = issue;
    ev.rsp = rsp;
    ev.cause = cause;
    ev.detail = detail;
    cov_q.push_back(ev);
  endfunction

  // Forwarding outcome as far as the model knows the thread's stores, or -1.
  function int fwd_outcome(tb_pend r, int kind, int cause);
    bit fwd_replay;
    fwd_replay = kind == LW_RSP_REPLAY && cause == LW_RPL_FWD;
    if (r.exp_exc >= 0 || r.order_must) return -1;
    if (r.fwd_store != null) begin
      if (r.fwd_must == 1 && kind == LW_RSP_DATA) return FWD_SQ_FULL;
      if (r.fwd_must == 2 && fwd_replay) return FWD_SQ_PARTIAL;
      return -1;
    end
    if (r.csb_bytes == r.op.nbytes() && kind == LW_RSP_DATA) return FWD_CSB_FULL;
    if (r.csb_bytes > 0 && fwd_replay) return FWD_CSB_PARTIAL;
    if (r.csb_bytes == 0 && kind == LW_RSP_DATA) return FWD_NONE;
    return -1;
  endfunction

  // LOAD RESPONSES
  function void check_load_rsp(int p);
    tb_pend r;
    tb_op op;
    int thr, rb, lq, kind, cause;
    longint unsigned data;
    r = null;
    if (lpend[p].size() > 0 && lpend[p][0].due == cycle) r = lpend[p].pop_front();
    if (r == null) begin
      if (s_ld_rsp_valid[p]) fail($sformatf("load response on pipe %0d with no issue four cycles earlier", p));
      return;
    end
    if (r.none) begin
      if (s_ld_rsp_valid[p]) fail($sformatf("load response on pipe %0d for an issue to an empty LQ entry", p));
      return;
    end
    op = r.op;
    if (r.squashed_at >= 0) begin
      if (s_ld_rsp_valid[p] && r.squashed_at < cycle)
        fail($sformatf("load response on pipe %0d for T%0d rob %0d flushed in cycle %0d", p, op.thr, s_ld_rsp_rob[p*8 +: 8], r.squashed_at));
      if (r.report_cycle >= 0) begin
        unjudged_reports[op.thr]++;
        $display("core model %0d: report of cycle %0d not judged, its issue of cycle %0d was flushed in cycle %0d: %s",
                 cycle, r.report_cycle, r.issue_cycle, r.squashed_at, r.report_what);
      end
      return;
    end
    op.in_pipe = 0;
    if (!s_ld_rsp_valid[p]) fail($sformatf("no load response on pipe %0d four cycles after issue of %s", p, opname(op)));
    thr = s_ld_rsp_thread[p];
    rb = s_ld_rsp_rob[p*8 +: 8];
    lq = s_ld_rsp_lq_idx[p*5 +: 5];
    kind = s_ld_rsp_kind[p*2 +: 2];
    cause = s_ld_rsp_cause[p*3 +: 3];
    data = s_ld_rsp_data[p*64 +: 64];
    if (thr != op.thr || rb != op.rob || lq != op.lq)
      fail($sformatf("load response pipe %0d names T%0d rob %0d lq %0d, issued %s lq %0d", p, thr, rb, lq, opname(op), op.lq));
    rsp_total[thr]++;
    op.rsp_kind = kind; op.rsp_cause = cause; op.rsp_cycle = cycle; op.rsp_count++;
    op.kinds_seen |= 1 << kind;
    if (op.first_kind < 0) begin
      op.first_kind = kind;
      op.first_cause = cause;
    end
    check_kind(r, kind, cause, 1);
    if (r.report_cycle >= 0) judge_pipe_report(r, kind, cause);
    if (op.addr_issue < 0 && kind != LW_RSP_EXC && !(kind == LW_RSP_REPLAY && cause == LW_RPL_TLB_MISS))
      op.addr_issue = r.issue_cycle;
    if (cov_on) cov_push(CE_LOAD, op, fwd_outcome(r, kind, cause), kind, cause, r.issue_cycle);
    case (kind)
      LW_RSP_DATA: begin
        rsp_data[thr]++;
        if (keep_data_log) begin
          data_log_cycle.push_back(cycle);
          data_log_thr.push_back(thr);
          data_log_pipe.push_back(p);
        end
        got_value(op, data, r.issue_cycle);
      end
      LW_RSP_MISS: begin
        misses[thr]++;
        op.wait_late = 1;
        op.value_issue = r.issue_cycle;
      end
      LW_RSP_REPLAY: begin
        rpl[thr][cause]++;
        op.replays++;
        op.hold_until = cycle + backoff_min + rnd(backoff_max - backoff_min + 1);
      end
      default: begin
        op.excepted = 1;
        op.exc_cause = cause;
      end
    endcase
  endfunction

  function void check_kind(tb_pend r, int kind, int cause, bit is_load);
    string who;
    who = opname(r.op);
    if (kind == 1 && !is_load) fail($sformatf("store response kind 1 for %s", who));
    if (r.exp_exc >= 0) begin
      if (kind == 3 && cause == r.exp_exc) return;
      if (r.fault_tlb_ok && kind == 2 && cause == LW_RPL_TLB_MISS) return;
      fail($sformatf("%s expected exception %0d, got kind %0d cause %0d", who, r.exp_exc, kind, cause));
    end
    if (kind == 3) fail($sformatf("%s took exception %0d, none expected", who, cause));
    if (kind == 2 && cause > LW_RPL_BUSY) fail($sformatf("%s replay cause %0d", who, cause));
    if (kind == 2 && cause == LW_RPL_TLB_MISS && !r.tlb_ok) fail($sformatf("%s replayed tlb_miss without translation", who));
    if (!is_load) begin
      if (kind == 2 && cause != LW_RPL_TLB_MISS) fail($sformatf("%s store replay cause %0d", who, cause));
      return;
    end
    if (kind == 2 && cause == LW_RPL_BUSY) begin
      if (!line_locked_during(r.op.pa >> 6, r.issue_cycle))
        fail($sformatf("%s replayed busy with no atomic on its line in flight since its issue in cycle %0d", who, r.issue_cycle));
      return;
    end
    if (kind == 2 && cause == LW_RPL_TLB_MISS) return;
    if (r.order_must) begin
      if (!(kind == 2 && cause == LW_RPL_ORDER))
        fail($sformatf("%s issued behind an uncommitted FENCE or unperformed atomic, expected replay order, got kind %0d cause %0d", who, kind, cause));
      return;
    end
    if (kind == 2 && cause == LW_RPL_ORDER && !r.order_may)
      fail($sformatf("%s replayed order with no older FENCE or atomic pending", who));
    // Order ranks above every forwarding outcome, so an allowed order replay ends the check.
    if (kind == 2 && cause == LW_RPL_ORDER) return;
    if (r.fwd_must != 0 && r.fwd_store != null && r.fwd_store.committed && r.fwd_store.commit_cycle <= r.due) return;
    if (r.fwd_must == 1 && kind != 0)
      fail($sformatf("%s fully covered by older store rob %0d, expected data, got kind %0d cause %0d", who, r.fwd_store.rob, kind, cause));
    if (r.fwd_must == 2 && !(kind == 2 && cause == LW_RPL_FWD))
      fail($sformatf("%s partly covered by older store rob %0d, expected replay fwd_partial, got kind %0d cause %0d", who, r.fwd_store.rob, kind, cause));
    if (kind == 2 && cause == LW_RPL_FWD && !r.fwd_ok && r.fwd_must != 2)
      fail($sformatf("%s replayed fwd_partial with no overlapping store of its thread", who));
  endfunction

  // A lock lies between an atomic's issue and its answer.
  function bit line_locked_during(longint unsigned line, int from);
    foreach (windows[i])
      if (windows[i].line == line && windows[i].issue <= cycle && (windows[i].done < 0 || windows[i].done >= from)) return 1;
    return 0;
  endfunction

  function void close_window(tb_op op);
    foreach (windows[i])
      if (windows[i].op == op && windows[i].done < 0) windows[i].done = cycle;
    while (windows.size() > 0 && windows[0].done >= 0 && windows[0].done < cycle - 64) void'(windows.pop_front());
  endfunction

  // An older store of the thread whose address was not known early enough excuses a stale value.
  function bit stale_excuse(tb_op ld, int tl);
    for (int i = 0; i < robq[ld.thr].size(); i++) begin
      tb_op s;
      s = robq[ld.thr][i];
      if (s == ld) break;
      if (s.kind != K_ST || s.excepted) continue;
      if (!overlap(s.pa, s.nbytes(), ld.pa, ld.nbytes())) continue;
      if (!s.addr_done || s.addr_cycle >= tl - 2) return 1;
    end
    return 0;
  endfunction

  function void got_value(tb_op op, longint unsigned data, int tl);
    longint unsigned expv;
    if (overlap(op.pa, op.nbytes(), trace_pa, 1))
      $display("core trace %0d: %s value %h, issued cycle %0d", cycle, opname(op), data, tl);
    op.has_value = 1;
    op.value = data;
    op.value_cycle = cycle;
    op.value_issue = tl;
    if (report_rules) op.older_open = op.older_at_issue;
    last_progress = cycle;
    if (m.exact(op.thr, op.pa, op.nbytes())) begin
      expv = m.load_value(op, robq[op.thr]);
      if (data != expv) begin
        if (stale_excuse(op, tl)) op.stale = 1;
        else fail($sformatf("%s pa %h returned %h, expected %h", opname(op), op.pa, data, expv));
      end
    end else if (m.is_mono(op.pa, op.nbytes())) begin
      if (data > m.mono_max[op.pa])
        fail($sformatf("%s returned %0d, a value never made visible (latest %0d)", opname(op), data, m.mono_max[op.pa]));
    end
  endfunction

  // STORE RESPONSES
  function void check_store_rsp();
    tb_pend r;
    tb_op op;
    int kind, cause;
    r = null;
    if (spend.size() > 0 && spend[0].due == cycle) r = spend.pop_front();
    if (r == null) begin
      if (s_st_rsp_valid) fail("store response with no issue three cycles earlier");
      return;
    end
    op = r.op;
    if (r.squashed_at >= 0) begin
      if (s_st_rsp_valid && r.squashed_at < cycle) fail($sformatf("store response for %s flushed in cycle %0d", opname(op), r.squashed_at));
      return;
    end
    op.in_pipe = 0;
    if (!s_st_rsp_valid) fail($sformatf("no store response three cycles after issue of %s", opname(op)));
    if (s_st_rsp_thread != op.thr || s_st_rsp_rob != op.rob || s_st_rsp_sq_idx != op.sq)
      fail($sformatf("store response names T%0d rob %0d sq %0d, issued %s sq %0d", s_st_rsp_thread, s_st_rsp_rob, s_st_rsp_sq_idx, opname(op), op.sq));
    kind = s_st_rsp_kind;
    cause = s_st_rsp_cause;
    op.rsp_count++;
    op.kinds_seen |= 1 << kind;
    if (op.first_kind < 0) begin
      op.first_kind = kind;
      op.first_cause = cause;
    end
    check_kind(r, kind, cause, 0);
    if (cov_on) cov_push(CE_STORE, op, -1, kind, cause, r.issue_cycle);
    case (kind)
      LW_SRSP_DONE: begin
        last_progress = cycle;
        if (op.is_atomic()) op.atomic_taken = 1;
        if (keep_data_log && op.kind == K_ST) store_log_cycle.push_back(cycle);
        if (op.kind == K_ST) begin
          tb_st_rec s;
          if (overlap(op.pa, op.nbytes(), trace_pa, 1))
            $display("core trace %0d: store done %s pa %h data %h, issued cycle %0d", cycle, opname(op), op.pa, op.data, r.issue_cycle);
          op.addr_done = 1;
          op.addr_cycle = r.issue_cycle;
          s = new();
          s.thr = op.thr; s.rob = op.rob; s.pa = op.pa; s.n = op.nbytes(); s.cycle = r.issue_cycle;
          st_log.push_back(s);
          if (st_log.size() > 256) void'(st_log.pop_front());
        end
      end
      LW_SRSP_REPLAY: begin
        op.hold_until = cycle + backoff_min + rnd(backoff_max - backoff_min + 1);
        if (op.is_atomic()) begin
          op.atomic_issued = 0;
          close_window(op);
        end
      end
      default: begin
        op.excepted = 1;
        op.exc_cause = cause;
        // the exception ends the atomic, so the trap may flush it
        if (op.is_atomic()) begin
          op.atomic_issued = 0;
          close_window(op);
        end
      end
    endcase
  endfunction

  // LATE ANSWERS
  function bit in_hist(bit thr, bit is_ld, int idx, int rb);
    foreach (hist[i])
      if (hist[i].thr == thr && hist[i].is_ld == is_ld && hist[i].rob == rb && (is_ld ? hist[i].lq : hist[i].sq) == idx && hist[i].cycle < cycle)
        return 1;
    return 0;
  endfunction

  function void check_late();
    int t;
    tb_op op;
    if (!s_late_valid) return;
    t = s_late_thread;
    op = null;
    if (s_late_kind == LW_LATE_LOAD) begin
      for (int i = 0; i < robq[t].size(); i++)
        if (robq[t][i].kind == K_LD && robq[t][i].wait_late && robq[t][i].lq == s_late_lq_idx && robq[t][i].rob == s_late_rob) begin
          op = robq[t][i];
          break;
        end
      if (op == null) begin
        if (in_hist(t, 1, s_late_lq_idx, s_late_rob)) fail($sformatf("late answer for flushed load T%0d rob %0d lq %0d", t, s_late_rob, s_late_lq_idx));
        for (int i = 0; i < robq[t].size(); i++)
          if (robq[t][i].lq == s_late_lq_idx && robq[t][i].rob == s_late_rob && robq[t][i].in_pipe)
            fail($sformatf("late answer for %s came before its load response", opname(robq[t][i])));
        fail($sformatf("late answer T%0d rob %0d lq %0d with no miss outstanding", t, s_late_rob, s_late_lq_idx));
      end
      op.wait_late = 0;
      late_count[t]++;
      got_value(op, s_late_data, op.value_issue);
      return;
    end
    for (int i = 0; i < robq[t].size(); i++)
      if (robq[t][i].kind != K_LD && robq[t][i].atomic_issued && !robq[t][i].atomic_done && robq[t][i].sq == s_late_sq_idx && robq[t][i].rob == s_late_rob) begin
        op = robq[t][i];
        break;
      end
    if (op == null) fail($sformatf("atomic late answer T%0d rob %0d sq %0d with no atomic outstanding", t, s_late_rob, s_late_sq_idx));
    if (!op.atomic_taken) fail($sformatf("late answer for %s came before its store response", opname(op)));
    atomic_result(op, s_late_data);
  endfunction

  function void atomic_result(tb_op op, longint unsigned data);
    longint unsigned old, nv, a, b, expv;
    bit ex;
    int n;
    n = op.nbytes();
    ex = m.exact(op.thr, op.pa, n);
    old = m.rd_raw(op.pa, n);
    op.atomic_done = 1;
    op.has_value = 1;
    op.value = data;
    last_atomic_done[op.thr] = cycle;
    last_progress = cycle;
    atomics[op.thr]++;
    close_window(op);
    // every committed store of the thread was written before the atomic executed
    m.thread_drained(op.thr, cycle);
    if (cov_on && op.kind != K_SC) cov_push(CE_ATOMIC_DONE, op, -1);
    case (op.kind)
      K_LR: begin
        expv = extend(old, op.size, 1);
        if (ex && data != expv) fail($sformatf("%s returned %h, expected %h", opname(op), data, expv));
        m.resv_set(op.thr, op.pa, cycle);
      end
      K_SC: begin
        string why;
        if (data > 1) fail($sformatf("%s result %h, only 0 and 1 are defined", opname(op), data));
        why = m.sc_refusal(op.thr, op.pa, op.last_issue);
        if (why != "") sc_must_fail[op.thr]++;
        if (cov_on) begin
          int reason;
          reason = m.sc_reason(op.thr, op.pa, op.last_issue);
          if (data == 0) cov_push(CE_ATOMIC_DONE, op, SC_SUCCESS);
          else cov_push(CE_ATOMIC_DONE, op, reason == SC_SUCCESS ? -1 : reason);
        end
        if (data == 0) begin
          if (why != "") fail($sformatf("%s succeeded, %s", opname(op), why));
          for (int i = 0; i < n; i++) m.mem[op.pa + longint'(i)] = op.data[i*8 +: 8];
          m.atomic_written(op.thr, op.pa, op.last_issue, cycle);
          void'(m.line_event(op.pa >> 6, 1 - op.thr, EV_ATOMIC, op.last_issue, cycle));
          note_atomic_write(op);
        end else sc_fails[op.thr]++;
        m.resv_clear(op.thr);
      end
      default: begin
        expv = extend(old, op.size, 1);
        if (ex && data != expv) fail($sformatf("%s returned %h, expected %h", opname(op), data, expv));
        a = extend(old, op.size, 1);
        b = extend(op.data, op.size, 1);
        case (op.amo)
          LW_AMO_SWAP: nv = b;
          LW_AMO_ADD:  nv = a + b;
          LW_AMO_XOR:  nv = a ^ b;
          LW_AMO_AND:  nv = a & b;
          LW_AMO_OR:   nv = a | b;
          LW_AMO_MIN:  nv = ($signed(a) < $signed(b)) ? a : b;
          LW_AMO_MAX:  nv = ($signed(a) > $signed(b)) ? a : b;
          LW_AMO_MINU: nv = (extend(old, op.size, 0) < extend(op.data, op.size, 0)) ? a : b;
          default:     nv = (extend(old, op.size, 0) > extend(op.data, op.size, 0)) ? a : b;
        endcase
        for (int i = 0; i < n; i++) m.mem[op.pa + longint'(i)] = nv[i*8 +: 8];
        m.atomic_written(op.thr, op.pa, op.last_issue, cycle);
        void'(m.line_event(op.pa >> 6, 1 - op.thr, EV_ATOMIC, op.last_issue, cycle));
        note_atomic_write(op);
      end
    endcase
    m.line_written(op.pa >> 6, op.last_issue, cycle, op.kind == K_AMO || (op.kind == K_SC && data == 0));
  endfunction

  // An SC or AMO write is the thread's last store to its bytes for the final image check.
  function void note_atomic_write(tb_op op);
    for (int i = 0; i < op.nbytes(); i++) begin
      if (op.thr) m.last1[op.pa + longint'(i)] = m.mem[op.pa + longint'(i)];
      else m.last0[op.pa + longint'(i)] = m.mem[op.pa + longint'(i)];
    end
  endfunction

  // ORDERING HAZARDS
  // Events are taken one cycle after the L2 model or the commit port recorded them, so the
  // operations still show their state at the end of the event's last cycle.
  function void check_hazards();
    while (m.hz_line.size() > 0) begin
      for (int t = 0; t < 2; t++)
        if (m.hz_thr[0] < 0 || m.hz_thr[0] == t) hazard_scan(t, m.hz_line[0], m.hz_since[0], m.hz_now[0], m.hz_kind[0], m.hz_why[0]);
      void'(m.hz_line.pop_front());
      void'(m.hz_thr.pop_front());
      void'(m.hz_since.pop_front());
      void'(m.hz_now.pop_front());
      void'(m.hz_kind.pop_front());
      void'(m.hz_why.pop_front());
    end
  endfunction

  // The load cannot have read any line by cycle at.
  function bit unperformed(tb_op op, int at);
    if (op.kind != K_LD || op.excepted || op.has_value) return 0;
    if (op.in_pipe && op.last_issue < at) return 0;
    if (op.wait_late && m.beat_last.exists(op.pa >> 6) && m.beat_last[op.pa >> 6] >= op.value_issue) return 0;
    return 1;
  endfunction

  // Read the line itself, not bytes of its own thread's stores.
  function bit read_line(tb_op ld, longint unsigned line, int since);
    if (ld.kind != K_LD || !ld.has_value || ld.must_report) return 0;
    if ((ld.pa >> 6) != line || ld.value_cycle >= since) return 0;
    if (m.maybe_buffered(ld.thr, ld.pa, ld.nbytes())) return 0;
    for (int i = 0; i < robq[ld.thr].size(); i++) begin
      tb_op s;
      s = robq[ld.thr][i];
      if (s == ld) break;
      if (s.kind == K_ST && !s.excepted && overlap(s.pa, s.nbytes(), ld.pa, ld.nbytes())) return 0;
    end
    return 1;
  endfunction

  // The block may report a load before the L2 model sees the event, and the flush may have
  // cleared the load by then, so recent reports are kept for the hazard coverage. A victim is
  // chosen before its refill is granted, so a report up to 128 cycles before the ReleaseData
  // counts for the eviction.
  function void early_reports(int t, longint unsigned line, int since, int now, int kind);
    int from;
    from = kind == 1 ? since - 128 : since;
    for (int i = 0; i < rep_op.size(); i++) begin
      if (rep_op[i].thr != t || rep_line[i] != line || rep_value[i] >= since) continue;
      if (rep_cycle[i] < from || rep_cycle[i] > now) continue;
      hazard_reports[t]++;
      if (cov_on) begin
        cov_push(CE_ORDV, rep_op[i], ORDV_HAZARD);
        cov_push(CE_HAZARD, rep_op[i], kind);
      end
      rep_cycle[i] = -1;
    end
  endfunction

  function void hazard_scan(int t, longint unsigned line, int since, int now, int kind, string why);
    bit older_open;
    tb_op older;
    early_reports(t, line, since, now, kind);
    older_open = 0;
    for (int i = 0; i < robq[t].size(); i++) begin
      tb_op op;
      op = robq[t][i];
      // A load already reported needs nothing more.
      if (older_open && read_line(op, line, since)) begin
        op.must_report = !op.reported;
        op.hazard_why = $sformatf("%s, value in cycle %0d, older %s unperformed", why, op.value_cycle, opname(older));
        hazard_marks[t]++;
        if (cov_on) cov_push(CE_HAZARD, op, kind);
      end
      if (!older_open && unperformed(op, now)) begin
        older_open = 1;
        older = op;
      end
    end
  endfunction

  // ORDER VIOLATIONS
  function bit justified(tb_op ld);
    int tl;
    tl = ld.value_issue >= 0 ? ld.value_issue : ld.last_issue;
    for (int i = 0; i < robq[ld.thr].size(); i++) begin
      tb_op s;
      s = robq[ld.thr][i];
      if (s == ld) break;
      if (s.kind != K_ST || s.last_issue < 0) continue;
      if (overlap(s.pa, s.nbytes(), ld.pa, ld.nbytes()) && s.last_issue >= tl - 2) return 1;
    end
    foreach (st_log[i]) begin
      tb_st_rec s;
      s = st_log[i];
      if (s.thr != ld.thr || !rob_older(s.rob, ld.rob)) continue;
      if (!overlap(s.pa, s.n, ld.pa, ld.nbytes())) continue;
      if (s.cycle >= tl - 2) return 1;
    end
    return 0;
  endfunction

  // REPORT CASES
  function tb_op_q older_without_value(tb_op ld);
    tb_op_q q;
    for (int i = 0; i < robq[ld.thr].size(); i++) begin
      tb_op o;
      o = robq[ld.thr][i];
      if (o == ld) break;
      if (o.kind == K_LD && !o.has_value) q.push_back(o);
    end
    return q;
  endfunction

  function tb_pend live_pend(tb_op op, bit is_store);
    if (is_store) begin
      foreach (spend[i]) if (spend[i].op == op && spend[i].inc == op.inc && spend[i].squashed_at < 0) return spend[i];
      return null;
    end
    for (int p = 0; p < 2; p++)
      foreach (lpend[p][i]) if (!lpend[p][i].none && lpend[p][i].op == op && lpend[p][i].inc == op.inc && lpend[p][i].squashed_at < 0) return lpend[p][i];
    return null;
  endfunction

  // First issue from which the load holds an address, or -1.
  // An issue still in the pipe counts unless it must take an exception, because under Sv39 the
  // model cannot tell whether it will replay tlb_miss.
  function int load_addr_since(tb_op ld);
    tb_pend r;
    if (ld.excepted) return -1;
    if (ld.addr_issue >= 0) return ld.addr_issue;
    r = live_pend(ld, 0);
    if (r != null && r.exp_exc < 0) return r.issue_cycle;
    return -1;
  endfunction

  // Issue cycle of the store whose address reached the SQ, or -1.
  function int store_addr_cycle(tb_op s);
    tb_pend r;
    if (s.kind != K_ST || s.excepted) return -1;
    if (s.addr_done) return s.addr_cycle;
    r = live_pend(s, 1);
    if (r != null && r.exp_exc < 0) return r.issue_cycle;
    return -1;
  endfunction

  // The specification does not give the stage at which each pipe compares addresses, so a
  // store issued up to two cycles before the load's address counts as meeting it.
  function bit store_load_case(tb_op ld, int since);
    for (int i = 0; i < robq[ld.thr].size(); i++) begin
      tb_op s;
      int c;
      s = robq[ld.thr][i];
      if (s == ld) break;
      c = store_addr_cycle(s);
      if (c >= 0 && c >= since - 2 && overlap(s.pa, s.nbytes(), ld.pa, ld.nbytes())) return 1;
    end
    foreach (st_log[i])
      if (st_log[i].thr == ld.thr && rob_older(st_log[i].rob, ld.rob) && st_log[i].cycle >= since - 2 &&
          overlap(st_log[i].pa, st_log[i].n, ld.pa, ld.nbytes())) return 1;
    return 0;
  endfunction

  // A load that read its line while an older load had not, and a line event that may fall
  // between the two. Event windows are wide because the ports show evictions and the other
  // thread's writes only after the fact.
  function bit hazard_window(tb_op ld, output int read_at, output int last_open, output tb_pend pipe_read);
    tb_op_q older;
    tb_pend r;
    longint unsigned line;
    line = ld.pa >> 6;
    pipe_read = null;
    r = live_pend(ld, 0);
    if (ld.has_value) begin
      read_at = ld.value_issue;
      older = ld.older_open;
    end else if (ld.wait_late && m.beat_last.exists(line) && m.beat_last[line] >= ld.value_issue) begin
      read_at = ld.value_issue;
      older = older_without_value(ld);
    end else if (r != null && r.exp_exc < 0) begin
      read_at = r.issue_cycle;
      older = older_without_value(ld);
      pipe_read = r;
    end else return 0;
    if (older.size() == 0) return 0;
    last_open = -1;
    foreach (older[i]) begin
      int e;
      e = older[i].has_value ? older[i].value_cycle : cycle;
      if (e > last_open) last_open = e;
    end
    return 1;
  endfunction

  // A refill stands for any line of its set, the other events for their own line.
  function bit event_on_line(tb_line_ev e, longint unsigned line);
    return e.kind == EV_REFILL ? (e.line % L1_SETS) == (line % L1_SETS) : e.line == line;
  endfunction

  function bit line_event_in(int t, longint unsigned line, int read_at, int last_open);
    foreach (m.line_evs[i]) begin
      tb_line_ev e;
      e = m.line_evs[i];
      if (e.thr >= 0 && e.thr != t) continue;
      if (!event_on_line(e, line)) continue;
      if (e.from <= last_open && (e.to < 0 || e.to >= read_at)) return 1;
    end
    return 0;
  endfunction

  function bit hazard_case(tb_op ld, output bit later, output int read_at, output int last_open, output tb_pend pipe_read);
    longint unsigned line;
    later = 0;
    line = ld.pa >> 6;
    if (!hazard_window(ld, read_at, last_open, pipe_read)) return 0;
    later = 1;
    if (line_event_in(ld.thr, line, read_at, last_open)) return 1;

    // A committed store of the other thread is written at a time the ports do not show.
    if (m.undrained.exists((line << 1) | longint'(1 - ld.thr))) return 1;
    foreach (windows[i])
      if (windows[i].line == line && windows[i].op.thr != ld.thr && windows[i].done < 0 &&
          windows[i].op.writes_memory()) return 1;
    return 0;
  endfunction

  function string load_state(tb_op ld);
    string s;
    s = $sformatf("T%0d rob %0d lq %0d pa %h size %0d, %0d issues (first cycle %0d, last %0d), address from issue %0d, last response kind %0d cause %0d in cycle %0d",
                  ld.thr, ld.rob, ld.lq, ld.pa, ld.nbytes(), ld.issues, ld.first_issue, ld.last_issue, ld.addr_issue,
                  ld.rsp_kind, ld.rsp_cause, ld.rsp_cycle);
    if (ld.excepted) s = {s, $sformatf(", answered with exception %0d", ld.exc_cause)};
    if (ld.has_value) s = {s, $sformatf(", value in cycle %0d from issue %0d, %0d older loads then without one", ld.value_cycle, ld.value_issue, ld.older_open.size())};
    if (ld.wait_late) s = {s, ", waiting for its late answer"};
    if (ld.in_pipe) s = {s, ", in the pipe"};
    s = {s, $sformatf(", %0d older loads without a value", older_without_value(ld).size())};
    foreach (hist[i])
      if (hist[i].thr == ld.thr && hist[i].is_ld && hist[i].rob == ld.rob && hist[i].lq == ld.lq)
        s = {s, $sformatf(", an earlier load with this rob and lq flushed in cycle %0d", hist[i].cycle)};
    return s;
  endfunction

  // Older stores of the thread that overlap the load, for the failure message.
  function string overlapping_stores(tb_op ld);
    string s;
    s = "";
    for (int i = 0; i < robq[ld.thr].size(); i++) begin
      tb_op o;
      o = robq[ld.thr][i];
      if (o == ld) break;
      if (!o.writes_memory() || !overlap(o.pa, o.nbytes(), ld.pa, ld.nbytes())) continue;
      s = {s, $sformatf("; older %s pa %h issued cycle %0d, address %s", opname(o), o.pa, o.last_issue,
                        o.addr_done ? $sformatf("known from issue %0d", o.addr_cycle) : o.excepted ? "excepted" : "not known")};
    end
    foreach (st_log[i])
      if (st_log[i].thr == ld.thr && rob_older(st_log[i].rob, ld.rob) && overlap(st_log[i].pa, st_log[i].n, ld.pa, ld.nbytes()))
        s = {s, $sformatf("; logged store rob %0d pa %h issued cycle %0d", st_log[i].rob, st_log[i].pa, st_log[i].cycle)};
    return s == "" ? "; no older overlapping store" : s;
  endfunction

  function string line_events_of(longint unsigned line);
    string s;
    s = "";
    foreach (m.line_evs[i])
      if (event_on_line(m.line_evs[i], line))
        s = {s, $sformatf("; event kind %0d line %h thread %0d cycles %0d to %0d", m.line_evs[i].kind, m.line_evs[i].line << 6,
                          m.line_evs[i].thr, m.line_evs[i].from, m.line_evs[i].to)};
    return s;
  endfunction

  // A report is a store-load violation or an ordering hazard, and nothing else. A hazard
  // report of a load in the pipe is judged again by that issue's answer, which is returned.
  function tb_pend report_case(tb_op ld);
    int since, read_at, last_open;
    bit later;
    tb_pend pipe_read;
    tb_report_wait w;
    if (!report_rules || ld.must_report) return null;
    since = load_addr_since(ld);
    if (since < 0)
      fail($sformatf("order violation for a load that holds no address: %s", load_state(ld)));
    if (store_load_case(ld, since)) return null;
    if (hazard_case(ld, later, read_at, last_open, pipe_read)) return hold_pipe_report(ld, pipe_read);
    if (!later)
      fail($sformatf("order violation for %s fits neither a store-load violation nor an ordering hazard%s%s",
                     load_state(ld), overlapping_stores(ld), line_events_of(ld.pa >> 6)));

    // The block may choose a victim before its refill's acquire reaches the channel.
    w = new();
    w.thr = ld.thr;
    w.line = ld.pa >> 6;
    w.read_at = read_at;
    w.last_open = last_open;
    w.deadline = cycle + REPORT_WAIT;
    w.what = {load_state(ld), overlapping_stores(ld)};
    report_waits.push_back(w);
    return hold_pipe_report(ld, pipe_read);
  endfunction

  function tb_pend hold_pipe_report(tb_op ld, tb_pend r);
    if (r == null) return null;
    r.report_cycle = cycle;
    r.report_what = {load_state(ld), overlapping_stores(ld)};
    return r;
  endfunction

  // A load holds a value only once its issue is answered data, so a replay, miss or exception
  // leaves a hazard report without ground.
  function void judge_pipe_report(tb_pend r, int kind, int cause);
    if (kind == LW_RSP_DATA) begin
      pipe_reports[r.op.thr]++;
      return;
    end
    fail($sformatf("order violation in cycle %0d for a load that read nothing: its issue in cycle %0d was answered kind %0d cause %0d, and no older overlapping store met its address. At the report: %s",
                   r.report_cycle, r.issue_cycle, kind, cause, r.report_what));
  endfunction

  function void settle_reports(bit final_check);
    if (final_check && report_rules)
      $display("report rules: %0d/%0d reports of loads in the pipe answered data, %0d/%0d flushed before their answer",
               pipe_reports[0], pipe_reports[1], unjudged_reports[0], unjudged_reports[1]);
    for (int i = report_waits.size() - 1; i >= 0; i--) begin
      tb_report_wait w;
      w = report_waits[i];
      if (line_event_in(w.thr, w.line, w.read_at, w.last_open)) report_waits.delete(i);
      else if (final_check || cycle > w.deadline)
        fail($sformatf("order violation for %s fits neither a store-load violation nor an ordering hazard within %0d cycles%s",
                       w.what, REPORT_WAIT, line_events_of(w.line)));
    end
  endfunction

  function void check_ordv();
    int t, rb;
    tb_op op;
    tb_pend judged;
    if (!s_ordv_valid) return;
    t = s_ordv_thread;
    rb = s_ordv_rob;
    op = null;
    for (int i = 0; i < robq[t].size(); i++) if (robq[t][i].rob == rb) begin op = robq[t][i]; break; end
    if (op == null) begin
      foreach (hist[i]) if (hist[i].thr == t && hist[i].rob == rb && hist[i].cycle < cycle)
        fail($sformatf("order violation for T%0d rob %0d after it was flushed", t, rb));
      fail($sformatf("order violation names T%0d rob %0d, no uncommitted load has that id", t, rb));
    end
    if (op.kind != K_LD) fail($sformatf("order violation names %s, not a load", opname(op)));
    if (op.reported) fail($sformatf("%s reported twice", opname(op)));
    op.reported = 1;
    if (op.must_report) hazard_reports[t]++;
    if (cov_on) cov_push(CE_ORDV, op, op.must_report ? ORDV_HAZARD : justified(op) ? ORDV_STORE_LOAD : -1);
    if (!op.must_report && op.has_value) begin
      rep_op.push_back(op);
      rep_line.push_back(op.pa >> 6);
      rep_value.push_back(op.value_cycle);
      rep_cycle.push_back(cycle);
      if (rep_op.size() > 32) begin
        void'(rep_op.pop_front());
        void'(rep_line.pop_front());
        void'(rep_value.pop_front());
        void'(rep_cycle.pop_front());
      end
    end
    ordv_count[t]++;
    last_ordv_rob[t] = rb;
    judged = report_case(op);
    if (strict_ordv && !justified(op)) fail($sformatf("order violation for %s with no overlapping older store resolved after it", opname(op)));
    if (!freq_v[t] || rob_older(rb, freq_rob[t])) begin
      freq_v[t] = 1;
      freq_rob[t] = rb;
      freq_at[t] = cycle + rnd(3) + flush_delay;
      freq_trap[t] = 0;
    end

    // Hold the flush until the judged issue answers, because a flush would cancel the answer.
    if (judged != null && freq_v[t] && freq_rob[t] == rb && freq_at[t] < judged.due) freq_at[t] = judged.due;
  endfunction

  // DISPATCH
  function void take_dispatch();
    for (int t = 0; t < 2; t++) begin
      int acc, fr;
      bit refused;
      if (disp_list[t].size() == 0) continue;
      acc = 0; refused = 0;
      fr = 0;
      for (int i = 0; i < lq_freed[t].size(); i++) if (lq_freed[t][i] >= cycle - 2) fr++;
      for (int i = 0; i < disp_list[t].size(); i++) begin
        tb_op op;
        int slot;
        bit ok;
        op = disp_list[t][i];
        slot = -1;
        for (int s = 0; s < 3; s++) if (disp_slot[s] == op) slot = s;
        ok = (slot == 2) ? s_disp_st_ready : s_disp_ld_ready[slot];
        if (op.kind == K_LD) begin
          if (ok && lq_occ[t] >= LQ_N) fail($sformatf("load slot %0d of T%0d accepted with %0d of its %0d LQ entries in use", slot, t, lq_occ[t], LQ_N));
          if (!ok && !refused && strict_lq_ready && lq_occ[t] + fr < LQ_N)
            fail($sformatf("load slot %0d of T%0d refused with %0d of %0d LQ entries in use", slot, t, lq_occ[t], LQ_N));
        end else begin
          if (ok && sq_occ[t] >= SQ_N) fail($sformatf("store slot of T%0d accepted with its SQ half full of uncommitted entries", t));
        end
        if (ok && refused) fail($sformatf("T%0d slot %0d accepted while an older slot of the thread was refused", t, slot));
        if (!ok) begin
          refused = 1;
          continue;
        end
        if (op.kind == K_LD) begin
          int idx;
          idx = s_disp_ld_lq_idx[slot*5 +: 5];
          if (idx != next_lq[t]) fail($sformatf("%s given LQ %0d, expected %0d", opname(op), idx, next_lq[t]));
          op.lq = idx;
          next_lq[t] = (next_lq[t] + 1) % LQ_N;
          lq_occ[t]++;
        end else begin
          if (s_disp_st_sq_idx != next_sq[t]) fail($sformatf("%s given SQ %0d, expected %0d", opname(op), s_disp_st_sq_idx, next_sq[t]));
          op.sq = s_disp_st_sq_idx;
          next_sq[t] = (next_sq[t] + 1) % SQ_N;
          sq_occ[t]++;
        end
        op.dispatched = 1;
        op.disp_cycle = cycle;
        if (first_accept_cycle < 0) first_accept_cycle = cycle;
        next_rob[t] = (op.rob + op.rob_delta) & 255;
        acc++;
      end
      if (refused) stalls[t]++;
      for (int i = 0; i < acc; i++) robq[t].push_back(prog[t].pop_front());
      while (lq_freed[t].size() > 0 && lq_freed[t][0] < cycle - 4) void'(lq_freed[t].pop_front());
    end
  endfunction

  // COMMIT
  function void commit_load(tb_op op);
    int t;
    longint unsigned expv;
    t = op.thr;
    if (robq[t].size() == 0 || robq[t][0] != op) fail($sformatf("commit of %s out of order", opname(op)));
    if (op.reported) fail($sformatf("%s committed after its order violation", opname(op)));
    if (op.stale) fail($sformatf("%s committed with stale value %h, no order violation was reported", opname(op), op.value));
    if (op.must_report) fail($sformatf("%s committed with no order violation reported: %s", opname(op), op.hazard_why));
    if (m.exact(t, op.pa, op.nbytes())) begin
      expv = m.load_value(op, robq[t]);
      if (expv != op.value) fail($sformatf("%s committed value %h, expected %h", opname(op), op.value, expv));
    end else if (m.is_mono(op.pa, op.nbytes())) begin
      longint unsigned key;
      key = op.pa | (longint'(t) << 62);
      if (m.corr_last.exists(key) && op.value < m.corr_last[key])
        fail($sformatf("CoRR: %s read %0d after an older load of the thread read %0d", opname(op), op.value, m.corr_last[key]));
      m.corr_last[key] = op.value;
    end
    void'(robq[t].pop_front());
    op.committed = 1;
    op.commit_cycle = cycle;
    lq_occ[t]--;
    lq_freed[t].push_back(cycle);
    commits[t]++;
    last_progress = cycle;
    if (keep_log) committed_log.push_back(op);
  endfunction

  function void commit_store(tb_op op);
    int t;
    t = op.thr;
    if (op.kind == K_ST && overlap(op.pa, op.nbytes(), trace_pa, 1))
      $display("core trace %0d: commit %s pa %h data %h", cycle, opname(op), op.pa, op.data);
    if (robq[t].size() == 0 || robq[t][0] != op) fail($sformatf("commit of %s out of order", opname(op)));
    if (op.is_atomic() && !op.atomic_done) fail($sformatf("commit of %s accepted before its late answer", opname(op)));
    if (op.kind == K_ST) begin
      m.commit_store(op);
      m.store_committed(t, op.pa, cycle);
      if (!op.excepted) m.own_store(t, op.pa, op.nbytes(), cycle);
    end
    if (op.kind == K_FENCE) begin
      last_fence_commit[t] = cycle;
      m.thread_drained(t, cycle);
    end
    void'(robq[t].pop_front());
    op.committed = 1;
    op.commit_cycle = cycle;
    sq_occ[t]--;
    commits[t]++;
    last_progress = cycle;
    if (keep_log) committed_log.push_back(op);
  endfunction

  function void take_commit();
    if (raw_commit_now) begin
      raw_commit_now = 0;
      return;
    end
    if (d_cmt_ld_valid[1] && s_cmt_ld_ready[1] && d_cmt_ld_valid[0] && !s_cmt_ld_ready[0] && d_cmt_ld_thread[0] == d_cmt_ld_thread[1])
      fail("load commit slot 1 accepted without slot 0 of the same thread");
    begin
      bit take[3];
      commit_order(take);
      if (force_cmt_v && force_cmt_cycle == cycle) begin
        force_cmt_ld_ok = s_cmt_ld_ready[0];
        force_cmt_st_ok = s_cmt_st_ready;
        force_cmt_v = 0;
      end
      // A store slot can be older than the load slots of its thread, so commit in ROB order.
      if (take[2] && cmt_slot[2] != null && robq[cmt_slot[2].thr].size() > 0 && robq[cmt_slot[2].thr][0] == cmt_slot[2]) begin
        commit_store(cmt_slot[2]);
        take[2] = 0;
      end
      for (int s = 0; s < 2; s++)
        if (take[s]) commit_load(cmt_slot[s]);
      if (take[2]) commit_store(cmt_slot[2]);
    end
  endfunction

  // COMMIT SLOT ORDER
  // A slot may be accepted only when every older slot of its thread presented in the same
  // cycle is accepted too. Program order among the slots comes from the ROB queue.
  function int rob_pos(int t, tb_op op);
    for (int i = 0; i < robq[t].size(); i++) if (robq[t][i] == op) return i;
    return -1;
  endfunction

  function void commit_order(output bit take[3]);
    bit v[3], ok[3];
    int thr[3], pos[3];
    v[0] = d_cmt_ld_valid[0]; ok[0] = s_cmt_ld_ready[0]; thr[0] = d_cmt_ld_thread[0];
    v[1] = d_cmt_ld_valid[1]; ok[1] = s_cmt_ld_ready[1]; thr[1] = d_cmt_ld_thread[1];
    v[2] = d_cmt_st_valid;    ok[2] = s_cmt_st_ready;    thr[2] = d_cmt_st_thread;
    for (int s = 0; s < 3; s++) begin
      take[s] = v[s] && ok[s];
      pos[s] = (v[s] && cmt_slot[s] != null) ? rob_pos(thr[s], cmt_slot[s]) : -1;
    end
    for (int s = 0; s < 3; s++) begin
      if (!take[s] || pos[s] < 0) continue;
      for (int o = 0; o < 3; o++) begin
        if (o == s || !v[o] || ok[o] || thr[o] != thr[s] || pos[o] < 0 || pos[o] > pos[s]) continue;
        if (!cmt_order_soft)
          fail($sformatf("commit slot %0d (%s) accepted while older slot %0d (%s) of its thread was refused in the same cycle",
                         s, opname(cmt_slot[s]), o, opname(cmt_slot[o])));
        $display("core model: commit slot %0d (%s) accepted while older slot %0d (%s) was refused (cycle %0d)",
                 s, opname(cmt_slot[s]), o, opname(cmt_slot[o]), cycle);
        cmt_order_errors++;
        cmt_order_cycle = cycle;
        cmt_order_op = cmt_slot[s];
        // Left uncommitted in the model, so the flush squashes it as the specification requires.
        take[s] = 0;
        break;
      end
    end
  endfunction

  // ISSUE
  function tb_pend make_pend(tb_op op, int p, bit is_store);
    tb_pend r;
    longint unsigned pa;
    int e;
    r = new();
    r.op = op;
    r.inc = op.inc;
    r.issue_cycle = cycle;
    r.pipe = p;
    r.due = cycle + (is_store ? 3 : 4);
    e = m.translate(op.thr, op.va, op.store_perm(), pa);
    if (e < 0) op.pa = pa;
    r.tlb_ok = sv39(op.thr);
    if (op.misaligned()) r.exp_exc = LW_EXC_MISALIGN;
    else if (e >= 0) begin
      r.exp_exc = e;
      r.fault_tlb_ok = sv39(op.thr);
    end
    if (is_store) return r;
    for (int i = 0; i < robq[op.thr].size(); i++) begin
      tb_op o;
      o = robq[op.thr][i];
      if (o == op) break;
      if (o.kind == K_FENCE) r.order_must = 1;
      if ((o.kind == K_LR || o.kind == K_SC || o.kind == K_AMO) && !o.atomic_done) begin
        if (o.atomic_issued) r.order_may = 1;
        else r.order_must = 1;
      end
      if (o.kind == K_ST && !o.excepted && overlap(o.pa, o.nbytes(), op.pa, op.nbytes())) r.fwd_store = o;
    end
    if (last_fence_commit[op.thr] >= cycle - 2 || last_atomic_done[op.thr] >= cycle - 2) r.order_may = 1;
    for (int b = 0; b < op.nbytes(); b++) r.csb_bytes += m.maybe_buffered(op.thr, op.pa + longint'(b), 1);
    if (r.fwd_store != null) begin
      r.fwd_ok = 1;
      if (r.fwd_store.addr_done && r.fwd_store.addr_cycle < cycle - 2 && r.exp_exc < 0) begin
        if (r.fwd_store.pa <= op.pa && r.fwd_store.pa + longint'(r.fwd_store.nbytes()) >= op.pa + longint'(op.nbytes())) r.fwd_must = 1;
        else r.fwd_must = 2;
      end
    end else begin
      for (int b = 0; b < op.nbytes(); b++)
        if ((op.thr ? m.last1.exists(op.pa + longint'(b)) : m.last0.exists(op.pa + longint'(b)))) r.fwd_ok = 1;
    end
    return r;
  endfunction

  function void take_issue();
    for (int p = 0; p < 2; p++) begin
      if (!d_iss_ld_valid[p] || !s_iss_ld_ready[p]) continue;
      if (iss_slot[p] == null) begin
        tb_pend r;
        r = new();
        r.none = 1;
        r.due = cycle + 4;
        r.issue_cycle = cycle;
        lpend[p].push_back(r);
        raw_issue_v = 0;
        continue;
      end
      begin
        tb_op op;
        op = iss_slot[p];
        op.in_pipe = 1;
        op.want_issue = 0;
        if (op.first_issue < 0) op.first_issue = cycle;
        op.last_issue = cycle;
        op.issues++;
        // The block reads the line between issue and answer, so an older load without its
        // value at the issue may still have been without it at the read.
        if (report_rules) op.older_at_issue = older_without_value(op);
        lpend[p].push_back(make_pend(op, p, 0));
      end
    end
    if (d_st_iss_valid && s_st_iss_ready) begin
      tb_op op;
      op = st_slot;
      op.in_pipe = 1;
      op.want_issue = 0;
      if (op.first_issue < 0) op.first_issue = cycle;
      op.last_issue = cycle;
      op.issues++;
      spend.push_back(make_pend(op, 0, 1));
      if (op.is_atomic()) begin
        tb_atomic_window w;
        op.atomic_issued = 1;
        op.atomic_taken = 0;
        if (cov_on) cov_push(CE_ATOMIC_ISSUE, op, -1);
        w = new();
        w.line = op.pa >> 6;
        w.issue = cycle;
        w.op = op;
        windows.push_back(w);
      end
    end
  endfunction

  function void take_sfence();
    if (d_sfence_valid && s_sfence_ready) begin
      tb_sfence f;
      f = sf_q.pop_front();
      f.done = 1;
      f.done_cycle = cycle;
    end
  endfunction

  // FLUSH
  function void do_flush(int t, int frob, bit trap);
    int idx, first_ld, first_st;
    tb_op sq_ops[$];
    tb_op re[$];
    idx = robq[t].size();
    for (int i = 0; i < robq[t].size(); i++) if (!rob_older(robq[t][i].rob, frob)) begin idx = i; break; end
    while (robq[t].size() > idx) sq_ops.push_front(robq[t].pop_back());
    first_ld = -1;
    first_st = -1;
    foreach (sq_ops[i]) begin
      tb_op op;
      tb_squashed h;
      bit dropped;
      op = sq_ops[i];
      h = new();
      h.thr = t; h.is_ld = (op.kind == K_LD); h.lq = op.lq; h.sq = op.sq; h.rob = op.rob; h.cycle = cycle;
      hist.push_back(h);
      if (op.kind == K_LD) begin
        lq_occ[t]--;
        lq_freed[t].push_back(cycle);
        if (first_ld < 0) first_ld = op.lq;
      end else begin
        sq_occ[t]--;
        if (first_st < 0) first_st = op.sq;
        if (op.atomic_issued && !op.excepted) fail($sformatf("testbench flushed issued atomic %s", opname(op)));
      end
      for (int p = 0; p < 2; p++) for (int j = 0; j < lpend[p].size(); j++) if (lpend[p][j].op == op && lpend[p][j].inc == op.inc) lpend[p][j].squashed_at = cycle;
      foreach (spend[j]) if (spend[j].op == op && spend[j].inc == op.inc) spend[j].squashed_at = cycle;
      dropped = (trap && op.rob == frob && op.excepted) || drop_flushed[t];
      op.inc++;
      if (dropped) begin
        op.in_pipe = 0;
        op.wait_late = 0;
      end else begin
        op.clear();
        re.push_back(op);
      end
    end
    while (hist.size() > 512) void'(hist.pop_front());
    for (int i = re.size() - 1; i >= 0; i--) prog[t].push_front(re[i]);
    if (first_ld >= 0) next_lq[t] = first_ld;
    if (first_st >= 0) next_sq[t] = first_st;
    next_rob[t] = (frob + 1) & 255;
    for (int i = st_log.size() - 1; i >= 0; i--)
      if (st_log[i].thr == t && !rob_older(st_log[i].rob, frob)) st_log.delete(i);
    flush_count[t]++;
  endfunction

  // DRIVE NEXT CYCLE
  function void drive();
    int ft, first;
    idle_pins();
    flushing[0] = 0;
    flushing[1] = 0;
    plan_flush();
    ft = -1;
    first = rnd(2);
    if (!hold_flush)
      for (int k = 0; k < 2; k++) begin
        int t;
        t = k ^ first;
        if (freq_v[t] && freq_at[t] <= cycle + 1) begin
          ft = t;
          break;
        end
      end
    if (ft >= 0) begin
      d_flush_valid = 1;
      d_flush_thread = ft;
      d_flush_rob = freq_rob[ft];
      cur_flush_trap = freq_trap[ft];
      flushing[ft] = 1;
      freq_v[ft] = 0;
    end
    drive_dispatch();
    drive_issue();
    drive_commit();
    drive_sfence();
  endfunction

  function void plan_flush();
    for (int t = 0; t < 2; t++) begin
      if (robq[t].size() > 0 && robq[t][0].excepted) begin
        if (!freq_v[t] || freq_rob[t] != robq[t][0].rob) begin
          freq_v[t] = 1;
          freq_rob[t] = robq[t][0].rob;
          freq_at[t] = cycle;
          freq_trap[t] = 1;
        end
      end
    end
    if (flush_pm > 0 && rnd(1000) < flush_pm) begin
      int t, lo, idx;
      t = rnd(2);
      if (robq[t].size() > 1 && !freq_v[t]) begin
        lo = robq[t][0].atomic_issued ? 1 : 0;
        idx = lo + rnd(robq[t].size() - lo);
        freq_v[t] = 1;
        freq_rob[t] = robq[t][idx].rob;
        freq_at[t] = cycle;
        freq_trap[t] = 0;
      end
    end
  endfunction

  function int st_op_code(kind_e k);
    case (k)
      K_FENCE: return LW_SOP_FENCE;
      K_LR: return LW_SOP_LR;
      K_SC: return LW_SOP_SC;
      K_AMO: return LW_SOP_AMO;
      default: return LW_SOP_STORE;
    endcase
  endfunction

  function void drive_dispatch();
    int ld_used, first;
    bit st_used;
    ld_used = 0;
    st_used = 0;
    first = rnd(2);
    for (int t = 0; t < 2; t++) disp_list[t].delete();
    for (int k = 0; k < 2; k++) begin
      int t, rb, st_before;
      tb_op lds[$];
      tb_op so;
      t = k ^ first;
      if (!auto_dispatch[t] || flushing[t] || prog[t].size() == 0) continue;
      if (rnd(100) >= disp_pct[t]) continue;
      so = null;
      st_before = 0;
      rb = next_rob[t];
      for (int i = 0; i < prog[t].size(); i++) begin
        tb_op op;
        op = prog[t][i];
        if (robq[t].size() + i >= max_inflight || robq[t].size() + i >= max_inflight_t[t]) break;
        // Keep the ROB ids in flight within half the id space, where the age compare holds.
        // A flush restarts the ids one above the flushed one, so flushes behind an atomic that
        // waits at the head widen the span.
        if (robq[t].size() > 0 && ((rb - robq[t][0].rob) & 255) >= 128) break;
        if (op.kind == K_LD) begin
          if (ld_used + lds.size() >= 2) break;
          lds.push_back(op);
        end else begin
          if (st_used || so != null) break;
          so = op;
          st_before = lds.size();
        end
        op.rob = rb;
        rb = (rb + op.rob_delta) & 255;
        disp_list[t].push_back(op);
        if (!burst && rnd(8) == 0) break;
      end
      foreach (lds[j]) begin
        int s;
        s = ld_used + j;
        d_disp_ld_valid[s] = 1;
        d_disp_ld_thread[s] = t;
        d_disp_ld_rob[s*8 +: 8] = lds[j].rob;
        d_disp_ld_size[s*2 +: 2] = lds[j].size;
        d_disp_ld_signed[s] = lds[j].sgn;
        disp_slot[s] = lds[j];
      end
      if (so != null) begin
        d_disp_st_valid = 1;
        d_disp_st_thread = t;
        d_disp_st_rob = so.rob;
        d_disp_st_op = st_op_code(so.kind);
        d_disp_st_amo_func = so.amo;
        d_disp_st_size = so.size;
        d_disp_st_pos = (st_before == 0) ? 0 : (st_before == lds.size()) ? 2 : 1;
        disp_slot[2] = so;
        st_used = 1;
      end
      ld_used += lds.size();
    end
  endfunction

  function bit load_ready(tb_op op);
    return op.kind == K_LD && !op.in_pipe && !op.has_value && !op.wait_late && !op.excepted && !op.reported &&
           !op.committed && op.hold_until <= cycle;
  endfunction

  function void split_addr(longint unsigned va, output longint unsigned base, output bit [11:0] off);
    int o;
    o = (offset_mode == 1 || rnd(2) == 0) ? 0 : rnd(4096) - 2048;
    off = o[11:0];
    base = va - longint'(o);
  endfunction

  function void drive_issue();
    for (int p = 0; p < 2; p++) begin
      tb_op cands[$];
      tb_op pick;
      longint unsigned base;
      bit [11:0] off;
      if (raw_issue_v && raw_issue_pipe == p) begin
        d_iss_ld_valid[p] = 1;
        d_iss_ld_thread[p] = raw_issue_thr;
        d_iss_ld_lq_idx[p*5 +: 5] = raw_issue_lq;
        d_iss_ld_base[p*64 +: 64] = PRIV_BASE0;
        d_iss_ld_offset[p*12 +: 12] = 0;
        iss_slot[p] = null;
        continue;
      end
      for (int t = 0; t < 2; t++) begin
        if (flushing[t] || ((pipe_mask[t] >> p) & 1) == 0) continue;
        if (auto_issue[t] && rnd(100) >= issue_pct[t]) continue;
        for (int i = 0; i < robq[t].size(); i++) begin
          tb_op op;
          op = robq[t][i];
          if (!load_ready(op) || op == iss_slot[0]) continue;
          if (!auto_issue[t]) begin
            if (!op.want_issue || (op.want_pipe >= 0 && op.want_pipe != p)) continue;
          end else if (op.pipe_pref >= 0 && op.pipe_pref != p) continue;
          cands.push_back(op);
          if (oldest_first || !auto_issue[t]) break;
        end
      end
      if (cands.size() == 0) continue;
      pick = cands[rnd(cands.size())];
      split_addr(pick.va, base, off);
      d_iss_ld_valid[p] = 1;
      d_iss_ld_thread[p] = pick.thr;
      d_iss_ld_lq_idx[p*5 +: 5] = pick.lq;
      d_iss_ld_base[p*64 +: 64] = base;
      d_iss_ld_offset[p*12 +: 12] = off;
      iss_slot[p] = pick;
    end
    begin
      tb_op cands[$];
      tb_op pick;
      longint unsigned base;
      bit [11:0] off;
      for (int t = 0; t < 2; t++) begin
        if (flushing[t]) continue;
        if (auto_issue[t] && rnd(100) >= issue_pct[t]) continue;
        for (int i = 0; i < robq[t].size(); i++) begin
          tb_op op;
          op = robq[t][i];
          if (op.in_pipe || op.excepted || op.hold_until > cycle) continue;
          if (op.kind == K_ST) begin
            if (op.addr_done) continue;
          end else if (op.kind == K_LR || op.kind == K_SC || op.kind == K_AMO) begin
            if (i != 0 || op.atomic_issued) continue;
          end else continue;
          if (!auto_issue[t] && !op.want_issue) continue;
          cands.push_back(op);
          if (oldest_first || !auto_issue[t]) break;
        end
      end
      if (cands.size() > 0) begin
        pick = cands[rnd(cands.size())];
        split_addr(pick.va, base, off);
        d_st_iss_valid = 1;
        d_st_iss_thread = pick.thr;
        d_st_iss_sq_idx = pick.sq;
        d_st_iss_base = base;
        d_st_iss_offset = off;
        d_st_iss_data = pick.data;
        st_slot = pick;
      end
    end
  endfunction

  function void drive_commit();
    int ld_used, first;
    bit st_used;
    if (raw_commit_v) begin
      d_cmt_ld_valid[0] = 1;
      d_cmt_ld_thread[0] = raw_commit_thr;
      d_cmt_ld_lq_idx[4:0] = raw_commit_lq;
      raw_commit_v = 0;
      raw_commit_now = 1;
      return;
    end
    if (force_cmt_v) begin
      d_cmt_ld_valid[0] = 1;
      d_cmt_ld_thread[0] = force_cmt_ld.thr;
      d_cmt_ld_lq_idx[4:0] = force_cmt_ld.lq;
      cmt_slot[0] = force_cmt_ld;
      d_cmt_st_valid = 1;
      d_cmt_st_thread = force_cmt_st.thr;
      d_cmt_st_sq_idx = force_cmt_st.sq;
      cmt_slot[2] = force_cmt_st;
      force_cmt_cycle = cycle + 1;
      return;
    end
    ld_used = 0;
    st_used = 0;
    first = rnd(2);
    for (int k = 0; k < 2; k++) begin
      int t, ld_first;
      bit flagged;
      tb_op h;
      t = k ^ first;
      if (!auto_commit[t] || flushing[t] || robq[t].size() == 0) continue;
      if (rnd(100) >= commit_pct[t]) continue;
      h = robq[t][0];
      if (h.excepted) continue;
      ld_first = ld_used;
      // A reported load waiting for its flush may still be presented, and must be refused.
      flagged = 0;
      if (h.kind == K_LD && h.reported && commit_flagged_pct > 0 && h.has_value && rnd(100) < commit_flagged_pct) flagged = 1;
      if (h.kind == K_LD) begin
        if (!h.has_value || (h.reported && !flagged) || ld_used >= 2) continue;
        if (flagged) flagged_commits++;
        d_cmt_ld_valid[ld_used] = 1;
        d_cmt_ld_thread[ld_used] = t;
        d_cmt_ld_lq_idx[ld_used*5 +: 5] = h.lq;
        cmt_slot[ld_used] = h;
        ld_used++;
        if (ld_used == 1 && robq[t].size() > 1 && (burst || rnd(4) != 0)) begin
          tb_op h2;
          h2 = robq[t][1];
          if (h2.kind == K_LD && h2.has_value && !h2.reported && !h2.excepted) begin
            d_cmt_ld_valid[1] = 1;
            d_cmt_ld_thread[1] = t;
            d_cmt_ld_lq_idx[9:5] = h2.lq;
            cmt_slot[1] = h2;
            ld_used = 2;
          end
        end
        // The store right behind this cycle's loads commits with them in burst runs, and in
        // random runs that set commit_pair.
        if (!st_used && (burst || commit_pair) && robq[t].size() > ld_used - ld_first) begin
          tb_op hs;
          hs = robq[t][ld_used-ld_first];
          if (hs.kind == K_ST && hs.addr_done && !hs.excepted) begin
            d_cmt_st_valid = 1;
            d_cmt_st_thread = t;
            d_cmt_st_sq_idx = hs.sq;
            cmt_slot[2] = hs;
            st_used = 1;
            if (commit_pair) paired_commits++;
            if (flagged) flagged_pairs++;
          end
        end
      end else begin
        bit ready;
        if (st_used) continue;
        case (h.kind)
          K_ST: ready = h.addr_done;
          K_FENCE: ready = 1;
          default: ready = h.atomic_done || (early_atomic_commit && h.atomic_taken);
        endcase
        if (!ready) continue;
        d_cmt_st_valid = 1;
        d_cmt_st_thread = t;
        d_cmt_st_sq_idx = h.sq;
        cmt_slot[2] = h;
        st_used = 1;

        // loads right behind a store commit with it when commit_pair is set
        if (commit_pair && h.kind == K_ST)
          for (int j = 1; j < robq[t].size() && ld_used < 2; j++) begin
            tb_op hl;
            hl = robq[t][j];
            if (hl.kind != K_LD || !hl.has_value || hl.reported || hl.excepted) break;
            d_cmt_ld_valid[ld_used] = 1;
            d_cmt_ld_thread[ld_used] = t;
            d_cmt_ld_lq_idx[ld_used*5 +: 5] = hl.lq;
            cmt_slot[ld_used] = hl;
            ld_used++;
            store_first_pairs++;
          end
      end
    end
  endfunction

  function void drive_sfence();
    if (sf_q.size() == 0) return;
    d_sfence_valid = 1;
    d_sfence_thread = sf_q[0].thr;
    d_sfence_asid_valid = sf_q[0].asid_valid;
    d_sfence_asid = sf_q[0].asid;
    d_sfence_va_valid = sf_q[0].va_valid;
    d_sfence_va = sf_q[0].va;
  endfunction
endclass
