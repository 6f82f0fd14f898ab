Leeward-LSU top-level test plan
===============================

Testbench
---------

The top-level testbench (``tb_top``) instantiates ``lw_top`` and drives every port from one
clocked process. Each cycle it samples the outputs, lets four models consume what was
transferred and then computes the inputs for the next cycle:

* a core bus-functional model, which dispatches per-thread programs in program order, issues
  loads and stores out of order, commits in order, re-issues after replays, and flushes
  from the ROB id reported on the order violation port before re-dispatching;
* a behavioural L2 with a memory image, a 24-cycle default grant latency, random
  back-pressure on every channel and probes from virtual other cores;
* a page-walker model that answers each walk once from a page table shared with the
  reference model;
* a transaction-level reference model written from the interface specification.

Tests reach the models through the tasks ``dispatch``, ``issue``, ``commit``, ``flush``,
``csr_write`` and ``csr_read``, or leave dispatch, issue and commit to the core model,
which then picks ready operations at random. Random draws come
from one generator seeded by ``+seed``, so a run is repeatable in any simulator. The
testbench initialises all of its own state, drops ``rst_n`` at time 1 so that asynchronous
resets act on random initial state, and is run with ``--x-initial unique --x-assign unique``
and ``+verilator+rand+reset+2``.

A test passes when the binary exits with status 0 after printing ``PASS <name>``. The
plusarg ``+design_asserts_off`` pauses the design's own assertions so that a failing run can
be followed further by the models. It is for diagnosis and never appears in the test list. Every
mismatch calls ``$fatal(1, ...)``. A cycle watchdog stops a run that passes 2,000,000
cycles (``+max_cycles``) or that sees no load value, store response or commit for 40,000
cycles while operations are in flight.

Reference model
---------------

The model keeps, per thread, the program-order list of memory operations with their LQ and
SQ indices and ROB ids, the committed-store order, the memory image and the bytes that
each thread or a virtual core writes. It predicts or checks the following.

* Timing. A load issue is answered on the same pipe exactly four cycles later and a store
  issue exactly three cycles later, unless the operation was flushed in an earlier cycle.
  Responses without an issue, and responses for flushed operations, fail.
* Indices. Dispatch indices advance by one per accepted operation and restart at the first
  squashed entry after a flush. An older slot of a thread must not be refused while a
  younger one is accepted. A load slot must be refused when the thread's LQ half is full
  and must be accepted when it has room, counting an entry freed by a commit or a flush as
  usable two cycles later. A store-class slot must be refused when 24 uncommitted entries
  are held.
* Outcome. A line-crossing access takes the misaligned exception, an address above the
  physical width in Bare mode the access fault, and a faulting Sv39 translation its fault
  or ``tlb_miss`` first. A load behind an uncommitted FENCE or an atomic not yet issued
  must replay order. When the youngest older overlapping store of the thread resolved its
  address at least three cycles before the load issue, full cover must answer data and
  partial cover must replay ``fwd_partial``. ``tlb_miss`` in Bare mode, replay order
  without a pending FENCE or atomic, and ``fwd_partial`` without any overlapping store fail.
* Values. A load of bytes written only by its own thread must return the youngest older
  store of the thread in program order, else memory. A different value is accepted only
  when an older overlapping store of the thread resolved its address less than three
  cycles before the load issue or later. Such a load is marked stale and must never be
  committed, so the block has to report it. A committed load is checked again at commit.
* Commit slots. Program order among the slots presented in one cycle comes from the ROB
  queue. A slot must not be accepted while an older slot of the same thread in that cycle is
  refused, which covers the store slot behind refused load slots as well as load slot 1.
  A reported load presented for commit must be refused.
* Late answers. A load answered miss gets exactly one late answer, after its miss
  response, and none once it is flushed.
* Atomics. An LR is translated with read permission, an SC or AMO with store permission,
  and an atomic whose address is not a multiple of its size must take the misaligned
  exception before any translation result. A done atomic gets exactly one late answer,
  not before its store response, and an atomic that replayed or trapped gets none. LR and
  AMO data is the old word, W sign-extended, and memory takes the AMO result or the data
  of an SC that answered 0. An SC answers 0 or 1. Its commit must be refused until its
  late answer.
* Reservations. The model keeps each thread's reservation line and the cycle of the LR's
  late answer. An SC that answers 0 fails the run when the thread has had no LR since its
  last SC, when the LR named another line, or when one of these events provably fell
  between that late answer and the SC's issue: a probe of the line sent after the answer
  and answered before the issue, ReleaseData of the line presented after the answer, a
  successful SC or an AMO of the other thread to the line issued after the answer and
  answered before the issue, or a store of the other thread to the line committed after
  the answer and known to be written (its thread committed a FENCE or got an atomic
  answered) before the issue. An event that may have come first leaves either answer
  allowed. Directed tests require an SC to answer 0 when nothing touched its line since
  the LR.
* Busy. A load may replay busy only while an atomic to its line is between its issue and
  its late answer at some point from the load's issue to its response.
* Order violations. A report must name an uncommitted load of the thread, at most once,
  and never after a flush. In ``st_ld_violation`` every report must also be explained by an
  older overlapping store that resolved after the load took its address.
* Ordering hazards. The model decides from the ports when the hazard rule of the interface
  specification requires a report. A line is taken away when a probe of it is answered
  with I, in the window from the probe's transfer to its answer, or when its ReleaseData is
  first presented. A clean eviction is silent, and is seen only when the L1 acquires the
  line from I while the L2 directory still gives it to the L1. It is written by the other thread when a store of that thread to the
  line has committed and the thread then commits a FENCE or gets an atomic answered, in the
  window from the commit to that cycle. A load that had its value from the line before the
  window opened must be reported when an older load of its thread was still unperformed at
  the end of the window. The older load is unperformed when it has no value, was not issued
  before that cycle with its response still to come, and, after a miss answer, has seen no
  grant beat of its line since the issue. Such a load fails the run if it is committed
  without a report. Every other report that names a live load is still accepted, because
  the block may report earlier than the ports can show.
* Hazard limits. Loads whose bytes may come from their own thread's stores are left out (an
  older overlapping store still in the SQ, or a committed store of the thread not yet known
  to be written). Writes by an SC or AMO of the other thread are not counted as stores, so
  they require no report.
* Report rules. With ``+report_rules`` a load still in the pipe when it is reported is taken
  to have read its line for the hazard case, because its answer is not known yet. The answer
  of that issue then decides. A replay, miss or exception fails the run unless the report was
  already a store-load violation, since such a load has no value. The core model holds its
  flush until that answer. A report whose issue an older flush or a trap cancels first cannot
  be judged, and the model prints the count of these at the end of the run.
* Shared locations. Words written by another thread or by a virtual core are monotonic
  counters with one writer. Loads of them are checked for CoRR at commit and must not
  return a value that was never made visible. Litmus tests check their own outcome sets.
* Final image. At the end of every test all operations are committed, a FENCE per thread
  drains the committed stores, the link is left idle for 64 cycles, and the L2 probes
  every line it ever granted to N. The L2 image must then match the model byte for byte.
  A byte written by both threads must hold the last store of one of them.
* Counters. ``csr_regs``, the atomics tests and the random tests read the event counters
  after the drain and compare them with the responses counted on the ports, including the
  atomics answered on the late port and the SCs answered 1. Occupancy counters must read
  zero when idle.

The L2 model flags as a protocol error: an acquire source reused before the last beat of
its grant, a second acquire for a line whose acquire is not fully granted, an acquire while
the line's ReleaseData is pending (also when a probe of that line is in flight), a GetS or
GetM for a line granted in M with no ReleaseData or probe answer since, a GetS or GetM for
a line that the reference model saw written after the line's last grant, ReleaseData or
probe answer with none of them since, a ReleaseData first presented while an acquire of its
line is presented or not fully granted, an Upgrade for a line granted in E or M,
ReleaseData for a line not held in E or M or with a reused source, ProbeAckData for a line
not held in E or M, a probe answer with no probe outstanding or with the wrong param, a
second beat out of order, and a GrantAck that matches no finished grant by line address or
carries another source. After the final drain it also flags a ReleaseData of a line granted
in E that no write can have followed. It checks that an acquire or release message, once
valid, stays unchanged until it is taken, and that a probe taken after the line's
ReleaseData started is answered with ProbeAck only after that ReleaseData completed. The L2
itself never probes a line between its grant and the GrantAck, and grants a line again only
after that GrantAck.

The testbench also checks in every top-level run that ``gnt_ready`` follows registered
state only. One time step after each falling clock edge it inverts ``gnt_valid``, replaces
``gnt_op``, ``gnt_param``, ``gnt_source``, ``gnt_beat`` and ``gnt_data`` with random
values, lets the design settle and reports a protocol error of the L2 model if
``gnt_ready`` moved. The driven values are restored one time step later, well before the
rising edge. The replacement values come from a generator of their own, so the tests'
random streams are unchanged.

The bound checkers follow the rule of the interface specification (L2 link) for a free
fill buffer in every run. The MSHR checker asserts that a fill buffer keeps its line until
the GrantAck of that line is taken (``a_fb_busy_until_gack``) and is free in the next
cycle (``a_fb_free_after_gack``). The agent's checker asserts that this GrantAck handshake
between the MSHR file and the agent is the GrantAck taken on the release channel
(``a_gack_taken_on_channel``). ``grant_hold_data`` takes the cycle of the second beat from
the same rule. A GrantAck taken in cycle t frees a fill buffer for cycle t+1, the held
first beat leaves in t+1, and the second beat, waiting on the channel, is taken in t+2.

Each of these assertions was seen to fire on a deliberate test bug in a copy of the RTL.

The L1 must not acquire a line while it still owes a release of it, and the testbench sees
such an acquire in five ways:

* The line was granted in M (GrantData with M, or Grant for an Upgrade). The L1 gives an M
  line up only with ReleaseData or a probe answer, so the acquire itself is flagged. A probe
  answer may reach the L2 after an acquire that the L1 sent later, so this check is skipped
  while a probe of the line is in flight.
* The line was granted in E and written since. The L2 model cannot see the write, so the
  reference model reports each write with the window in which it happened. For a store the
  window runs from its commit (the first commit of its thread to the line since the
  thread's last FENCE or atomic answer) to the thread's next FENCE commit or atomic answer,
  and for an SC or AMO from its issue to its answer. A write whose window opens after the
  line's last grant, ReleaseData or probe answer went into the copy that the L1 still holds,
  so a GetS or GetM of the line before its ReleaseData or a probe answer is flagged, with
  the same exception for a probe in flight. A window that opens earlier may belong to an
  older copy and is not counted.
* A ReleaseData first presented while an acquire of its line is presented or not fully
  granted is flagged at once.
* A ReleaseData presented after the grant of a line granted in E needs a write after that
  grant. Writes are known only when their window closes, so such a ReleaseData is held and
  judged after the final FENCEs. It is flagged when no window of the line opens by the
  ReleaseData and closes at or after the grant. Here an LR and a failed SC count as writes,
  because they may leave the line dirty.
* The MSHR checker asserts that no acquire is presented for a line held by a valid
  write-back entry, which stops the run in the cycle of the acquire. The entry of a dirty
  victim is written at the edge after the victim is chosen, so an acquire taken in the
  cycle of the choice is checked one cycle later against the entries written at that edge
  (``a_acq_not_in_new_wbb``). An acquire still presented then meets the first check.

None of these checks assumes that a GetS has a load behind it. The L2 model takes a GetS
for any line that the link rules allow, and nothing in the reference model ties a load to
an acquire, so a prefetch acquire needs no change to either.

``l2_link_checks`` shows that the checks of a second acquire, of an acquire while the
ReleaseData is pending, of an acquire of a line granted in M or of an E line written since
its grant, of a ReleaseData behind an outstanding acquire and of a ReleaseData of an E line
not written since its grant fire on faulty sequences and stay quiet on legal ones. It gives
the write windows by hand, because its spare L2 model has no core behind it.

On a copy of the RTL in which an MSHR sends its acquire while a write-back entry holds its
line, ``evict_writeback``, ``same_set_double_miss``, ``random_s1`` and ``random_s3`` failed,
and eight other top-level tests passed. No run was shown to reach the check of an acquire
before a ReleaseAck with a probe of the line in flight, which only ``l2_link_checks`` shows
failing.

Directed tests can hold a probe or a grant back until a given cycle (``probe_at`` and
``grant_not_before`` in the L2 model). The cycle named is the first cycle the message is
presented on the pins. Back-pressure from the block can still delay the transfer, so the
tests print and judge the cycles that were observed, not the ones that were asked for.

Interpretations
---------------

The interface specification leaves a few choices open. We assume:

* GrantData beats may be separated by idle cycles as long as no other grant message comes
  between them. Only ``hit_under_fill`` and ``beat_not_arrived`` insert such gaps.
* With one load of the thread in the dispatch group, ``disp_st_pos`` is 0 when the store is
  older and 2 when it is younger. Position 1 is used only with both load slots.
* A probe that finds an acquire accepted by the L2 but not yet granted crosses it, which is
  how ``probe_cross_acquire`` and ``upgrade_probed_away`` are built.
* Probe toS may leave the line in I or S. Tests only rely on the answer op.
* Because the L2 must sink releases, the L2 model holds a presented ReleaseData for at
  most 48 cycles (64 in ``dropped_release_pending_miss``) and then takes it.
* A probe to a line that is neither held by an LR nor locked begins its answer within
  32 cycles of being offered, when the L2 model takes release messages at once. The
  atomics tests add this allowance to the 64-cycle hold and lock limits. Probe waits are
  measured from the first cycle ``prb_valid`` presents the probe to the first cycle
  ``rel_valid`` presents its ProbeAck or ProbeAckData.
* The spin lock bound allows, per increment, both threads' holds (128 cycles), one probe
  behind a hold and a lock (160 cycles), two refills at the L2 model's latency plus 32
  cycles, and 100 cycles for the LR, SC, load, store and release of the critical section.
* An SC whose reservation is valid, on its line, and untouched since the LR, to a line
  still in M, is expected to succeed. The specification only says when it may succeed.
* The commit ports carry no position field. We assume that the block orders the store slot
  against the load slots of the same thread from the queue positions recorded at dispatch,
  and that a core may present a load that has been reported while its flush is pending.
* A load reaches the MSHR file in S3, two cycles after its issue. The last grant beat is
  taken in the cycle where ``gnt_valid`` and ``gnt_ready`` are both high, and the earliest
  cycle it can be in the array is the next one. ``merge_last_beat`` therefore places the S3
  of a secondary miss from three cycles before to four cycles after the last beat, and
  calls offset 0 the merge in the cycle of the last beat.
* A store micro-TLB is not visible at the ports. The micro-TLB tests rely only on its
  effects: a replay ``tlb_miss`` and one walk for a page that neither TLB holds, no walk for
  a page that the DTLB holds, the new translation after SFENCE.VMA or an ASID change, and a
  page fault for a store to a page without W or D.
* A held message delays only the messages behind it, so we take ``gnt_ready`` to be high
  in every cycle in which no message is held (``a_gnt_ready_when_empty``). The
  specification does not say so in those words.
* ``grant_hold_rack`` allows 94 cycles from the held ReleaseAck to the next ReleaseData.
  These are four GrantAcks ahead on the release channel, the L2 model's 24-cycle grant
  latency (the GetM may have waited for the entry), two beats, and 64 cycles for the
  drain and the victim.
* The SQ occupancy counter counts committed stores that have not yet left the SQ. The
  specification gives no bound on how soon a committed store leaves the SQ, so
  ``fence_other_thread_cap`` holds it to the FENCE's 64 cycles.
* The core takes the trap of a load answered with an exception and never presents its
  commit. The specification does not say whether such a commit is accepted, so
  ``except_load_no_report`` checks the order violation port only.
* For ``isolation`` the time from a thread-0 miss to its MSHR is the number of cycles
  between the first issue of the load and the issue that was answered miss, measured on
  the response ports. It is zero when the first issue gets an MSHR, and one
  ``mshr_quota`` replay already costs more than two cycles.

Tests
-----

Each test runs on its own seed (see the test list). Directed tests check the named event
and then run the common drain and image check.

============================ ===================================================================
Test                         What it checks
============================ ===================================================================
hit_latency                  112 warm loads of every size, sign and in-line misalignment answer
                             data in four cycles on both threads, line-crossing loads trap
two_loads_per_cycle          bank-disjoint hits on both pipes, prints loads/cycle over the
                             steady window, fails below 2.0
store_throughput             two hits and one 8-byte store per step, stores streaming through
                             50 warm lines and wrapping, prints loads and stores per cycle over
                             the commit window of the store path tests, fails below 2.0 and 1.0
store_throughput_interleaved the same with stores cycling over four lines held in M, so each
                             commit meets a line whose buffer entry may be draining
store_throughput_sv39        ``store_throughput`` with thread 0 in Sv39 on pages mapped one to
                             one, so stores translate through the micro-TLB, fails without a
                             cycle of ``iss_ld_ready[1]`` low for a refill
store_throughput_narrow      ``store_throughput_interleaved`` with 4-byte stores that leave half of each word
                             unwritten, so every write needs a read first, fails below 0.5
                             stores per cycle
miss_refill                  GetS with the critical beat in ``acq_addr[5]``, late data, a hit
                             afterwards, two same-cycle misses to one line make one acquire
hit_under_fill               a load of the arrived beat answers data before the last beat
beat_not_arrived             a load of the missing beat answers miss and gets one late answer
evict_writeback              12 dirty lines in one set write back at least 4 lines
probe_tos_ton                E and M lines answer toS and toN with the specified op and param
probe_cross_acquire          toN crossing a GetS, toS crossing a GetM, both answered from I
probe_cross_release          a probe sent while a started ReleaseData is held gets ProbeAck after
                             the ReleaseData completes, then a probe after a completed
                             ReleaseData gets ProbeAck before the ReleaseAck
dropped_release_pending_miss ReleaseData of a dirty victim held, a load of the line, then a
                             probe, the answer matches the release state and the load completes
                             with the written-back value
same_set_double_miss         two misses to one set in one cycle and back to back, then 3,000
                             random accesses of both threads to 20 lines of one set
victim_pending_store         a committed store waits on a held Upgrade while six misses choose
                             victims in its set
fwd_full_partial_none        full, partial and no overlap with an uncommitted store
fwd_from_csb                 committed bytes of a missing line answer data in four cycles,
                             partial cover replays ``fwd_partial``
st_ld_violation              stale loads reported when the store resolves later or in the same
                             cycle, the older of two reported, no report without overlap
except_load_no_report        31 loads bring the thread's LQ index back to the entry of a
                             performed load of a word. A store to that word and a younger load
                             that takes the entry follow, the load answers the misaligned
                             exception (it crosses a line) or, in Sv39, a page fault, and the
                             store is issued 0 to 3 cycles after that answer. No order
                             violation may come in the next 16 cycles, on both threads and
                             pipes
report_replay_probe          with acquires answered after 80 cycles, thread 0 has a missing
                             older load, a FENCE and a load of a cached line A, which replays
                             order until the FENCE commits. A toN probe of A is presented 0 to
                             94 cycles after that load's dispatch in steps of 2, in 48 rounds,
                             and the same 48 rounds run without the FENCE. Runs with
                             ``+report_rules``, so no report may name a load that read nothing,
                             and fails when no order replay came, when no probe was out during
                             a replaying issue, or when a report went unjudged
coalesce                     96 committed stores to one held line commit, CSB occupancy reads
                             1, one GetM
drain_fairness               both threads commit store streams, each thread commits in every
                             512-cycle window, CSB occupancy per thread at most 12
sq_full_isolation            thread 1 fills its SQ half, thread 0 runs 400 operations with no
                             refused slot
lq_full_isolation            the same with the LQ half
fence_other_thread_cap       thread 0 commits 20 store misses against an L2 that answers after
                             1,500 cycles, so 12 take its store buffer lines and 8 wait in its
                             SQ. Thread 1 then commits a store to a line it holds in M and
                             presents a FENCE, which must be accepted within 64 cycles of the
                             commit, and its SQ occupancy must drop to the FENCE alone in that
                             time
store_miss_getm              a store to a missing line uses GetM
store_miss_upgrade           a store to an S line uses Upgrade answered by Grant
upgrade_probed_away          toN takes the S copy while the Upgrade waits, GrantData M follows,
                             the store merges into the new data
fence_sb                     SB with and without fences, 40 iterations each, (old, old) fails
                             with fences, outcome counts printed
flush_inflight               thread 1 flushes 12 miss targets on 6 lines, no late answer, the
                             fills complete and the lines hit afterwards
corr_two_thread              monotonic words written by each thread and by a virtual core,
                             CoRR at commit under probes
reset_mid_traffic            reset while committed stores wait, dispatch and a CSR read in the
                             first cycle after release, traffic afterwards
csr_regs                     reset values, zero mask stored as 0xFF, floor clamp, RW1C STATUS
                             and ``status_error`` after an issue to an empty entry, a commit of
                             a load that is not the oldest and a stray ReleaseAck (design
                             assertions paused during this misuse), occupancy ignores writes,
                             event counters match the model and clear on write
refill_bw                    600 unit-stride misses against a 24-cycle L2, prints bytes/cycle
                             of refill, fails below 24
refill_stream                4,000 unit-stride 8-byte misses of thread 0 against a 24-cycle L2,
                             load i issued on pipe i mod 2, oldest ready first, a replayed load
                             issued again in the next cycle. Fails if any whole 512-cycle window
                             from 1,000 cycles after the first dispatch to the dispatch of the
                             last load refills below 24 bytes/cycle, or if any load hit
refill_stream_any_pipe       ``refill_stream`` with either pipe taking any load
refill_stream_late_replay    ``refill_stream`` with a replayed load issued again 4 to 8 cycles
                             after its answer, fails also if no load replayed
refill_stream_pipe0          ``refill_stream`` with every load on pipe 0
refill_mean                  4,000 8-byte misses of thread 0, load i at byte 8 (i mod 8) of line
                             i, against an L2 whose first grant beat comes 24 cycles after the
                             acquire, load i on pipe i mod 2, oldest ready first, a replayed
                             load issued again in the next cycle. The windows of 512 cycles run
                             from the first dispatch to the last grant beat, and the mean of
                             all but the first and the last must reach 24 bytes/cycle. Fails
                             also if a load never answered miss. Four seeds
refill_mean_any_pipe         ``refill_mean`` with either pipe taking any load, four seeds
refill_mean_pipe0            ``refill_mean`` with every load on pipe 0, four seeds
refill_mean_late_replay      ``refill_mean`` with a replayed load issued again 4 to 8 cycles
                             after its answer, fails also if no load of the stream replayed,
                             four seeds
store_progress               thread 0 runs 3,200 8-byte load misses laid out as in
                             ``refill_mean`` with an 8-byte store to an untouched line after
                             load 199, same core and L2 settings, MSHR_FLOOR 4. Fails if the
                             store's GetM is taken after the last load commits, or later after
                             the store's commit than the longest acquire-to-GrantAck time of
                             the thread's acquires open during the wait plus 64 cycles. Prints
                             the wait, the bound and the loads' mean refill. Four seeds
store_progress_late_replay   ``store_progress`` with a replayed load issued again 4 to 8 cycles
                             after its answer, fails also if no load replayed, four seeds
store_progress_mixed         loads as in ``store_progress`` with one operation in every seven,
                             at a random place, an 8-byte store to a line of its own, both
                             prefetchers on (``+pf=8181``), MSHR_FLOOR 1. Every store's wait
                             from commit to GetM is held to the ``store_progress`` bound. Four
                             seeds
isolation                    way masks 0xF0 and 0x0F, thread 0 hits on pipe 0 solo and beside a
                             thread-1 miss storm on pipe 1, fails below 95% or above 2 cycles
grant_fairness               two identical miss streams, 45% to 55% of grant beats per thread
                             in every full 2048-cycle window
tlb_sv39                     Sv39 pages and a 2 MiB page, permission, A, U and PPN faults,
                             SFENCE.VMA with a walk in flight, kept fault forgotten, thread 1
                             not walked again
lrsc_basic                   LR/SC pairs in D and W succeed, an SC to another word of the
                             reserved line succeeds, an SC after an SC, to another line and
                             after a failed SC answers 1
lrsc_other_store             the other thread's drained store and AMO to the reserved line make
                             the SC answer 1, its load of the line does not
lrsc_probe                   a toS probe to a line held by an LR waits and is answered within
                             128 cycles more than a probe to a free M line, the SC after it
                             answers 1, and an SC that races a toN probe completes
lrsc_evict_refill            20 refills of the other thread evict the reserved line (its
                             ReleaseData is seen), then the SC answers 1
lrsc_spin_probe              both threads add 32 each to one word with LR/SC while the L2
                             probes the line every 40 to 120 cycles, the word reads 64, prints
                             cycles, tries and probes, fails after 200,000 cycles
amo_perm                     in Sv39, LR passes on a read-only page and on a page with D clear,
                             SC and AMO take the page fault there, misalignment to the size
                             wins over the fault
tlb_store                    a store to a page that misses both TLBs walks once, a store and
                             a load after SFENCE.VMA of the moved page use the new frame, a
                             store to the page without D takes a page fault
random_s1 .. random_s4       random sizes and alignments on both threads with back-pressure,
                             adding virtual-core writes and probes (s2), fences, S/E/M grants
                             and flushes (s3), atomics and way mask and floor changes (s4)
spike_loads .. spike_sort    memory operations of a program run on Spike, replayed on both
                             threads, every committed load and atomic value equal to Spike's
                             (see "Spike replay")
lr_sc_success                LR.W, LR.D and SC on missing, S, E and M lines of both threads,
                             every SC answers 0, the LR sends GetM for a missing line and
                             Upgrade for an S line and nothing otherwise, commits are
                             presented early and must wait for the late answer
sc_fail_store                the SC answers 1 after the other thread's store, byte store or AMO
                             to its line, and 0 after a store to another line
sc_fail_drained_store        thread 1 runs LR.D and SC.D on a word while thread 0 stores to the
                             same word and FENCEs. The store is issued from 20 cycles before to
                             20 after the SC on a line held in M, and from 20 before to 20 after
                             the release of the LR's held GetM on a missing line. When the LR
                             read the value from before the store and the SC succeeded, both
                             threads must read the store's value at the end. Fails unless each
                             sweep has both SC results and a store written between the LR's
                             read and the SC's answer, and unless a store of the missing sweep
                             waited for the LR's fill
sc_fail_probe                the SC answers 1 after a toN or toS probe answered between LR and
                             SC, a probe behind the LR's hold waits at most 64 cycles plus the
                             allowance, 128 when it races the SC
sc_fail_evict                16 refills of the other thread in the reservation line's set
                             present its ReleaseData, the SC then answers 1, D and W sizes
amo_all                      the nine AMO functions in W and D on missing lines (one GetM), S
                             lines (one Upgrade) and E and M hits (no acquire), operands of
                             both signs, old value and memory checked against the model
amo_partial_drain            32 AMO.W against a byte, halfword or word store of the other thread
                             to the other half of the same 8-byte word, issued 0 to 7 cycles
                             after the store commits, on M and S lines, both updates kept
lrsc_spin_lock               both threads take an LR/SC lock 16 times each and increment a
                             shared counter while the L2 probes the lock and counter lines,
                             the critical sections read each count from 0 to 31 once, the
                             final count is 32, the run stays within the bound above and
                             every probe waits at most 128 cycles plus the allowance
probe_locked_line            32 probes offered 0 to 15 cycles after an AMO issues, with the
                             other thread loading the line, each waits at most 64 cycles plus
                             the allowance, at least four are offered while the AMO is in flight
atomic_exceptions            misaligned LR, SC and AMO in W and D, inside a line and crossing
                             it, access faults above the physical width, Sv39 permission, A,
                             D, U, MXR and PPN faults, misaligned before a page fault
atomic_counters              atomics and SC failures per thread read as the model counts, a
                             trapped AMO is not counted, both counters clear on any write
random_a1, random_a2         random traffic as in s1 and s3 with 8% and 12% atomics on the
                             thread's own lines and on its half of shared lines, half or more
                             as LR/SC pairs, misaligned atomics at a low rate, probes
amo_refill_drain             48 AMOs to missing lines, each holding its GetM while a store of
                             the other thread to another word of the line commits, the grant
                             released 0 to 11 cycles after the commit, one GetM per line
grant_hold_data              first beat held while every fill buffer is busy, ``gnt_ready`` low
                             until the cycle after a GrantAck, then the second beat, L2 data
grant_hold_rack              ReleaseAck taken with every fill buffer busy and the write-back
                             buffer full, ``gnt_ready`` high after it, its entry takes a victim
grant_hold_upgrade           Grant for an Upgrade held while every fill buffer is busy, the
                             FENCE waits for it, the store reads back
grant_hold_unexpected        stray ReleaseAck with every fill buffer busy sets STATUS bit 0,
                             ``gnt_ready`` high after it, random traffic afterwards
grant_hold_reset             reset with a beat held, the five lines are acquired again, STATUS 0
grant_after_reset            ReleaseAck presented in the first cycle after reset is taken then,
                             a GetS sent in the first cycles is granted with L2 data
l2_link_checks               a spare L2 model driven with fixed link sequences and no block
                             behind it. A GetS granted and acknowledged, a GetS of a line
                             dropped clean, and a GetS of a line granted in M after its
                             ReleaseAck, after ProbeAckData or crossing a probe give no error.
                             A second acquire while the first waits and one between its grant
                             beats, a GetS before the ReleaseAck with and without a probe of
                             the line in flight, a GetS presented before, in the cycle of, or
                             held back by the L2 across the ReleaseData, a GetS or GetM of
                             a line granted or upgraded to M with no ReleaseData, a GetS of an
                             E line written since its grant with no ReleaseData, and a
                             ReleaseData of an E line not written since its grant must each
                             give exactly the expected error. The same E line after its
                             ReleaseAck, with its write window opening before the grant,
                             after an LR, or with its write known only after the ReleaseData
                             gives none
============================ ===================================================================

Spike replay
------------

We compare the block with Spike on compiled single-thread programs. The programs, their
startup code (``crt0.S``, exit through ``tohost``), the linker script and the traces are in
``dv/tests/cases/spike``. ``make spike`` compiles each program for ``rv64ima_zicsr_zifencei``,
runs it on Spike with ``--log-commits --isa=rv64ima_zicclsm``, rewrites its trace with
``scripts/spike_trace.py`` and then runs the replay tests. Zicclsm makes Spike perform
misaligned accesses instead of trapping. The traces are generated files, committed with their
generator, so ``make test`` replays them without Spike or the cross compiler. CI does not run
``make spike``.

========== ======================================================================================
Tool       Version
========== ======================================================================================
Spike      PyPI package ``spike`` 0.0.5.dev20, which reports Spike (riscv-isa-sim) commit 591cff16
Compiler   riscv64-unknown-elf-gcc 14.2.0, Debian package ``gcc-riscv64-unknown-elf`` 14.2.0+19
========== ======================================================================================

The commit log gives register writes, addresses and store data, but no source operands, so the
generator follows the integer registers from reset to find the data of an AMO and the address
and data of an SC that failed. It keeps the operations whose pc lies in the program's code,
which drops the boot ROM's load, and stops at the store to ``tohost``. It refuses a log line it
cannot parse, an exception inside the program, a compressed or floating-point memory access
and an access that crosses a 64-byte line. Before writing, it replays the trace in program order
over the ELF image and refuses the trace if any value Spike returned differs from that replay,
so the initial image and Spike agree before the testbench reads them.

Each line of a trace is one record, with numbers in hex:

====== ========================== ===============================================================
Record Fields                     Meaning
====== ========================== ===============================================================
I      addr dword                 initial memory, 8 bytes. Every other byte of a line that the
                                  trace touches is zero
L      size signed addr value     load, value as Spike wrote rd
S      size addr data             store
F                                 FENCE of any kind
A      func size addr data old    AMO, ``func`` in the encoding of ``disp_st_amo_func``
R      size addr value            LR
C      size addr data result      SC, result 0 on success
====== ========================== ===============================================================

The test ``spike_<program>`` (``+trace=<file>``) writes the initial image into the L2 model and
the reference model, and gives the operations to the core model on both threads. Thread 1
replays the same trace 0x4000_0000 higher, which keeps every value and every offset inside a
line (``+trace_threads=1`` runs thread 0 alone). Both threads run in M-mode with Bare
translation. The core model dispatches in program order, issues ready operations in random
order, and replays and re-executes as in the other tests. To perturb timing, the L2 grants S, E
or M at random with up to 16 cycles of extra latency and 10% back-pressure, virtual cores probe
granted lines at 5 per mille per cycle, and the core flushes at random at 2 per mille.

Every committed load must hold Spike's value, every AMO and LR the old value Spike read, and
every SC Spike's result. This is checked in the cycle of the commit, and every operation of the
trace must commit. The reference model checks the same loads from its own image, and the final
image check compares the L2 with the model after the drain. The test also fails when no
operation was issued ahead of an older operation of its thread.

================ ========== =================================================================
Program          Operations What it covers
================ ========== =================================================================
``loads.S``      485        every size and sign at every offset inside a cold line, loads
                            that end at the line end, stores of every size at aligned and
                            misaligned offsets read back with other sizes
``forward.S``    791        a store and a load of its bytes with 0 to 32 loads or 0 to 40
                            stores between (more than the 24 SQ entries), full, partial and
                            no cover, wide store and narrow load and the reverse, misaligned
                            pairs, the youngest of several stores, FENCE RW,RW, W,R, R,R and
                            TSO between stores and loads
``atomics.S``    55         the nine AMO functions at both widths with aq and rl, LR/SC
                            pairs that succeed, an SC without a reservation, atomics between
                            plain accesses of their line
``workset.c``    2,651      a 48 KiB buffer (768 lines, 12 per set) written, then read back
                            in three other orders with some rewrites, so dirty lines are
                            evicted
``sort.c``       2,209      compiled code: structure copies, signed bytes and halfwords, the
                            stack, misaligned word and halfword reads
================ ========== =================================================================

The operation counts are per thread. ``make test`` printed, for both threads together:

================= ============== ============= ========== =========== ====== ===========
Test              Values checked Issued ahead  Order      fwd_partial Misses Write-backs
                                               violations replays
================= ============== ============= ========== =========== ====== ===========
``spike_loads``   942            674           4          160         42     0
``spike_forward`` 770            506           12         392         22     0
``spike_workset`` 3,380          1,751         2          0           2,659  2,418
``spike_sort``    2,908          1,339         0          153         35     0
================= ============== ============= ========== =========== ====== ===========

``spike_atomics`` replays the AMO and LR/SC program on both threads and passes.

We assume that an SC gives Spike's result. Every SC in ``atomics.S`` follows its LR with no
other memory operation between, except the one without a reservation, so a spurious failure,
which the ISA allows, would fail the replay.

The replay has these limits:

* Compressed and floating-point loads and stores are not replayed, because the programs are
  built without C, F and D. They reach the block with the same sizes and signs.
* No program crosses a line. Spike performs such an access and the block traps it, which
  ``hit_latency`` checks.
* Spike runs one hart, and thread 1 works on its own copy of memory, so no value passes between
  the threads. Ordering between harts is left to the litmus runs.
* The trace holds memory operations only. Distances are counted in memory operations, and
  dispatch and issue timing are the core model's, not those of a pipeline.
* Translation is not exercised. Only Bare mode is replayed.

Store path and corner-case tests
--------------------------------

These tests are in their own include of the testbench. The throughput tests print their
figures in the form of ``store_throughput``. Each runs 4,864 stores and measures from the
commit of the 800th store to the commit of the 4,800th, counting loads by their data answers
in the same cycles. A shorter run fits in the SQ and the store buffer, and would keep one
store response per cycle from a store buffer that takes fewer than one store per cycle. The
target is one 8-byte store per cycle, and two loads per cycle where loads run beside the
stores.

A store commit is accepted while earlier committed stores still wait in the SQ, so the
commits measure the rate at which stores leave the SQ only to within the thread's 24 SQ
entries. A store buffer that falls short by fewer than 24 stores over the 4,000 of the
window (about 0.6%) can therefore pass.

============================== =================================================================
Test                           What it checks
============================== =================================================================
commit_order                   a reported load and the younger store of its thread are presented
                               for commit in one cycle, the store must be refused, and after the
                               flush from the load neither thread nor the L2 sees the store
random_c1                      random traffic on two lines per thread in which the core presents
                               a store for commit together with the loads ahead of it or behind
                               it, and presents reported loads while their flush waits, under
                               the commit slot rule of the model, fails unless each kind of
                               pair was presented
utlb_walk                      a store to a page in neither TLB replays ``tlb_miss``, one walk,
                               then completes, a store to a page loaded before makes no walk
utlb_sfence                    stores fill the micro-TLB, the page is remapped, and the store
                               after SFENCE.VMA of the page, and the store after an ASID change,
                               reach the new physical pages, checked from thread 1 and the L2
utlb_dirty                     page faults for a store to a clean page held by the DTLB, to a
                               page that lost D (with SFENCE.VMA) after stores used it, and to a
                               read-only page, loads of the page still complete
utlb_store_throughput          ``store_throughput`` under Sv39 with the store page in the
                               micro-TLB before the run, fails below 2.0 loads and 1.0 stores
store_throughput_4lines        stores alone cycling over four lines held in M, fails below 1.0
store_throughput_12lines       stores alone cycling over 12 lines held in M, fails below 1.0
store_throughput_12lines_loads the 12-line case beside two bank-disjoint hits per cycle, fails
                               below 2.0 and 1.0. The four-line case beside two loads is
                               ``store_throughput_interleaved``
store_rate_12lines_words_loads thread 0 stores to one word of each of 12 lines held in M in
                               sets 1, 4, 7 and so on to 34, the next line each store and the
                               next word every 12 stores, beside two bank-disjoint hits per
                               cycle of thread 1 over 4 lines, fails below 1.0 stores and 2.0
                               loads, or if thread 1's loads end inside the window
merge_last_beat                a secondary miss to the last beat with its S3 swept from three
                               cycles before to four after the last grant beat on both pipes,
                               prints each answer, checks value, one acquire and one late
                               answer, fails if no secondary miss merged in the cycle of the
                               last beat
store_miss_after_load_fill     a thread-1 store commits while thread 0's GetS for the line is
                               held, the grant is released 0 to 30 cycles later, the store must
                               send Upgrade after an S grant and nothing after an E grant
probe_during_partial_drain     a byte store drains into an E line while a probe toS is presented
                               from 2 cycles before to 14 after its commit, the L2 must get the
                               byte with the probe data or through a later acquire, fails unless
                               both answers were seen
victim_takes_upgrade_way       a store drains into an S line that is the least recently used way
                               of a full set while a miss to that set is issued from 4 cycles
                               before to 19 after the commit, the S line and the missing line
                               must hold the model's values afterwards, fails unless the sweep
                               saw both an Upgrade and the S line taken by the victim
hot_line_fence                 thread 1 commits a store to line X in every first, second or
                               third store slot while thread 0 commits one store to X and then a
                               FENCE, in 768 cases of store kind, period, loads beside and phase,
                               fails when the FENCE is accepted later than 64 cycles after the
                               store's commit, when the storm did not run, or when an acquire
                               falls in the window, and both threads read X back at the end
hot_line_fence_banks           the eager and late cases of ``hot_line_fence`` with every line in
                               ways 0 to 3, thread 1 storing 8-byte words that walk X in each of
                               its slots behind two loads, and the loads on pipe 0 holding one
                               bank of X for 10 to 16 cycles in a row and then leaving it for
                               one, in 224 cases, fails on the same checks and when thread 0's
                               entry was never dropped in D1 for thread 1's entry (counted by
                               the store buffer checker)
============================== =================================================================

Ordering hazard tests
---------------------

These tests are in their own include of the testbench. In each case a thread has an older load
of a line whose grant the L2 model holds back and a younger load that hits a second line.
Once the younger load has its data, that line is taken away or written, and the younger load
must be reported with its own ROB id before it can commit. The case is then repeated with
the older load answered data first, and the same event must give no report. Every test runs
both cases on both threads. The report may come before the L2 model sees the event (for example at the victim choice), so the
tests wait for the report or the commit of the younger load and do not bound the delay.

============================ ===================================================================
Test                         What it checks
============================ ===================================================================
order_probe                  a toN probe takes the younger load's line from E, thread 0 first,
                             then thread 1
order_evict                  the younger load's line sits in way 0 with both way masks at 0x01,
                             and a refill of the other thread in its set evicts it, thread 0
                             first, once dirty (its ReleaseData is seen) and once clean (the
                             other thread then loads the line, which sends GetS)
order_store                  the other thread stores to another word of the younger load's line
                             and commits a FENCE, thread 1 first
============================ ===================================================================

The planted bug ``m035`` drops the probe notification. ``order_probe`` fails on it on its fixed
seed, because the younger load reaches commit without a report.

Cover points
------------

Each directed test fails when its event did not happen, so the list below is enforced and
not only recorded: same-cycle store and load issue, same-cycle double miss, ReleaseData
presented for a dirty victim, ReleaseData completed before a crossing probe, an acquire in
flight when the crossing probe is sent, the Upgrade sent for an S line, thread 1 holding
a full queue half with a refused slot, a committed store waiting when reset is asserted,
and a walk in flight when SFENCE.VMA is sent, ReleaseData of a reservation line after its LR,
a probe reaching the lock lines during the spin, four probes offered while an AMO is in
flight, 16 AMOs issued within 16 cycles of the other thread's store commit, an atomic
answered on each thread in the random atomics runs, a reported load presented for commit
with the next store of its thread (``random_c1``), a secondary miss merged in the cycle of
the last grant beat (``merge_last_beat``), both probe answers across the drain sweep, and
both an Upgrade and an eviction of the S line across the victim sweep. Each Spike replay
fails when no operation was issued ahead of an older one. Random tests and Spike replays
print their counts of order violations, flushes and acquires.

Internal cover points
---------------------

Events inside the block that the ports cannot show are counted by cover properties at the
end of the bound checkers. ``make test COVERAGE=1`` builds the testbench with Verilator's
``--coverage``, and each run writes its counts to its own ``coverage.dat``. The file
``dv/coverage/points.txt`` names, for each point, the test whose own run must hit it, or
``*`` when any test of ``make test`` may. Points that belong to a directed test are listed
below with that test. The others are hit by the random and Spike runs.

=============================== ======================================== ================================
Point                           Event                                    Test
=============================== ======================================== ================================
``mshr_targets_full_t0``, t1    a load refused because its thread holds  ``mshr_targets_full``
                                7 targets of the line's MSHR
``mshr_refuse_cap_t0``          a thread 0 miss refused at its cap with  ``refill_bw``
                                MSHRs free
``mshr_refuse_cap_t1``          the same for thread 1                    ``isolation``
``mshr_refuse_fair_t0``, t1     a refusal by the fair share              ``grant_fairness``
``load_fb_beat_present``        a load answered from a fill buffer       ``hit_under_fill``
``load_fb_beat_missing``        a load merged into a fill buffer that    ``beat_not_arrived``
                                lacks its beat
``merge_on_last_beat``          a secondary miss merged into a fill      ``merge_last_beat``
                                buffer in the cycle its last grant beat
                                is taken
``data_on_last_write``          a load answered from a fill buffer in    ``merge_last_beat``
                                the cycle its last beat is written to
                                the array
``flush_t1_fill_done``          a line installed after a thread 1 flush  ``flush_inflight``
                                cancelled its targets
``victim_mask_f0``, ``0f``      a victim chosen under way mask 0xF0 or   ``isolation``
                                0x0F
``victim_mask_3c``, ``c3``      a victim chosen under way mask 0x3C or   ``random_s4``
                                0xC3
``victim_skips_locked``         a victim chosen beside the atomic's      ``victim_skips_lock``
                                locked way
``victim_skips_reserved``       a victim chosen beside a way reserved by ``victim_pending_store``
                                an MSHR
``victim_wbb_full_t0``          a dirty victim held because thread 0 has ``evict_writeback``
                                no write-back entry
``victim_with_pending_store``   a victim line with a committed store in  ``victim_pending_store``
                                the store buffer
``victim_spares_pending_store`` a victim chosen beside a line with a     ``victim_pending_store``
                                committed store
``probe_hits_wbb``              a probe that misses the array and finds  ``probe_cross_release``
                                its line in the write-back buffer
``probe_crosses_release``       the same after the line's ReleaseData    ``probe_cross_release``
                                has started
``probe_crosses_acquire``       a probe looked up while its line's       ``probe_cross_acquire``
                                acquire waits for its grant
``probe_meets_lock``            a probe that finds its line locked by an ``probe_locked_line``
                                atomic
``probe_meets_lr_hold``         a probe that finds its line held by an   ``sc_fail_probe``
                                LR
``probe_meets_drain_pin``       a probe that finds its way pinned by the ``probe_during_partial_drain``
                                drain
``fb_taken_after_gack``         a held grant that waited in the cycle a  ``grant_hold_data``
                                GrantAck was taken, handled in the next
                                cycle
``drain_second_entry``          a commit opening a second entry for a    ``store_throughput_interleaved``
                                line whose entry is draining
``drain_read_modify_write``     a drain taking a line with a partly      ``store_throughput_narrow``
                                written word
``amo_meets_partial_drain``     an AMO in flight while the other         ``amo_partial_drain``
                                thread's drain holds a partly written
                                entry for the AMO's word
``sc_fails_after_evict``        an SC started without its reservation    ``sc_fail_evict``
                                after the other thread's refill evicted
                                the line
=============================== ======================================== ================================

The points left to any test are MSHR allocation and merge per thread, a refusal at the
floor per thread, victim choice under mask 0xFF, beside a pinned way and with a full
write-back buffer for thread 1, all 8 write-back entries in use, a probe taking its line
from the write-back buffer before the ReleaseData starts, the drain's parked store miss,
an LR hold running out, and bank contention for each of the 28 pairs of the 8 macro
clients (``bank_pipe0_pipe1`` to ``bank_atomic_drain_read``, clients named pipe0, pipe1,
refill, drain, wbb, probe, atomic and drain_read). The pairs with the atomic client are
reached only by ``random_a1``, ``random_a2``, ``spike_atomics`` and ``lrsc_spin_lock``.

A few definitions differ from the plain reading of the event:

* Every MSHR that is not free is held by one of the threads, so the free entries left to a
  thread at its cap are exactly the other thread's floor reserve, and a refusal for that
  reserve is the cap refusal. A refusal at the floor is taken as the refusal of a thread
  that holds exactly its floor, which happens when the other thread holds the rest.
* The last grant beat is written to the array at the earliest one cycle after it is taken,
  and from that cycle a load of it is answered from the fill buffer. A secondary miss can
  therefore merge only in the cycle the beat is taken (offset 0 of ``merge_last_beat``),
  which ``merge_on_last_beat`` counts. The cycle of the array write is covered by
  ``data_on_last_write``.
* A skipped way is a way of the thread's mask that a drain or probe pin, the atomic lock or
  an MSHR reservation takes out of a granted choice. It need not be the way that the tree
  PLRU would have picked.

For ``victim_pending_store`` a thread 1 line takes one way of the set and thread 1 stores
to it 64 times while thread 0 misses nine times into the set, so the victim choice also
takes a line whose committed stores still wait. ``mshr_targets_full`` and
``victim_skips_lock`` are in ``tb_tests_points.svh``. The first issues 10 loads per thread to
a line whose grant is held and fails when more than 7 merge or none is refused. The second
asks for thread 1 misses into the set of a thread 0 AMO on a dirty line from 4 cycles before
the AMO to 11 after. The block takes them from 1 cycle before to 11 after, and the test fails
when no miss was issued from 4 cycles before the AMO to its answer.
Functional coverage
-------------------

The covergroups sit in their own include of ``tb_top``. The core and L2 models queue an
event for every transfer they check, and the testbench samples the covergroups from that
queue once per cycle. Thread bins are the automatic ones, so a point reads, for example,
``cg_replay.x.bank_x_auto_1`` for a bank replay of thread 1. ``dv/coverage/points.txt``
lists every declared bin with the test whose own run must hit it, or ``*`` for any run.

================= =========================== ====================================================
Covergroup        Sampled at                  Points
================= =========================== ====================================================
``cg_replay``     load replay                 cause by thread
``cg_exception``  load or store response      exception cause by load, store or atomic
``cg_load_shape`` load response               size by sign, and half, word and double sizes by
                                              sign by alignment (aligned, inside the line,
                                              crossing it)
``cg_forward``    load data or fwd_partial    no own store, full and partial cover by an SQ
                                              store, full and partial cover by committed bytes
                                              not yet known to be written, by thread
``cg_mshr``       miss or mshr_quota replay   primary miss, secondary merge, refusal with the
                                              thread's seven targets of the line taken, other
                                              refusal, by thread
``cg_fill``       load response               data from an arrived beat and miss for a beat not
                                              yet arrived, while the line's grant is between
                                              its beats
``cg_probe``      probe answer                op by line state (I, S, E, M), op by crossing
                                              (none, an acquire not yet granted, a started
                                              ReleaseData)
``cg_amo``        AMO answer                  function by size by line state at issue
``cg_sc``         SC answer                   success and each failure the reservation rules
                                              explain (no reservation, another line, probe,
                                              eviction, write by the other thread), by thread
``cg_lr_hold``    probe answer                a probe of a line held by an LR that ends with
                                              the SC, or waits 40 cycles or more without one
``cg_order``      order violation             store-load violation or ordering hazard, by thread
``cg_hazard``     required report             probe, eviction or store of the other thread, by
                                              thread
================= =========================== ====================================================

Line states are those the L2 model knows. M is known from an M grant, or from an SC, an AMO or
a drained store of the line seen completed, so a line written without such a sign counts as E.
A miss is secondary when a miss of the line is still open or an acquire of it is outstanding.
The model does not tell which of floor, cap or fair share refused an MSHR, so refusals are
split only by the targets rule.

The covergroups declare 257 bins. In ``make test COVERAGE=1`` on the top-level test list, each
bin was hit by the run of the test that ``points.txt`` names for it.

Five tests in the same include as the ordering hazard tests reach bins that no directed test
hit before:

============================ ===================================================================
Test                         What it checks
============================ ===================================================================
mshr_targets                 nine loads of one thread to a line whose grant is held, on each
                             thread, at most seven answered miss and at least one
                             ``mshr_quota`` replay
sc_fail_thread1              an SC of thread 1 answers 1 after a toN probe, after a drained
                             store of thread 0 and after an eviction by a thread-0 refill
amo_hit_states               the nine AMO functions in W and D on lines held in E and in M, no
                             acquire for either
probe_tos_release            a toS probe sent while a started ReleaseData is held waits for it
                             and is answered ProbeAck with I
busy_replay                  16 atomics (AMO and LR/SC on lines held in M, AMO on a missing
                             line) with loads to their line on both pipes from 2 cycles before
                             to 20 after the atomic's issue, on each thread, fails unless each
                             thread has a busy replay, and the atomic's word must read the value
                             before or after the atomic in an order the issue and answer allow
============================ ===================================================================

Multi-core litmus runs
----------------------

``tb_litmus`` connects four ``lw_top`` instances (nodes 0 to 3) to one behavioural L2. Each
node has its own core model, the same class as in ``tb_top``, which dispatches both threads
in program order, issues out of order, re-issues after replays, issues atomics only when
they are oldest, commits in order, and flushes from a load named on the order violation
port. Each node also has its own reference model, which checks every load of a private
line as in ``tb_top``. The litmus locations are marked as written by another core in every
node's model, so their values are judged only by the outcome check below.

L2 model
~~~~~~~~

The L2 is written from the L2 link section of the interface specification.

* A directory holds I, S or owner (E or M) per node and line. Clean lines leave silently,
  so the directory may still name a node that dropped the line.
* Requests to one line are served one at a time in arrival order. A request waits its
  latency, sends its probes, waits for every answer, is granted, and holds the line until
  its GrantAck, which is matched by line address. No probe of the line can go out in
  between.
* GetS probes an owner toS (toN in a quarter of cases). It is granted S when another node
  keeps a copy, and otherwise E, S or M (70%, 20% and 10%). GetM and Upgrade probe every
  other holder toN. An Upgrade is answered by Grant while the requester still holds S and
  by GrantData M when its copy was probed away.
* GrantData is two back-to-back beats, the critical beat first. ReleaseData is answered
  by a ReleaseAck 1 to 8 cycles later.
* While a shape runs, the L2 also starts probe rounds of its own on the litmus lines (toN
  from every holder, or toS from the owner).

The run stops on a protocol error: an acquire source reused before its last grant beat, a
second acquire for a line before the first is granted, an acquire while the node's
ReleaseData of the line waits for ReleaseAck (unless a probe of the line is out), an
Upgrade from an owner, ReleaseData or ProbeAckData for a line the node does not own, a
probe answer with no probe outstanding or with a param the probe does not allow, a beat
out of order, a GrantAck that matches no finished grant or carries another source, and an
acquire or release message changed before it was taken. A node that raises
``status_error`` also stops the run.

RVWMO model
~~~~~~~~~~~

``dv/litmus/rvwmo.py`` decides the allowed outcomes from the memory model chapter of the
RISC-V unprivileged specification. It enumerates every run of an operational machine with
one memory, whose order of writes is the global memory order. A hart may perform an
event once its preserved-program-order predecessors are performed.

* Rule 1 (an older access to the address of a store), rule 4 (FENCE RW,RW) and rules 5 to
  8 (every atomic carries aq and rl, as the interface specification says) are static
  edges.
* Rule 2 (two loads of one address with no store between them) is checked when the older
  load is performed: a younger load already performed must have read the same store.
* A load forwards from the youngest older store of its hart that is not yet performed, and
  otherwise reads memory, which is the load value axiom.
* An AMO is one step. An SC may always fail, and succeeds only when no other hart stored to
  the address between the store its LR read and the SC (atomicity axiom).
* Rules 3 and 9 to 13 need forwarding from an atomic or a syntactic dependency, which no
  shape has. Progress has no bearing on finite programs.

``rvwmo.py table`` writes ``dv/litmus/allowed.tbl``, a generated file committed with its
generator, which the testbench reads. ``rvwmo.py check`` compares the model with the
textbook results of each shape (for example SB allows both loads old, SB with fences does
not), checks that every sequentially consistent outcome is allowed, and fails when the
table is out of date. It runs in ``make test`` as ``litmus_model``.

Shapes and placement
~~~~~~~~~~~~~~~~~~~~

The shapes are text files in ``dv/tests/cases/litmus``: MP, SB, LB, CoRR, 2+2W and IRIW,
each with and without FENCE RW,RW between the operations of a thread, and SB and MP with
AMOs, two AMO adds and two LR/SC pairs. A file holds a ``shape`` line, a ``loc`` line and,
after each ``thread`` line, that thread's operations: ``ld r x``, ``st x v``, ``fence``,
``amoswap r x v``, ``amoadd r x v``, ``lr r x`` and ``sc r x v``, where an SC writes 0 to
its register on success. Every shape runs in two placements:

* cross, where every shape thread has a node of its own;
* pair, where shape threads 0 and 1 share one node and threads 2 and 3 share another. The
  two threads of a node share the L1, so they reach the ordering rules for the other
  thread's writes (design review row 3) that cross-node runs do not. In IRIW this puts both
  writers on one node and both readers on another.

One iteration goes as follows.

#. The L2 takes the litmus lines back from every node and writes the initial value 0. Every
   value carries the iteration number above bit 16, so a value left from an earlier
   iteration, or never stored, is caught.
#. In half of the iterations, random threads of every node load the locations or store the
   initial value and then FENCE. The lines start in S, E or M in random nodes.
#. The shape programs are pushed with random start delays, and every thread ends with a
   FENCE so that its stores are written before the outcome is read.
#. Once every node is idle, the L2 takes the lines back and reads the final values.

Each iteration draws new timing:

====================================== ==========================================================
Knob                                   Range
====================================== ==========================================================
L2 latency of a request                1 to 20 cycles plus 0 to 60
Acquire and release back-pressure      0 to 29% of cycles
Gap before a grant message, a probe    0 to 29%, 0 to 39% of cycles
L2 probe rounds on the litmus lines    none in a third of iterations, else up to 3% of cycles
Core issue, commit and dispatch rate   20 to 100%, 30 to 100% and 40 to 100% of cycles
First issue delay of a litmus access   half of the accesses, 0 to 119 cycles (none in a quarter
                                       of iterations)
Replay back-off, random flushes        0 to 7 cycles, 0 to 2 per mille of cycles
Thread start delay                     0 to 39 cycles
Layout                                 one line in a third of iterations, else separate lines
                                       of one set
Padding                                private loads and stores to 12 lines of the litmus set,
                                       before and between the litmus accesses of half the
                                       threads
Background                             each unused thread in 60% of iterations, 4 to 15
                                       accesses to private lines of the set or loads of the
                                       litmus words
====================================== ==========================================================

A run prints each shape's histogram per placement, every outcome the model does not allow
(with the iteration, cycle and placement), and L2 and core counters. It fails when any
outcome is not allowed. The assertions of the bound checkers are switched off until just
after the first rising edge, for the same reason ``tb_top`` skips its own reset check
there. With four instances most seeds start some synchronizer low.

Litmus test lists
~~~~~~~~~~~~~~~~~

``make test`` runs ``litmus_model`` and the short list ``dv/tests/litmus.txt``: one test
per shape family (the shape with and without fences), 12 iterations per shape and
placement, on fixed seeds. ``make litmus`` runs the model check and the long list
``dv/tests/litmus_long.txt`` outside CI, with 150 iterations per shape and placement, from
a build without coverage, because with coverage 13 of the 14 runs outlast the runner's
300 s limit on eight cores. The
AMO and LR/SC shapes run as ``litmus_amo`` and ``litmus_lrsc``.

Litmus results
~~~~~~~~~~~~~~

Every outcome of ``make litmus`` on commit 3fe24ae was allowed by the model, and each of
the 14 runs passed in 78 to 263 s. The table gives how often the outcome that only a
relaxed order explains was seen in that run, out of 150 iterations per placement. For CoRR
it is the forbidden outcome. The fenced shapes never showed their forbidden outcomes,
which the run checks.

========== ============================ ============ ============
Shape      Outcome                      cross        pair
========== ============================ ============ ============
MP         r0=1 r1=0                    1            0
SB         r0=0 r1=0                    95           137
LB         r0=1 r1=1                    0            0
CoRR       r0=1 r1=0 (forbidden)        0            0
2+2W       x=1 y=1                      2            0
IRIW       r0=1 r1=0 r2=1 r3=0          0            0
========== ============================ ============ ============

MP's relaxed outcome in the pair placement was not reached in this run, and the three
below were reached in no run of the list so far, so the perturbation does not show that
the block may produce them:

* LB (r0=1 r1=1) in both placements. A store becomes visible only after it commits, and it
  commits after the older load of its thread, which needs that load's value first. We
  expect this outcome never to appear.
* IRIW (r0=1 r1=0 r2=1 r3=0) in both placements. It needs a reader's younger load to keep
  an old value while the line is taken away or written before the older load performs,
  which the ordering hazard report of the interface specification forbids. We expect it
  never to appear either.
* 2+2W (x=1 y=1) in the pair placement, where both writers share one L1. It needs both
  threads' stores to drain out of program order in overlapping windows.

The planted bug ``m035`` (``dv/mutants/table.tsv``) drops the ordering notification of
probes. Its row names ``order_probe``. ``litmus_corr`` also catches it on its fixed seed,
where CoRR in the cross placement reads r0=1 r1=0, but that catch is rare on other seeds.

Coverage
--------

``make test`` measures line and branch coverage of the RTL and checks the functional cover
points. The targets are:

* 90% of lines and 90% of branches over the whole RTL,
* 85% of lines and 85% of branches in every RTL file,
* a count above zero for every cover point listed in ``dv/coverage/points.txt``.

Only the files under ``rtl/`` count. The testbench, the checkers and the SRAM macro model do
not.

Every bench that ``make test`` runs (the top-level tests, the unit benches and the litmus
runs) is built once, by Verilator with ``--coverage-line --coverage-user``, and every run
writes its own ``coverage.dat``. Toggle coverage is not collected, and the sources under
``dv/`` carry no line or branch points (``dv/tb/coverage.vlt``), because only ``rtl/``
counts. Cover points in the checkers and the testbench are still built. ``scripts/coverage.py``
then merges the runs that passed into ``build/test/verilator/coverage.dat``, sums each point
over benches and instances, prints one row per file and fails when a figure is below its
target. It also fails on a coverage file it cannot read, a line it cannot parse and a passing
run without a coverage file. The figures are counted as follows:

* A line is a source line inside a procedural block, hit when every Verilator line point that
  spans it was hit. Continuous assignments carry no line points, so a file built only from
  them shows n/a.
* A branch is one arm of an ``if`` or of a conditional operator, as Verilator reports it. Case
  items are counted as lines.
* A cover point line names a test (``tb_mshr`` for a unit bench), or ``*`` for the merged
  coverage, and the end of a hierarchical name. Every covergroup bin and cover property whose name equals it or ends
  with it after a dot is summed. A name that matches nothing, a test without a passing run
  and a count of 0 fail. A generate index may be written ``g[0]`` or as Verilator spells it,
  ``g__BRA__0__KET__``, and a covergroup declared in a class by its own name or with the
  ``__vlAnonCG_`` prefix that Verilator gives it.

``make test TESTS=...`` prints the table for the runs it made but judges neither the targets
nor the ``*`` points. ``make test`` on the four-state simulator and ``make mutants`` build without
coverage.

Points that cannot be reached at the default parameters are listed in
``dv/coverage/exclusions.txt``, one per line with the file, line, arm and reason. The list
holds no lines and 7 branches. Each is the idle arm of a wait that cannot occur: a tag
lookup answered in the next cycle (two), a bank grant to the atomics unit, which the
arbiters never refuse (two), a tag port grant to the probe engine, which has first claim, a
store miss allowed with no free MSHR, and the atomics unit's relock after its own fill,
which neither the drain nor a probe can meet because the L2 may not probe between grant
and GrantAck. A full run fails when an excluded point was hit or no longer exists, so the
list has to follow the RTL.

``amo_refill_drain`` was written for the relock wait and does not reach it. It is kept as a
check of an AMO refill beside the other thread's waiting store. ``make test`` prints the
figures of every file, and the README gives the whole design's.

Coverage costs about a fifth more CPU time.

Build order
-----------

``make test`` runs its builds and tests on a pool of ``JOBS`` workers. The top-level and
litmus benches are built first, because all of their runs wait for them. The unit benches
follow, each built and then run on one worker, and the runs of the two large benches are
queued as their builds finish. Every bench is built once and every run uses that build.

The first bench to finish its build hands the simulator's runtime objects to the benches
built after it. They copy the objects and make is told they are current, so each later
build skips about 20 s of compiler time. ``tb_csb`` is built at ``-O1`` and every other
bench at ``-O0``, because its run took 177 s at ``-O0`` and 29 s at ``-O1``. The litmus
bench holds four copies of ``lw_top``, and Verilator emits each copy's logic as functions of
its own, so it is the slowest build.

Planted bugs
------------

The planted-bug table (``dv/mutants/table.tsv``) holds deliberate test bugs. Each row is a
one-line fault in the RTL, and ``make mutants`` applies it to a copy of the tree, never to the
product files, and runs the row's test on that copy. A row is killed when its test fails, and
a stop by the testbench's cycle watchdog counts as a failure. A build error or a wall-clock
time-out is not a kill.

The runner builds each testbench once for all rows. Every row goes into one copy under
``$(BUILD)/mutants/shared/``, where the row's line is kept beside the product line and chosen
by a select that each mutated module reads from ``+mutant=N`` at time 0 (``m042`` is 42). A
condition becomes ``(mutant_select == 42) ? |(new) : |(old)``, so each arm keeps its own
width. A procedural assignment is written out twice, as ``if`` and ``else``, and a continuous
assignment or an input connection takes the select on its right-hand side. Select 0 leaves
the product logic unchanged. The baseline runs every named test with select 0 on these
builds, and each row then runs its test with its own number. The select is declared on the
line that closes the port list, and a statement over several lines is joined onto its first
line, so the copy keeps the product's line numbers. A continuous assignment that holds
``$signed``, a signed constant, a right shift, a division or a power builds alone under
``$(BUILD)/mutants/<id>/``, because the select would widen both arms to the wider of the two
and could change the product arm (``m045`` today). A row whose line cannot be split this way
builds alone too, and ``scripts/mutants.py run --alone IDS`` builds the named rows alone.
A survivor listed as equivalent is proved on a copy with only its own row applied.

Nine rows of every kind were run both ways, shared and built alone, and got the same
verdicts.

Verilator stops a run at the first failing check, both at a testbench ``$fatal`` and at a
failed assertion of a bound checker. The four-state simulator stops at ``$fatal`` but runs on
after a failed checker assertion and exits with status 1 at the end, so such a run is still
judged a failure, only later than in Verilator.

Rows are drawn by ``scripts/mutants.py draw``, which brings every file under ``rtl/`` to at
least one row of each kind:

* control: a condition, or an assignment to a state, select, enable, hit or similar bit;
* datapath: an assignment to a value, address, index or count;
* handshake: a valid, ready, request, grant, take or accept, an age or order compare, or an
  arbitration pointer.

The reset synchronizer and the SRAM wrapper are exempt. Lines are drawn with ``shuf`` from a
random source made from a fixed seed, and the fault of a line is taken from a fixed operator
list by the row number, so the same table and tree give the same draw. A draw first moves
every row to the one line that holds its text now, and a row whose line is gone is dropped and
redrawn as a new row of the same kind, file and test (from the lines changed since a revision
with ``--changed``). Without a unit named, a draw only moves and redraws. A file left with
fewer than three rows is made up to three from its other lines.

``scripts/mutants.py count`` prints the rows of each file by kind, lists rows that moved and
rows whose line is gone, and exits 1 for a gone row, or when a file has no row of a kind it has
lines of, or fewer than three rows. On the table as it stands it exits 1 for seven files. The
four files of ``rtl/pf`` have no rows yet, and no draw has made up the other three:

* ``lw_mshr.v`` holds two rows and no handshake row, since its handshake row ``m100`` left the
  table.
* ``lw_dtlb_page_eq.v`` holds two rows and ``lw_dtlb_sum_eq.v`` one. Both were drawn with
  ``--changed``, which adds no third row.

The operators swap ``==`` and ``!=``, ``<`` and ``<=``, ``>`` and ``>=``, ``&&`` and ``||``, or
``&`` and ``|``, turn ``^`` into ``|``, turn ``+`` into ``-`` or a step of one into the opposite
step, drop a ``!`` or ``~``, flip a one-bit constant, invert a condition, or hold a control or
handshake signal at 0 or 1. The structural tops ``lw_top`` and ``lw_lsq`` have no logic of
their own, so their rows change a port connection of an instance, as does a kind that a file
has no expression line of:

* ``drop_connection`` ties an input port to zero;
* ``swap_connection`` connects the input port to the signal of another input port of the
  same instance with the same declared width, picked by a hash of the seed and the row.

The AMO ALU has no handshake or ordering logic, so its third row is a second datapath row, in
the MIN and MAX compare.

Each row names the test that kills it. A top-level test of ``dv/tests/list.txt`` or
``dv/tests/litmus.txt`` is preferred, and a unit testbench is named only where no top-level
test that was tried kills the row. ``make hunt MUTANTS="IDS" TESTS="TESTS"`` applies each
row to a copy of its own under ``$(BUILD)/mutants/hunt/``, builds each testbench once there
and runs the tests in the order given until one fails. This is how the tests of rows
``m042`` onward were chosen. Rows ``m002`` to ``m041`` keep the tests they were drawn with,
mostly unit testbenches.

Hunt builds and runs each test by the same steps as ``make test``, with the simulator
commands that make gives, and judges it as ``make test`` does. A test listed under a derived
name (``random_a2_s606007`` runs ``random_a2`` on seed 606007) passes on its base test's
PASS line. Hunt prints the verdict of every test it ran, then each row's outcome and the test
that ended its hunt:

* A failing test kills the row, and a stop by the cycle watchdog is such a failure.
* A time-out or a build error ends the row's hunt unkilled.
* A row that passes every test survives.

Rows listed in ``dv/mutants/resolved.tsv`` are not hunted. When no row is left, hunt prints
"no row left to kill" and exits 0. Otherwise it exits 0 only when every row was killed. A
row that builds alone in ``make mutants`` goes through the same steps with its own test.
Both targets take the simulator commands from make, and the script stops with an error
when it is run without them. Hunt runs no baseline, so a test that fails on the unmutated
tree would be taken as a kill. Each test named should first pass ``make test``.

Both targets have run row ``m017`` on ``tb_evict@four-state`` with the simulator commands
passed to the runner. The baseline passed and both killed the row at the eviction checker's
``a_release_starts``. The kill check reads the error lines of either simulator in any case, so
that kill counts as a checker kill. No other row has run on the four-state paths.

A row that no test kills is proved equivalent, waived, or listed as a weakness of the
testbench, with its reason in ``dv/mutants/resolved.tsv``. At most two rows may be waived or
listed as weaknesses together. ``make mutants`` fails when a row is open (a survivor not
listed, a build error, a time-out, or a test that fails on the unmutated tree) or when fewer
than 90% of the rows not proved equivalent are killed. A list of rows that are all proved
equivalent leaves no row to kill, and ``make mutants`` prints "no row left to kill" and
passes on it.

Both provers read the files of the row's unit folders from the product tree and from a copy
that holds only that row, and flatten each side under the row's top module in Yosys. The two
sides are read at once, in a run each. The macro models are read as black boxes. A row whose
last column in ``dv/mutants/resolved.tsv`` is empty is proved with Yosys's equivalence
commands in a third run:

* Nets of the same name on both sides are paired (``equiv_make``).
* Cells of the same type whose inputs are paired are merged and their outputs paired
  (``equiv_struct``), so the logic that the row leaves unchanged is shared by both sides.
* Each pair is proved from its input cone over five cycles (``equiv_simple -seq 5``), and the
  pairs left by induction over five cycles (``equiv_induct -seq 5``), which assumes that every
  pair held in the cycles before. No base case is proved, so a pair that differs only before
  all pairs have agreed for five cycles is taken as equal.
* ``equiv_status -assert`` must then report at least one pair and none unproven.

Reset is made a synchronous input (``async2sync``) that is free in every cycle, so a changed
reset value is judged too. Nets that the row lists as unmatched are given hidden names on both
sides, so the logic that reads them is proved together with their drivers. The unit's ports
are never hidden, so every output is compared. A read error, an unproven pair or a missing
status line gives "not proved equivalent", and the row stays open. The Yosys proof stops
with an error at a memory that reaches ``equiv_induct`` (the tag memory in
``lw_array_tags``), and that is counted as not proved.

This method does not finish on ``m026``, ``m067`` and ``m082``. These rows name ``abc`` in
their last column and are proved with a sequential miter instead:

* Each side is mapped to gates after ``async2sync``. Every register is given the initial
  value zero, and x constants and undriven nets are tied to zero on both sides alike.
* Each macro instance is cut out (``expose -evert``). Its outputs become inputs that the two
  sides share and its inputs become outputs that are compared, so equal macro inputs in
  every cycle stand for equal read data.
* ``miter -equiv`` joins the sides on their ports into one circuit with one output, which is
  high in any cycle in which an output pair differs. It is written as AIGER.
* ABC's ``dprove`` proves that this output is never high from the zero state. The reset is an
  input like any other, free in every cycle, so a changed reset value is judged.

Only the line "Networks are equivalent." passes. A counterexample gives "not equivalent", and
a run without that line, a bounded result, a missing miter or a miter with other than one
output gives "not proved equivalent". Only the ports are compared, so the unmatched nets of
``dv/mutants/resolved.tsv`` play no part, and the row must be equivalent at its scope's ports.
Every Yosys and ABC run of either prover is stopped after ``PROOF_TIMEOUT`` (1,200 s), and a
stopped run is not proved.

``m067`` is proved at the ports of the whole DTLB, not of the micro unit, because the
mutant's ``thread_s2`` output is 1 instead of 0 from reset until the first lookup.

``python3 scripts/mutants.py prove ID`` runs a row's proof alone, with ``--scope`` and
``--prover`` to try another. The miter reported "not equivalent" on four killed rows
(``m065``, ``m101``, ``m025`` and ``m051``), two of them reset values that only the bound
checkers stop, and ``m051`` is seen only at a cut macro's address.

``make mutants`` prints, per unit, how many rows a top-level test killed, how many a unit
testbench killed, and how many were stopped first by an assertion of a bound checker
(``dv/checkers``), whatever the test. Checker stops are frequent in top-level tests, because
the checkers see a fault inside the block before its effect reaches the models.

Rows ``m109`` onward were drawn on changed lines (``mutants.py draw --changed``), except
``m124``, which removes the hot line hold for ``hot_line_fence_banks``, and ``m135`` to
``m137``, which were planted by hand in the grant holding register of ``lw_coh``. The store
buffer checker's ``a_drain_turn_owns_entry`` kills ``m063``, which swaps the two threads'
round robins and changes only the first turn after reset.

The table below is the outcome of the 129 rows as ``make mutants`` printed it in
``.ci/run`` on a clean clone of commit 9f23121, on eight cores. Of the 120 rows not proved
equivalent, 118 (98.3%) are killed. The target took 356 s.

============ ==== ========= ========== ======= ========== ====== ========
Unit         Rows Top-level Unit bench Checker Equivalent Waived Weakness
============ ==== ========= ========== ======= ========== ====== ========
atomics      13   8         0          3       2          0      0
array        10   3         4          1       2          0      0
coherence    12   3         1          7       0          1      0
store buffer 25   1         4          19      1          0      0
CSRs         3    1         2          0       0          0      0
DTLB         19   6         10         2       1          0      0
eviction     6    1         2          3       0          0      0
LSQ          22   11        5          4       2          0      0
MSHR file    13   2         3          6       1          1      0
load pipe    3    0         1          2       0          0      0
``lw_top``   3    3         0          0       0          0      0
all          129  39        32         47      9          2      0
============ ==== ========= ========== ======= ========== ====== ========

The only survivors that are not proved equivalent are ``m009`` and ``m015``, which are
waived (reasons in ``dv/mutants/resolved.tsv``). ``m065`` sets the DTLB's port 0 S2 valid at
reset and ``m101`` starts thread 0's fair-share window at 1 after reset. Neither reaches a port
unless a miss is presented in the first cycle after reset, and both are stopped by checker
assertions that the DTLB's S2 valids and the MSHR allocator's fair-share windows are clear
from the second cycle of reset.

``sc_no_lr`` was added for ``m050``, which sets thread 0's reservation at reset. Each thread
takes line 0 in M and then issues SC.W and SC.D to it with no LR since reset. The reference
model refuses every one of those SCs, and the test fails unless the model judged all four.
Row ``m035``, which drops the probe's ordering notification, is killed by ``order_probe``.

Row ``m124`` never starts the hot line hold and names ``hot_line_fence_banks``. ``make
mutants`` counts it as killed by a checker, because the store buffer checker's model of the
hold (``a_hold_keeps_other_thread_back``) stops the run in its first case. With
``+design_asserts_off`` the test's own check fails in 14 of the 224 cases, with the FENCE
accepted 77 to 158 cycles after the store's commit, all with the bank held 12 cycles in 13.
The bound assertion (``a_hot_line_bound``) leaves out the cycles in which a drain stage waits
for a bank grant. ``hot_line_fence`` passes on the row.

Random regression
-----------------

``make test`` runs each random test on one seed. ``make regress``, outside CI, runs every
random test of the top-level list on ``REGRESS_SEEDS`` seeds each (50 by default) from one
testbench build, and then runs ``make litmus``. The random tests are the lines whose name
starts with ``random_`` and equals their ``+test`` value, so a line kept for one failing
seed is not run again on 50 more. Seed k of a test listed with ``+seed=B`` is
``B*1000+k``. It is given to the generator (``+seed``) and to the simulator's random
initial state (``+verilator+seed`` in Verilator), so the run name alone repeats a run. The
runner prints every test's pass count and failing seeds, and exits non-zero when any seed
fails, a known issue included.

A failing seed is added to the test list as a line of its own named after the run, for
example ``random_s3_s303017 +test=random_s3 +seed=303017 +sim_seed=303017``, and to the
known-issue list. The runner takes ``+sim_seed`` off the arguments and uses it as the
simulator's seed in place of ``SEED``.

``tb_top`` skips the bound checkers' assertions until just after the first rising edge,
because a reset synchronizer whose output starts low gives its flops no reset edge in
simulation, so they clear only at that edge.

The core model stops dispatching a thread whose next ROB id would be 128 or more above its
oldest uncommitted one, the limit of the interface specification. ``random_a2_s606007`` is
kept in the test list for the seed on which that limit was found missing. The README gives
the counts of the last ``make regress``.

LSQ unit testbench
------------------

``tb_lsq`` drives ``lw_lsq`` alone and checks its dispatch, S1 and S3, store response,
commit, hand-off and order violation outputs every cycle against a model written from the
interface specification and the microarchitecture note (sections LSQ and load pipes,
Ordering notifications and Commit order). Two instances run, one with the default queues
and one with four LQ and four SQ entries per thread, so that wrap and full cases come
often. Each runs 14,000 cycles of weighted-random traffic in phases with two resets in
the middle, and then the directed cases.

The model keeps a flag and a held hazard per load:

* The store search flags at once the oldest younger load of the thread that has recorded
  an overlapping address and is not in S2 in the search cycle.
* A notification is applied in its cycle and the next. It matches loads in ISSUED or
  DONE and loads in S2 of either pipe, when an older load of the thread is not performed.
* A matched load in DONE is flagged at once. A matched load without its value takes a
  hazard, which a data answer in the same cycle or later turns into a flag and a replay,
  miss or exception answer drops.
* A load waiting for its late answer takes the hazard from the drain and atomic sources
  only, and its late answer turns it into a flag. Eviction and probe are ignored.
* A flagged load must be reported once on the order violation port in the cycle the model
  expects, and its commit is refused together with the younger slots of its thread.

From cycle 11,000 to 13,000 each source notifies in 12 percent of the cycles, and more
loads are answered miss or with an exception. Late answers come within 4 cycles in the
first half of that phase and within 40 in the second.

The held hazard cases reset the block for each case. Thread 0 holds an older load that is
never issued and a younger load Y, which is in S2 in cycle 0 and is answered in cycle 3.
After a miss, the late answer comes 1 or 4 cycles later. One notification of one source
names Y's line in cycle d, from cycle -2 to 6, or to 2 cycles after the late answer. There
are 192 cases, and the number of reports must match the table.

========================== ===================================================
Answer of Y                Y is reported when
========================== ===================================================
data                       d is -1 or later
replay or exception        never
miss, eviction or probe    d is the cycle of the late answer or later
miss, drain or atomic      d is 3 or later
========================== ===================================================

For the ordering rules the bench fails at its end when any of these counts is zero:

* store-load violations found in an entry and in S2
* loads flagged at once by a notification, and by its second cycle
* hazards dropped by a replay, by a miss and by an exception answer
* held hazards flagged by a data answer and by a late answer
* waiting loads that ignored an eviction, ignored a probe, took a drain notification and
  took an atomic notification

A drain or atomic notification of cycle 2 is applied again in cycle 3, where Y is answered
miss. We take that answer to drop the hazard, because the microarchitecture note lets an
answer decide the hazard of a notification in the answer's own cycle, and count Y as
waiting from cycle 4. The block agrees. In the same way a probe in the cycle of the late
answer flags Y in the next cycle, when Y is in DONE.

A copy of the tree from before the held hazard rule, run with this bench, failed in cycle
4 of the random traffic, where an issued load was reported at once. With the directed cases
moved ahead of the traffic, it failed on a load named by an eviction while in S2 and then
answered replay. The copy is not kept.

Stride prefetcher tests
-----------------------

The stride prefetcher is specified in the interface specification (section Stride
prefetcher). The tests below are written in ``dv/tb/tb_tests_pf.svh`` and listed in
``dv/tests/list.txt``. Every other test keeps both enables at their reset value, so the
tests that count acquires (``miss_refill``, ``coalesce``, ``store_miss_getm`` and others)
stay exact.

The prefetcher's training and request unit ``lw_pf`` has its own unit bench ``tb_pf``,
which compares its outputs every cycle with a model written from the microarchitecture
note (Stride prefetcher), through directed sequences for strides of +1, -1, +3 and -5
lines, page ends, DEGREE 1 to 8, LRU replacement, two events a cycle, a cleared enable,
full queues, requests that wait 32 cycles and reset, and a random phase of 60,000 cycles.
It fails when any of its 36 cover counters is zero. A copy of the bench whose model issues
from the highest entry instead of the lowest failed, first in the sequence with two events
on two pages.

The top-level tests judge the prefetcher at the ports. A GetS counts as unclaimed when no
load to its line had been issued and was still without its value in the cycle the L2 model
took the acquire. The directed tests flush nothing, so only a prefetch can send an
unclaimed GetS. The prefetch counters are read through the CSR port and judged against
these bounds:

* the sent counter is at least the number of unclaimed GetS and at most the number of GetS;
* the useful counter is at most the sent counter;
* a thread that issues no load reads zero in all three counters.

The argument ``+pf=<value>`` writes PF_CTRL through the CSR port after reset, reads it back
against the clamp rule of DEGREE, and prints the prefetch counters at the end of the test.
Every target test of the block runs a second time with ``+pf=8181`` (both enables set,
DEGREE 8), under the name of the test followed by ``_pf``, and is judged against the same
target as the run without it. These are ``hit_latency``, ``two_loads_per_cycle``,
``refill_bw``, ``isolation`` (thread 1's prefetcher is on through its storm),
``grant_fairness``, the seven ``store_throughput`` tests of the measured results,
``store_rate_12lines_words_loads`` and the four ``refill_stream`` tests.

The MSHR side of the prefetcher is exercised by ``tb_mshr`` and ``tb_mshr_small``. Their
model follows the interface specification (section MSHR accounting) and is compared
every cycle with the grant, the fair-share windows, the training events, ``pf_sent`` and
``inst_pf``. Directed phases cover a lone prefetch (installed, marked and acknowledged
with no target), a demand merge into a prefetch (one useful event), a first use at four
delays around the install (one of them in the install cycle), loads on both pipes in the
cycle of a prefetch's last beat, and refusals for a line held by an MSHR, by a fill
buffer or by a pipe's allocation in the same cycle, beside a store miss, at the floor
reserves, at the cap and by the fair-share window alone. They also check that neither a
refused prefetch nor a demand miss refused at its cap opens a window. Three random runs
of 4,000 cycles add prefetch requests to the mixed traffic. The bench fails when a
directed case is not reached. ``lw_mshr_checker`` adds ``a_floor_reserves_free`` (the free
MSHRs cover both floor reserves in every cycle until MSHR_FLOOR is written),
``a_prefetch_gets_only`` and ``a_prefetch_grant_alone``.

The same model holds the claim of the interface specification (section MSHR accounting).
At the start of each cycle it ends a standing claim whose line an MSHR or fill buffer
holds. Otherwise it allocates the claimant's line in the first MSHR that the floor and cap
rules leave to the thread, before it judges either pipe. That MSHR counts as a demand MSHR
in the occupancy check. Its acquire must be a GetS for the line with ``pf_sent`` low, and no
training event is raised for it. Misses to the line in the same cycle merge into it. When
both threads' claims are ready, the thread not allocated last goes first, and every
prefetch request of an allocation cycle is refused. Refusals in a cycle whose claim has just
been allocated start a new claim. The pipe 0 yield to an older pipe 1 miss is modelled and
checked on its own, since it does not depend on a claim.

We read three points of the rule as follows, and the RTL behaves the same in both benches:

* The allocation carries no access, so its acquire address is the line address with
  offset zero, as for a prefetch.
* A line is found held when an MSHR or fill buffer allocated in an earlier cycle holds it.
  The claim still stands for the Prefetch rule in that cycle.
* Before the first claim allocation after reset, thread 0 goes first.

Directed phases check the claim as listed below. Each fails when its event is not counted.

=========================== ==================================================================
Phase                       Scenario and check
=========================== ==================================================================
claim while away            thread 0 fills its cap with the L2 held and its claimant is
                            refused at the cap. A younger miss of the thread reaches S3 in
                            every cycle. The first MSHR that the thread frees must go to the
                            claimant's line, and its GetS must leave before the claimant is
                            issued again and merges
merge in allocation cycle   loads of both threads to the claimant's line reach S3 in the
                            allocation cycle, and both must merge
claim ended by a held line  thread 1 allocates the claimant's line, which must end the claim
                            with no allocation. A younger load refused later must become the
                            claimant and take the thread's next free MSHR
claim order                 one thread fills its cap and the other its floor, so that both
                            claims become ready in one cycle after the second thread's claims
                            have taken the freed MSHRs. The first thread must go first. Each
                            thread plays the first role once
prefetch in allocation      a thread 1 prefetch in the cycle of thread 0's claim allocation
                            must be refused for that allocation alone (16 MSHRs only, because
                            at 4 MSHRs the reserve refuses it as well)
=========================== ==================================================================

The claim order and prefetch phases raise MSHR_FLOOR to 6 at 16 MSHRs, so that the thread
at its cap drops below N/2 within the 16 cycles of its claim. Because claims take most MSHRs
that free while a window is open, the quota phase is repeated until a fair-share refusal is
seen, at most 8 times. A prefetch request refused only because its thread's claim stands is
counted but not required. It can happen only in a cycle in which the claim finds its line
held, because an unheld claim that the rules allow is allocated at once.

The model also keeps the store-miss hold of the same section as a 16-cycle count per
thread, set by a refused store miss whose line is not held and cleared by the thread's
store-miss allocation or held line. A store miss can be withdrawn after one refused cycle,
as the drain does. Six directed phases check it: a thread at its cap whose loads and
claim are refused while its store waits, and whose store takes the freed MSHR when offered
again; a hold that ends after 16 cycles with no second offer, after which the claim is
allocated in the next cycle; a load below the floor allocated during the hold; a prefetch
refused for the hold alone; a refusal for the hold that leaves the window closed, so the
other thread at N/2 takes the free MSHR; and a held line that ends the hold. The first
five fail on the RTL without the hold. A random run offers each store miss once.

Three deliberate test bugs, each applied to a copy of ``rtl/mshr`` and never to the
product, were run in ``tb_mshr`` and each made it fail:

=================================================== =============================================
Deliberate test bug                                 Failure seen
=================================================== =============================================
``inst_pf`` ignores a use in the install cycle      ``inst_pf`` 1 for a line already used
prefetch grant ignores the other thread's window    grant against the reference's window refusal
every demand refusal opens the window (cap too)     fair-share windows differ from the reference
=================================================== =============================================

============================ ===================================================================
Test                         Scenario and the check that judges it
============================ ===================================================================
pf_dense_stream              thread 0 loads every 8-byte word of 64 KiB in order, once with the
                             prefetcher off and once on at DEGREE 8, each over its own cold
                             region. The load rate counted from the loads' value cycles over the
                             middle three quarters of the stream must be at least 1.5 times that
                             of the off run. The off run must send no unclaimed GetS and leave
                             the counters at zero. In the on run every unclaimed GetS must lie in
                             the page of the farthest line loaded so far, beyond it by at most
                             DEGREE lines, the useful counter must rise, and the counter bounds
                             hold
pf_negative_stride           the same stream descending at DEGREE 6. Every unclaimed GetS must lie
                             in the page of the lowest line loaded so far, below it by at most
                             DEGREE lines. At least one unclaimed GetS, the useful counter must
                             rise, and the counter bounds hold
pf_victim_same_cycle         thread 0 allocates into way 0 only. Dirty line X sits in set 12,
                             lines 8 to 11 of its page train the prefetcher towards X at DEGREE
                             1, and a miss to Y in set 12 evicts X. Y's issue is swept over 45
                             offsets, from 34 cycles before to 10 after the last training load.
                             X must leave by exactly one ReleaseData and read back the stored
                             value. The L2 model's acquire checks (release pending, written since
                             its grant or granted in M, ReleaseData behind an outstanding
                             acquire) and the MSHR checker's ``a_acq_not_in_wbb`` and
                             ``a_acq_not_in_new_wbb`` judge every acquire. On its seed a
                             prefetch fetched X back after the write-back for Y issued 8 or
                             more cycles before the last training load, and none did from 7
                             cycles before on. Each early offset had Y reported once on the
                             order violation port, because the prefetch of X evicted Y before
                             the older training loads had their values
pf_merge_install             four misses to lines 0 to 3 of a page, one after another, train the
                             prefetcher at DEGREE 1, and its GetS for line 4 is held by the L2
                             model. A demand load of the beat that
                             comes last is issued with its S3 from three cycles before to four
                             after the cycle that beat is taken, on each pipe. With S3 at or
                             before that cycle it must be answered miss, after it data (or a bank
                             replay). The line is acquired once, the value matches the model and
                             the useful counter rises by exactly one. Offsets 0 and 1 must occur
pf_probe_cross_ton           as above, and a probe toN is sent while the prefetch GetS waits. The
                             answer must be ProbeAck keeping I, the grant must then answer the
                             acquire and be acknowledged, and a load of the line afterwards must
                             be answered data with the model's value, the useful counter rising
                             by exactly one. Four pages
pf_probe_cross_tos           the same with probe toS
pf_reserve_refusal           thread 1 (prefetcher off) misses without pause against a 48-cycle L2
                             and reaches its cap of 12 acquires outstanding. Thread 0 (DEGREE 8)
                             trains with four demand misses, three times, so that its prefetches
                             meet only its floor reserve. Thread 1's acquires outstanding must
                             stay above 8 in the 300 cycles after each training, where a
                             fair-share window of thread 0 would hold it to 8, and thread 0's
                             dropped counter must rise
pf_enable_clear              thread 0 streams at DEGREE 8 against a 60-cycle L2. Once six
                             unclaimed GetS have gone out, the stream pauses, PF_CTRL is cleared,
                             and thread 0's MSHR occupancy is read in the next cycle. The
                             unclaimed GetS after the write and the rise of the sent counter
                             after it must each be at most that occupancy, and from 100 cycles
                             after the write to the end of the resumed stream the sent and
                             dropped counters must not move
pf_reset_mid                 both threads load 8-byte words in order at DEGREE 8 against a
                             150-cycle L2, and the block is reset while two unclaimed GetS wait
                             for their grants. The
                             quiet check during reset, a load dispatched in the first cycle after
                             the release and answered 4 cycles after its issue, a CSR read in
                             that first cycle, PF_CTRL reading 0x4040 and the six prefetch
                             counters zero. A stream after the reset must draw an unclaimed GetS,
                             judged by the L2 model's checks
random_pf1 to random_pf4     the traffic of ``random_s1`` to ``random_s4`` with both enables set
                             and a DEGREE per thread drawn from the seed. Every check of the
                             reference model and the L2 model, the final image and the event
                             counters, the useful counter at most the sent counter per thread,
                             and the sum of the sent counters at most the GetS count
============================ ===================================================================

Each of the tests above was run once on a copy of the bench with one of its own checks
inverted or its expected value changed, and failed at that check. The copy is not kept.

The random tests train the prefetcher little, because their addresses are drawn at random
from a few lines per page. On their listed seeds they sent between 0 and 10 prefetches in
all and none was useful, so they judge the block's rules with the prefetcher on more than
the prefetcher itself. The directed tests carry the prefetcher's own checks.

Not covered yet
---------------

* Whether a probe met a locked line is inferred from its timing against the AMO's issue
  and answer. The lock itself is not visible at the ports. ``busy_replay`` requires a busy
  replay of each thread, but a design that skipped the replay for some loads and still
  returned an allowed value would pass it.
* ``hot_line_fence`` passes without the hot line hold as well, because its traffic does not
  bring about the drain timing in which one thread's entry is dropped turn after turn.
  ``hot_line_fence_banks`` reaches that timing only with the bank held 12 cycles in 13. A
  change of the drain's timing can move that period, and the test would then pass without
  the hold again while its drop count still passes.
* The ``store_progress`` bound is built from acquire-to-GrantAck times, and the block sends
  the GrantAck itself. A block that held its GrantAcks back would widen its own bound. The
  refusal of the store miss is not visible at the ports either. The test prints the
  acquires of the thread still open at the store's commit (12 in the runs so far, the cap
  at MSHR_FLOOR 4), which suggests that the store met a full set of MSHRs.
* The four seeds of ``store_progress`` draw nothing that moves a cycle (the stream, the
  store's place and the core's timing are fixed), and their runs print the same cycles.
  The late-replay and mixed variants differ by seed.
* In ``store_progress_mixed`` thread 0's prefetch counters read sent 0 and dropped 22 in
  every run so far, so the store-miss hold is checked with no prefetch MSHR among those the
  thread holds. A variant in which prefetches win MSHRs beside the stores is not written.
* ``lrsc_spin_probe`` stops at a watchdog of 200,000 cycles. The specification states no
  cycle bound for a spin of this size, only the per-probe wait of 128 cycles.
* An acquire of a line granted in E while its write-back is owed is caught by the write
  windows only when a window of the line opens after its last grant and closes before the
  acquire, or when the ReleaseData comes before the new grant. A write window that spans
  the new grant leaves the later ReleaseData unjudged, and the stale grant is then caught
  only through load values and the final image.
* Ordering-hazard reports are required only in the windows the ports show. After a clean
  eviction of a line that is not acquired again while the older load waits, a write by the
  other thread's SC or AMO, or for a load that may have read its own thread's stores, a
  missing report is caught only through CoRR and stale values reaching commit.
* The sum of both threads' CSB occupancy is not checked, because the two counters are read
  in different cycles.
* The probe and victim sweeps cover every offset around the drain, but which offset met the
  drain's read cycle or the MSHR's allocation cycle cannot be seen at the ports. The sweeps
  are judged by the change of answer across them.
* ``random_c1`` uses two lines per thread and makes few acquires, so it exercises little
  miss traffic beside the commit slot rule.
* The litmus shapes have no address, data or control dependencies, so preserved program
  order rules 9 to 13 are neither modelled nor run.
* The litmus L2 never holds a ReleaseData back on purpose while it probes the same line,
  and it sends the two GrantData beats back to back. Those cases are reached only through
  random back-pressure and in ``tb_top``.
* Every litmus access is 8 bytes and aligned. Mixed sizes on one location are not run.
* A probe that drops a write-back entry whose ReleaseData has not started cannot be told
  apart at the ports from a probe that takes the same dirty line from the cache, because
  both answer ProbeAckData. It is checked only for its consequences (no ReleaseData
  afterwards and the final image).
* The held hazard cases of ``tb_lsq`` run on thread 0 with one notification at a time.
  Thread 1 and several notifications of one line in one cycle are reached only in its
  random traffic.
* Line, branch and functional coverage are collected only in the Verilator runs of
  ``make test``. The simulator runs collect none.
* Line coverage counts source lines of procedural blocks and branch coverage the arms of
  ``if`` and of conditional operators. No expression or toggle coverage is collected, so a
  full table does not mean that every term of a condition has been seen both ways.
* Directed tests, unit testbenches and the litmus runs use simulator seed 1 and one
  generator seed each, in ``make regress`` as well. Only the random tests run on other
  seeds, so the directed scenarios never start from another random initial state.
* The bound checkers and the testbench's quiet check skip the first rising edge, so an
  output that is high on that edge alone is not caught.
* The core model keeps the ROB ids in flight of a thread within 128 of its oldest. Whether
  any run reaches that limit, where the age compare is tightest, is not measured.
* The reference model does not predict ``iss_ld_ready[1]``, so the refill cycle of the
  store micro-TLB and the first cycle a reissued store hits are checked only in the DTLB
  unit testbench, together with superpage entries, read permission for LR, and the clear
  on a context change. ``store_throughput_sv39`` only requires at least one refill
  cycle.

