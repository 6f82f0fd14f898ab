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
``lw_msg.m``    722,823  3,441,810  about 18 s to check, 5 s to compile
``lw_l1.m``     485,718  1,583,045  about 74 s to check, 3 s to compile
=============== ======== ========== ============================================

The figures were measured by ``make model`` on 8 threads. Neither model found an
error in its final form, and every cover property was hit. Most of the time of both
models goes to the liveness proof, after about 4 s of search for ``lw_msg.m`` and 7 s
for ``lw_l1.m``. Other jobs shared the machine during the run.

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
engine and the drain of thread 1. The L2 and the other cores are an environment that
grants, sends beats and probes, writes the line when this L1 holds no copy, and takes
the way for another line's refill. One Murphi rule is one clock edge. Its parameters
choose what the core issues on each pipe and what the environment does in that cycle.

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
* Liveness: from every state, a state is reachable where every load is performed and
  the MSHR, the probe engine and the drain are idle.

Cover properties show that a held GrantData and a held Grant for an Upgrade are
handled, and that a load is answered from a beat that was held. A probe cannot meet a
held grant of its own line, because the L2 sends no probe for the line between the
grant and its GrantAck, so that case has no cover.

We also checked that three rules of the note and one of the L2 link are needed. Each
change below made the model fail in a copy:

* A notification applied in its own cycle only, or without the S2 match, lets a
  younger load keep an older value (the ordering check fails).
* An MSHR that stays searchable for one cycle after the tag write lets a load that read
  the tags before the install allocate a second MSHR.
* An L2 that counts a grant as sent only once it leaves the holding register lets
  another core write the line while a GrantData for a GetS is held. The install then
  puts the old value into the array (a valid line holds the newest value).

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

* Other sets, ways and lines. An eviction is the environment taking the way, and only
  clean lines are evicted, so the write-back buffer is not in this model.
* Bank conflicts and replays. Every bank request is granted.
* Thread 0 stores, the SQ and CSB forwarding, flushes and the re-execution of a flagged
  load. A flagged load stays in the LQ and is left out of the ordering check.
* More MSHRs, target limits and quotas. Every miss merges or allocates.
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
