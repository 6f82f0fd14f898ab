Leeward-LSU formal proofs
=========================

We prove a small set of safety properties on single units with SymbiYosys. Each unit is
read by Yosys through ``read_slang`` into a wrapper (``dv/formal/fv_<unit>.sv``) that
instantiates it, drives every input port from the wrapper's own free inputs, constrains
them with ``assume`` statements, keeps the ghost state that a property needs and states the
property as immediate assertions. A wrapper reads unit internals through hierarchical
names where the property is about internal state (for example the line of each MSHR).
One ``.sby`` file per property group selects the property with a define.

The units are built at small sizes: 4 MSHRs with 2 targets and 2 fill buffers, 4 LQ and
4 SQ entries per thread, 4 CSB lines. Addresses are cut to a few line bits (``PA_W`` 8 or
12) and ROB ids to 4 or 5 bits. Data paths keep their full width. ``mshr_bound`` is
built smaller still, with 2 MSHRs, ``PA_W`` 9 and 3-bit ROB ids, set with ``-G`` in its
``.sby`` file, because at 4 MSHRs it did not reach the depth it needs within 300 s.

Running the proofs
------------------

``make formal`` runs every ``dv/formal/*.sby`` through ``dv/formal/run_formal.py``, three
at a time, each in its own folder under ``build/formal/`` and with a limit of 300 s. A
proof passes only when sby reports PASS. FAIL, a time-out, an error or a missing status
fails the target, except a FAIL listed in the known-issues list as ``formal_<proof>``.
``make formal PROOFS="mshr_unique csb_once"`` runs a subset.

Before each run the RTL is copied to ``build/formal/rtl`` with every ``function`` declared
``automatic``. The ``.sby`` files name that folder, and the runner rewrites the path when
``FORMAL_BUILD`` names another one. The front end keeps the locals of a static function as nets, so a function
called from two processes (``flushed`` in ``lw_fill_buffer``) ends up with two drivers and
the model is refused. Synthesis treats the two forms alike. Nothing else is changed in
the copy.

Results
-------

All proofs use ``smtbmc`` with Bitwuzla, except ``pipe_latency``, which is closed by
k-induction with Yices. A bounded proof covers the stated number of steps from reset.
Run times were measured by ``make formal`` with three proofs in parallel on 8 cores, and
the whole target took under 3 minutes. The time of ``mshr_floor_store`` is from a later
run beside other work, after its fix, in which all nine proofs passed in 4.5 minutes.
The time of ``mshr_bound`` is from a run beside ``mshr_target`` and other work, on the
rotating answer choice described at the end. Other runs of it took 202 s to 248 s, so
it is the proof closest to the 300 s limit.

================ ============ ============================================= ============== ====== ====
Proof            Unit         Property                                      Mode, depth    Result Time
================ ============ ============================================= ============== ====== ====
mshr_unique      lw_mshr      no two valid MSHRs hold one line              BMC, 24        pass   62 s
mshr_target      lw_mshr      each merged target is answered at most once,  BMC, 12        pass   65 s
                              and never left unanswered at its GrantAck
mshr_bound       lw_mshr      a target is answered within 4 cycles of its   BMC, 14        pass   195 s
                              completed fill, and a flush that cancels it
                              frees its slot at the same edge
mshr_floor       lw_mshr      a load below the floor is never refused       BMC, 22        pass   41 s
mshr_floor_store lw_mshr      a store miss below the floor is never refused BMC, 22        pass   68 s
lsq_forward      lw_lsq       forwarding hit and partial match the youngest BMC, 10        pass   66 s
                              older overlapping store
lsq_value        lw_lsq       forwarded bytes are that store's bytes        BMC, 9         pass   74 s
csb_once         lw_csb       a committed byte is written exactly once and  BMC, 15        pass   91 s
                              held until then
csb_value        lw_csb       the held and written byte is the last         BMC, 8         pass   107 s
                              committed value
pipe_latency     lw_load_pipe response exactly 4 cycles after issue unless  k-induction, 8 proven 1 s
                              flushed
================ ============ ============================================= ============== ====== ====

Depths were raised while each run stayed well inside 5 minutes. One step more took
``lsq_forward`` and ``lsq_value`` past 300 s, ``mshr_floor`` (at 24) to 248 s and
``mshr_target`` to 185 s. ``mshr_unique``, ``csb_once`` and ``csb_value`` were not tried
deeper. Yices was 5 to 10 times slower than Bitwuzla on these models, and ``abc pdr`` on an
early version of ``mshr_unique`` had not closed after 5 minutes.

MSHR file
---------

The environment stands in for the load pipes, the CSB, victim choice and the L2.

* A grant names an MSHR whose acquire was taken and not yet answered. GrantData for a
  GetS or GetM, Grant for an Upgrade. The second beat follows the first at once, from the
  same source, with the other beat number.
* ``vic_gnt`` only with a victim request, ``vic_settled`` only for an MSHR whose victim was
  granted. A store miss uses a CSB index that has no miss open, and ``sm_done`` follows
  that index's ``sm_fill``.
* A load request stays inside its line. The two pipes never carry one (thread, LQ index)
  in one cycle. ``MSHR_FLOOR`` is fixed after reset.
* Write-back buffer contents, bank grants, acquire and GrantAck ready, flushes and request
  fields are free.

``mshr_target`` follows one (thread, LQ index) chosen by a free input. The tag becomes
pending when its S4 answer is ``LW_MK_TARGET`` and no flush has named it, and stops
pending on its late answer or on a flush naming its ROB id. A late answer for the tag
must find it pending with the same ROB id, and a GrantAck for its line must not be sent
while it is pending. The core is assumed not to issue the load again while it is pending.
"Answered at least once" is only shown up to the GrantAck, and a fill that never
completes within the depth is not checked.

``mshr_bound`` adds to the ``mshr_target`` ghost a count of the cycles in which the
tag is pending and its line's fill is complete, that is, a fill buffer of the line holds
both beats, or holds a Grant without data. The count must never pass 4, which is
``FILL_BUFFERS * TARGETS`` at this size: the late port answers one target a cycle, the
choice rotates over the fill buffers, and a finished fill takes no new targets. So a
target is answered on the late port at most 4 cycles after the first cycle in which its
fill is complete. When the
ghost is not pending and the tag is not in S4, no open MSHR and no valid fill buffer
may hold a live target slot with the tag. A flush that names the target therefore frees
its slot at the clock edge that ends the flush cycle, and the target is never answered
afterwards. An MSHR in its fill still holds a stale copy of the targets it handed to
the fill buffer, so only open MSHRs are checked.

The environment of ``mshr_bound`` differs in one point. A load misses on a line held in
S only after a probe has taken the S copy, and the L2 then answers the Upgrade with
GrantData M. So an Upgrade is answered with Grant only while no load target waits in
its MSHR, and with GrantData otherwise. The other proofs keep the plain Grant.

A completed fill is first reached at step 6, so the depth of 14 follows a waiting
target for up to 7 cycles after its fill, more than the bound. With the bound lowered to
1 the proof fails at step 8. The planted bugs below show that a target in the second
fill buffer is reached too, and that the slot rule catches a flush that leaves a
target live.

``lw_mshr_checker`` carries the same bound as an assertion in every simulation that
binds it, at ``FILL_BUFFERS * TARGETS`` cycles (32 at the default sizes), for every open
target rather than one picked tag, together with the rule that every live target slot
belongs to an open target.

``mshr_floor`` checks a request on either pipe whose line no MSHR or fill buffer holds and
whose thread holds fewer than the effective floor, counting an allocation on pipe 0 in
the same cycle. The effective floor is ``MSHR_FLOOR`` clamped to 8 and to ``MSHRS/2``,
because two threads cannot both be given more than half. At 4 MSHRs the floor is
therefore at most 2. ``mshr_floor_store`` checks the same for ``sm_req``.

LSQ
---

The wrapper gives out ROB ids in program order per thread and restarts them at the
flushed id. A flush reaches back at most 8 operations. Only plain stores are dispatched
(``disp_st_pos`` 3 is never used), so FENCE, LR, SC, AMO and ``order_replay`` are not
covered. The core commits the picked thread's stores in order and never commits a store
that is younger than the picked load while that load is live.

The ghost keeps, for the picked thread, every SQ entry by index with its age order, its
committed bit, and the address and data seen on the store pipe's SQ write port. It
follows dispatch, commit, flush and the drain to the CSB. The picked load records the
entries older than itself at dispatch. When that load is in S2 the ghost picks the
youngest older known store that overlaps, and the S3 result must match it: hit, partial,
and under ``lsq_value`` the bytes within the load's size. The store pipe itself is not
checked, since the ghost takes its writes as they are. Loads are taken as issued only
while their LQ entry is valid.

CSB
---

The ghost follows one byte address and thread chosen by free inputs. A line and thread
may have two entries, so the ghost counts the writes owed for the byte. A commit that
covers it owes one more write unless it merges into an entry that already holds the
byte. A write of that byte through the drain's write client (the write stage's line,
thread and entry mask select it, and its bank is granted) must find a write owed, and
pays it. The number owed must always equal the number of valid entries of that thread
and line that hold the byte in their mask and have not yet written its word. Under
``csb_value`` the written data must equal the byte held by the written entry, the open
entry's byte must equal the last committed value, and so must the closed entry's byte
when no open entry holds it.

The maintenance lookup answers in the cycle after its grant, and ``sm_fill`` goes only to
an index whose store miss was accepted. Lookup results, bank grants, read data, probe
pins, victim choices, atomic locks and ``line_chk_busy`` are free. A commit never crosses a line. Writes into the array
happen only through the background port, so store-target writes (after ``sm_fill``) are
counted the same way. The release path belongs to the write-back buffer and is not part
of this proof.

Load pipe
---------

Every input of ``lw_load_pipe`` is free, except that the MSHR answer comes in the cycle
after each miss request. A ghost shift register holds each issue taken with a valid LQ
entry, and drops it when a flush names its ROB id in the issue cycle or the three
following ones. The response port must be valid exactly when the ghost's fourth stage
is, with the same thread, LQ index and ROB id. The proof is unbounded.

Deliberate test bugs
--------------------

``make formal-mutants`` applies each entry of ``dv/formal/mutants.txt`` to a copy of the RTL
under ``build/formal/mutants/`` and runs the named proof, which must fail. The times below
are from that target. The four entries on the fill buffer's answers were run again
together, two at a time, after the answer choice began to rotate. These are deliberate test bugs and never enter the product.
``mshr_floor_store`` has no entry, because it failed on the RTL it was first run on (see
below). A first bug planted for ``mshr_floor`` (no reserve kept for the other thread) was
not caught, and the reason is given under the last heading.

========================= ============ =========================================== ============
Mutant                    Proof        Change                                      Result
========================= ============ =========================================== ============
mshr_store_dup_line       mshr_unique  store miss ignores MSHRs holding its line   killed, 5 s
mshr_answer_kept          mshr_target  a late answer does not retire its target    killed, 34 s
mshr_answer_after_install mshr_bound   a target is answered only after the install killed, 55 s
mshr_answer_fb0_only      mshr_bound   only fill buffer 0 answers targets          killed, 77 s
mshr_flush_kept           mshr_bound   a flush leaves the MSHR's targets live      killed, 5 s
mshr_floor_unclamped      mshr_floor   the floor is not clamped to ``MSHRS/2``     killed, 5 s
sq_oldest_store           lsq_forward  the oldest overlapping store wins           killed, 13 s
sq_shift_reversed         lsq_value    forwarded bytes shifted the wrong way       killed, 10 s
csb_mask_dropped          csb_once     a new CSB line records no byte mask         killed, 5 s
csb_merge_ored            csb_value    a merge ORs the new bytes into the old ones killed, 19 s
pipe_flush_ignored        pipe_latency S4 answers a load flushed in S4             killed, 1 s
========================= ============ =========================================== ============

Failure found and fixed
-----------------------

``mshr_floor_store`` first failed at step 5 with the floor at 1. Thread 0 held three
MSHRs, which the cap allows while thread 1 holds one. Thread 1's Upgrade was then
granted, so its MSHR went idle, but its fill buffer still showed the way in that MSHR's
slot (``slot_hold``) until the install and the store-target write were done. Thread 1
then held no MSHR and offered an Upgrade store miss. The only free MSHR was the held
slot, which an Upgrade could not take, so ``sm_req_ready`` stayed low and the thread was
refused below its floor. An Upgrade may now take a held slot. It shows its own way there,
no victim is taken in the fill buffer's set meanwhile, and it sends no acquire until the
slot is clear. The proof passes on the current RTL.

The bound checker, with the same rule at the default sizes, first failed in
``corr_two_thread``. The late answer went to the lowest-numbered fill buffer with a
ready target, and while a finished fill in buffer 2 waited, new fills in buffers 0 and
1 kept taking the late port, so a target waited 33 cycles after its fill against a
bound of 32. At the proof's depth two fill buffers never showed this. The choice now
starts at the buffer after the one answered last.

Not covered
-----------

* Bounded proofs say nothing beyond their depth. At depth 12 ``mshr_target`` just reaches
  a full miss with its GrantAck, and at depth 8 ``csb_value`` just reaches the write stage
  of a line that is not the thread's newest.
* Liveness is not proven. A CSB byte or an L2 grant may wait forever under the free
  environment. An MSHR target is bounded only from its completed fill, only to depth 14
  and only at 2 fill buffers with 2 targets. The default sizes rely on the checker in
  simulation.
* The MSHR floor proofs hold the floor constant. A floor changed at run time is not
  covered.
* Fill-buffer uniqueness and uniqueness between an open MSHR and a fill buffer are not
  asserted.
* At 4 MSHRs the cap of ``MSHRS - MSHR_FLOOR`` alone keeps the floor. A planted bug that
  zeroed the other thread's reserve was not caught by ``mshr_floor``, so that term of the
  rule is not exercised at this size.
* Atomics, FENCE and the ordering notifications are outside the LSQ proofs, and the
  order-violation search is not checked.
