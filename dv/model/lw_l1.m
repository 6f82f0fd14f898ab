const
  NLOAD:      3;   -- loads of thread 0, in program order
  MAXV:       2;   -- writes to the line in one run
  VIS_CYCLES: 2;   -- MSHR stays searchable after the tag write

type
  LoadId:     0..NLOAD-1;
  Pick:       0..NLOAD;   -- NLOAD means no issue
  Ver:        0..MAXV;
  Budget:     0..MAXV;
  PipeId:     0..1;
  Beats:      0..2;
  Visible:    0..VIS_CYCLES;
  CacheState: enum { ST_I, ST_S, ST_E, ST_M };
  LqState:    enum { LQ_WAIT, LQ_ISSUED, LQ_TARGET, LQ_DONE };
  Outcome:    enum { OUT_DATA, OUT_TARGET, OUT_REPLAY };
  AcqOp:      enum { OP_GETS, OP_GETM, OP_UPGRADE };
  MshrPhase:  enum { MS_NONE, MS_SETTLE, MS_SENT, MS_HELD, MS_FILL, MS_BANKS, MS_INST, MS_VISIBLE };
  ProbePhase: enum { PR_NONE, PR_LOOKUP, PR_HAVE, PR_READ };
  DrainPhase: enum { DR_NONE, DR_READY, DR_HAVE, DR_WRITE, DR_MISS, DR_FILL };
  WbPhase:    enum { WB_NONE, WB_READ, WB_QUEUED, WB_SENT };
  PfPhase:    enum { PF_NONE, PF_ALLOC };
  Event:      enum { EV_NONE, EV_GRANT_S, EV_GRANT_E, EV_GRANT_M, EV_BEAT, EV_PROBE_S, EV_PROBE_N,
                     EV_WRITE, EV_EVICT, EV_COMMIT_FULL, EV_COMMIT_PARTIAL, EV_RELEASE, EV_RELEASE_ACK,
                     EV_PREFETCH, EV_EVICT_PREFETCH, EV_LATE_BUSY };

  LoadRec: record
    state: LqState;
    ver:   Ver;
    flag:  boolean;
  end;

  Stage: record
    valid:   boolean;
    id:      LoadId;
    hit:     boolean;
    ver:     Ver;
    outcome: Outcome;
  end;

var
  -- LOAD QUEUE AND PIPES
  lq:       array [LoadId] of LoadRec;
  s2:       array [PipeId] of Stage;
  s3:       array [PipeId] of Stage;
  s4:       array [PipeId] of Stage;
  ntf_prev: boolean;

  -- ONE WAY OF ONE SET
  arr_st:   CacheState;
  arr_ver:  Ver;

  -- MSHR AND FILL BUFFER
  m_phase:  MshrPhase;
  m_op:     AcqOp;
  m_state:  CacheState;
  m_data:   boolean;
  m_beats:  Beats;
  m_ver:    Ver;
  m_target: array [LoadId] of boolean;
  m_store:  boolean;
  m_lost:   boolean;
  m_vis:    Visible;
  m_acked:  boolean;
  m_held:   boolean;   -- grant went through the holding register
  m_pf:     boolean;   -- prefetch GetS, allocated with no target
  m_merged: boolean;   -- a demand load became a target of the prefetch

  -- WRITE-BACK ENTRY OF THE LINE
  wb_phase: WbPhase;
  wb_ver:   Ver;

  -- PREFETCH REQUEST
  pf_phase:  PfPhase;
  pf_victim: boolean;   -- the line was chosen as a victim in the lookup's cycle

  -- PROBE ENGINE
  p_phase:  ProbePhase;
  p_to_n:   boolean;
  p_st:     CacheState;
  p_ver:    Ver;

  -- DRAIN OF THE OTHER THREAD
  d_phase:   DrainPhase;
  d_partial: boolean;
  d_st:      CacheState;

  -- L2 AND OTHER CORES
  l2_granted:  boolean;
  ghost:       Ver;
  writes_left: Budget;

function Beat(k: LoadId): Beats;
begin
  return k % 2;
end;

function BeatHere(k: LoadId): boolean;
begin
  return m_phase != MS_NONE & m_data & m_beats > Beat(k);
end;

function NoTarget(): boolean;
begin
  return forall k: LoadId do !m_target[k] endforall;
end;

function TargetReady(): boolean;
begin
  return exists k: LoadId do m_target[k] & BeatHere(k) endexists;
end;

-- From the acquire to its GrantAck
function Acquiring(): boolean;
begin
  switch m_phase
  case MS_SENT, MS_HELD, MS_FILL, MS_BANKS, MS_INST:
    return true;
  case MS_VISIBLE:
    return !m_acked;
  else
    return false;
  endswitch;
end;

-- A prefetch request comes last on the maintenance port.
function PrefetchLookup(): boolean;
begin
  return pf_phase = PF_NONE & p_phase != PR_LOOKUP &
         !(d_phase = DR_READY & p_phase != PR_HAVE & p_phase != PR_READ);
end;

function Committable(k: LoadId): boolean;
begin
  return forall j: LoadId do j <= k -> !lq[j].flag endforall;
end;

procedure ClearStage(var stage: Stage);
begin
  stage.valid := false;
  undefine stage.id;
  undefine stage.hit;
  undefine stage.ver;
  undefine stage.outcome;
end;

procedure FreeMshr();
begin
  m_phase := MS_NONE;
  undefine m_op;
  undefine m_state;
  undefine m_data;
  undefine m_beats;
  undefine m_ver;
  for k: LoadId do m_target[k] := false; end;
  m_store := false;
  undefine m_lost;
  undefine m_vis;
  undefine m_acked;
  undefine m_held;
  m_pf := false;
  undefine m_merged;
end;

procedure NewMshr(op: AcqOp);
begin
  if m_phase != MS_NONE then
    error "a second MSHR for the line";
  end;
  m_phase := MS_SETTLE;
  m_op := op;
  m_lost := false;
  m_data := false;
  m_beats := 0;
end;

startstate
begin
  for k: LoadId do
    lq[k].state := LQ_WAIT;
    undefine lq[k].ver;
    lq[k].flag := false;
  end;
  for p: PipeId do
    ClearStage(s2[p]);
    ClearStage(s3[p]);
    ClearStage(s4[p]);
  end;
  ntf_prev := false;
  arr_st := ST_I;
  undefine arr_ver;
  FreeMshr();
  wb_phase := WB_NONE;
  undefine wb_ver;
  pf_phase := PF_NONE;
  undefine pf_victim;
  p_phase := PR_NONE;
  undefine p_to_n;
  undefine p_st;
  undefine p_ver;
  d_phase := DR_NONE;
  undefine d_partial;
  undefine d_st;
  l2_granted := false;
  ghost := 0;
  writes_left := MAXV;
end;

ruleset issue0: Pick; issue1: Pick; ev: Event; fb_free: boolean do
rule "cycle"
  -- ENVIRONMENT CHOICES
  (ev = EV_NONE |
   ((ev = EV_GRANT_S | ev = EV_GRANT_E) & m_phase = MS_SENT & m_op = OP_GETS & p_phase = PR_NONE) |
   (ev = EV_GRANT_M & m_phase = MS_SENT & m_op != OP_GETS & p_phase = PR_NONE) |
   (ev = EV_BEAT & m_phase = MS_FILL & m_beats = 1) |
   (ev = EV_BEAT & m_phase = MS_HELD & m_data & fb_free) |
   ((ev = EV_PROBE_S | ev = EV_PROBE_N) & p_phase = PR_NONE & !l2_granted) |
   (ev = EV_WRITE & arr_st = ST_I & p_phase = PR_NONE & !l2_granted & writes_left > 0 &
    (wb_phase = WB_NONE | wb_phase = WB_SENT)) |
   -- The way of an Upgrade counts as reserved from the cycle the store miss allocates.
   ((ev = EV_EVICT | (ev = EV_EVICT_PREFETCH & PrefetchLookup())) &
    arr_st != ST_I & (arr_st != ST_M | wb_phase = WB_NONE) & m_phase = MS_NONE &
    p_phase != PR_HAVE & p_phase != PR_READ & d_phase != DR_HAVE & d_phase != DR_WRITE &
    !(d_phase = DR_MISS & d_st = ST_S)) |
   ((ev = EV_COMMIT_FULL | ev = EV_COMMIT_PARTIAL) & d_phase = DR_NONE & writes_left > 0) |
   (ev = EV_RELEASE & wb_phase = WB_QUEUED) |
   (ev = EV_RELEASE_ACK & wb_phase = WB_SENT) |
   -- A request that finds the line, an MSHR or a write-back entry is dropped with no effect.
   (ev = EV_PREFETCH & PrefetchLookup() & arr_st = ST_I & m_phase = MS_NONE & wb_phase = WB_NONE) |
   -- Another line's target or an atomic answer takes the late port.
   (ev = EV_LATE_BUSY & TargetReady())) &
  -- Other lines' fills may hold every fill buffer. The choice is made only where it matters.
  (fb_free | m_phase = MS_HELD |
   (m_phase = MS_SENT & (ev = EV_GRANT_S | ev = EV_GRANT_E | ev = EV_GRANT_M))) &
  -- ISSUE CHOICES
  -- The pipes are alike, so a load issued alone takes pipe 0 and two go in load order.
  (issue1 = NLOAD | issue0 < issue1) &
  (issue0 = NLOAD | lq[issue0].state = LQ_WAIT) &
  (issue1 = NLOAD | lq[issue1].state = LQ_WAIT) &
  (issue0 = NLOAD | forall p: PipeId do
     !(s2[p].valid & s2[p].id = issue0) & !(s3[p].valid & s3[p].id = issue0) &
     !(s4[p].valid & s4[p].id = issue0) endforall) &
  (issue1 = NLOAD | forall p: PipeId do
     !(s2[p].valid & s2[p].id = issue1) & !(s3[p].valid & s3[p].id = issue1) &
     !(s4[p].valid & s4[p].id = issue1) endforall)
==>
var
  next_st:     CacheState;
  next_ver:    Ver;
  next_ghost:  Ver;
  writers:     0..4;
  notify:      boolean;
  drain_pin:   boolean;
  probe_pin:   boolean;
  probe_look:  boolean;
  mshr_busy:   boolean;
  drain_write: boolean;
  probe_done:  boolean;
  allocate:    boolean;
  store_alloc: boolean;
  store_write: boolean;
  drain_look:  boolean;
  next_wb:     WbPhase;
  merge:       boolean;
  late:        Pick;
  new_s4:      array [PipeId] of Stage;
  new_target:  array [LoadId] of boolean;
begin
  next_st := arr_st;
  if isundefined(arr_ver) then
    undefine next_ver;
  else
    next_ver := arr_ver;
  end;
  next_ghost := ghost;
  writers := 0;
  notify := false;
  drain_pin := (d_phase = DR_HAVE & (d_st = ST_M | d_st = ST_E)) | d_phase = DR_WRITE;
  probe_pin := p_phase = PR_HAVE | p_phase = PR_READ;
  probe_look := p_phase = PR_LOOKUP;
  drain_look := d_phase = DR_READY & !probe_look & !probe_pin;
  mshr_busy := m_phase != MS_NONE;
  next_wb := wb_phase;
  drain_write := false;
  probe_done := false;
  store_alloc := false;
  store_write := false;

  -- ARRAY WRITERS
  -- Eviction by another line's refill takes the way at once. A dirty line moves to the
  -- write-back entry, whose read-out takes the next cycle.
  if ev = EV_EVICT | ev = EV_EVICT_PREFETCH then
    if arr_st = ST_M then
      next_wb := WB_READ;
      wb_ver := arr_ver;
    end;
    next_st := ST_I;
    writers := writers + 1;
    notify := true;
  end;

  -- The drain writes a line it found in M or E.
  if (d_phase = DR_HAVE & (d_st = ST_M | d_st = ST_E) & !d_partial) | d_phase = DR_WRITE then
    if arr_st != ST_M & arr_st != ST_E then
      error "drain writes a line that is not held";
    end;
    drain_write := true;
    next_ghost := ghost + 1;
    next_ver := next_ghost;
    next_st := ST_M;
    writers := writers + 1;
    notify := true;
  end;

  -- The probe answers from its own lookup once the drain has let go. A line that has
  -- left the array for the write-back entry is answered from the entry after its read-out,
  -- and a release not yet sent is dropped.
  if p_phase = PR_HAVE & !drain_pin & p_st != ST_M then
    if arr_st = ST_M then
      error "probe answers ProbeAck for a dirty line";
    end;
    if p_st = ST_I & wb_phase = WB_QUEUED then
      if wb_ver != ghost then
        error "ProbeAckData carries a stale value";
      end;
      next_wb := WB_NONE;
      probe_done := true;
    elsif !(p_st = ST_I & wb_phase = WB_READ) then
      probe_done := true;
    end;
  end;
  if p_phase = PR_READ then
    if p_ver != ghost then
      error "ProbeAckData carries a stale value";
    end;
    probe_done := true;
  end;
  if probe_done & p_st != ST_I then
    next_st := p_to_n ? ST_I : ST_S;
    writers := writers + 1;
    notify := true;
  end;

  -- Install and store target.
  if m_phase = MS_BANKS then
    next_ver := m_ver;
  end;
  if m_phase = MS_INST then
    next_st := m_state;
    writers := writers + 1;
  end;
  if m_phase = MS_VISIBLE & m_store & NoTarget() then
    if arr_st != ST_M then
      error "store target writes a line that is not in M";
    end;
    store_write := true;
    next_ghost := ghost + 1;
    next_ver := next_ghost;
    writers := writers + 1;
    notify := true;
  end;

  if writers > 1 then
    error "two writes to one way in one cycle";
  end;

  -- LOAD QUEUE FLAGS
  -- A notification counts in its own cycle and the next one, and also catches loads in S2.
  if notify | ntf_prev then
    for k: LoadId do
      if (lq[k].state != LQ_WAIT |
          exists p: PipeId do s2[p].valid & s2[p].id = k endexists) &
         exists j: LoadId do j < k & lq[j].state != LQ_DONE endexists then
        lq[k].flag := true;
      end;
    end;
  end;

  -- S4 RESPONSE
  for p: PipeId do
    if s4[p].valid then
      switch s4[p].outcome
      case OUT_DATA:
        lq[s4[p].id].state := LQ_DONE;
        lq[s4[p].id].ver := s4[p].ver;
      case OUT_TARGET:
        lq[s4[p].id].state := LQ_TARGET;
      case OUT_REPLAY:
        lq[s4[p].id].state := LQ_WAIT;
      endswitch;
    end;
  end;

  -- LATE PORT
  late := NLOAD;
  if ev != EV_LATE_BUSY then
    for k: LoadId do
      if late = NLOAD & m_target[k] & BeatHere(k) then
        late := k;
      end;
    end;
  end;
  for k: LoadId do new_target[k] := m_target[k]; end;
  if late != NLOAD then
    lq[late].state := LQ_DONE;
    lq[late].ver := m_ver;
    new_target[late] := false;
  end;

  -- S3 OUTCOME AND MSHR REQUESTS
  allocate := false;
  merge := false;
  for p: PipeId do
    new_s4[p] := s3[p];
    if s3[p].valid then
      if s3[p].hit then
        new_s4[p].outcome := OUT_DATA;
      elsif BeatHere(s3[p].id) then
        new_s4[p].outcome := OUT_DATA;
        new_s4[p].ver := m_ver;
      else
        new_s4[p].outcome := OUT_TARGET;
        undefine new_s4[p].ver;
        new_target[s3[p].id] := true;
        if m_phase = MS_NONE then
          allocate := true;
        else
          merge := true;
          if !m_data & (m_phase = MS_INST | m_phase = MS_VISIBLE) then
            error "load merges into an MSHR that brings no data";
          end;
        end;
      end;
    end;
  end;

  -- S2 AND S1
  for p: PipeId do
    if s2[p].valid then
      s3[p] := s2[p];
      if s2[p].hit then
        s3[p].ver := arr_ver;
      end;
      if lq[s2[p].id].state = LQ_WAIT then
        lq[s2[p].id].state := LQ_ISSUED;
      end;
    else
      ClearStage(s3[p]);
    end;
    s4[p] := new_s4[p];
  end;
  for p: PipeId do
    ClearStage(s2[p]);
  end;
  if issue0 != NLOAD then
    s2[0].valid := true;
    s2[0].id := issue0;
    s2[0].hit := arr_st != ST_I;
  end;
  if issue1 != NLOAD then
    s2[1].valid := true;
    s2[1].id := issue1;
    s2[1].hit := arr_st != ST_I;
  end;

  -- MSHR
  for k: LoadId do m_target[k] := new_target[k]; end;
  if merge & m_pf then
    m_merged := true;
  end;
  switch m_phase
  case MS_NONE:
  -- The acquire waits while a write-back entry holds the line, checked as it is sent.
  case MS_SETTLE:
    if wb_phase = WB_NONE then
      m_phase := MS_SENT;
    end;
  case MS_SENT:
    if ev = EV_GRANT_S | ev = EV_GRANT_E | ev = EV_GRANT_M then
      l2_granted := true;
      m_state := ev = EV_GRANT_S ? ST_S : (ev = EV_GRANT_E ? ST_E : ST_M);
      m_data := !(m_op = OP_UPGRADE & !m_lost);
      if m_data then
        m_ver := ghost;
      end;
      m_held := !fb_free;
      if !fb_free then
        m_phase := MS_HELD;
      elsif m_data then
        m_beats := 1;
        m_phase := MS_FILL;
      else
        m_phase := MS_INST;
      end;
    end;
  -- A held grant is handled as if it had just arrived. The second beat may be taken
  -- from the channel in the same cycle.
  case MS_HELD:
    if fb_free then
      if m_data then
        m_beats := ev = EV_BEAT ? 2 : 1;
        m_phase := MS_FILL;
      else
        m_phase := MS_INST;
      end;
    end;
  case MS_FILL:
    if m_beats = 2 then
      m_phase := MS_BANKS;
      undefine m_held;
    elsif ev = EV_BEAT then
      m_beats := 2;
    end;
  case MS_BANKS:
    m_phase := MS_INST;
  case MS_INST:
    m_phase := MS_VISIBLE;
    m_vis := VIS_CYCLES;
    m_acked := false;
    undefine m_held;
  case MS_VISIBLE:
    if store_write then
      m_store := false;
    end;
    if !m_acked & !m_store & NoTarget() then
      m_acked := true;
      l2_granted := false;
    end;
    if m_vis > 1 then
      m_vis := m_vis - 1;
    elsif m_acked then
      FreeMshr();
    end;
  endswitch;
  if allocate then
    if arr_st != ST_I then
      error "second MSHR for a line that is in the array";
    end;
    NewMshr(OP_GETS);
  end;

  -- PROBE ENGINE
  switch p_phase
  case PR_NONE:
    if ev = EV_PROBE_S | ev = EV_PROBE_N then
      p_phase := PR_LOOKUP;
      p_to_n := ev = EV_PROBE_N;
    end;
  -- A probe that meets the drain's pin looks the line up again once the pin drops,
  -- because a partial write sets M after the lookup.
  case PR_LOOKUP:
    if !drain_pin then
      p_st := next_st;
      p_phase := PR_HAVE;
    end;
  case PR_HAVE:
    if drain_pin then
      p_phase := PR_LOOKUP;
      undefine p_st;
    elsif p_st = ST_M then
      p_ver := arr_ver;
      p_phase := PR_READ;
    end;
  case PR_READ:
  endswitch;
  if probe_done then
    if p_to_n & p_st != ST_I & m_phase != MS_NONE & m_op = OP_UPGRADE then
      m_lost := true;
    end;
    p_phase := PR_NONE;
    undefine p_to_n;
    undefine p_st;
    undefine p_ver;
  end;

  -- DRAIN
  switch d_phase
  case DR_NONE:
    if ev = EV_COMMIT_FULL | ev = EV_COMMIT_PARTIAL then
      d_phase := DR_READY;
      d_partial := ev = EV_COMMIT_PARTIAL;
      writes_left := writes_left - 1;
    end;
  case DR_READY:
    -- The probe has the lookup port first, and the drain never starts on a line it pinned.
    if drain_look then
      d_st := next_st;
      d_phase := DR_HAVE;
    end;
  case DR_HAVE:
    if d_st = ST_M | d_st = ST_E then
      if d_partial then
        d_phase := DR_WRITE;
      else
        d_phase := DR_NONE;
      end;
    else
      d_phase := DR_MISS;
    end;
  case DR_WRITE:
    d_phase := DR_NONE;
  case DR_MISS:
    -- A store miss is refused while any MSHR holds the line, also one allocated this cycle.
    -- A refused store miss looks the line up again, because that MSHR may install it.
    if mshr_busy | allocate then
      d_phase := DR_READY;
      undefine d_st;
    else
      if d_st = ST_I & arr_st != ST_I then
        error "GetM for a line that is in the array";
      end;
      NewMshr(d_st = ST_S ? OP_UPGRADE : OP_GETM);
      -- The L2 answers with GrantData once a probe has taken the S copy.
      m_lost := next_st != ST_S;
      m_store := true;
      store_alloc := true;
      d_phase := DR_FILL;
    end;
  case DR_FILL:
    if store_write then
      d_phase := DR_NONE;
    end;
  endswitch;
  if d_phase = DR_NONE then
    undefine d_partial;
    undefine d_st;
  end;

  -- PREFETCH
  -- A victim choice of the line in the lookup's cycle shows as a miss, so it is
  -- registered and the request dropped.
  switch pf_phase
  case PF_NONE:
    if (ev = EV_PREFETCH | ev = EV_EVICT_PREFETCH) &
       next_st = ST_I & !mshr_busy & wb_phase = WB_NONE then
      pf_phase := PF_ALLOC;
      pf_victim := ev = EV_EVICT_PREFETCH;
    end;
  -- The store side has the allocation port first, and the same-line search applies.
  case PF_ALLOC:
    if !pf_victim & wb_phase = WB_NONE & ev != EV_EVICT & ev != EV_EVICT_PREFETCH &
       !mshr_busy & !allocate & !store_alloc then
      if arr_st != ST_I then
        error "prefetch MSHR for a line that is in the array";
      end;
      NewMshr(OP_GETS);
      m_pf := true;
      m_merged := false;
    end;
    pf_phase := PF_NONE;
    undefine pf_victim;
  endswitch;

  -- WRITE-BACK ENTRY
  -- The L2 takes ReleaseData when it likes, unless a probe has dropped it first.
  switch wb_phase
  case WB_NONE:
  case WB_READ:
    next_wb := WB_QUEUED;
  case WB_QUEUED:
    if next_wb = WB_QUEUED & ev = EV_RELEASE then
      next_wb := WB_SENT;
    end;
  case WB_SENT:
    if ev = EV_RELEASE_ACK then
      next_wb := WB_NONE;
    end;
  endswitch;
  wb_phase := next_wb;
  if wb_phase = WB_NONE | wb_phase = WB_SENT then
    undefine wb_ver;
  end;

  -- OTHER CORES
  if ev = EV_WRITE then
    next_ghost := ghost + 1;
    writes_left := writes_left - 1;
  end;

  -- The banks of a line that has left are read only by a load that hit in S1, or
  -- written ahead of the tag by an install, so their old value is forgotten otherwise.
  arr_st := next_st;
  if isundefined(next_ver) |
     (arr_st = ST_I & m_phase != MS_INST &
      !exists p: PipeId do s2[p].valid & s2[p].hit endexists) then
    undefine arr_ver;
  else
    arr_ver := next_ver;
  end;
  ghost := next_ghost;
  ntf_prev := notify;
end;
end;

-- CHECKS
invariant "loads of one thread see the line in order"
  forall j: LoadId do forall k: LoadId do
    (j < k & lq[j].state = LQ_DONE & lq[k].state = LQ_DONE & Committable(k)) ->
      lq[j].ver <= lq[k].ver
  endforall endforall;

invariant "a valid line holds the newest value"
  arr_st != ST_I & m_phase != MS_BANKS -> arr_ver = ghost;

invariant "a write-back entry holds the newest value until its release is sent"
  (wb_phase = WB_READ | wb_phase = WB_QUEUED) -> wb_ver = ghost;

invariant "no line is acquired while it is being released"
  Acquiring() -> wb_phase = WB_NONE;

invariant "GrantAck waits for every target"
  (m_phase = MS_VISIBLE & m_acked) -> (NoTarget() & !m_store);

liveness "every load is answered and every unit goes idle"
  forall k: LoadId do lq[k].state = LQ_DONE endforall &
  m_phase = MS_NONE & p_phase = PR_NONE & d_phase = DR_NONE &
  wb_phase = WB_NONE & pf_phase = PF_NONE;

cover "a load in S2 is flagged by a probe"
  p_phase = PR_NONE & exists p: PipeId do s3[p].valid & lq[s3[p].id].flag endexists;

cover "a load hits the fill buffer after the install"
  m_phase = MS_VISIBLE & exists p: PipeId do s4[p].valid & s4[p].outcome = OUT_DATA & !s3[p].valid endexists;

cover "probe waits for the drain"
  p_phase = PR_LOOKUP & (d_phase = DR_HAVE | d_phase = DR_WRITE);

cover "a flag saves a younger load that saw an older value"
  exists j: LoadId do exists k: LoadId do
    j < k & lq[j].state = LQ_DONE & lq[k].state = LQ_DONE & lq[k].flag & lq[j].ver > lq[k].ver
  endexists endexists;

cover "an Upgrade gets GrantData after its copy was probed away"
  m_phase = MS_FILL & m_op = OP_UPGRADE;

cover "a held GrantData is handled"
  m_phase = MS_FILL & m_held;

cover "a load is answered from a beat that was held"
  m_phase = MS_FILL & m_held &
  exists p: PipeId do s4[p].valid & s4[p].outcome = OUT_DATA & !s4[p].hit endexists;

cover "a held Grant for an Upgrade is handled"
  m_phase = MS_INST & !m_data & m_held;

cover "a probe waits for the read-out of a write-back entry"
  p_phase = PR_HAVE & p_st = ST_I & wb_phase = WB_READ;

cover "an acquire waits for a write-back entry of its line"
  m_phase = MS_SETTLE & wb_phase != WB_NONE;

cover "a prefetch looks its line up as the line is chosen as a dirty victim"
  pf_phase = PF_ALLOC & pf_victim & wb_phase = WB_READ;

cover "a load merges into a prefetch MSHR as its last beat arrives"
  m_pf & m_phase = MS_FILL & m_beats = 2 &
  exists p: PipeId do s4[p].valid & s4[p].outcome = OUT_TARGET & m_target[s4[p].id] endexists;

cover "a target of a prefetch MSHR waits for the late port at the tag write"
  m_pf & m_phase = MS_INST & !NoTarget();

cover "a prefetch MSHR answers a merged target"
  m_pf & m_merged & NoTarget();
