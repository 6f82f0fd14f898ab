// Testbench files mix int arithmetic with the sized encodings of the shared include.
/* verilator lint_off WIDTH */

package lit_pkg;
  import tb_pkg::*;

`include "lw_defs.vh"

localparam int PORTS = 4;

// DIRECTORY STATES
localparam int D_I   = 0;
localparam int D_S   = 1;
localparam int D_OWN = 2;   // granted E or M

// L2 RECORDS
class lit_txn;
  int port;            // requester, or -1 for a probe round started by the L2
  int op;              // acquire op, or the probe op of an L2 round
  longint unsigned addr;
  longint unsigned line;
  int source;
  int due;
  int state;           // 0 waiting, 1 probing, 2 granting, 3 GrantAck owed
  int probes_left;
  int accept_cycle;
endclass

class lit_gmsg;
  int kind;
  int source;
  int param;
  bit [511:0] data;
  bit first_beat;
  int beats_sent;
  int due;
  lit_txn txn;
endclass

class lit_prb;
  longint unsigned line;
  int op;
  lit_txn txn;
  int sent_cycle;
endclass

// ONE L1 PORT
class lit_port;
  int id;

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

  // channel state
  lit_gmsg gq[$];
  lit_gmsg gcur;
  lit_prb pq[$];
  lit_prb pout[$];
  bit rx_busy; int rx_op; longint unsigned rx_line; int rx_src; int rx_param; bit [255:0] rx_beat0;
  bit src_busy[int];
  longint unsigned wb_line[int];

  // held-message check
  bit h_acq_v; int h_acq_op; longint unsigned h_acq_addr; int h_acq_src;
  bit h_rel_v; int h_rel_op, h_rel_param, h_rel_src; longint unsigned h_rel_addr; bit h_rel_beat;
  bit [255:0] h_rel_data;

  function new(int i);
    id = i;
    reset_state();
  endfunction

  function void reset_state();
    gq.delete();
    gcur = null;
    pq.delete();
    pout.delete();
    rx_busy = 0;
    src_busy.delete();
    wb_line.delete();
    h_acq_v = 0;
    h_rel_v = 0;
    d_acq_ready = 0; d_gnt_valid = 0; d_gnt_op = 0; d_gnt_param = 0; d_gnt_source = 0; d_gnt_beat = 0;
    d_gnt_data = '0; d_rel_ready = 0; d_prb_valid = 0; d_prb_op = 0; d_prb_addr = 0;
  endfunction

  function lit_prb probe_out(longint unsigned line);
    foreach (pout[i]) if (pout[i].line == line) return pout[i];
    return null;
  endfunction
endclass

// BEHAVIOURAL L2
// Inclusive, MESI directory per line, one transaction per line at a time.
class lit_l2;
  int cycle;
  lit_port ports[PORTS];
  bit [511:0] image[longint unsigned];
  bit [7:0] dir[longint unsigned];     // two bits per port
  lit_txn txns[$];

  // knobs
  int lat_min = 4;
  int lat_span = 30;
  int bp_acq = 10;
  int bp_rel = 10;
  int gap_gnt = 10;
  int gap_prb = 10;
  int rack_max = 8;
  int tos_as_ton = 25;       // percent of GetS probes sent as toN
  int gets_s_pct = 20;       // percent of lone GetS granted S
  int gets_m_pct = 10;       // percent of lone GetS granted M
  int round_pm = 0;          // per mille per cycle, a probe round on a watched line
  longint unsigned watch[$];

  // statistics
  int n_acq[3];
  int n_grant_data, n_grant, n_upgrade_data;
  int n_probe[2];
  int n_probe_data;
  int n_release;
  int n_rounds;

  function new();
    for (int p = 0; p < PORTS; p++) ports[p] = new(p);
  endfunction

  function void reset_state();
    for (int p = 0; p < PORTS; p++) ports[p].reset_state();
    txns.delete();
  endfunction

  function void protocol(int p, string msg);
    $fatal(1, "L2 link protocol, port %0d: %s (cycle %0d)", p, msg, cycle);
  endfunction

  // DIRECTORY
  function int get_dir(longint unsigned line, int p);
    if (!dir.exists(line)) return D_I;
    return int'((dir[line] >> (2 * p)) & 8'h3);
  endfunction

  function void set_dir(longint unsigned line, int p, int s);
    bit [7:0] d;
    d = dir.exists(line) ? dir[line] : 8'h0;
    d[2*p +: 2] = 2'(s);
    dir[line] = d;
  endfunction

  function bit [511:0] rd_line(longint unsigned line);
    if (image.exists(line)) return image[line];
    return init_line(line);
  endfunction

  function longint unsigned rd_word(longint unsigned pa);
    bit [511:0] d;
    d = rd_line(pa >> 6);
    return d[(pa & 63) * 8 +: 64];
  endfunction

  // Only while no L1 holds the line.
  function void wr_word(longint unsigned pa, longint unsigned v);
    bit [511:0] d;
    longint unsigned line;
    line = pa >> 6;
    for (int p = 0; p < PORTS; p++) if (get_dir(line, p) != D_I) $fatal(1, "L2 word write to line %h held by port %0d", line << 6, p);
    d = rd_line(line);
    d[(pa & 63) * 8 +: 64] = v;
    image[line] = d;
  endfunction

  function bit line_busy(longint unsigned line);
    foreach (txns[i]) if (txns[i].line == line) return 1;
    return 0;
  endfunction

  function bit idle();
    if (txns.size() != 0) return 0;
    for (int p = 0; p < PORTS; p++)
      if (ports[p].gq.size() != 0 || ports[p].gcur != null || ports[p].pq.size() != 0 || ports[p].pout.size() != 0 ||
          ports[p].rx_busy || ports[p].s_acq_valid || ports[p].s_rel_valid)
        return 0;
    return 1;
  endfunction

  // A probe round of the L2 itself: toN takes the line from every holder, toS from an owner.
  function lit_txn probe_round(longint unsigned line, int op);
    lit_txn t;
    t = new();
    t.port = -1;
    t.op = op;
    t.line = line;
    t.addr = line << 6;
    t.due = cycle;
    t.state = 0;
    t.accept_cycle = cycle;
    txns.push_back(t);
    n_rounds++;
    return t;
  endfunction

  // OBSERVE ONE CYCLE
  function void observe();
    for (int p = 0; p < PORTS; p++) begin
      lit_port q;
      q = ports[p];
      check_held(q);
      if (q.d_gnt_valid && q.s_gnt_ready) grant_beat_taken(q);
      if (q.s_acq_valid && q.d_acq_ready) accept_acquire(q);
      if (q.s_rel_valid && q.d_rel_ready) take_release(q);
      if (q.d_prb_valid && q.s_prb_ready) begin
        lit_prb b;
        b = q.pq.pop_front();
        b.sent_cycle = cycle;
        q.pout.push_back(b);
        n_probe[b.op]++;
      end
    end
    advance();
  endfunction

  function void check_held(lit_port q);
    if (q.h_acq_v && !(q.s_acq_valid && q.s_acq_op == q.h_acq_op && q.s_acq_addr == q.h_acq_addr && q.s_acq_source == q.h_acq_src))
      protocol(q.id, "acquire withdrawn or changed before it was taken");
    if (q.h_rel_v && !(q.s_rel_valid && q.s_rel_op == q.h_rel_op && q.s_rel_param == q.h_rel_param &&
                       q.s_rel_addr == q.h_rel_addr && q.s_rel_source == q.h_rel_src && q.s_rel_beat == q.h_rel_beat &&
                       q.s_rel_data == q.h_rel_data))
      protocol(q.id, "release message withdrawn or changed before it was taken");
    q.h_acq_v = q.s_acq_valid && !q.d_acq_ready;
    q.h_acq_op = q.s_acq_op; q.h_acq_addr = q.s_acq_addr; q.h_acq_src = q.s_acq_source;
    q.h_rel_v = q.s_rel_valid && !q.d_rel_ready;
    q.h_rel_op = q.s_rel_op; q.h_rel_param = q.s_rel_param; q.h_rel_addr = q.s_rel_addr; q.h_rel_src = q.s_rel_source;
    q.h_rel_beat = q.s_rel_beat; q.h_rel_data = q.s_rel_data;
  endfunction

  function void accept_acquire(lit_port q);
    lit_txn t;
    longint unsigned line;
    line = q.s_acq_addr >> 6;
    if (q.s_acq_op > LW_ACQ_UPGRADE) protocol(q.id, $sformatf("acquire op %0d", q.s_acq_op));
    if (q.src_busy.exists(q.s_acq_source)) protocol(q.id, $sformatf("acquire source %0d reused before its last grant beat", q.s_acq_source));
    foreach (txns[i])
      if (txns[i].port == q.id && txns[i].line == line && txns[i].state < 3)
        protocol(q.id, $sformatf("second acquire for line %h before the first was granted", line << 6));
    foreach (q.wb_line[s])
      if (q.wb_line[s] == line && q.probe_out(line) == null)
        protocol(q.id, $sformatf("acquire for line %h while its ReleaseData waits for ReleaseAck", line << 6));
    t = new();
    t.port = q.id;
    t.op = q.s_acq_op;
    t.addr = q.s_acq_addr;
    t.line = line;
    t.source = q.s_acq_source;
    t.due = cycle + lat_min + rnd(lat_span + 1);
    t.state = 0;
    t.accept_cycle = cycle;
    txns.push_back(t);
    q.src_busy[t.source] = 1;
    n_acq[t.op]++;
  endfunction

  function void take_release(lit_port q);
    longint unsigned line;
    line = q.s_rel_addr >> 6;
    if ((q.s_rel_addr & 63) != 0) protocol(q.id, "release address not line aligned");
    if (q.rx_busy) begin
      if (q.s_rel_op != q.rx_op || line != q.rx_line || q.s_rel_beat != 1)
        protocol(q.id, $sformatf("second beat of op %0d line %h expected, got op %0d line %h beat %0d",
                                 q.rx_op, q.rx_line << 6, q.s_rel_op, line << 6, q.s_rel_beat));
      q.rx_busy = 0;
      if (q.rx_op == LW_REL_DATA) release_done(q, line, {q.s_rel_data, q.rx_beat0});
      else probe_answer(q, line, LW_REL_PACKD, q.rx_param, {q.s_rel_data, q.rx_beat0});
      return;
    end
    case (q.s_rel_op)
      LW_REL_DATA, LW_REL_PACKD: begin
        if (q.s_rel_beat != 0) protocol(q.id, "two-beat message starts with beat 1");
        if (q.s_rel_op == LW_REL_DATA) begin
          if (get_dir(line, q.id) != D_OWN) protocol(q.id, $sformatf("ReleaseData for line %h not held in E or M", line << 6));
          if (q.wb_line.exists(q.s_rel_source)) protocol(q.id, $sformatf("ReleaseData source %0d reused before ReleaseAck", q.s_rel_source));
          if (q.s_rel_param != 0) protocol(q.id, "ReleaseData with nonzero param");
          q.wb_line[q.s_rel_source] = line;
        end
        q.rx_busy = 1; q.rx_op = q.s_rel_op; q.rx_line = line; q.rx_src = q.s_rel_source; q.rx_param = q.s_rel_param;
        q.rx_beat0 = q.s_rel_data;
      end
      LW_REL_PACK: probe_answer(q, line, LW_REL_PACK, q.s_rel_param, '0);
      default: begin
        lit_txn t;
        t = null;
        foreach (txns[i]) if (txns[i].port == q.id && txns[i].line == line && txns[i].state == 3) begin t = txns[i]; break; end
        if (t == null) protocol(q.id, $sformatf("GrantAck for line %h with no grant finished", line << 6));
        if (t.source != q.s_rel_source) protocol(q.id, $sformatf("GrantAck for line %h carries source %0d, the grant used %0d", line << 6, q.s_rel_source, t.source));
        foreach (txns[i]) if (txns[i] == t) begin txns.delete(i); break; end
      end
    endcase
  endfunction

  function void release_done(lit_port q, longint unsigned line, bit [511:0] d);
    lit_gmsg g;
    image[line] = d;
    set_dir(line, q.id, D_I);
    n_release++;
    g = new();
    g.kind = LW_GNT_RACK;
    g.source = q.rx_src;
    g.due = cycle + 1 + rnd(rack_max);
    q.gq.push_back(g);
  endfunction

  function void probe_answer(lit_port q, longint unsigned line, int op, int param, bit [511:0] d);
    lit_prb b;
    int held;
    b = q.probe_out(line);
    if (b == null) protocol(q.id, $sformatf("probe answer for line %h with no probe outstanding", line << 6));
    held = get_dir(line, q.id);
    if (param > 1) protocol(q.id, $sformatf("probe answer param %0d", param));
    if (b.op == LW_PRB_TON && param != 0) protocol(q.id, $sformatf("toN of line %h answered with param %0d", line << 6, param));
    if (op == LW_REL_PACKD && held != D_OWN) protocol(q.id, $sformatf("ProbeAckData for line %h not held in E or M", line << 6));
    if (held == D_I && param != 0) protocol(q.id, $sformatf("probe answer keeps S of line %h, which was not granted", line << 6));
    if (op == LW_REL_PACKD) begin
      image[line] = d;
      n_probe_data++;
    end
    if (held != D_I) set_dir(line, q.id, param == 1 ? D_S : D_I);
    foreach (q.pout[i]) if (q.pout[i] == b) begin q.pout.delete(i); break; end
    b.txn.probes_left--;
  endfunction

  function void grant_beat_taken(lit_port q);
    lit_gmsg g;
    lit_txn t;
    g = q.gcur;
    g.beats_sent++;
    if (g.kind == LW_GNT_RACK) begin
      q.wb_line.delete(g.source);
      q.gcur = null;
      return;
    end
    if (g.kind == LW_GNT_DATA && g.beats_sent < 2) return;
    t = g.txn;
    q.src_busy.delete(t.source);
    set_dir(t.line, q.id, g.param == 1 ? D_S : D_OWN);
    t.state = 3;
    q.gcur = null;
  endfunction

  // TRANSACTIONS
  function void advance();
    bit head[longint unsigned];
    lit_txn done[$];
    foreach (txns[i]) begin
      lit_txn t;
      t = txns[i];
      if (head.exists(t.line)) continue;
      head[t.line] = 1;
      if (t.state == 0 && t.due <= cycle) start_probes(t);
      if (t.state == 1 && t.probes_left == 0) begin
        if (t.port < 0) done.push_back(t);
        else start_grant(t);
      end
    end
    foreach (done[k]) foreach (txns[i]) if (txns[i] == done[k]) begin txns.delete(i); break; end
  endfunction

  function void start_probes(lit_txn t);
    t.state = 1;
    t.probes_left = 0;
    for (int p = 0; p < PORTS; p++) begin
      int s, op;
      if (p == t.port) continue;
      s = get_dir(t.line, p);
      op = -1;
      if (t.port < 0) begin
        if (t.op == LW_PRB_TON && s != D_I) op = LW_PRB_TON;
        if (t.op == LW_PRB_TOS && s == D_OWN) op = LW_PRB_TOS;
      end else if (t.op == LW_ACQ_GETS) begin
        if (s == D_OWN) op = (rnd(100) < tos_as_ton) ? LW_PRB_TON : LW_PRB_TOS;
      end else if (s != D_I) op = LW_PRB_TON;
      if (op >= 0) begin
        lit_prb b;
        b = new();
        b.line = t.line;
        b.op = op;
        b.txn = t;
        ports[p].pq.push_back(b);
        t.probes_left++;
      end
    end
  endfunction

  function void start_grant(lit_txn t);
    lit_gmsg g;
    bit others;
    int mine;
    others = 0;
    for (int p = 0; p < PORTS; p++) if (p != t.port && get_dir(t.line, p) != D_I) others = 1;
    mine = get_dir(t.line, t.port);
    g = new();
    g.txn = t;
    g.source = t.source;
    g.due = cycle;
    g.kind = LW_GNT_DATA;
    g.first_beat = t.addr[5];
    case (t.op)
      LW_ACQ_GETS: begin
        int r;
        r = rnd(100);
        if (others) g.param = 1;
        else if (r < gets_s_pct) g.param = 1;
        else if (r < gets_s_pct + gets_m_pct) g.param = 3;
        else g.param = 2;
      end
      LW_ACQ_GETM: g.param = 3;
      default: begin
        if (mine == D_OWN) protocol(t.port, $sformatf("Upgrade for line %h held in E or M", t.line << 6));
        g.param = 3;
        if (mine == D_S) g.kind = LW_GNT_GRANT;
        else n_upgrade_data++;
      end
    endcase
    if (g.kind == LW_GNT_DATA) begin
      g.data = rd_line(t.line);
      n_grant_data++;
    end else n_grant++;
    t.state = 2;
    ports[t.port].gq.push_back(g);
  endfunction

  // DRIVE NEXT CYCLE
  function void drive();
    for (int p = 0; p < PORTS; p++) begin
      lit_port q;
      q = ports[p];
      q.d_acq_ready = rnd(100) >= bp_acq;
      q.d_rel_ready = rnd(100) >= bp_rel;
      if (!(q.d_prb_valid && !q.s_prb_ready)) begin
        q.d_prb_valid = 0;
        if (q.pq.size() > 0 && rnd(100) >= gap_prb) begin
          q.d_prb_valid = 1;
          q.d_prb_op = q.pq[0].op;
          q.d_prb_addr = q.pq[0].line << 6;
        end
      end
      drive_grant(q);
    end
    if (round_pm > 0 && watch.size() > 0 && rnd(1000) < round_pm) begin
      longint unsigned line;
      line = watch[rnd(watch.size())];
      if (!line_busy(line)) void'(probe_round(line, rnd(2) ? LW_PRB_TON : LW_PRB_TOS));
    end
  endfunction

  // The two beats of a GrantData go back to back, the critical beat first.
  function void drive_grant(lit_port q);
    if (q.d_gnt_valid && !q.s_gnt_ready) return;
    q.d_gnt_valid = 0;
    if (q.gcur == null) begin
      if (rnd(100) < gap_gnt) return;
      foreach (q.gq[i]) if (q.gq[i].due <= cycle) begin
        q.gcur = q.gq[i];
        q.gq.delete(i);
        break;
      end
      if (q.gcur == null) return;
    end
    q.d_gnt_valid = 1;
    q.d_gnt_op = q.gcur.kind;
    q.d_gnt_source = q.gcur.source;
    q.d_gnt_param = (q.gcur.kind == LW_GNT_RACK) ? 0 : q.gcur.param;
    q.d_gnt_beat = 0;
    q.d_gnt_data = '0;
    if (q.gcur.kind == LW_GNT_DATA) begin
      bit b;
      b = q.gcur.beats_sent == 0 ? q.gcur.first_beat : !q.gcur.first_beat;
      q.d_gnt_beat = b;
      q.d_gnt_data = b ? q.gcur.data[511:256] : q.gcur.data[255:0];
    end
  endfunction
endclass

// SHAPE TABLE
typedef struct {
  int thr;
  int code;
  int loc;
  int dest;
  int value;
} lit_op_t;

class lit_shape;
  string name;
  int threads, locs, regs;
  string names[$];
  lit_op_t ops[$];
  bit allowed[string];
endclass

function automatic void read_table(string path, ref lit_shape shapes[$]);
  int fd, n;
  string line, word;
  lit_shape s;
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open the litmus table %s", path);
  s = null;
  while ($fgets(line, fd)) begin
    if (line.len() == 0 || line[0] == "#") continue;
    n = $sscanf(line, "%s", word);
    if (n != 1) continue;
    if (word == "shape") begin
      string nm;
      int a, b, c;
      if ($sscanf(line, "shape %s %d %d %d", nm, a, b, c) != 4) $fatal(1, "litmus table: cannot read '%s'", line);
      s = new();
      s.name = nm; s.threads = a; s.locs = b; s.regs = c;
    end else if (s == null) begin
      $fatal(1, "litmus table: '%s' before a shape line", line);
    end else if (word == "names") begin
      string rest, w;
      int pos;
      rest = line.substr(6, line.len() - 1);
      pos = 0;
      for (int i = 0; i < s.regs + s.locs; i++) begin
        w = "";
        while (pos < rest.len() && (rest[pos] == " " || rest[pos] == "\n")) pos++;
        while (pos < rest.len() && rest[pos] != " " && rest[pos] != "\n") begin w = {w, string'(rest[pos])}; pos++; end
        if (w == "") $fatal(1, "litmus table: short names line for %s", s.name);
        s.names.push_back(w);
      end
    end else if (word == "op") begin
      lit_op_t o;
      if ($sscanf(line, "op %d %d %d %d %d", o.thr, o.code, o.loc, o.dest, o.value) != 5) $fatal(1, "litmus table: cannot read '%s'", line);
      s.ops.push_back(o);
    end else if (word == "allow") begin
      string key, w;
      int pos, v;
      string rest;
      key = "";
      rest = line.substr(6, line.len() - 1);
      for (int i = 0; i < s.regs + s.locs; i++) begin
        if ($sscanf(rest, "%d", v) != 1) $fatal(1, "litmus table: short allow line for %s", s.name);
        key = {key, $sformatf("%0d ", v)};
        pos = 0;
        while (pos < rest.len() && rest[pos] == " ") pos++;
        while (pos < rest.len() && rest[pos] != " ") pos++;
        rest = (pos < rest.len()) ? rest.substr(pos, rest.len() - 1) : "";
      end
      s.allowed[key] = 1;
    end else if (word == "end") begin
      if (s.allowed.num() == 0) $fatal(1, "litmus table: shape %s allows nothing", s.name);
      shapes.push_back(s);
      s = null;
    end else $fatal(1, "litmus table: unknown line '%s'", line);
  end
  $fclose(fd);
  if (shapes.size() == 0) $fatal(1, "litmus table %s holds no shape", path);
endfunction

endpackage
