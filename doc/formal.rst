Leeward-LSU formal proofs
=========================

We prove a small set of safety properties on single units with SymbiYosys. Each unit is
read by Yosys through ``read_slang`` into a wrapper (``dv/formal/fv_<unit>.sv``) that
instantiates it and drives every input port of the unit from the wrapper's own free
inputs. Inputs are constrained only by ``assume`` statements that the interface
specification or the contract of the neighbouring unit justifies, and each assumption
carries its reason in the wrapper. The wrapper keeps the ghost state that a property needs
and states the property as immediate assertions. It reads unit internals through
hierarchical names where the property is about internal state (for example the line of
each MSHR). One ``.sby`` file per property group selects the property with a define.

The units are built at small sizes, which each ``.sby`` file sets with ``-G`` and states in
its first lines:

============ ==========================================================================
Unit         Size
============ ==========================================================================
lw_mshr      4 MSHRs, 2 targets, 2 fill buffers, 2 write-back entries, 4 LQ entries per
             thread, ``PA_W`` 12, 4-bit ROB ids
lw_lsq       4 LQ and 4 SQ entries per thread, ``PA_W`` 8, 5-bit ROB ids
lw_csb       4 entries, at most 3 lines per thread, ``PA_W`` 8, 2 sets
lw_load_pipe 4 LQ entries per thread, ``PA_W`` 12, 4 sets, 4-bit ROB ids
============ ==========================================================================

Data paths keep their full width. ``mshr_bound`` has the ``lw_mshr`` sizes above with
narrower addresses and ROB ids, ``PA_W`` 9 and 3 bits.

Running the proofs
------------------

``make formal`` runs every ``dv/formal/*.sby`` through ``dv/formal/run_formal.py``, each
in its own folder under ``build/formal/`` (``$(BUILD)/formal``, so ``BUILD`` moves it) and
with a limit of 300 s. The runner starts as many proofs at once as there are cores in its
CPU affinity (what ``nproc`` reports), and never more. ``FORMAL_JOBS`` can lower that
number. A larger value is cut to the number of cores with a note, because every proof runs
one single-threaded solver and extra proofs would only share the cores and move each
towards its limit. The proofs with the greatest depth start first. ``.ci/run`` sets
``FORMAL_JOBS=4``, because eight at once slowed the longest proofs to within a few seconds
of their limit. ``make formal-mutants`` follows the same rule. ``make formal
PROOFS="mshr_unique csb_once"`` runs a subset. A proof passes only when sby exits 0 and
its status file says PASS. The target fails on anything else, except a FAIL that the
known-issues list names as ``formal_<proof>``. We checked this with a stand-in for sby
that passes, fails, hangs past the limit, reports ERROR or UNKNOWN, writes an empty
status, writes none, or writes PASS with a non-zero exit. Every case except the first made
the runner print the status and exit 1. A proof folder is removed before its run, so a
status file from an earlier run is never read. An unknown name in ``PROOFS`` and a missing
``sby`` also fail the target.

``make check-tools`` fails when ``sby``, ``yosys``, ``yosys-smtbmc`` or a solver named on an
engine line of a ``.sby`` file is not on the path, when an ``abc`` engine line exists and
``yosys-abc`` or ``yices-smt2`` is missing, when Yosys has no ``read_slang``, and
when ``FLOW_HOME`` is unset, names no folder, or holds no SRAM macro model.

Before each run the RTL is copied to ``build/formal/rtl`` with every ``function`` declared
``automatic``. The ``.sby`` files name that folder, and the runner rewrites the path when
``FORMAL_BUILD`` names another one. The front end keeps the locals of a static function as
nets, so a function called from two processes (``flushed`` in ``lw_fill_buffer``) ends up
with two drivers and the model is refused. Synthesis treats the two forms alike. Nothing
else is changed in the copy.

Results
-------

The bounded proofs run ``smtbmc`` with Bitwuzla, except ``mshr_bound``, ``mshr_floor``,
``mshr_floor_store`` and ``mshr_floor_pf``, which run ``abc bmc3 -g``, that is ``bmc3`` with
Glucose on a bit-level model. ``pipe_latency`` is closed by k-induction with Yices. A
bounded proof covers the stated number of steps from reset. ``mshr_pf_cover`` runs sby's
cover mode with Bitwuzla and passes only when every cover is reached within its depth. A
proof listed as a known issue is reported as KNOWN, and the target still passes.

The times below are wall times from the ``make formal`` of one ``taskset -c 0,1 bash
.ci/run``, so two proofs ran at a time on two cores, while the other six cores of the
8-core machine were nearly idle. The whole target took 4 minutes 34 seconds, with
``mshr_bound`` at 4 MSHRs.

================ ============ ============================================= ================= ===== ====== ========
Proof            Unit         Property                                      Engine            Depth Result Two-core
                                                                                                           time
================ ============ ============================================= ================= ===== ====== ========
mshr_unique      lw_mshr      no two valid MSHRs hold one line              smtbmc Bitwuzla   24    pass   45 s
mshr_target      lw_mshr      each merged target is answered at most once,  smtbmc Bitwuzla   12    pass   45 s
                              and never left unanswered at its GrantAck
mshr_bound       lw_mshr      a target is answered within 4 cycles of its   abc bmc3 -g       14    pass   105 s
                              completed fill, plus one per atomic hold, and
                              a flush that cancels it frees its slot at the
                              same edge
mshr_floor       lw_mshr      a load below the floor is never refused       abc bmc3 -g       22    pass   17 s
mshr_floor_store lw_mshr      a store miss below the floor is never refused abc bmc3 -g       22    pass   17 s
mshr_unique_pf   lw_mshr      ``mshr_unique`` with a free prefetch request  smtbmc Bitwuzla   24    pass   57 s
mshr_target_pf   lw_mshr      ``mshr_target`` with a free prefetch request  smtbmc Bitwuzla   12    pass   53 s
mshr_counts      lw_mshr      the claim's registered counts equal the       k-induction,      6     proven 17 s
                              counts of the MSHR states                     smtbmc Bitwuzla
mshr_floor_pf    lw_mshr      a load below the floor of demand MSHRs is     abc bmc3 -g       22    pass   25 s
                              never refused, with a free prefetch request
                              at floor 1, and the prefetch rules hold
mshr_pf_cover    lw_mshr      the prefetch covers are reached               cover, smtbmc     16    9 of 9 13 s
                                                                            Bitwuzla
lsq_forward      lw_lsq       forwarding hit and partial match the youngest smtbmc Bitwuzla   10    pass   40 s
                              older overlapping store
lsq_value        lw_lsq       forwarded bytes are that store's bytes        smtbmc Bitwuzla   9     pass   37 s
csb_once         lw_csb       a committed byte is written exactly once and  smtbmc Bitwuzla   15    pass   20 s
                              held until then
csb_value        lw_csb       the held and written byte is the last         smtbmc Bitwuzla   8     pass   23 s
                              committed value
pipe_latency     lw_load_pipe response exactly 4 cycles after issue unless  k-induction,      8     proven 1 s
                              flushed                                       smtbmc Yices
================ ============ ============================================= ================= ===== ====== ========

The times are those of a two-core CI run on an earlier RTL, except that of ``mshr_counts``,
which is from a run of three proofs at a time on eight cores beside a netlist simulation
of eight threads. In that run ``mshr_unique`` took 182 s and ``mshr_unique_pf`` 174 s.

Each depth was chosen as one that its proof reached well inside 5 minutes, before the
atomics unit was connected, and none has been raised since. Yices was 5 to 10 times slower than Bitwuzla on these models.
``abc pdr`` was tried only on an early form of ``mshr_unique``, which it did not close
within 5 minutes.

``mshr_bound`` runs ``abc bmc3 -g`` because ``smtbmc`` with Bitwuzla did not finish it
within the 300 s limit on two cores beside the other proofs. The engines were compared with
``mshr_bound`` built with 2 MSHRs, one core each. The Bitwuzla version took 371 s without a
limit, and ``bmc3`` on the bit-level model took 32 s with Glucose, 86 s with Satoko, 98 s
with its default solver and 191 s with CaDiCaL. They have not been compared at 4 MSHRs.

A bounded proof runs ``bmc3`` only where that made the whole run at least 1.5 times faster
than Bitwuzla, with depths, assertions and assumptions unchanged. The table gives the
comparison for the other seven bounded proofs, each run by sby without a limit, pinned to
one core (``taskset -c 4 sby -f``), while another proof ran on the second core. Where
Glucose fell short, ``bmc3`` with its default solver (``bmc3 -F <depth> -v``) and with
Satoko (``-s``) was run by ``yosys-abc`` on the model that sby had written, and stopped at
two thirds of the Bitwuzla time, because a slower solve could not give a run 1.5 times as
fast.

================ ========== ========== ==================================================
Proof            Bitwuzla   bmc3 -g    Outcome
================ ========== ========== ==================================================
mshr_unique      81 s       stopped    kept, Glucose had reached step 17 of 24 after 42 s
                                       of solving, default and Satoko unsolved at 54 s
mshr_target      83 s       105 s      kept, default and Satoko unsolved at 55 s
mshr_floor       57 s       25 s       moved
mshr_floor_store 69 s       30 s       moved
lsq_forward      89 s       114 s      kept, default and Satoko unsolved at 59 s
lsq_value        85 s, 87 s 57 s, 64 s kept, 1.4 times as fast over two runs each,
                                       default unsolved at 57 s, Satoko solved in 39 s
                                       like Glucose
csb_once         58 s       88 s       kept, default unsolved at 46 s and Satoko at 39 s
csb_value        55 s       76 s       kept, Yosys took 47 s to build the bit-level
                                       model before a solve of 16 s
================ ========== ========== ==================================================

The AIGER writer refuses x bits, and ``techmap`` leaves some for shifts and writes past the
end of a vector. The scripts of the abc proofs therefore map the design to gates
themselves and turn those bits into free inputs (``setundef -anyseq``). Without this the
model is refused. A free input can take any value that the x could stand for, so the model
only gains behaviour and a pass still holds for the RTL. sby replays a counterexample from
abc through ``smtbmc`` with Yices and writes the trace from that replay. The assertions and
assumptions are unchanged, and we did not narrow the environment of ``mshr_bound`` to one
live target per thread and LQ index. In each of them the model that abc reads has as
many bad-state outputs as the design has ``$assert`` cells after ``prep`` (15 in
``mshr_bound``, 2 in ``mshr_floor``, 3 in ``mshr_floor_store`` and 23 in ``mshr_floor_pf``,
counted in the AIGER header and in ``model/design_prep.il``), so no assertion is dropped
from the model.

MSHR file
---------

The environment stands in for the load pipes, the CSB and the atomics unit (through
``lw_amo_port``), victim choice and the L2.

* A grant names an MSHR whose acquire was taken and not yet answered. GrantData for a
  GetS or GetM, Grant for an Upgrade. The second beat follows the first at once, from the
  same source, with the other beat number.
* ``vic_gnt`` only with a victim request, ``vic_settled`` only for an MSHR whose victim was
  granted. A store miss uses an index that has no miss open, and ``sm_done`` follows that
  index's ``sm_fill``. The atomics unit's store miss is one of these indices.
* A load request stays inside its line. The two pipes never carry one (thread, LQ index)
  in one cycle. ``MSHR_FLOOR`` is fixed after reset.
* ``late_hold`` is free. The atomics unit raises it in any cycle in which its own answer
  takes the late port next.
* Write-back buffer contents, bank grants, acquire and GrantAck ready, flushes and request
  fields are free.

``mshr_target`` follows one (thread, LQ index) chosen by a free input. The tag becomes
pending when its S4 answer is ``LW_MK_TARGET`` and no flush has named it, and stops
pending on its late answer or on a flush naming its ROB id. A late answer for the tag
must find it pending with the same ROB id, and a GrantAck for its line must not be sent
while it is pending. The core is assumed not to issue the load again while it is pending.
"Answered at least once" is only shown up to the GrantAck, and a fill that never
completes within the depth is not checked.

``mshr_bound`` adds to the ``mshr_target`` ghost a count of the cycles in which the tag is
pending, its line's fill is complete (a fill buffer of the line holds both beats, or holds
a Grant without data) and ``late_hold`` is low. The count must never pass 4, which is
``FILL_BUFFERS * TARGETS`` at this size, plus one for a hold in the cycle of the last beat
or in the target's S4 cycle, which lie before the count starts. This is the bound of the
microarchitecture description (fill buffers): ``FILL_BUFFERS * TARGETS`` cycles from the
last beat, plus one cycle for each atomic answer that holds the port in that time. When
the ghost is not pending and the tag is not in S4, no open MSHR and no valid fill buffer
may hold a live target slot with the tag. A flush that names the target therefore frees
its slot at the clock edge that ends the flush cycle, and the target is never answered
afterwards. An MSHR in its fill still holds a stale copy of the targets it handed to the
fill buffer, so only open MSHRs are checked.

The environment of ``mshr_bound`` differs in one point. A load misses on a line held in S
only after a probe has taken the S copy, and the L2 then answers the Upgrade with
GrantData M. So an Upgrade is answered with Grant only while no load target waits in its
MSHR, and with GrantData otherwise. The other proofs keep the plain Grant.

``mshr_floor`` checks a request on either pipe whose line no MSHR or fill buffer holds and
whose thread holds fewer than the effective floor, counting an allocation on pipe 0 and a
claim allocation in the same cycle. The effective floor is ``MSHR_FLOOR`` clamped to 8 and to ``MSHRS/2``, because
two threads cannot both be given more than half. At 4 MSHRs the floor is therefore at most
2. ``mshr_floor_store`` checks the same for ``sm_req``. The wrapper clamps the floor at the
width of the input, so a floor of 8 or more is clamped like any other and does not wrap to
a small value at 4 MSHRs.

The allocator decides a claim from registered counts (Leeward-LSU microarchitecture, MSHR
file and load misses). ``mshr_counts`` proves by k-induction that they equal the counts of
the MSHR states in every reachable state. It runs in the environment of ``mshr_unique_pf``,
which leaves the prefetch request free. The environments of ``mshr_unique`` and of the
floor and cover proofs make the same assumptions and more, at the same sizes, so every
state they reach is one that ``mshr_counts`` covers, and they assume the equality.
Without the assumption ``mshr_floor_pf`` reached step 16 of 22 in its 300 s limit, and
with it the proof passed in 90 s beside one other proof. ``mshr_unique`` and
``mshr_unique_pf`` asserted the equality to depth 24 until it got a proof of its own; in
one run of three proofs at a time beside a netlist simulation, ``mshr_unique_pf`` took
404 s with the assertion and 174 s with the assumption. The environment of ``mshr_bound``
answers an Upgrade with GrantData as well, which ``mshr_counts`` does not cover, so
``mshr_bound`` neither assumes nor asserts the equality. In a trial that proved it for that
environment by induction (34 s) and let ``mshr_bound`` assume it, ``mshr_bound`` had not
finished after about 400 s, where it took 311 s without the assumption in the same run.

Prefetch requests
~~~~~~~~~~~~~~~~~

``mshr_counts`` and the four proofs whose names end in ``_pf`` or ``_cover`` leave the
prefetch request (``pf_req_valid``, ``pf_req_thread``, ``pf_req_line``) free in every
cycle. The other MSHR proofs tie ``pf_req_valid`` low. The wrapper marks the MSHR that a grant takes, which is
the one that was free in the grant cycle and holds the granted line in the next cycle, and
moves the mark to the fill buffer that takes the MSHR over. From the marks and the thread
of each valid MSHR it counts D(t), P(t) and H(t) of the accounting rules (interface
specification, section MSHR accounting).

``mshr_unique_pf`` and ``mshr_target_pf`` are ``mshr_unique`` and ``mshr_target`` with the
free request, so loads can merge into prefetch MSHRs that have no target. ``mshr_floor_pf``
is ``mshr_floor`` with the free request at ``MSHR_FLOOR`` 1, where a load counts as below
the floor while D(t) is below it. At 4 MSHRs a floor of 2 reserves every MSHR that a grant
would leave free, so no prefetch would ever be granted and the proof would pass without
one. ``mshr_floor_pf`` also asserts the prefetch rules below. The other two leave them out
to save time. With the rules, ``mshr_unique_pf`` took 214 s and ``mshr_target_pf`` 199 s
in one run of four proofs at once, and without them 122 s and 121 s in a run of two at
once.

* ``occ`` reads H(t), and the internal demand count ``dem`` reads D(t), for both threads.
* A grant comes only with a request and never with a store miss request. Its line is held
  by no MSHR or fill buffer and allocated by neither pipe in that cycle. In the next cycle
  exactly one MSHR holds it, for the requested thread.
* After the grant, counting the pipes' allocations of the grant cycle and not the MSHRs
  freed at its edge, the free MSHRs number at least R(0) + R(1), H(t) is at most N - F,
  and the other thread's fair-share window was closed.
* Every acquire of a marked MSHR is a GetS, and ``pf_sent`` shows exactly the acquires of
  marked MSHRs taken on the channel, per thread.
* The window of a thread opens only at the end of a cycle in which a demand miss of that
  thread is refused: a load that may allocate is answered ``LW_MK_REFUSED``, or a store
  miss request is not taken. A refused prefetch therefore never opens it by itself.

``mshr_pf_cover`` combines the floor and target environments at floor 1 and must reach
every cover within its depth. An unreached cover fails the run. It covers:

* a prefetch grant, and a prefetch refused with no load or store miss request in the
  cycle and its line held nowhere,
* a GrantAck for a marked line,
* a load below its floor, on either pipe, while its thread holds a prefetch MSHR,
* the ghost target answered after merging into a marked MSHR or fill buffer, and after
  merging in the cycle of the last beat of a marked line,
* a load that may allocate, on either pipe, answered data from a marked fill buffer in the
  cycle in which that buffer installs its line.

A load cannot become a target in the install cycle of a prefetch fill, because the
install waits for both beats and the load then finds its bytes in the buffer. The last
merge that can leave a prefetch fill with a target is the one in the cycle of its last
beat, which the cover reaches and ``mshr_target_pf`` checks up to its GrantAck.

LSQ
---

The wrapper gives out ROB ids in program order per thread and restarts them at the
flushed id. A flush reaches back at most 8 operations, which keeps the 5-bit ids well
inside half their range. Every store op (store, FENCE, LR, SC, AMO) and AMO function of
the encodings is dispatched, and ``disp_st_pos`` takes its three defined values. The
atomics unit answers on the late port only an atomic handed over on ``amo_*`` and not yet
answered or flushed. Ordering notifications of all four sources, load responses, load
late answers, store issue, DTLB answers and CSB ready are free. The core commits the
picked thread's stores in order and never commits a store that is younger than the picked
load while that load is live.

The ghost keeps, for the picked thread, every SQ entry by index with its age order, its
committed bit, whether it is a FENCE or atomic, and the address and data seen on the store
pipe's SQ write port. It follows dispatch, commit, flush, the drain to the CSB and the
release of a committed FENCE or atomic at the head. The picked load records the entries
older than itself at dispatch. When that load is in S2 the ghost picks the youngest older
known store that overlaps, and the S3 result must match it: hit, partial, and under
``lsq_value`` the bytes within the load's size. An atomic never writes the SQ, so it is
never a candidate. The store pipe itself is not checked, since the ghost takes its writes
as they are. Loads are taken as issued only while their LQ entry is valid.

CSB
---

The ghost follows one byte address and thread chosen by free inputs. A line and thread may
have two entries, so the ghost counts the writes owed for the byte. A commit that covers it
owes one more write unless it merges into an entry that already holds the byte. A write of
that byte through the drain's write client (the write stage's line, thread and entry mask
select it, and its bank is granted) must find a write owed, and pays it. The number owed
must always equal the number of valid entries of that thread and line that hold the byte
in their mask and have not yet written its word. Under ``csb_value`` the written data must
equal the byte held by the written entry, the open entry's byte must equal the last
committed value, and so must the closed entry's byte when no open entry holds it.

The maintenance lookup answers in the cycle after its grant, and ``sm_fill`` goes only to an
index whose store miss was accepted. The atomic lock (``lock_*``) is taken only on a way
that no drain pin covers in that cycle, and keeps its set and way while it is held, as
``lw_amo`` decides it. Lookup results, bank grants, read data, probe pins, victim choices
and ``line_chk_busy`` are free. A commit never crosses a line. Writes into the array happen
only through the background port, so store-target writes (after ``sm_fill``) are counted
the same way. The release path belongs to the write-back buffer and is not part of this
proof.

Load pipe
---------

Every input of ``lw_load_pipe`` is free, the atomic lock among them, except that the MSHR
answer comes in the cycle after each miss request. A ghost shift register holds each issue
taken with a valid LQ entry, and drops it when a flush names its ROB id in the issue cycle
or the three following ones. The response port must be valid exactly when the ghost's
fourth stage is, with the same thread, LQ index and ROB id. The proof is unbounded.

Checker twins
-------------

Each proven property is also asserted at full size in the bound checker of its unit, in
every test that binds the checker (every top-level test and the unit testbenches). The
twins sit in the ``FORMAL TWINS`` section at the end of each checker. They are concurrent
assertions without sequence operators, over a model kept in the same section, and they
follow every target, load or byte instead of one picked by a free input.

================ ================== ==============================================
Proof            Checker            Assertions
================ ================== ==============================================
mshr_unique      lw_mshr_checker    ``a_twin_unique``
mshr_counts      lw_mshr_checker    ``a_claim_counts``
mshr_target      lw_mshr_checker    ``a_twin_target_answered_once``,
                                    ``a_twin_target_before_gack``
mshr_bound       lw_mshr_checker    ``a_twin_target_bound``, ``a_twin_slot_freed``
mshr_floor       lw_mshr_checker    ``a_floor`` (floor section)
mshr_floor_store lw_mshr_checker    ``a_twin_floor_store``
lsq_forward      lw_lsq_checker     ``a_twin_forward_hit``, ``a_twin_forward_partial``
lsq_value        lw_lsq_checker     ``a_twin_forward_value``
csb_once         lw_csb_checker     ``a_twin_write_owed``, ``a_twin_owed_held``
csb_value        lw_csb_checker     ``a_twin_write_value``, ``a_twin_held_value``
pipe_latency     lw_pipe_checker    ``a_twin_latency``, ``a_twin_latency_load``
================ ================== ==============================================

The target bound in simulation is ``FILL_BUFFERS * TARGETS`` (32 at the default sizes) with
the same rule for atomic holds. The CSB model compares on the clock edge, so
``a_twin_write_owed``, ``a_twin_owed_held`` and ``a_twin_held_value`` report one cycle
after the state they judge.

Every twin was seen to fail on a deliberate fault, planted in a scratch copy of the RTL
outside the repository and never committed. Each run below stopped at the twin's error,
or, in the four-state simulator, reported it among others:

===================================================== ===================================== ===============================
Fault                                                 Test                                  Twin that failed
===================================================== ===================================== ===============================
two loads of one line in one cycle both allocate      ``tb_mshr``                           ``a_twin_unique``
a late answer carries the ROB id plus one             ``tb_mshr``                           ``a_twin_target_answered_once``
GrantAck goes out while targets are live              ``tb_mshr``                           ``a_twin_target_before_gack``
only fill buffer 0 answers targets                    ``tb_mshr``                           ``a_twin_target_bound``
a flush leaves the MSHR's targets live                ``tb_mshr``                           ``a_twin_slot_freed``
a store miss is refused once its thread holds an MSHR ``tb_mshr``                           ``a_twin_floor_store``
a younger store forwards                              ``random_s1``                         ``a_twin_forward_hit``
full cover is judged by the store's start alone       ``fwd_full_partial_none``             ``a_twin_forward_partial``
forwarded bytes shifted the wrong way                 ``random_s1``, ``spike_forward``      ``a_twin_forward_value``
a new CSB line records no byte mask                   ``tb_csb``                            ``a_twin_owed_held``
the write stage writes all 8 banks every cycle        ``coalesce`` (four-state)             ``a_twin_write_owed``
written data is inverted                              ``tb_csb``                            ``a_twin_write_value``
a merge ORs the new bytes into the old ones           ``tb_csb``, ``coalesce`` (four-state) ``a_twin_held_value``
S4 answers a load flushed in S4                       ``random_s1`` and 8 more              ``a_twin_latency``
the response carries the inverted LQ index            ``hit_latency``                       ``a_twin_latency_load``
===================================================== ===================================== ===============================

In the unit testbenches of the LSQ and the load pipe the scoreboard stops the run in the
same cycle, before the twin reports, so those faults were run in top-level tests.
``a_floor`` was in the checker before the twins and was not run against a fault here.

The twins pass in every test of ``make test`` with Verilator. In the four-state simulator no
twin failed in ``hit_latency``, ``miss_refill``, ``flush_inflight``, ``fwd_full_partial_none``,
``coalesce``, ``amo_all``, ``random_s1`` and ``store_miss_getm``. The last five of these fail
there on ``a_write_under_pin`` of the CSB checker, which fails in the same cycles without the
twins and passes with Verilator.

Deliberate test bugs
--------------------

``make formal-mutants`` applies each entry of ``dv/formal/mutants.txt`` to a copy of the RTL
under ``build/formal/mutants/`` and runs the named proof, which must fail. These are
deliberate test bugs and never enter the product. The results and times below are from
one run of ``taskset -c 4,5 make formal-mutants``, two at a time, with the engines of the
results table. ``mshr_floor_store`` has no entry (see below). A bug that keeps no reserve
for the other thread is not caught by ``mshr_floor`` at 4 MSHRs, and is not in the list
(see Not covered).

========================== ============== =========================================== ============
Mutant                     Proof          Change                                      Result
========================== ============== =========================================== ============
mshr_store_dup_line        mshr_unique    store miss ignores MSHRs holding its line   killed, 7 s
mshr_answer_kept           mshr_target    a late answer does not retire its target    killed, 44 s
mshr_answer_after_install  mshr_bound     a target is answered only after the install killed, 18 s
mshr_answer_fb0_only       mshr_bound     only fill buffer 0 answers targets          killed, 31 s
mshr_flush_kept            mshr_bound     a flush leaves the MSHR's targets live      killed, 10 s
mshr_floor_unclamped       mshr_floor     the floor is not clamped to ``MSHRS/2``     killed, 12 s
sq_oldest_store            lsq_forward    the lowest older overlapping slot wins      killed, 26 s
sq_shift_reversed          lsq_value      forwarded bytes shifted the wrong way       killed, 19 s
csb_mask_dropped           csb_once       a new CSB line records no byte mask         killed, 4 s
csb_merge_ored             csb_value      a merge ORs the new bytes into the old ones killed, 8 s
pipe_flush_ignored         pipe_latency   S4 answers a load flushed in S4             killed, 2 s
mshr_pf_dup_line           mshr_unique_pf a prefetch ignores MSHRs holding its line   killed, 7 s
mshr_floor_counts_prefetch mshr_floor_pf  the floor counts prefetch MSHRs             killed, 25 s
mshr_pf_reserve_ignored    mshr_floor_pf  a prefetch needs one free MSHR, not the     killed, 21 s
                                          floor reserves
mshr_pf_refusal_opens      mshr_floor_pf  a refused prefetch opens its thread's       killed, 20 s
                                          fair-share window
mshr_counts_alloc_dropped  mshr_counts    an allocation on pipe 0 is left out of the  killed, 6 s
                                          claim's counts
========================== ============== =========================================== ============

The patterns of ``mshr_store_dup_line``, ``mshr_pf_dup_line`` and ``mshr_pf_refusal_opens``
no longer matched the allocator, whose store miss and prefetch now share one line search,
and were written again against that search with the same change. Those three rows
and ``mshr_counts_alloc_dropped`` were run by themselves beside a netlist simulation, and
their times are from those runs. ``mshr_store_dup_line`` now ignores the MSHRs in the
shared search only while a store miss is offered. The whole target took 1 minute 36
seconds, with ``mshr_bound`` built with 2 MSHRs. The
times of the three ``mshr_bound`` entries are from one run at 4 MSHRs, one at a time and
not pinned, by ``make formal-mutants`` with ``MUTANTS`` naming them. The whole target has
not been run with ``mshr_bound`` at 4 MSHRs. For each entry caught by an abc proof the
replay of the abc counterexample through ``smtbmc`` reported a failed assertion and wrote
a trace (``engine_0/trace.vcd`` in the run folder). The wait bound failed for
``mshr_answer_after_install`` (step 11) and ``mshr_answer_fb0_only`` (step 12), the
freed-slot check for ``mshr_flush_kept`` (step 3), and the load floor check for
``mshr_floor_unclamped`` (step 3).

The last four entries came with the prefetch proofs and were run by themselves, two at a
time on two cores, with the times above. The abc replay reported the reserve check of a
grant failing at step 2 for ``mshr_pf_reserve_ignored``, the window check at step 2 for
``mshr_pf_refusal_opens`` and the load floor check at step 5 for
``mshr_floor_counts_prefetch``. ``mshr_pf_dup_line`` failed the unique-line assertion at
step 2. No entry plants a fault for ``mshr_target_pf`` or ``mshr_pf_cover``.

The abc version of ``mshr_floor_store`` was run once on a scratch copy of the RTL in which
an Upgrade store miss may not take an MSHR slot whose fill buffer still holds a
reservation. The store floor assertion failed at step 5, and a trace was written. This
bug is not in ``dv/formal/mutants.txt``, so ``make formal-mutants`` does not run it.

Not covered
-----------

* Bounded proofs say nothing beyond their depth. At depth 12 ``mshr_target`` just reaches
  a full miss with its GrantAck, and at depth 8 ``csb_value`` just reaches the write stage
  of a line that is not the thread's newest.
* Liveness is not proven. A CSB byte or an L2 grant may wait forever under the free
  environment, and a free ``late_hold`` may hold the late port in every cycle. An MSHR
  target is bounded only from its completed fill, only to depth 14 and only at 2 fill
  buffers with 2 targets. The default sizes rely on the checker in simulation.
* The MSHR floor proofs hold the floor constant. A floor changed at run time is not
  covered. ``mshr_unique_pf`` and ``mshr_target_pf`` leave the floor free, and
  ``mshr_floor_pf`` and ``mshr_pf_cover`` run at floor 1 only.
* The training events (``trn_valid_s3``, ``trn_useful_s3``) and ``inst_pf`` are not
  checked. The window check is one-sided. It does not show that a demand miss refused
  below its cap opens the window, nor that one refused at its cap does not.
* The prefetch marks follow a grant through the line it names, so they rely on unique
  lines, which only ``mshr_unique_pf`` proves. The prefetch proofs have no checker twin.
* Fill-buffer uniqueness and uniqueness between an open MSHR and a fill buffer are not
  asserted.
* At 4 MSHRs the cap of ``MSHRS`` less the effective floor alone keeps the floor. A
  planted bug that zeroed the other thread's reserve was not caught by ``mshr_floor``, so
  that term of the rule is not exercised at this size for demand misses. The reserves of
  the prefetch rule are checked by ``mshr_floor_pf``, which caught
  ``mshr_pf_reserve_ignored``.
* The LSQ proofs check forwarding only. ``order_replay``, the order-violation search, the
  atomic hand-off and the release of younger loads after an atomic answer are not checked.
  No cover property shows that an atomic reaches its commit within the depth.
* The atomics unit itself has no proof. Its contract is assumed by the MSHR, CSB and LSQ
  wrappers and asserted by ``lw_amo_checker`` in simulation.
* No proof checks the MSHR claim, the CSB line cap and share window, or the order in which
  the SQ hands committed stores to the CSB. At the proof sizes the claim's span of 16 ROB
  ids is cut to 0 by the narrower ids, so every younger load counts as far behind the
  claimant.
