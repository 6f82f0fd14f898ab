const
  L1_COUNT:    3;
  VALUE_COUNT: 3;   -- last-written value, wraps
  GNT_DEPTH:   3;   -- two GrantData beats and another line's ReleaseAck
  REL_DEPTH:   4;   -- ReleaseData, a probe answer, GrantAck and another line's message

type
  L1Id:      scalarset(L1_COUNT);
  Value:     0..VALUE_COUNT-1;
  CacheState: enum { ST_I, ST_S, ST_E, ST_M };
  AcquireOp: enum { GET_S, GET_M, UPGRADE };
  MshrState: enum { MSHR_NONE, MSHR_PEND, MSHR_SENT, MSHR_FILL };  -- FILL: first beat taken
  WbbState:  enum { WBB_NONE, WBB_QUEUED, WBB_SENT };
  DirState:  enum { DIR_I, DIR_S, DIR_O };
  L2Phase:   enum { L2_IDLE, L2_PROBING, L2_BEAT, L2_GRANTING };  -- BEAT: second beat owed
  GrantKind: enum { GRANT_DATA, GRANT, RELEASE_ACK, OTHER_RELEASE_ACK };
  ReleaseKind: enum { RELEASE_DATA, PROBE_ACK, PROBE_ACK_DATA, GRANT_ACK,
                      OTHER_RELEASE_DATA, OTHER_PROBE_ACK };
  OtherState: enum { OTHER_IDLE, OTHER_PROBED, OTHER_ANSWERED, OTHER_RELEASED,
                     OTHER_ACK_OWED, OTHER_ACK_SENT };

  Beat:      0..1;

  GrantMsg: record
    kind:  GrantKind;
    beat:  Beat;        -- GrantData only
    state: CacheState;  -- GrantData only
    data:  Value;       -- GrantData only
  end;

  ReleaseMsg: record
    kind: ReleaseKind;
    data: Value;        -- ReleaseData and ProbeAckData only
  end;

  GrantChan: record
    count: 0..GNT_DEPTH;
    slot:  array [0..GNT_DEPTH-1] of GrantMsg;
  end;

  ReleaseChan: record
    count: 0..REL_DEPTH;
    slot:  array [0..REL_DEPTH-1] of ReleaseMsg;
  end;

  L1Rec: record
    state:    CacheState;
    data:     Value;
    mshr:     MshrState;
    mshr_op:  AcquireOp;
    wbb:      WbbState;
    wbb_data: Value;
    fill_data: Value;  -- first beat, MSHR_FILL only
  end;

var
  l1:         array [L1Id] of L1Rec;
  acq_valid:  array [L1Id] of boolean;
  acq_op:     array [L1Id] of AcquireOp;
  prb_valid:  array [L1Id] of boolean;
  prb_to_n:   array [L1Id] of boolean;
  gnt:        array [L1Id] of GrantChan;
  rel:        array [L1Id] of ReleaseChan;

  dir:        array [L1Id] of DirState;
  l2_data:    Value;
  phase:      L2Phase;
  requester:  L1Id;
  request_op: AcquireOp;
  probed:     array [L1Id] of boolean;
  probe_to_n: boolean;
  grant_state: CacheState;  -- L2_BEAT only

  last:       Value;   -- value of the newest store

  -- One transaction of another line at a time
  other:       OtherState;
  other_l1:    L1Id;
  other_ahead: boolean;  -- its probe is ahead of this line's probe

-- CHANNELS
procedure PushGrant(i: L1Id; kind: GrantKind; beat: Beat; state: CacheState; data: Value);
begin
  assert gnt[i].count < GNT_DEPTH "grant channel overflow";
  gnt[i].slot[gnt[i].count].kind := kind;
  if kind = GRANT_DATA then
    gnt[i].slot[gnt[i].count].beat := beat;
    gnt[i].slot[gnt[i].count].state := state;
    gnt[i].slot[gnt[i].count].data := data;
  end;
  gnt[i].count := gnt[i].count + 1;
end;

procedure PopGrant(i: L1Id);
begin
  for k: 0..GNT_DEPTH-2 do
    gnt[i].slot[k] := gnt[i].slot[k+1];
  end;
  undefine gnt[i].slot[GNT_DEPTH-1];
  gnt[i].count := gnt[i].count - 1;
end;

procedure PushRelease(i: L1Id; kind: ReleaseKind; data: Value);
begin
  assert rel[i].count < REL_DEPTH "release channel overflow";
  rel[i].slot[rel[i].count].kind := kind;
  if kind = RELEASE_DATA | kind = PROBE_ACK_DATA then
    rel[i].slot[rel[i].count].data := data;
  end;
  rel[i].count := rel[i].count + 1;
end;

procedure PopRelease(i: L1Id);
begin
  for k: 0..REL_DEPTH-2 do
    rel[i].slot[k] := rel[i].slot[k+1];
  end;
  undefine rel[i].slot[REL_DEPTH-1];
  rel[i].count := rel[i].count - 1;
end;

-- L1 HELPERS
procedure Store(i: L1Id);
begin
  last := (last + 1) % VALUE_COUNT;
  l1[i].data := last;
  l1[i].state := ST_M;
end;

procedure Allocate(i: L1Id; op: AcquireOp);
begin
  l1[i].mshr := MSHR_PEND;
  l1[i].mshr_op := op;
end;

procedure FreeMshr(i: L1Id);
begin
  l1[i].mshr := MSHR_NONE;
  undefine l1[i].mshr_op;
  undefine l1[i].fill_data;
end;

function Dirty(): boolean;
begin
  return exists i: L1Id do
    l1[i].state = ST_M | l1[i].wbb = WBB_QUEUED |
    exists k: 0..REL_DEPTH-1 do
      k < rel[i].count & (rel[i].slot[k].kind = RELEASE_DATA | rel[i].slot[k].kind = PROBE_ACK_DATA)
    endexists
  endexists;
end;

function GrantInFlight(i: L1Id): boolean;
begin
  return l1[i].mshr = MSHR_FILL |
    exists k: 0..GNT_DEPTH-1 do
      k < gnt[i].count & (gnt[i].slot[k].kind = GRANT_DATA | gnt[i].slot[k].kind = GRANT)
    endexists;
end;

function LineRelease(i: L1Id): boolean;
begin
  return exists k: 0..REL_DEPTH-1 do
    k < rel[i].count & rel[i].slot[k].kind != OTHER_RELEASE_DATA &
    rel[i].slot[k].kind != OTHER_PROBE_ACK
  endexists;
end;

function OtherAt(i: L1Id; state: OtherState): boolean;
begin
  return other = state & other_l1 = i;
end;

function Granting(i: L1Id): boolean;
begin
  return (phase = L2_BEAT | phase = L2_GRANTING) & requester = i;
end;

startstate
begin
  for i: L1Id do
    l1[i].state := ST_I;
    undefine l1[i].data;
    l1[i].mshr := MSHR_NONE;
    undefine l1[i].mshr_op;
    l1[i].wbb := WBB_NONE;
    undefine l1[i].wbb_data;
    undefine l1[i].fill_data;
    acq_valid[i] := false;
    undefine acq_op[i];
    prb_valid[i] := false;
    undefine prb_to_n[i];
    gnt[i].count := 0;
    undefine gnt[i].slot;
    rel[i].count := 0;
    undefine rel[i].slot;
    dir[i] := DIR_I;
    probed[i] := false;
  end;
  l2_data := 0;
  last := 0;
  phase := L2_IDLE;
  undefine requester;
  undefine request_op;
  undefine probe_to_n;
  undefine grant_state;
  other := OTHER_IDLE;
  undefine other_l1;
  undefine other_ahead;
end;

-- L1 CORE SIDE
ruleset i: L1Id do

  rule "store hit"
    l1[i].state = ST_E | l1[i].state = ST_M
  ==>
  begin
    Store(i);
  end;

  rule "load miss"
    l1[i].state = ST_I & l1[i].mshr = MSHR_NONE
  ==>
  begin
    Allocate(i, GET_S);
  end;

  rule "store miss"
    l1[i].state = ST_I & l1[i].mshr = MSHR_NONE
  ==>
  begin
    Allocate(i, GET_M);
  end;

  rule "store to shared"
    l1[i].state = ST_S & l1[i].mshr = MSHR_NONE
  ==>
  begin
    Allocate(i, UPGRADE);
  end;

  -- The acquire waits until the write-back entry has left, for whatever reason.
  rule "send acquire"
    l1[i].mshr = MSHR_PEND & l1[i].wbb = WBB_NONE & !acq_valid[i]
  ==>
  begin
    acq_valid[i] := true;
    acq_op[i] := l1[i].mshr_op;
    l1[i].mshr := MSHR_SENT;
  end;

  -- An Upgrade reserves its way, so a line with an MSHR is never a victim.
  rule "evict clean"
    (l1[i].state = ST_S | l1[i].state = ST_E) & l1[i].mshr = MSHR_NONE
  ==>
  begin
    l1[i].state := ST_I;
    undefine l1[i].data;
  end;

  rule "evict dirty"
    l1[i].state = ST_M & l1[i].mshr = MSHR_NONE & l1[i].wbb = WBB_NONE
  ==>
  begin
    l1[i].wbb := WBB_QUEUED;
    l1[i].wbb_data := l1[i].data;
    l1[i].state := ST_I;
    undefine l1[i].data;
  end;

  rule "send release"
    l1[i].wbb = WBB_QUEUED & rel[i].count < REL_DEPTH
  ==>
  begin
    PushRelease(i, RELEASE_DATA, l1[i].wbb_data);
    l1[i].wbb := WBB_SENT;
    undefine l1[i].wbb_data;
  end;

  rule "send release of another line"
    other = OTHER_IDLE & rel[i].count < REL_DEPTH
  ==>
  begin
    PushRelease(i, OTHER_RELEASE_DATA, 0);
    other := OTHER_RELEASED;
    other_l1 := i;
  end;

end;

-- L1 RECEIVE
ruleset i: L1Id do

  rule "L1 takes grant channel"
    gnt[i].count > 0
  ==>
  var msg: GrantMsg;
  begin
    msg := gnt[i].slot[0];
    PopGrant(i);
    if l1[i].mshr = MSHR_FILL & msg.kind != GRANT_DATA then
      error "grant channel message between the beats of a GrantData";
    end;
    switch msg.kind
    case RELEASE_ACK:
      if l1[i].wbb != WBB_SENT then
        error "ReleaseAck without a sent release";
      end;
      l1[i].wbb := WBB_NONE;
    case OTHER_RELEASE_ACK:
      if !OtherAt(i, OTHER_ACK_SENT) then
        error "ReleaseAck of another line without its release";
      end;
      other := OTHER_IDLE;
      undefine other_l1;
    case GRANT_DATA:
      if l1[i].mshr = MSHR_NONE | l1[i].mshr = MSHR_PEND then
        error "GrantData without an acquire";
      end;
      if (msg.beat = 0) != (l1[i].mshr = MSHR_SENT) then
        error "GrantData beat out of order";
      end;
      if msg.data != last then
        error "GrantData carries a stale value";
      end;
      if l1[i].mshr_op = GET_S then
        if msg.state != ST_S & msg.state != ST_E then
          error "GetS granted a wrong state";
        end;
      elsif msg.state != ST_M then
        error "GetM or Upgrade granted without M";
      end;

      -- The line is installed at the last beat only.
      if msg.beat = 0 then
        l1[i].mshr := MSHR_FILL;
        l1[i].fill_data := msg.data;
      else
        if l1[i].fill_data != last then
          error "first beat of a GrantData went stale before the install";
        end;
        if l1[i].mshr_op = GET_S then
          l1[i].state := msg.state;
          l1[i].data := msg.data;
        else
          l1[i].data := msg.data;
          Store(i);
        end;
        FreeMshr(i);
        PushRelease(i, GRANT_ACK, 0);
      end;
    case GRANT:
      if l1[i].mshr != MSHR_SENT | l1[i].mshr_op != UPGRADE then
        error "Grant without an Upgrade";
      end;
      if l1[i].state != ST_S then
        error "Grant without data for a line not held";
      end;
      Store(i);
      FreeMshr(i);
      PushRelease(i, GRANT_ACK, 0);
    endswitch;
  end;

  -- A probe is answered from the current state, whatever the MSHR is doing.
  rule "L1 takes probe"
    prb_valid[i] & rel[i].count < REL_DEPTH & !(OtherAt(i, OTHER_PROBED) & other_ahead)
  ==>
  begin
    if l1[i].state = ST_M then
      PushRelease(i, PROBE_ACK_DATA, l1[i].data);
    elsif l1[i].wbb = WBB_QUEUED then
      -- The probe takes the data and the release is dropped. No ReleaseAck will come.
      PushRelease(i, PROBE_ACK_DATA, l1[i].wbb_data);
      l1[i].wbb := WBB_NONE;
      undefine l1[i].wbb_data;
    else
      PushRelease(i, PROBE_ACK, 0);
    end;
    if l1[i].state != ST_I then
      if prb_to_n[i] then
        l1[i].state := ST_I;
        undefine l1[i].data;
      else
        l1[i].state := ST_S;
      end;
    end;
    prb_valid[i] := false;
    undefine prb_to_n[i];
  end;

  -- Another line is not held, so its answer is always ProbeAck.
  rule "L1 takes probe of another line"
    OtherAt(i, OTHER_PROBED) & (other_ahead | !prb_valid[i]) & rel[i].count < REL_DEPTH
  ==>
  begin
    PushRelease(i, OTHER_PROBE_ACK, 0);
    other := OTHER_ANSWERED;
    undefine other_ahead;
  end;

end;

-- L2
ruleset i: L1Id do

  rule "L2 takes acquire"
    phase = L2_IDLE & acq_valid[i]
  ==>
  begin
    requester := i;
    request_op := acq_op[i];
    probe_to_n := acq_op[i] != GET_S;
    acq_valid[i] := false;
    undefine acq_op[i];
    for j: L1Id do
      if j != i & (dir[j] = DIR_O | (probe_to_n & dir[j] = DIR_S)) then
        if prb_valid[j] then
          error "second probe to one L1";
        end;
        prb_valid[j] := true;
        prb_to_n[j] := probe_to_n;
        probed[j] := true;
      end;
    end;
    phase := L2_PROBING;
  end;

  rule "L2 takes release channel"
    rel[i].count > 0
  ==>
  var msg: ReleaseMsg;
  begin
    msg := rel[i].slot[0];
    PopRelease(i);
    switch msg.kind
    case RELEASE_DATA:
      if dir[i] != DIR_O then
        error "ReleaseData from an L1 that owns nothing";
      end;
      l2_data := msg.data;
      dir[i] := DIR_I;
      PushGrant(i, RELEASE_ACK, 0, ST_I, 0);
    case PROBE_ACK, PROBE_ACK_DATA:
      if phase != L2_PROBING | !probed[i] then
        error "probe answer without a probe";
      end;
      if msg.kind = PROBE_ACK_DATA then
        if dir[i] != DIR_O then
          error "ProbeAckData from an L1 that owns nothing";
        end;
        l2_data := msg.data;
      end;
      -- A ProbeAck does not say whether the copy was already gone, so a toS keeps a sharer.
      if probe_to_n then
        dir[i] := DIR_I;
      elsif dir[i] = DIR_O then
        dir[i] := DIR_S;
      end;
      probed[i] := false;
    case OTHER_RELEASE_DATA:
      if !OtherAt(i, OTHER_RELEASED) then
        error "release of another line not sent";
      end;
      other := OTHER_ACK_OWED;
    case OTHER_PROBE_ACK:
      if !OtherAt(i, OTHER_ANSWERED) then
        error "probe answer of another line without its probe";
      end;
      other := OTHER_IDLE;
      undefine other_l1;
    case GRANT_ACK:
      if phase != L2_GRANTING | requester != i then
        error "GrantAck without a grant";
      end;
      phase := L2_IDLE;
      undefine requester;
      undefine request_op;
      undefine probe_to_n;
    endswitch;
  end;

end;

rule "L2 grants"
  phase = L2_PROBING & forall j: L1Id do !probed[j] endforall
==>
var others: boolean;
begin
  others := exists j: L1Id do j != requester & dir[j] != DIR_I endexists;
  switch request_op
  case GET_S:
    if others then
      grant_state := ST_S;
      dir[requester] := DIR_S;
    else
      grant_state := ST_E;
      dir[requester] := DIR_O;
    end;
  case GET_M:
    grant_state := ST_M;
    dir[requester] := DIR_O;
  case UPGRADE:
    -- The S copy may have been probed away after the Upgrade left, so send the data.
    if dir[requester] = DIR_I then
      grant_state := ST_M;
    else
      undefine grant_state;
    end;
    dir[requester] := DIR_O;
  endswitch;

  if isundefined(grant_state) then
    PushGrant(requester, GRANT, 0, ST_I, 0);
    phase := L2_GRANTING;
  else
    PushGrant(requester, GRANT_DATA, 0, grant_state, l2_data);
    phase := L2_BEAT;
  end;
end;

-- Any number of steps may pass before the second beat is sent.
rule "L2 sends second beat"
  phase = L2_BEAT & gnt[requester].count < GNT_DEPTH
==>
begin
  PushGrant(requester, GRANT_DATA, 1, grant_state, l2_data);
  undefine grant_state;
  phase := L2_GRANTING;
end;

-- L2 FOR ANOTHER LINE
ruleset i: L1Id do

  rule "L2 probes another line"
    other = OTHER_IDLE
  ==>
  begin
    other := OTHER_PROBED;
    other_l1 := i;
    other_ahead := !prb_valid[i];
  end;

end;

-- The ReleaseAck may not go between the beats of a GrantData, so it waits for the second.
rule "L2 acknowledges release of another line"
  other = OTHER_ACK_OWED & gnt[other_l1].count < GNT_DEPTH &
  !(phase = L2_BEAT & requester = other_l1)
==>
begin
  PushGrant(other_l1, OTHER_RELEASE_ACK, 0, ST_I, 0);
  other := OTHER_ACK_SENT;
end;

-- SAFETY
invariant "single writer, multiple readers"
  forall i: L1Id do forall j: L1Id do
    i != j & (l1[i].state = ST_E | l1[i].state = ST_M) -> l1[j].state = ST_I
  endforall endforall;

invariant "every valid copy holds the last value"
  forall i: L1Id do
    l1[i].state != ST_I -> l1[i].data = last
  endforall;

invariant "the L2 holds the last value when no L1 is dirty"
  !Dirty() -> l2_data = last;

invariant "directory covers every copy"
  forall i: L1Id do
    (l1[i].state != ST_I -> dir[i] != DIR_I | (phase = L2_GRANTING & requester = i)) &
    ((l1[i].state = ST_E | l1[i].state = ST_M) -> dir[i] = DIR_O)
  endforall;

invariant "no probe between a grant and its GrantAck"
  forall i: L1Id do
    prb_valid[i] -> !GrantInFlight(i) & !Granting(i)
  endforall;

invariant "nothing of the line meets an L1 between the beats"
  forall i: L1Id do
    l1[i].mshr = MSHR_FILL ->
      Granting(i) & !prb_valid[i] & !LineRelease(i) & l1[i].wbb = WBB_NONE
  endforall;

-- PROGRESS
liveness "every request and release completes"
  forall i: L1Id do
    l1[i].mshr = MSHR_NONE & l1[i].wbb = WBB_NONE & !acq_valid[i] & !prb_valid[i] &
    gnt[i].count = 0 & rel[i].count = 0
  endforall & phase = L2_IDLE & other = OTHER_IDLE;

-- SCENARIOS REACHED
cover "probe crosses an outstanding acquire"
  exists i: L1Id do prb_valid[i] & l1[i].mshr = MSHR_SENT endexists;

cover "probe crosses a sent release"
  exists i: L1Id do prb_valid[i] & l1[i].wbb = WBB_SENT endexists;

cover "probe drops a queued release under a pending miss"
  exists i: L1Id do prb_valid[i] & l1[i].wbb = WBB_QUEUED & l1[i].mshr = MSHR_PEND endexists;

cover "Upgrade whose copy was probed away"
  exists i: L1Id do
    l1[i].mshr = MSHR_SENT & l1[i].mshr_op = UPGRADE & l1[i].state = ST_I
  endexists;

cover "Upgrade answered with GrantData"
  exists i: L1Id do
    gnt[i].count > 0 & gnt[i].slot[0].kind = GRANT_DATA & l1[i].mshr = MSHR_SENT &
    l1[i].mshr_op = UPGRADE
  endexists;

cover "first beat taken before the second is sent"
  exists i: L1Id do l1[i].mshr = MSHR_FILL & phase = L2_BEAT endexists;

cover "ReleaseAck to another L1 between the beats"
  exists i: L1Id do
    l1[i].mshr = MSHR_FILL &
    exists j: L1Id do gnt[j].count > 0 & gnt[j].slot[0].kind = RELEASE_ACK endexists
  endexists;

cover "acquire waits between the beats"
  exists i: L1Id do l1[i].mshr = MSHR_FILL & exists j: L1Id do acq_valid[j] endexists endexists;

cover "probe of another line waits at an L1 between the beats"
  exists i: L1Id do l1[i].mshr = MSHR_FILL & OtherAt(i, OTHER_PROBED) endexists;

cover "release of another line in flight from an L1 between the beats"
  exists i: L1Id do l1[i].mshr = MSHR_FILL & OtherAt(i, OTHER_RELEASED) endexists;

cover "ReleaseAck of another line held back between the beats"
  phase = L2_BEAT & OtherAt(requester, OTHER_ACK_OWED) & l1[requester].mshr = MSHR_FILL;

cover "ReleaseAck of another line behind the second beat"
  exists i: L1Id do
    l1[i].mshr = MSHR_FILL & gnt[i].count = 2 & gnt[i].slot[1].kind = OTHER_RELEASE_ACK
  endexists;
