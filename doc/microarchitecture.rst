Leeward-LSU microarchitecture
=============================

This note fixes the boundaries between the units of Leeward-LSU. The ports seen by
the core and the L2 are specified in the interface specification. The wires named
here are those of ``lw_top``, and the port names are those of each unit.

All units run on one clock. Every unit gets the synchronized active-low reset from
``lw_rst_sync``. Control state is reset asynchronously. Tags, data and PLRU bits are
not reset. A vector of per-client fields is packed with client 0 in the low bits.

Geometry and widths
-------------------

We use these names throughout.

=========== =============================================================
Name        Meaning
=========== =============================================================
PA_W        physical address width, 44
LINE_W      line address width, ``PA_W - 6`` (PA[43:6])
SET_W       set index width, VA[6 +: SET_W] (64 sets give VA[11:6])
TAG_W       tag width, PA[PA_W-1 : 6+SET_W]
ROB_W       ROB identifier, index and a wrap bit in the top bit
LQ_IDX_W    LQ index within a thread, entries per thread are LQ_ENTRIES
SQ_IDX_W    SQ index within a thread, entries per thread are SQ_ENTRIES
=========== =============================================================

A line is 64 bytes in 8 banks of 8 bytes. Bank ``b`` holds bytes ``8b`` to ``8b+7``
of the line. A 512-bit line vector holds bank ``b`` in bits ``64b +: 64``, and byte
``k`` of the line in bits ``8k +: 8``. A 256-bit beat carries bytes 0 to 31 (beat 0)
or 32 to 63 (beat 1).

"Load-aligned" data means 8 bytes where byte 0 is the byte at the load's address,
byte 1 the next one, and so on, up to the load's size. Bytes beyond the size are
don't-care. Every forwarding source hands data to the load pipe load-aligned, with a
per-byte mask in the same order.

Load pipe timing
----------------

A load issued in cycle t is in S1 at t, S2 at t+1, S3 at t+2, S4 at t+3, and its
response is registered at the end of S4 and seen by the core at t+4.

===== ===================================================================================
Stage Work and unit traffic
===== ===================================================================================
S1    Add base and offset, of which only bits 11:0 are read. Read the LQ entry
      (``lq_rd_*``, combinational from the LSQ). The DTLB takes base and offset straight from the issue
      port and matches them with its sum compare. Send the set to the tag array
      (``tag_rd_s1``). Line-crossing check from VA[5:0] and the size.
S2    DTLB answer (``tlb_*_s2``, combinational from registers). Tag rows arrive
      (``tag_row_s2``, ``state_row_s2``, registered). Tag compare. On a hit, request the
      banks (``bank_req_s2``) and get ``bank_gnt_s2`` in the same cycle. Broadcast the
      address (``addr_*_s2``) to the LSQ and the CSB when the load translated without
      fault and is not flushed.
S3    Bank data (``bank_data_s3``), SQ result (``fwd_*_s3``, ``order_replay_s3``), CSB
      bytes (``csb_*_s3``), all registered by their units at the end of S2. Decide the
      outcome. On a miss, send ``miss_*_s3`` to the MSHR file. Touch the PLRU on a hit.
S4    MSHR answer (``mshr_*_s4``, registered). Merge, sign-extend, register the response.
===== ===================================================================================

Outcome priority in S3, first match wins:

#. misaligned (crosses a line), then DTLB exception, then DTLB miss (replay tlb_miss);
#. ``order_replay_s3`` (replay order);
#. ``fwd_partial_s3`` (replay fwd_partial);
#. ``fwd_hit_s3`` with full cover: data is ``fwd_data_s3``;
#. tag hit: if ``bank_gnt_s2`` was given, data is the array bytes with the CSB bytes
   merged over them per byte (``csb_mask_s3``); otherwise replay bank;
#. tag miss and ``csb_mask_s3`` covers every byte: data is the CSB bytes;
#. tag miss and the CSB covers some bytes: lookup-only request to the MSHR file
   (``miss_alloc_s3`` low). ``LW_MK_DATA`` gives data with the CSB bytes merged over
   it. ``LW_MK_NODATA`` replays with fwd_partial;
#. tag miss: allocating request (``miss_alloc_s3`` high). ``LW_MK_DATA`` gives data
   (hit under fill) with CSB bytes merged, ``LW_MK_TARGET`` answers miss,
   ``LW_MK_REFUSED`` replays with mshr_quota.

A load whose thread is flushed at or before its ROB id is dropped from the next cycle
on. It sends no miss request from then on and gives no response.

LSQ and load pipes
------------------

``pipe_rd_*_s1`` is a combinational read of the LQ entry named at issue. ``valid`` is
low for an entry that is not allocated. The pipe then drops the load and pulses
``err_core_if``.

``pipe_addr_*_s2`` records the load's physical address and size in its LQ entry and
marks it issued. In the same cycle the LSQ searches the thread's SQ for the youngest
older store that overlaps any byte, and registers for S3:

* ``fwd_hit``: an older store overlaps, ``fwd_partial``: it does not cover every byte;
* ``fwd_data``: the store's bytes, load-aligned, valid when ``fwd_hit`` and not
  ``fwd_partial``;
* ``order_replay``: an older FENCE, LR, SC or AMO of the thread is not yet committed
  and done.

Older stores are found by queue position. Each load records at dispatch the SQ tail
of its thread, and every committed store still in the SQ counts as older than every
uncommitted load of its thread, whatever the ROB ids. Older stores whose address is
unknown are passed over.

The search for loads that a store's address makes stale runs in the cycle after the
store's S2, on the registered store check (``st_chk_*``), because the DTLB compare and
a search over 32 LQ entries do not fit one cycle together. It sees loads whose address
is recorded in the LQ. A load that was in S2 with the store has recorded its address
by then. A load in S2 in the search cycle is left out, because it already finds the
store in the SQ. A violation therefore reaches the order violation port one cycle
later than a search in S2 would report it, and no later than the cycle after the store's
response unless an older flagged load of the thread is still unreported.

The LQ keeps a state per load, set by the S2 address broadcast, the load responses and
the late port:

====== =============================================================================
State  Meaning
====== =============================================================================
IDLE   not issued, or answered replay
ISSUED address recorded in S2, value to come, also after a miss answer
FAULT  answered with an exception, no address
DONE   answered data or a late answer
====== =============================================================================

The store search and the notifications match loads in ISSUED and DONE, and a load in
FAULT or DONE is performed. A line-crossing or faulting load records no address in S2,
so its entry keeps the address of an earlier load, and FAULT keeps that address out of
both searches.

Ordering notifications
----------------------

``ntf_valid[s]`` with ``ntf_line`` and ``ntf_thread_mask`` tells the LQs that line
``ntf_line`` was taken away from (probe, eviction) or written by another hart (the
other thread's drain or atomic). Source 0 is eviction, 1 is probe, 2 is drain, 3 is
atomic. The atomics unit reads the same wires to clear reservations. The LQ of every
thread whose bit is set finds each load to that line whose address is recorded (ISSUED
or DONE) and that has an older load that is not performed. The LQ applies a notification
in the cycle it arrives and again in the next cycle, and in both cycles it also matches
the loads in S2 of either pipe (``pipe_addr_*_s2``), so that a load that read the tags
just before the change is caught. A load in DONE is flagged at once. A load without its
value keeps the hazard until its answer: data, in the cycle of the notification or
later, flags it, and replay, miss or an exception drops the hazard, since the load read
nothing. While a load answered miss waits for its late answer, only the drain and the
atomics unit (sources 2 and 3) give it a hazard, which its late answer turns into a
flag. A probe never meets such a load, because the L2 probes no line between its grant
and the GrantAck, and an eviction never does, because the line stays in the array while
its fill buffer can answer. A flagged load is reported once on the order violation port
and its commit is refused.

Commit order
------------

``lw_lsq_ctrl`` accepts the commit slots with the same older-slot rule as the dispatch
slots. The LQ and SQ each report whether a slot qualifies on its own (``cmt_ld_open``,
``cmt_st_open``), and the control combines them per thread. The order of a load slot
and the store slot of one thread comes from two positions recorded at dispatch:

* each load keeps the SQ tail of its thread at its dispatch (``cmt_ld_sq_snap`` when
  committed), counting an older store slot of the same cycle;
* the store slot always names the thread's oldest uncommitted SQ entry, whose position
  is the commit pointer ``sq_cmt_pos``.

The load is older than the store when the two positions are equal, because every store
ahead of the load has then committed. Otherwise the store is older. The positions keep
the wrap bit, so SQ_ENTRIES uncommitted stores ahead of a load are not mistaken for
none. A load slot 1 of the thread of slot 0 is always younger than slot 0.

Committed stores
----------------

Committed stores leave the SQ in program order, one per cycle, through
``csb_cmt_*`` with a valid/ready handshake. Data is the store's data as issued (low
bytes used for smaller sizes) and ``pa`` its byte address. ``thread_busy[t]`` is high
while thread t holds any CSB entry. ``st_drained[t]`` from the LSQ is high when thread
t has no committed store in the SQ and ``thread_busy[t]`` is low.

Each thread's committed stores reach the CSB in commit order. With both heads committed,
the thread not taken last is offered first. A head that the CSB refuses is parked until
it is taken, and a parked thread gives its turn to the other thread when that thread's
head is not parked, so a thread held at its CSB cap does not hold back the other. After
7 offers in a row that pass a parked head, the parked head is offered next. The offer
can therefore move to the other thread while it is refused. The choice is made from
registers and the two candidate bits only, because the CSB's ready depends on the
offered thread.

``fwd_*_s2`` on the CSB is the pipe's S2 address broadcast. The CSB registers for S3
the load-aligned bytes of the load's own thread entries for that line, and their mask.

DTLB and store micro-TLB
------------------------

The DTLB has two CAM lookup ports, one per load pipe, with the tag compare in S1 and
the entry read, permission check and physical address in S2. The store pipe looks up
``lw_dtlb_micro`` instead, a 4-entry copy of DTLB entries with the same S1 and S2
split. Its S2 check is an instance of ``lw_dtlb_port``, which takes the access kind
as an input (``write_s2``). The store pipe asks for write permission for every
operation but LR, which needs read permission only. Today only stores look up.

No lookup port forms the full address in S1. Every port takes the base and the signed
12-bit offset of the access (``lk_base_s1``, ``lk_offset_s1``), which ``lw_top`` wires
straight from the issue ports, so no 64-bit add lies ahead of the CAM. S1 adds only the
page offset, whose carry into VA bit 12 the compare needs. The pipes make the same
12-bit add for the set index, the bank choice and the line-crossing check.

Each entry matches its VPN against VA[38:12] of base plus offset with a carry-free
sum-equality compare (``lw_dtlb_sum_eq``). If A + B equals K, the carry into each bit
follows from A, B and K of the bit below, so every bit is checked on its own and the
compare is as deep as a plain equality. The VPN is compared in three 9-bit fields
(``lw_dtlb_page_eq``, one per entry and port):

* A 4 KiB entry chains the implied carries through all three fields, starting from the
  page offset carry.
* A 2 MiB or 1 GiB entry ignores its low fields, so the field above them takes the true
  carry into VA bit 21 or 30. Each port forms these two carries once. Above bit 11 the
  offset is all sign bits, so a carry passes only all-ones base bits and a borrow only
  all-zero ones.

The full sum is formed in S2 from the registered page offset sum and the upper base
bits moved by a step of +1, 0 or -1 (the page offset carry, less one for a negative
offset). S1 forms the upper base bits plus one and minus one beside the CAM, and S2
registers all three and picks one by the step, so no carry chain lies between the S2
registers and the readers of the address. The canonical check, the bare-mode address,
the kept-fault match, the walk request and the micro-TLB refill read it. The page offset
add, the carries into VA bits 21 and 30, the two increments and the S2 pick form one
module, ``lw_dtlb_addr``, with an instance for each DTLB port and one in the micro-TLB.
The micro-TLB has the same compare, and a refill drives port 1 with its full address and
a zero offset. The load hit latency stays 4 cycles, and no port changes its timing.

A store lookup in S2 that misses the micro-TLB, in Sv39 and with no kept fault for the
page, registers a refill (``refill_s1``). In the next cycle the refill drives port 1
of the DTLB CAM and ``port1_busy``, which holds pipe 1's ``iss_ready`` low. Because
``port1_busy`` is a register, pipe 1 never loses a lookup it has already taken. The
refill adds a 2:1 select between pipe 1's base and offset and the CAM, steered by that
register. In the refill's S2 a DTLB hit is installed into the micro-TLB (first free
entry, else a round-robin pointer), unless the page is already there. A DTLB miss in
that cycle starts a walk through the port 1 miss path, as for a load. The kept-fault
take of port 1 is masked for a refill, so a fault is only consumed by the store lookup
that delivers it. A miss of the same thread and page number as a refill in S1, S2 or in
the cycle after its install requests no second refill.

SFENCE.VMA of a thread and a change of the thread's context clear all of its entries.
The clear wins over an install of that thread in the same cycle, and a lookup match in
S2 is dropped when its entry is written or cleared at the same edge, as in the DTLB.

Arrays
------

Tags and MESI state are flops with these ports.

* Pipe reads: ``tag_rd_s1`` with ``tag_set_s1`` registers the 8-way row for S2. These
  reads see the state before any write of the same cycle.
* Maintenance lookups, client 0 probe, client 1 drain, client 2 atomic and client 3
  prefetch check: ``mnt_req`` with set and tag. One is granted a cycle (``mnt_gnt``, combinational), in that
  order. The result (hit, way, state) is registered and valid in the next cycle on
  ``mnt_rsp_*``. It reflects every tag and state write of the lookup cycle, so a victim
  chosen in the lookup cycle is seen as a miss.
* Victim read: ``vic_set`` gives ``vic_tag_row`` and ``vic_state_row`` combinationally
  from the current flops.
* Writes, all at the clock edge: ``inv`` (victim leaves the array, state I),
  ``inst`` (tag and state of an install or an Upgrade completion), ``stw[c]`` (state of
  one way, client 0 probe downgrade, client 1 drain E to M, client 2 atomic E to M).
  Units never write one way in one cycle through two ports.

Each way also holds a prefetched mark in a flop, cleared by reset. Every install writes
it from ``inst_pf``, and an invalidation, a state write to I or the first use clears it.
A use comes from a load pipe on ``pfm_use_*``, and ``pfm_use_first`` is raised in the
same cycle, combinationally, when the way's mark is set. When both pipes use one way in
one cycle, only pipe 0 gets the first use. An install writes its mark over a use or an
invalidation of the way in the same cycle, and a state write to I of the way is applied
after the install.

Each bank is two one-port 256x64 macros (ways 0 to 3 and ways 4 to 7) behind
``lw_sram_1p``. The arbiter grants each macro to one requester a cycle.

* Load pipes: ``bank_req_s2`` with a bank mask (one bank, or two adjacent ones for a
  load that crosses an 8-byte boundary), way and set. ``bank_gnt_s2`` is high when
  every requested macro was granted. The words come back on ``bank_data_s3`` (bank
  ``b`` in bits ``64b +: 64``).
* Background clients 0 refill, 1 drain write, 2 write-back read-out, 3 probe read-out,
  4 atomic, 5 drain read: ``bg_req`` with a bank mask, way, set, write flag and data.
  ``bg_gnt`` has a bit per bank granted this cycle, and a client asks again for the rest.
  Read data for granted banks arrives on ``bg_rdata`` in the next cycle. Writes are whole
  8-byte words.

Background requests first ask only for macros that no load in S2 has claimed in that
cycle. A background request that has waited 8 cycles contends normally. Among
contenders the arbiter goes round-robin, and no thread wins a contended macro twice in
a row. The atomic client is outside this order. It gets its macro in every cycle it
asks, and the turn state of the others is left as it was. It asks twice per atomic
(read and write of one word), so a lock never waits on the banks.

The load requests reach the arbiters last in the cycle, after the DTLB answer and the tag
compare. Each arbiter therefore makes its pick for all four values of the two load
requests from the background requests and its turn state, and the load requests select
one of the four picks at the end.

MSHR file and load misses
-------------------------

``req_*_s3`` come from the pipes in S3. The MSHR file answers each on ``rsp_*_s4`` in
the next cycle with one of ``LW_MK_DATA`` (all the load's bytes are in a fill buffer
beat that has arrived, data load-aligned), ``LW_MK_TARGET`` (merged into an MSHR, or a
new MSHR was allocated), ``LW_MK_REFUSED`` or ``LW_MK_NODATA`` (lookup only). Two
same-cycle misses to one line make one MSHR with two targets.

An MSHR and its fill buffer stay searchable for at least two cycles after the install
writes the tags, so a load that read the tags before the install still finds the line
in S3.

The MSHR frees at the last grant beat, and its line, way and targets move into the fill
buffer, which is searched like an MSHR until its GrantAck. The fill buffer keeps the way
reserved until the install is done, or until its store target has written the line. From
then until the GrantAck no victim is taken in that set. A fill buffer answers loads from
its grant data, which does not hold the store target's bytes, so the line must not leave
the array while the buffer can still be found. An Upgrade may take an MSHR slot whose
fill buffer still holds a reservation. It then shows its own way in that slot and sends
no acquire until the slot is clear.

Allocation follows the floor and cap rule of the specification. Each thread may fill
at most ``TARGETS - 1`` target slots of one MSHR.

The allocator keeps the claim of the interface specification (section MSHR accounting)
per thread, as the claimant's ROB id and line and a 5-bit count loaded with 16 at each
refusal of the claimant. Each cycle it checks both claims' lines against every MSHR and
fill buffer and against the policy, from flops only, so the claim's pick is settled before
the S3 requests arrive. The policy check reads the counts as last cycle's registered
popcounts corrected by last cycle's allocations and free, which equal the popcounts of the
present MSHR states without waiting for them. A claim that may allocate takes its MSHR first, through the same
allocation port as a prefetch, with the prefetch flag clear. The pipes then see the new
MSHR as a holder of the claimant's line, and the counts and free slots that remain. The
acquire therefore goes out while the core is still to reissue the claimant, and a freed
MSHR is never left idle waiting for it. Without the claim, a freed MSHR would go to
whichever load reaches S3 first, so a core that issues a replayed load late would let
younger loads pass it until commit stalls and the LQ fills. Pipe 0 yields the thread's
last MSHR to an older miss of its thread on pipe 1, with or without a claim.

The store-miss hold of the specification is a 5-bit count per thread, loaded with 16 when
the store-miss port is refused with its line not held, and cleared when the port of that
thread is allocated or finds its line held. While it runs, the thread's claim and pipe
misses above its floor are refused and its prefetch requests are dropped. The drain
offers a miss for one cycle and returns the entry to its pool when it is refused, and
the claim and the pipes take each MSHR in the cycle it frees, so without the hold a
thread in a miss stream would not write a committed store until the stream ends. A
refusal for the hold alone does not open the fair-share window, because the other thread
took nothing from the store.

After allocation an MSHR asks ``lw_evict`` for a victim (``vic_req_*``, one request a
cycle). ``vic_gnt`` answers in the same cycle with the way, or low when no way
qualifies, and the MSHR asks again later. The MSHR that asks is chosen in the cycle
before and registered with its set and thread, so that the victim choice starts from
flops. The choice prefers, in this order, another waiting MSHR that may ask now, an
MSHR allocated in that cycle, and a waiting MSHR that is held back by a fill buffer
(its slot or its set). A new miss therefore asks in the cycle after its allocation. In
its own cycle the request is dropped if the MSHR no longer qualifies. ``vic_settled_*``
follows when the victim's data has been read out into the write-back buffer, or in the
next cycle for a clean or invalid victim. An MSHR sends its acquire only after its
victim is settled and no valid write-back buffer entry holds its line (``wbb_valid``,
``wbb_line``).
``rsv_*`` lists the way that every valid MSHR holds, from victim choice until the MSHR
frees. ``lw_evict`` never picks a reserved way.

Grant beats arrive on ``gnt_*`` from the agent. The fill buffer takes them. Load
targets are answered on the late port, one per cycle, as soon as their beat is there,
except in a cycle where ``late_hold`` is high. The atomics unit raises it one cycle
before its own answer, which then has the port alone.
The choice starts at the fill buffer after the one answered last, and takes the lowest
ready slot there. After a cycle held by ``late_hold``, it starts at the fill buffer
chosen in the held cycle instead. The choice does not look at a flush of the same cycle.
When the flush names the chosen target, that cycle gives no answer and the flush clears
the target. A finished fill gets no new targets, so each of its targets is answered
within ``FILL_BUFFERS * TARGETS`` cycles of its last beat (32 at the default sizes),
plus one cycle for each atomic answer that holds the port in that time.
The install writes all 8 banks through background client 0, then the tag and state in
one cycle through ``inst_*``, and touches the PLRU. GrantAck goes out through
``gack_*`` once the install is done and every target is answered, cancelled or done.

Prefetch MSHRs
~~~~~~~~~~~~~~

A prefetch request asks for an MSHR on ``pf_req_*`` and is answered on ``pf_req_grant``
in the same cycle. It comes last in the allocation order, after both pipes and the
store-miss port, and shares the store-miss port's line search and free-slot pick. It is
never granted in a cycle with ``sm_req_valid``, for a line that an MSHR or fill buffer
holds or that a pipe allocates in that cycle, or against the Prefetch rule of the
interface specification (section MSHR accounting). A request that is not granted is
dropped by the requester.

================ === ========== =================================================================
Port             Dir Width      Meaning
================ === ========== =================================================================
pf_req_valid     in  1          a checked prefetch request, from flops
pf_req_thread    in  1          its thread
pf_req_line      in  LINE_W     its physical line
pf_req_grant     out 1          an MSHR is allocated for it in this cycle
pf_sent          out 2          per thread, the acquire of a prefetch MSHR is taken in this cycle
trn_valid_s3     out 2          per pipe, a training event in S3
trn_useful_s3    out 2          per pipe, the event is the first use of a prefetched line
inst_pf          out 1          with ``inst_valid``, the array marks the installed line prefetched
================ === ========== =================================================================

A prefetch MSHR is a GetS with no target. It takes its victim, acquires, installs and
sends GrantAck as a load miss does. GrantAck waits for the install and for every
target, so a load that merges into it at any point is answered. Each MSHR keeps a
prefetch flag from its allocation until it frees, and its fill buffer takes the flag
over. The floor counts only MSHRs without the flag, while the cap, the fair-share limit
and ``occ`` count all of a thread's MSHRs. A demand miss opens its thread's fair-share
window only when it is refused while the thread holds fewer than its cap.

A training event is raised in S3 when a pipe's load allocates an MSHR (not useful), or
when it is the first demand load to merge into a prefetch MSHR or its fill buffer, or to
be answered data from that fill buffer, before the install (useful). A used flag beside
the prefetch flag allows one useful event per prefetch MSHR, and pipe 0 takes it when
both pipes use the line in one cycle. The install sets ``inst_pf`` when no demand load
has used the line, including a load in the install cycle itself. From the install on,
the array's mark stands for the line, so a fill buffer read after the install raises no
event.

Store misses
------------

The CSB asks for an MSHR with ``sm_req_*``: GetM for a line in I, or Upgrade with the
way for a line in S. ``sm_req_ready`` accepts it. The atomics unit uses the same port
through ``lw_amo_port``, which gives the drain's one-cycle offer priority and sets the
top bit of the target index for the atomic. The MSHR file refuses a store miss
while any MSHR holds the line. After the install, and after every load target of that
MSHR is answered, ``sm_fill_*`` tells the CSB entry to write its bytes into the way.
The CSB answers ``sm_done_*`` when the write is done, and only then may the MSHR send
GrantAck. ``line_chk_line`` and ``line_chk_busy`` let the drain skip a line that any
MSHR holds.

Drain
-----

The drain is a pipeline. It can start one entry a cycle, and entries in different
stages overlap, so stores to different lines drain at one store per cycle. Every stage
holds one entry. A stage that cannot pass its entry on holds it, except the result
stage, which drops its entry back to the pool (see below).

===== ======== ==============================================================================
Stage Name     Work
===== ======== ==============================================================================
D0    pick     Choose a ready entry: a filled store miss first, then an entry that holds its
               line (see Fairness), else round-robin per thread, alternating threads when both
               have one. Among filled or holding entries the lowest index wins. Lock the
               entry, register its index, thread and line for D1.
D1    lookup   Ask maintenance client 1 (``mnt_*``) for the line. Drop the entry if an MSHR
               holds the line (``line_chk_*``), if the probe engine pins its set, or if the
               same line, of either thread, is in D2 to D5 or the miss stage. Without a grant
               the entry waits in D1. A filled store miss skips the lookup and the MSHR
               check, because its own MSHR holds the line until the write is done, but it
               keeps the same-line check.
D2    result   The lookup result arrives. M or E: take the way and close the entry. S: go to
               the miss stage as an Upgrade. I: go to the miss stage as GetM. A filled store
               miss takes its fill way. Drop the entry if the probe pin, a victim choice of this cycle
               (``inv_*``) or an atomic lock names the way, or if D3 cannot take it.
D3    read     Pinned. Write M over E through ``stw[1]``. Read every partly written word of
               the entry through background client 5 until all are granted.
D4    merge    Pinned. Take the read words of the last grant, merge the entry's bytes over
               them and register the whole words for D5.
D5    write    Pinned. Write every touched word through background client 1 until all are
               granted. The entry frees at the clock edge of its last grant.
M     miss     One cycle. Offer ``sm_req_*``. Pinned when it is an Upgrade.
===== ======== ==============================================================================

The cycle after the last write grant the drain sends the ordering notification to the
other thread's LQ (``ntf``, source 2) and, for a store miss, ``sm_done_*``. Both are
registered.

Entries
~~~~~~~

An entry belongs to one thread and one line. A committed store merges into the
thread's open entry for the line. D2 closes the entry when it takes the way, and a
closed entry is always written and freed. An entry that is dropped, or that waits for
a store miss, stays open and keeps taking stores, so a missing line costs one acquire.
A store committed in the cycle that D2 closes the entry still merges into it, because
the commit sees the registered state. D2 adds that store's bytes to the mask it reads,
and D4 reads the data from the entry registers two cycles later, so the store is
written with the others. A store to a line whose only entry is closed opens a second
entry, which records the closed one as its predecessor and is not ready until the
predecessor frees. So a line and thread have at most one closed and one open entry,
the open one is the younger, and the two write in commit order.

The per-thread cap and share follow the interface specification (section Isolation). A
thread's lines are its valid entries that wait for no predecessor, and ``occ`` reports
them. A commit that needs a new entry is refused when none is free, when it starts a new
line at the cap, or when its thread holds CSB_THREAD_MAX entries or more while the other
thread's share window is open. Each thread's window is a 7-bit count, loaded with 64 when
the thread is refused while it holds fewer than CSB_ENTRIES - CSB_THREAD_MAX entries, and
cleared when it takes an entry. No entries are set aside for the share. The entries of a
thread beyond CSB_THREAD_MAX are second entries, which wait for closed entries that free
in drain time, so the waiting thread then finds an entry free.

Forwarding takes the bytes of both entries of the load's line and thread, with the open
entry's bytes over the closed entry's bytes, and a commit of the same cycle over both.

The newest entry of a thread is not ready until the thread has committed no store for
four cycles, so a stream to one line coalesces. The hold ends anyway when every byte of
the entry is written or when the entry has been the newest for 16 cycles, so a line that
the thread keeps storing to is written at least every 16 cycles plus the drain time.

Pins
~~~~

D3, D4, D5 and the miss stage each drive one pin from their registers, so the drain
exports ``pin_valid[LW_DRAIN_PINS-1:0]``, ``pin_set`` and ``pin_way`` with
``LW_DRAIN_PINS`` of 4. Victim choice skips every pinned way, and a probe that finds its
way pinned waits and then looks the line up again.

The result stage has no pin, because its way is known only from the lookup result.
Instead, D2 compares the victim choice of its own cycle (``inv_*``) with the way it
found and drops the entry when they are equal. From D3 on, the pin keeps victim choice
off. A victim chosen in the lookup cycle is seen as a miss (review row 5). A line in S is
pinned in the miss stage, so it cannot be taken before the MSHR reserves its way.

Bank access
~~~~~~~~~~~

The drain has two background clients: client 1 writes (D5) and client 5 reads (D3).
Client 4 is the atomics unit's, and ``LW_BG_CLIENTS`` is 6. A read of one entry
and a write of another therefore go in the same cycle on different macros. Full words
are written without a read. A partly written word is read in D3, merged in D4 and
written whole in D5, because the macros have no write mask.

Each entry with partial words takes one read and one write of each macro it touches.
When consecutive entries read and write different macros, the drain still takes one
entry a cycle. When they all touch one macro, that macro serves one access a cycle, so
narrow stores then drain at one store every two cycles. That is the rate the interface
specification promises for stores that need a read.

Store misses
~~~~~~~~~~~~

A miss in the miss stage is offered once. If the MSHR file accepts it, the entry parks
(``miss``) and leaves the pipeline, and the other entries keep draining. If it refuses,
the entry goes back to the pool. ``sm_fill_*`` marks the parked entry filled with its
way. D0 picks filled entries first, and they write through D3 to D5 like a hit.

Ordering and exclusion
~~~~~~~~~~~~~~~~~~~~~~

* Two entries of one line and thread write in commit order, through the predecessor
  rule above.
* Entries of the two threads on one line never overlap in D2 to D5, because D1 drops an
  entry whose line is already there. A read of one thread's entry therefore never
  passes a write of the other thread's entry to the same word.
* An atomic lock (``lock_*``) is taken from the registered pins only. D2 does not take a
  way that ``lock_*`` names, and D3 and D5 send no request in a cycle where it names
  their way. With the lock rule of the atomics unit this keeps a read, merge and write
  from putting old bytes back over an AMO result (review row 15).
* ``thread_busy[t]`` is high while thread t has any valid entry, and an entry frees only
  at its last write grant, so a FENCE waits for every store of its thread (review row 2).
* Entries of different lines may drain out of order.

Fairness
~~~~~~~~

D0 keeps a round-robin pointer per thread and alternates threads when both have a
ready entry. An entry that D1 or D2 drops goes back to the pool, and the pointer has
already moved past it, so a dropped entry cannot stall the other entries of its thread.

When both threads keep entries for one line, D1 drops one thread's entry while the other
thread's entry for the line is in D2 to D5 or the miss stage. A thread that stores to
the line every cycle can have a new entry there at each retry, and without a rule the
other thread's entry could be dropped for as long as the stores go on. We therefore let
an entry dropped this way hold its line:

* Until the holding entry has written, the other thread's entries for the line
  (``ent_held_q``), including those it opens meanwhile, are not ready, and D0 picks the
  holding entry after filled store misses and ahead of the round robin. A pick of a
  holding entry leaves the round-robin pointers and the thread alternation unchanged.
* Each thread holds at most one line (``hold_valid_q``, ``hold_idx_q``, ``hold_line_q``),
  and never a line that the other thread holds, so two holding entries never wait on
  each other. Filled store misses are never held back.
* The hold ends early when D1 drops the holding entry for an MSHR, the probe pin or an
  entry of its own thread, or when D2 finds its way blocked or sends it to the miss
  stage. Its wait then depends on the L2, a probe or a lock and has no bound here. These
  ends are taken from registers one cycle late, because the MSHR line check and the
  victim choice arrive late in the cycle.

After the drop, the other thread's entry already in the pipeline writes, and the holding
entry passes D1 on its next try unless its own thread keeps it back as the newest entry
(at most 16 cycles). The store buffer checker asserts that the holding entry is written
within 48 cycles of the drop, not counting cycles in which a drain stage waits for a
lookup grant, a bank grant or a lock on its own way. The count is abandoned when a
probe pin, a victim choice or a lock meets the entry's set, when an MSHR holds its line
in D1, or when it becomes a store miss. The bound at the ports is given in the interface
specification, section Where requests meet.

Reset
~~~~~

Reset clears every entry, every stage and every pin. A write in D5 that has been granted
for some words when reset comes leaves those words written whole, and the rest of the
entry is lost with the other committed stores. The MSHR file and the probe engine are
reset together with the drain.

Victim choice and write-back
----------------------------

``lw_evict`` keeps the tree PLRU bits of each set. It picks, from the live state read
through ``vic_set``, a way inside the thread's way mask that is not reserved, not
pinned (the drain's ``pin_*`` and the probe engine's pin) and not kept by the atomics
unit (``lock_*``, its lock, or an S way from its lookup until the Upgrade is offered),
preferring invalid ways, then the PLRU order. The chosen way leaves the array at once
through ``inv_*``. A dirty (M) victim takes a write-back buffer entry, whose data is
read out through background client 2. A thread is guaranteed ``min(MSHR_FLOOR, 4)`` entries and may hold at most
``WBB_THREAD_MAX``. Without an entry, ``vic_gnt`` stays low. Every eviction of a valid
line notifies both LQs (source 0). The entry sends ReleaseData through ``rel_*`` and
frees on ReleaseAck (``rack_*``). A valid line chosen as a victim is also given, in the
cycle of the choice, on ``vic_line_valid`` and ``vic_line`` for the prefetch check.

Coherence agent
---------------

``lw_coh`` passes the MSHRs' acquires to the L2, sends GrantData and Grant to the MSHR
file and ReleaseAck to ``lw_evict``, and orders the release channel among ReleaseData,
probe answers and GrantAck. A two-beat message is never interleaved with another.

``gnt_ready`` is driven from flops, so no path runs from a grant input to it. A message
taken while the holding register is empty and the MSHR file can take a grant (a fill
buffer free, or a second beat due) goes straight on, with no added cycle. Any other
message taken goes into the holding register, which keeps the message and the result
of its check against the source table. A held ReleaseAck or unexpected message leaves in
the next cycle, and ``gnt_ready`` stays high then, so a message taken in that cycle goes
into the register behind it. A held GrantData beat or Grant waits for a fill buffer with
``gnt_ready`` low, and leaves in the first cycle with one free. The second beat of a held
GrantData waits on the channel and is taken straight on once the first has left. A
ReleaseAck taken behind a held ReleaseAck for the same entry is checked as unexpected,
because the one ahead clears the entry's owed bit in the same cycle.

The probe engine takes one probe at a time. It looks the line up on maintenance
client 0 and checks the write-back buffer through ``prb_chk_line``. A line in the
array is pinned through its own pin and waits while any drain pin holds the same way,
the atomics unit has it locked, or a thread's LR hold names the line. ``prb_busy_*``
tells the atomics unit which line the engine works on, from the probe's acceptance to
its answer. A line in M is read out through background client 3 and answered with ProbeAckData.
The state is written through ``stw[0]`` (toS gives S, toN gives I), and both LQs are
notified (source 1). A line in the write-back buffer waits for its read-out, then
answers ProbeAckData from ``prb_wbb_data``. If the buffer has not sent its release,
the probe drops it with ``prb_wbb_drop`` and the entry frees. If the release has been
sent, the probe answers ProbeAck without data. A line in neither place is answered
with ProbeAck. A message that the agent does not expect sets ``err_protocol``.

Atomics
-------

``lw_amo`` executes LR, SC and AMO one at a time. The store pipe translates an atomic
like a store (an LR with ``st_tlb_load_s1`` high, so the DTLB checks load permission),
checks its alignment in S2, and hands a taken atomic over in S3 on ``amo_*``. The SQ
does not keep the AMO function, so ``lw_amo`` records it per SQ entry at dispatch.
Each thread has one slot for its issued atomic. The engine starts an atomic once its
thread's ``st_drained`` is high and takes turns when both threads are ready.

======== ================================================================================
Step     Work
======== ================================================================================
Idle     Pick a thread. An SC without a valid reservation on its line answers 1 at once.
Lookup   Look the line up on maintenance client 2.
Result   M, or E for LR and AMO: lock the way if no drain pin covers it and no probe works
         on the line, and set E to M through ``stw[2]``. Blocked: look up again. S or I:
         an SC fails, LR and AMO ask for a store miss (Upgrade with the way, or GetM).
Miss     Offer the store miss for one cycle. Refused: look up again.
Fill     Wait for ``sm_fill``. The line is installed in M, and its GrantAck waits for Done.
Relock   Lock the filled way under the same conditions.
Read     Read the word's bank through background client 4.
Data     Capture the word. An LR goes on to Unlock.
Execute  Compute the new word and the result (``lw_amo_alu``).
Write    Write the 8-byte word back.
Unlock   Last locked cycle. LR sets the reservation, SC and AMO notify the other thread
         (source 3).
Done     ``sm_done`` for a filled line.
Late     Raise ``late_hold``. The answer leaves on the late port in the next cycle.
======== ================================================================================

The lock is high from the decision cycle to Unlock, six cycles for an AMO or SC and four
for an LR, because the atomic client always gets its bank. ``lw_amo_checker`` asserts
the 64-cycle bound of the specification, the probe wait bound, the exclusion of lock
and drain pin, the store-miss and late-port handshakes, and that an SC locks its line
only while no notification has cleared its reservation since its LR. An S way is kept from
victim choice from its lookup until the Upgrade is offered, like the drain's pin.

``lw_amo_resv`` keeps each thread's reservation and hold. A notification of any source
whose thread mask names the thread and whose line matches clears both. The hold is
granted at the LR unless ``prb_busy_*`` names the line, and lasts 64 cycles or until
the thread's SC answers. While a probe waits for a held line, only the holder's SC may
lock it. The reservation that the engine reads is masked by the clears of its own cycle.
The drain notifies in the cycle after its last write grant, when its pin no longer keeps
an SC off the way, so an SC deciding in that cycle must already see the clear. The hold
seen by the probe engine is not masked and can outlast its clear by one cycle.

The LSQ marks an atomic's SQ entry answered when its late answer passes. From then on
the entry no longer holds younger loads with order replays, and its commit may be
accepted. The load pipes compare the lock with the set and hit way in S2 and replay a
hit on the locked way with cause busy in S3.

Registers without reset
-----------------------

We reset every control flop: valid bits, states, pointers, counters, ages, turn bits and
the valid side of every handshake. A flop goes without reset only when it holds the
payload of an entry, a stage or a message (an address, data, an index, a thread, a way, a
kind or a cause), and every read of it that has an effect is qualified by a valid or
state bit that is reset. Tags, data macros and PLRU bits are not reset by design, and
the MESI state beside the tags is reset to I. A new register follows the same rule.

The qualifying bit must stand in the same expression as the field. A flush or a line
match that compares the fields of every entry carries each entry's own valid, live or
wanted bit, even where a dead entry could only clear a bit that is already 0. In the RTL
such a compare with an unknown field skips its write, but in the gates the unknown value
reached a live bit and the late answer port of ``make gls``. The MSHR claim's line and
ROB id are reset for the same reason, because the claim's age compared them before any
claim was made.

The lists of ``make elab`` count registers but do not name them, so the flops without
reset are taken from the netlist of ``make synth``, in which every register keeps its
path name and its cell type shows whether it has an asynchronous reset. The synthesis
summary lists them by register. In the netlist of the design that added this section,
56,738 of the 62,495 flops have no reset. They belong to 251 registers, which fall into
the groups below. We read where each group is used and followed each single-bit register
to its readers and found every group qualified as listed. That reading missed the
fields of dead entries in the flush compares and the claim's line and ROB id, which the
paragraph above describes and which a failure of ``make gls`` showed.

============ ============================================= ===================================
Unit         Registers without reset                       Qualified by
============ ============================================= ===================================
load pipes   S2 to S4 fields, response fields              ``valid_s2`` to ``valid_s4``,
                                                           ``rsp_valid``
LSQ          LQ and SQ entry fields, forwarding data,      entry valid and state bits,
             store pipe S2 and S3 fields, store check,     ``fwd_hit_s3``, ``s2_valid``,
             search and atomic hand-over fields            ``s3_valid``, ``sq_wr_valid``,
                                                           ``chk_valid``, ``amo_valid``,
                                                           ``st_rsp_valid``
DTLB         entries, S2 address, micro-TLB entries,       entry valid bits, ``valid_s2``,
             refill fields, walk and kept-fault fields     ``refill_s1`` to ``refill_s3``,
                                                           ``walk_state``, ``fault_valid``
arrays       tags, pipe read rows, maintenance answer,     MESI state, the pipe's
             macro half selects                            ``valid_s2``, ``mnt_rsp_valid``,
                                                           the reading client's own valid
MSHR file    MSHR fields, target tables, fill buffer       ``state``, ``tlive``, ``valid``,
             fields and data, acquire, late answer, store  ``acq_valid``, ``late_valid``,
             fill, GrantAck and touch fields, S4 data      ``sm_fill_valid``, ``gack_valid``,
                                                           ``touch_valid``, ``rsp_valid_s4``
evict        PLRU bits, write-back buffer data             none needed, ``wbb_valid``
store buffer entry line, mask, data, thread, predecessor   ``ent_valid_q``, ``ent_wait_q``,
             and fill way, forwarding data, drain stage    ``ent_filled_q``, ``fwd_mask_s3``,
             fields, bank request, store miss, done and    ``d1_valid_q`` to ``d5_valid_q``,
             notification fields                           ``bg_wr_req``, ``bg_rd_req``,
                                                           ``sm_req_valid``,
                                                           ``sm_done_valid``, ``ntf_valid``
coherence    probe data                                    probe engine state
atomics      function per SQ entry, pending atomic,        SQ entry valid, ``pend_valid_q``,
             operands, result, bank way, late answer       ``am_state_q``, ``late_valid``
============ ============================================= ===================================

Stride prefetcher
-----------------

``lw_pf`` trains a stride table per thread on physical lines and queues the lines it
wants fetched. It is the first part of the prefetcher, built and tested as a unit. Its
requests are checked against the array, the MSHRs and the write-back buffer, and
allocated, outside it. Its sizes are in the include file (``LW_PF_*``).

=============== === ============ ==================================================
Port            Dir Width        Meaning
=============== === ============ ==================================================
pf_enable       in  2            per thread, from PF_CTRL
pf_degree       in  8            DEGREE per thread, 4 bits each, thread 1 high, 1 to 8
trn_valid       in  2            training event, one per load pipe (pipe 0 low)
trn_thread      in  2            the event's thread, one bit per pipe, pipe 0 low
trn_line        in  2*LINE_W     the event's physical line, pipe 1 high
trn_useful      in  2            the event is the first demand use of a prefetched line
req_valid       out 1            a queued request is offered
req_thread      out 1            its thread
req_line        out LINE_W       its physical line
req_ready       in  1            the request is taken in this cycle
cnt_useful      out 4            useful events of this cycle, 2 bits per thread, thread 1 high
cnt_drop        out 6            requests dropped at the end of this cycle, 3 bits per thread, thread 1 high
=============== === ============ ==================================================

We number lines within a 4 KiB page by ``line[5:0]`` and name the page by the rest of
the line. Every rule below is per thread, and the two threads share nothing but the
output port.

Training
~~~~~~~~

Events are registered on the way in and applied to the table in the next cycle. An
event of a thread whose enable is low in that cycle is ignored by the table.
``cnt_useful`` counts, in that same cycle, the registered events with ``trn_useful``
set, whatever the enable.

A table entry holds a page, ``last`` (the line of the last event), ``stride`` (signed,
in lines, 0 until the first nonzero delta), a 2-bit confidence and ``front`` (the line
of the entry's last request). An event looks up its page among the thread's 8 entries.

* On a match, with ``delta = line - last``: a delta of 0 changes nothing. A delta equal
  to a nonzero stride raises confidence by one, saturating at 3. Any other delta
  replaces the stride and sets ``front`` to the event's line when confidence is 0, and
  otherwise lowers confidence by one. Whenever the delta is nonzero, ``last`` takes the
  event's line.
* Without a match the entry to replace is the invalid entry of lowest index, or else the
  least recently used one. It takes the page, ``last = front = line``, stride 0 and
  confidence 0.
* Every event, match or not, makes its entry the most recently used.

Two events of one thread in one cycle are applied in pipe order: pipe 1's event sees the
table as pipe 0's event left it, including an entry just allocated for its page.

Issue
~~~~~

In each cycle, from the table as registered at the start of the cycle, each enabled
thread may issue one request. An entry's next line is ``base + stride``, where ``base``
is ``front`` when ``front`` lies at or beyond ``last`` in the stride's direction, and
``last`` otherwise. The entry can issue when its confidence is 2 or more, its stride is
nonzero, and its next line is in the page (0 to 63) and no further from ``last`` than
DEGREE times the stride's size. Of the entries that can issue, the one of lowest index
issues, and its ``front`` becomes the issued line at the end of the cycle. The enable
and DEGREE are used in the cycle they are given, and DEGREE is 1 to 8. An event that
replaces the entry or its stride in the same cycle wins, and ``front`` takes the
event's line.

Queue and output
~~~~~~~~~~~~~~~~

Each thread has a 4-entry FIFO. An issued line enters at the end of its cycle, unless
the queue held 4 requests at the start of the cycle, and then it is dropped. A request
is offered while its thread is enabled, and waits at most 32 cycles: one not taken by
the end of the 32nd cycle after it entered is dropped. While a thread's enable is low
its queue is emptied at the end of each cycle, each request counting as a drop, and it
issues nothing. ``cnt_drop`` counts all three kinds.

``req_valid`` offers the head of one thread's queue. When both threads have a head to
offer, the thread other than the one last taken is offered (thread 0 first after
reset). The offered request may change in a cycle where it is not taken. Reset empties
the table, the queues and the event registers.

Uses of prefetched lines
~~~~~~~~~~~~~~~~~~~~~~~~

A load pipe reports a use of a line in the cache on ``pfm_use_valid`` in S3, with the
set, way, thread and physical line. The load must be answered data read from the array:
its tag hit, its banks were granted, the way is not locked, no older store forwards to
it in whole or in part, it has no order replay, and the CSB supplies fewer than all of
its bytes. A load that replays, that a flush kills in S3, or that takes all its bytes
from the store queue or the CSB does not use the line. A load answered from a fill
buffer before its line is installed is reported by the MSHR file instead. A load answered
from a fill buffer after the install read the tags before it, so it saw a miss. The MSHR
file passes that read to the array on ``pfm_fb_*`` as a use of the installed way, merged
with the pipe's own use (a pipe has one load in S3), so the mark decides whether it is the
first use. A flush that arrives once the load has
left S3 does not undo the use, because the line has been read by then.

Check pipeline
~~~~~~~~~~~~~~

``lw_pf_port`` holds ``lw_pf`` and the checks between its output and the MSHR allocator.
A request moves through three stages, one cycle each, and a new one can enter in every
cycle that the maintenance port grants. A request that fails a check is dropped and never
retried.

* Lookup. The offered request is requester 3 of the maintenance port, below the probe,
  the drain and the atomics unit, and leaves its queue when granted. In the same cycle its
  line is compared with every valid WBB entry and with the line that ``lw_evict`` chooses
  as victim. The lookup already sees that victim's way as invalid, so only this compare
  catches a dirty victim whose WBB entry is still being written.
* Response. The array answers one cycle after the grant. A hit in any state drops the
  request, and so does a match with a WBB entry, the victim or the install of this cycle.
  The install is checked because the lookup read the cache before it.
* Allocation. ``pf_req_thread`` and ``pf_req_line`` come from flops. ``pf_req_valid`` is
  the stage's valid flop gated by the thread's enable and by the WBB and victim compare,
  made again in this cycle. A request that ``lw_mshr`` does not grant in this cycle is
  dropped. The allocator itself refuses a line held by an MSHR or a fill buffer.

A request in the response or allocation stage is also dropped when its thread's enable
is low. ``pf_cnt_drop`` is registered, with the queue's and the port's drops of the
previous cycle, to keep the MSHR grant and the queue's drop logic off the counter adders.
The dropped counter therefore trails a drop by one cycle.

Each load pipe gives the port at most one training event a cycle. Either ``lw_mshr``
raises ``trn_valid_s3`` (a miss that allocates, or the first use of a prefetch MSHR's line
through a merge or its fill buffer), or the array raises ``pfm_use_first`` (the first hit
on a line still marked prefetched). Every event except an allocating miss is a useful one.

================ === ============ ===============================================
Port             Dir Width        Meaning
================ === ============ ===============================================
trn_valid_s3     in  2            training event from ``lw_mshr``, pipe 0 low
trn_useful_s3    in  2            the event is a first use
trn_thread_s3    in  2            the pipe's S3 thread
trn_line_s3      in  2*LINE_W     the pipe's S3 physical line
pfm_use_first    in  2            first hit on a prefetched line, from the array
pfm_use_thread   in  2            its thread, from the pipe
pfm_use_line     in  2*LINE_W     its physical line, from the pipe
mnt_*            --               maintenance requester 3 (request, set, tag, grant,
                                  response valid and hit)
wbb_valid        in  WBB_ENTRIES  valid WBB entries
wbb_line         in  WBB*LINE_W   their lines
vic_line_valid   in  1            ``lw_evict`` chooses a valid victim in this cycle
vic_line         in  LINE_W       the victim's line
inst_*           in  --           the array's install port (valid, set, tag)
pf_req_*         --               request to ``lw_mshr`` (valid, thread, line, grant)
pf_sent          in  2            prefetch acquires sent, per thread
pf_cnt_*         out 2, 4, 6      sent, useful and dropped counts for ``lw_csr``
================ === ============ ===============================================

In ``lw_top`` the port is one instance beside ``lw_mshr``. It takes ``pf_enable`` and
``pf_degree`` from ``lw_csr`` and returns the three counts to it. The top-level signals
between the units carry the prefix ``pf_``.
