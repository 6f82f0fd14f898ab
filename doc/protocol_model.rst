Protocol models
===============

The coherence protocol between the L1 and the L2 is model-checked in Murphi with
rumur. ``make model`` builds each model in ``dv/model`` and runs it. It is not part of
CI. A model passes when the verifier reports no error, every liveness property is
proved and every cover property is hit. A model that runs past five minutes fails.

Message model
-------------

``dv/model/lw_msg.m`` has three L1s and the L2, on one line, with a little traffic of
another line. The L1s are a symmetric set (a scalarset), so rumur explores one
representative of each permutation.

Each L1 holds the MESI state of the line, an MSHR and a write-back buffer entry for it.
The MSHR sends one acquire (GetS, GetM or Upgrade). It may not send while the
write-back entry for the line is valid. Each L1 has its own four channels to the L2:

========= ============ ============================================== =====
Channel   Direction    Messages                                       Depth
========= ============ ============================================== =====
acquire   L1 to L2     GetS, GetM, Upgrade                            1
probe     L2 to L1     toS, toN                                       2
grant     L2 to L1     GrantData (two beats), Grant, ReleaseAck       3
release   L1 to L2     ReleaseData, ProbeAck, ProbeAckData, GrantAck  4
========= ============ ============================================== =====

Every channel is in order. A store is modelled as a write of a new value to the whole
line. The value is a counter modulo 3, and a ghost variable keeps the newest one.

The L2 keeps a directory entry (I, sharer or owner) for each L1 and handles one
acquire at a time. It probes the owner toS for a GetS, and every other holder toN for
a GetM or an Upgrade. Once every probe is answered it grants, and it takes no other
acquire for the line until the GrantAck. The L2 takes the head of every release
channel at any time, so releases never wait on an acquire.

The L1 answers a probe in one step, from the state it is in:

* a line in M answers ProbeAckData,
* a line in the write-back buffer with the release not yet sent answers ProbeAckData
  and drops the release, so the entry frees at once,
* anything else answers ProbeAck, including a line whose release has been sent.

S and E lines leave the cache silently. M lines take a write-back entry and send
ReleaseData, and the entry frees on ReleaseAck. A message that the receiving state
does not expect stops the run with an error.

A GrantData is two messages on the grant channel, one for each beat. Both carry the
granted state and the line's value. The L2 sends the first beat when it grants and the
second in a step of its own, so any number of steps may pass between them, and the L1
takes each beat whenever it likes. Between the beats the MSHR stays allocated and the
line keeps its old state. The L1 installs the line with the state of the second beat,
frees the MSHR and sends GrantAck when it takes that beat. A first beat waiting in the
grant holding register looks the same to the protocol as one in a fill buffer, so the
model does not tell them apart. Any other message on the grant channel between the two
beats is an error. The interface specification does not say whether the two beats may
differ in ``gnt_param``, and the L2 of the model always sends the same state on both.

The L2 serializes the line, so in a model of one line nothing reaches an L1 between
its beats except the second beat. The model therefore adds one transaction of another
line at a time, to any L1: a probe, which the L1 answers with ProbeAck, or a release,
which the L2 answers with ReleaseAck. These share the channels and their order with the
modelled line, and the depths above include them. Another line is never held in the
model, so its probe finds no data. The L2 holds the ReleaseAck of another line back
while a GrantData to the same L1 is between its beats.

Checks
~~~~~~

* Single writer, multiple readers: an L1 in E or M means every other L1 is in I.
* Every valid copy in an L1 holds the newest value.
* Every GrantData beat carries the newest value when it is taken, and the first beat
  still holds it when the line is installed.
* No message comes between the two beats of a GrantData on the grant channel.
* Between the beats of its GrantData, an L1 has no probe of the line pending, no
  message of the line on its release channel and no write-back entry.
* The L2 holds the newest value whenever no L1 is in M, no write-back entry is
  queued and no ReleaseData or ProbeAckData is in flight.
* The directory covers every copy, and an L1 in E or M is recorded as owner.
* No probe reaches an L1 while a grant to it is in flight or unacknowledged.
* Liveness: from every reachable state, a state is reachable in which every MSHR
  and write-back entry is free, every channel is empty, the L2 is idle and no
  transaction of another line is open. MSHRs and entries free only when their
  transaction completes, so every request is answered.
* Deadlock: rumur's default check, which fails on a state whose every rule is
  disabled or leaves the state unchanged.

Cover properties show that the cases of interest are reached:

* a probe crossing an outstanding acquire, or a sent release,
* a probe that drops a queued release while a miss to the line is pending,
* an Upgrade whose S copy was probed away, and an Upgrade answered with GrantData,
* a first beat taken before the L2 has sent the second,
* between the beats: an acquire of another L1 waiting, a ReleaseAck of the line to
  another L1, a probe of another line at the same L1 and a release of another line
  from it,
* a ReleaseAck of another line held back by the L2 between the beats, and one queued
  behind the second beat.

Results
~~~~~~~

=============== ======== ========== ============================================
Model           States   Rules      Run
=============== ======== ========== ============================================
``lw_msg.m``    722,823  3,441,810  about 38 s to check, 7 s to compile
``lw_l1.m``     429,242  1,442,094  about 203 s to check, 5 s to compile
=============== ======== ========== ============================================

The figures were measured by ``make model`` with each verifier built for 2 threads
(rumur ``--threads 2``, given for that run only). Neither model found an error in its
final form, and every cover property was hit. Most of the time of both models goes to
the liveness proof, which runs on one thread, after about 22 s of search for
``lw_msg.m`` and 53 s for ``lw_l1.m``. Other jobs shared the machine during the run.
``lw_l1.m`` is the closer of the two to the five-minute limit.

What had to be decided
~~~~~~~~~~~~~~~~~~~~~~

These choices are needed for the checks to hold. The specification must keep them.

* The release channel is one ordered channel. A ReleaseData reaches the L2 ahead of
  a ProbeAck that the same L1 sends later. The L2 then knows that a ProbeAck from an
  owner means either a clean line or a release that has already arrived.
* A probe that drops a queued release frees the write-back entry, and no ReleaseAck
  follows. A miss to the same line waits for the entry to leave, whatever the reason,
  and not for a ReleaseAck.
* The L2 answers an Upgrade with Grant only if its directory still records the L1.
  Otherwise it sends GrantData with M, and the MSHR takes it as it would for a GetM.
  A Grant that reaches an L1 without an S copy is a protocol error.
* The L2 grants E for a GetS when no other L1 is recorded.
* Because S and E leave silently, the directory may record a copy that is gone. A
  ProbeAck after toS keeps the L1 as a sharer, since the answer does not say whether
  the copy was still there. A ProbeAck from a recorded owner is correct when the line
  was in E.
* An MSHR whose line is in I answers a probe with ProbeAck and carries on. An MSHR
  for an Upgrade keeps its way reserved, so the S copy is never evicted under it,
  but a probe toN may still take it.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Other lines, apart from one probe or release at a time that shares the channels.
  Set conflicts, victim choice and several MSHRs are not modelled.
* The two threads of an L1, the load queue and its ordering flags.
* The two halves of the line. Both beats carry the whole value, so a beat delivered
  into the wrong half is not seen. Hit under fill and the critical beat order are
  left out too.
* The gap between freeing the MSHR at the last beat and the install.
* Waits in the probe engine: a line pinned by the drain, a write-back read-out in
  progress and an atomic's line lock (up to 64 cycles). Liveness is proved without
  them.
* The time between the install and GrantAck. The model sends GrantAck in the same
  step as the install. The L2 sends nothing for the line in that gap, so the L2 sees
  the same sequence.
* Byte masks and partial stores. A stale line is found only when its value differs
  from the newest one modulo 3.

Counterexamples
~~~~~~~~~~~~~~~

The model as written found none. We checked that the checks can fail by changing one
choice at a time in a copy of the model. Each change below gave the counterexample
shown. The top-level tests ``dropped_release_pending_miss``, ``probe_cross_release``
and ``upgrade_probed_away`` drive the same sequences at the L1's ports. Whether a release
was dropped is not visible there, so the first test checks its consequences: the miss
completes with the right data and nothing hangs.

=================================== ================================================
Test                                Change and counterexample
=================================== ================================================
``dropped_release_pending_miss``    The MSHR waits for ReleaseAck instead of for the
                                    entry to leave. An L1 evicts a dirty line, a store
                                    misses on it, and another L1's GetS probes it. The
                                    probe drops the queued release, no ReleaseAck
                                    comes and the MSHR never sends (liveness).
``probe_after_sent_release``        The L2 may take the ProbeAck ahead of the
                                    ReleaseData. An owner evicts and sends ReleaseData,
                                    another L1's GetS probes it, and the L2 takes the
                                    ProbeAck first. It no longer records the L1 as
                                    owner and then receives ReleaseData from it
                                    (protocol error).
``upgrade_loses_shared_copy``       The L2 always answers an Upgrade with Grant. Two
                                    L1s hold S and both send Upgrade. The first wins
                                    and probes the second toN. The second Upgrade then
                                    gets a Grant for a line it no longer holds
                                    (protocol error).
=================================== ================================================

A fourth change, an L1 in M answering ProbeAck without data, broke the check that
the L2 holds the newest value. It needs no test of its own beyond the probe tests.
The four changes were made again on the model with two GrantData beats, and each gave
the same kind of failure.

Three changes to the beats also failed in a copy:

* An L1 that installs the line at the first beat lets a store hit between the beats,
  and the second beat then carries an old value (stale GrantData).
* An L2 that sends the ReleaseAck of another line without waiting for the second beat
  puts it between the beats (protocol error at the L1).
* An L2 that takes the next acquire while the second beat is still on the channel
  probes the requester before its GrantAck (the probe check fails).

L1 cycle model
--------------

``dv/model/lw_l1.m`` follows one L1 cycle by cycle, as the Leeward-LSU microarchitecture
note lays it out. It has one set with one way and one line, three loads of thread 0 in
program order, both load pipes, one MSHR with its fill buffer, the install, the probe
engine, the drain of thread 1, the write-back entry of the line and prefetch requests
for it. The L2 and the other cores are an environment that grants, sends beats and
probes, writes the line when this L1 holds no copy, takes the way for another line's
refill and acknowledges releases. One Murphi rule is one clock edge. Its parameters
choose what the core issues on each pipe and what the environment does in that cycle.

Two reductions keep the run short. The pipes are alike, so a load issued alone goes to
pipe 0 and two loads of one cycle go in load order. The banks of a line that has left the
array are forgotten once no load in S2 and no install can read them. We argue that
neither loses a case, but the model has not been run with and without them to compare.

The timing follows the note:

* A load reads the tag row in S1, before any write of that cycle, and the banks at the
  end of S2. S3 searches the MSHR and the fill buffer. The response is taken by the LQ
  at the end of S4, and a target is answered on the late port once its beat is there.
* Two misses of one cycle make one MSHR with two targets.
* The install writes the banks in one cycle and the tag and state in the next. The
  MSHR stays searchable for two cycles after the tag write, and GrantAck waits for the
  targets and the store target.
* A notification (eviction, probe, the drain's write or the store target's write) is
  applied in its own cycle and the next one. It flags every issued or performed load
  with an older load that is not performed, and also the loads in S2.
* The probe takes the lookup port before the drain. The drain does not start on a line
  that the probe has pinned, and the probe waits while the drain has it pinned.
* The drain writes a full word in the cycle after its lookup. A partial word is read in
  that cycle and written in the next one, and M is set with the write.

The model also has the grant holding register of the L2 link. The model has one fill
buffer, and in the design every other one may be held by another line's fill, so in the
cycle a grant arrives and in every cycle it is held, the model chooses whether a fill
buffer is free. A GrantData beat or Grant taken while none is free waits in the
register. It is handled in the first cycle with one free, as if it had just arrived,
and loads do not find a held beat. The second beat waits on the channel and may be
taken in the cycle the first one leaves the register. The L2 has sent the grant by the
time the L1 takes it, so no probe and no write of another core reaches the line while
the grant is held.

Write-back entry and prefetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A dirty line taken for another line's refill moves to the write-back entry. The entry
reads the banks out in the next cycle, the L2 takes its ReleaseData in a cycle of its
choice, and the entry frees on ReleaseAck. A probe that finds the line in the entry
waits for the read-out. It then answers ProbeAckData from the entry and drops the
release if the L2 has not taken it, and ProbeAck if it has. Every MSHR holds its
acquire while the entry is valid, checked in the cycle the acquire would be sent, so a
load miss or a store miss may allocate while its line is still being released.

A prefetch request looks the line up in a cycle of the environment's choice in which
neither the probe nor the drain uses the maintenance port. It is dropped if the line is
in the array, an MSHR holds it or the write-back entry holds it. A victim choice of the
line in the same cycle wins, so the lookup sees a miss while the write-back entry is
only being written. The lookup registers that choice and the request is dropped.

A request that survives asks for an MSHR in the next cycle, after the store miss port.
It is refused if a store miss or a load allocates for the line in that cycle, or if an
MSHR or the write-back entry holds the line, or if the line is chosen as a victim in
that cycle. A refused request is dropped. A granted one makes a GetS MSHR with no
target. Loads merge into it as into any MSHR and become its targets, up to the cycle
its last beat arrives, and GrantAck waits for the install and every target with no
case of its own for a prefetch. In any cycle where a target's beat is there, the
environment may give the late port to another line's target or an atomic answer.

Checks
~~~~~~

* Loads of one thread see the line in order: of two performed loads, the older never
  saw a newer value than the younger, unless a flag on the younger load or an older
  one makes the core re-execute it.
* A valid line holds the newest value.
* No MSHR is allocated for a line that is in the array, and no store miss sends GetM
  for one.
* A probe never answers ProbeAck for a line in M, and ProbeAckData carries the newest
  value.
* The drain and the store target write only a line held in M or E.
* No two units write the way in one cycle.
* The write-back entry holds the newest value until its ReleaseData is taken, and a
  probe that answers from the entry carries the newest value.
* No line is acquired while it is being released. From an acquire to its GrantAck the
  write-back entry is free.
* No two acquires for the line are outstanding. The model has one MSHR, and an
  allocation while it holds the line stops the run with an error, because a second
  MSHR is the only way to a second acquire. A prefetch MSHR is allocated only when the
  line is absent from the array.
* GrantAck waits for every target and the store target, for a prefetch MSHR as for any
  other.
* Liveness: from every state, a state is reachable where every load is performed and
  the MSHR, the probe engine, the drain, the write-back entry and the prefetch request
  are idle.

Cover properties show that a held GrantData and a held Grant for an Upgrade are
handled, and that a load is answered from a beat that was held. A probe cannot meet a
held grant of its own line, because the L2 sends no probe for the line between the
grant and its GrantAck, so that case has no cover.

Further covers reach these cases:

* a probe waiting for the read-out of the write-back entry,
* an acquire held while the write-back entry holds its line,
* a prefetch lookup in the cycle its line is chosen as a dirty victim,
* a load merging into a prefetch MSHR in the cycle of its last beat,
* a target of a prefetch MSHR still waiting for the late port at the tag write,
* a prefetch MSHR that has answered a merged target.

A prefetch acquire held behind the write-back entry has no cover, because it cannot be
reached. The request is dropped whenever the entry holds the line or is being written
in the lookup's cycle, and no entry for the line can appear while an MSHR holds it,
since the line is then not in the array. A copy of the model with that cover finished
its search (429,242 states) without hitting it.

We also checked that three rules of the note and one of the L2 link are needed. Each
change below made the model fail in a copy:

* A notification applied in its own cycle only, or without the S2 match, lets a
  younger load keep an older value (the ordering check fails).
* An MSHR that stays searchable for one cycle after the tag write lets a load that read
  the tags before the install allocate a second MSHR.
* An L2 that counts a grant as sent only once it leaves the holding register lets
  another core write the line while a GrantData for a GetS is held. The install then
  puts the old value into the array (a valid line holds the newest value).

Prefetch changes in copies
~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows below are deliberate test bugs. Each was made in a copy of ``lw_l1.m`` outside
the repository and run with rumur on 2 threads, as ``make model`` runs the model. The
state count is where the run stopped or ended.

=================================== ============ ==========================================
Change                              States       Result
=================================== ============ ==========================================
No drop for a victim choice in the  17,780       "no line is acquired while it is being
lookup's cycle, and no acquire                   released" fails. The first counterexample
hold                                             is a store miss. A store makes the line M,
                                                 another line's refill takes it into the
                                                 write-back entry, a second store misses
                                                 and its GetM leaves before the release.
No acquire hold, prefetch checks    30,196       The same invariant fails, again through a
kept                                             store miss after a dirty eviction.
No drop in the victim's cycle, no   11,740       The same invariant fails through the
check at allocation, and prefetch                prefetch. The line is chosen as a dirty
MSHRs not held (demand MSHRs still               victim in the cycle of the lookup, the
held)                                            MSHR allocates in the next cycle and its
                                                 GetS leaves before the release.
GrantAck at the tag write for a     49,415       "GrantAck waits for every target" fails.
prefetch MSHR that had no target                 A load merges in the cycle both beats of
when its last beat arrived                       a held grant are taken, the late port is
                                                 busy for the next three cycles, and
                                                 GrantAck leaves with the target waiting.
Prefetch allocated in a cycle where 998          "a second MSHR for the line" stops the
a load allocates for the line                    run.
Prefetch allocated in a cycle where 22,459       "a second MSHR for the line" stops the
a store miss allocates                           run.
No drop in the victim's cycle       435,195      No error. The check at allocation finds
                                                 the write-back entry and drops the
                                                 request. Every cover was hit.
No drop in the victim's cycle and   475,583      No error. The hold keeps the prefetch
no check at allocation                           acquire back, and a cover of a prefetch
                                                 acquire held behind the entry, added to
                                                 this copy, was hit.
=================================== ============ ==========================================

So the drop in the lookup's cycle is the only one of the three measures that acts on a
prefetch in the model. The check at allocation and the hold each close the race on
their own when the drop is missing, and the hold is needed for load misses and store
misses in any case. The hang of the GrantAck change was not shown as a liveness
failure. A copy without the GrantAck invariant ran for about 9 minutes, most of it in
the liveness proof, without finishing and was stopped, so it decided nothing.

What had to be decided
~~~~~~~~~~~~~~~~~~~~~~

The note does not settle these. The model takes the choices below, and each one fixed
a counterexample (see the table at the end).

* A refused store miss goes back to the drain lookup. It does not hold its GetM or
  Upgrade, because the MSHR that caused the refusal may install the line.
* A store miss is also refused in a cycle where a load allocates an MSHR for the line.
* A probe that meets the drain's pin looks the line up again once the pin drops. A
  partial write sets M after the probe's first lookup.
* The way of an Upgrade counts as reserved from the cycle the store miss allocates, so
  victim choice never takes it in that cycle.
* An Upgrade whose S copy a probe takes in its allocation cycle is answered with
  GrantData, because the L2 has the ProbeAck first.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Other sets, ways and lines. An eviction is the environment taking the way. The
  write-back buffer is one entry, for this line only. Its read-out always takes one
  cycle, and the thread shares are left out.
* The prefetcher's training, its queue with the 32-cycle limit, the MSHR grant rules
  for prefetches and the mark on a prefetched line. A lookup happens only in a cycle with no other environment
  event, except the victim choice of the line.
* A second MSHR for the line. Its allocation is reported as an error and not followed,
  so the model does not show what a second acquire would do at the L2.
* The L2's own copy. A grant carries the newest value, which is only right while no
  acquire meets a release of the line, and that is checked above.
* Bank conflicts and replays. Every bank request is granted.
* Thread 0 stores, the SQ and CSB forwarding, flushes and the re-execution of a flagged
  load. A flagged load stays in the LQ and is left out of the ordering check.
* More MSHRs, target limits and quotas. Every miss merges or allocates. Another line
  takes the late port only in a cycle where a target of this line is ready.
* Atomics and their line lock.
* The critical beat. Beat 0 always comes first, and load k needs beat k modulo 2.
* At most two writes to the line in one run.
* Other lines on the grant channel. No ReleaseAck or grant of another line waits behind
  a held grant, and the fills that hold the other fill buffers are not modelled. A fill
  buffer is assumed to free, so liveness does not show that a held grant is ever
  handled in the design.

Counterexamples
~~~~~~~~~~~~~~~

Each row is a counterexample that the model gave before the choice above was made.
Each has a directed top-level test of the same name. The internal cycle that a
counterexample needs (the drain's read cycle, the MSHR's allocation cycle) is not visible
at the ports, so each test sweeps the timing of its second event over a range of cycles
around the first, one fresh line per step, and checks the outcome at the ports: the
acquires sent for the line, the probe answer, the values loaded and the L2's copy after a
probe toN. The probe and victim sweeps also fail when their answers never change across
the range, because they then did not cross the internal event. In ``make test`` the probe
was answered ProbeAck up to 5 cycles after the store's commit and ProbeAckData from 6 on,
and the store sent GetM when the miss issued up to 3 cycles after the commit (the victim
took the S line first) and Upgrade from 4 on. The store miss test releases the GetS grant
0 to 30 cycles after the commit, and its acquires are the same at every step. The unit tests exercise the same rules more
directly: the CSB test refuses store misses at random and checks that the entry looks its
line up again, the write-back and agent test has a probe that waits on a drain pin and
looks the line up again, and the drain pins an S way from its lookup until the Upgrade is
accepted.

=============================== ====================================================
Test                            Counterexample
=============================== ====================================================
``store_miss_after_load_fill``  A load misses and its GetS is outstanding. A thread 1
                                store commits, and the drain finds the line in I. Its
                                store miss is refused while the MSHR holds the line.
                                The GetS installs the line in S and the MSHR frees.
                                The held store miss is then taken as a GetM for a
                                line that is in the array.
``probe_during_partial_drain``  The line is in E. A partial store drains. The drain
                                looks the line up, pins it and reads the word. A probe
                                toS looks the line up in that read cycle and sees E.
                                The drain writes and sets M, and the probe then
                                answers ProbeAck from its own lookup, so the write is
                                lost.
``victim_takes_upgrade_way``    The line is in S and a store drains, so the drain
                                sends a store miss for an Upgrade. In the cycle the
                                MSHR allocates, another line's victim choice takes
                                the way. The L2 still records the S copy and answers
                                with Grant, and the MSHR installs M on a way that no
                                longer holds the line.
=============================== ====================================================
