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
* Late answers. A load answered miss gets exactly one late answer, after its miss
  response, and none once it is flushed.
* Order violations. A report must name an uncommitted load of the thread, at most once,
  and never after a flush. In ``st_ld_violation`` every report must also be explained by an
  older overlapping store that resolved after the load took its address.
* Shared locations. Words written by another thread or by a virtual core are monotonic
  counters with one writer. Loads of them are checked for CoRR at commit and must not
  return a value that was never made visible. Litmus tests check their own outcome sets.
* Final image. At the end of every test all operations are committed, a FENCE per thread
  drains the committed stores, the link is left idle for 64 cycles, and the L2 probes
  every line it ever granted to N. The L2 image must then match the model byte for byte.
  A byte written by both threads must hold the last store of one of them.
* Counters. ``csr_regs`` and the random tests read the event counters after the drain and
  compare them with the responses counted on the ports. Occupancy counters must read zero
  when idle.

The L2 model flags as a protocol error: an acquire source reused before the last beat of
its grant, a second acquire for a line whose acquire is not fully granted, an acquire while
the line's ReleaseData is pending (unless a probe of that line is in flight), an Upgrade
for a line granted in E or M, ReleaseData for a line not held in E or M or with a reused
source, ProbeAckData for a line not held in E or M, a probe answer with no probe
outstanding or with the wrong param, a second beat out of order, and a GrantAck that
matches no finished grant by line address or carries another source. It also checks
that an acquire or release message, once valid, stays unchanged until it is taken, and
that a probe taken after the line's ReleaseData started is answered with ProbeAck only
after that ReleaseData completed. The L2 itself never
probes a line between its grant and the GrantAck, and grants a line again only after that
GrantAck.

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
                             warm lines, prints loads and stores per cycle, fails below 2.0
                             and 1.0
store_throughput_interleaved the same with stores cycling over four lines held in M, so each
                             commit meets a line whose buffer entry may be draining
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
coalesce                     96 committed stores to one held line commit, CSB occupancy reads
                             1, one GetM
drain_fairness               both threads commit store streams, each thread commits in every
                             512-cycle window, CSB occupancy per thread at most 12
sq_full_isolation            thread 1 fills its SQ half, thread 0 runs 400 operations with no
                             refused slot
lq_full_isolation            the same with the LQ half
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
isolation                    way masks 0xF0 and 0x0F, thread 0 hits on pipe 0 solo and beside a
                             thread-1 miss storm on pipe 1, fails below 95% or above 2 cycles
grant_fairness               two identical miss streams, 45% to 55% of grant beats per thread
                             in every full 2048-cycle window
tlb_sv39                     Sv39 pages and a 2 MiB page, permission, A, U and PPN faults,
                             SFENCE.VMA with a walk in flight, kept fault forgotten, thread 1
                             not walked again
random_s1 .. random_s4       random sizes and alignments on both threads with back-pressure,
                             adding virtual-core writes and probes (s2), fences, S/E/M grants
                             and flushes (s3), atomics and way mask and floor changes (s4)
============================ ===================================================================

Cover points
------------

Each directed test fails when its event did not happen, so the list below is enforced and
not only recorded: same-cycle store and load issue, same-cycle double miss, ReleaseData
presented for a dirty victim, ReleaseData completed before a crossing probe, an acquire in
flight when the crossing probe is sent, the Upgrade sent for an S line, thread 1 holding
a full queue half with a refused slot, a committed store waiting when reset is asserted,
and a walk in flight when SFENCE.VMA is sent. Random tests print their counts of order
violations, flushes and acquires.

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
``dv/tests/litmus_long.txt`` outside CI, with 150 iterations per shape and placement. In
``make test`` with two jobs on a loaded machine, each short run took 11 to 20 s and the
testbench build about three minutes. The
atomic shapes fail on this branch because the atomics unit is not built, and are listed
in ``dv/expected_fail.txt``.

Litmus results
~~~~~~~~~~~~~~

Every outcome of ``make litmus`` was allowed by the model. The table gives how often the
outcome that only a relaxed order explains was seen, out of 150 iterations per placement.
For CoRR it is the forbidden outcome. The fenced shapes never showed their forbidden
outcomes, which the run checks.

========== ============================ ============ ============
Shape      Outcome                      cross        pair
========== ============================ ============ ============
MP         r0=1 r1=0                    5            0
SB         r0=0 r1=0                    92           126
LB         r0=1 r1=1                    0            0
CoRR       r0=1 r1=0 (forbidden)        0            0
2+2W       x=1 y=1                      4            0
IRIW       r0=1 r1=0 r2=1 r3=0          0            0
========== ============================ ============ ============

Four relaxed outcomes are never reached, so the perturbation does not show that the
block may produce them:

* LB (r0=1 r1=1) in both placements. A store becomes visible only after it commits, and it
  commits after the older load of its thread, which needs that load's value first. We
  expect this outcome never to appear.
* IRIW (r0=1 r1=0 r2=1 r3=0) in both placements. It needs a reader's younger load to keep
  an old value while the line is taken away or written before the older load performs,
  which the ordering hazard report of the interface specification forbids. We expect it
  never to appear either.
* 2+2W (x=1 y=1) in the pair placement, where both writers share one L1. It needs both
  threads' stores to drain out of program order in overlapping windows.
* MP (r0=1 r1=0) in the pair placement, where writer and reader share one L1. An earlier
  build of the testbench, which drew the node order from the simulator's own generator,
  saw it twice in 150 iterations, so it is reachable but rare.

The planted bug ``m031`` (``dv/mutants/table.tsv``) drops the ordering notification of
probes. ``litmus_corr`` kills it: CoRR in the cross placement reads r0=1 r1=0 in iteration
1 of its fixed seed. The catch is rare. In 40 cross iterations per seed, seed 44 failed
twice and seeds 7 and 9 never, and the pair placement and CoRR with fences never failed.
No other shape was run against it. Before the first issue of a litmus access was delayed
at random, 60 iterations per placement of CoRR, and of MP and IRIW with fences, did not
catch it.

Not covered yet
---------------

* No functional coverage is collected. Bank replays, way choice, MSHR floor and cap, the
  write-back buffer share and bank fairness are not observed directly, only through the
  isolation and fairness figures.
* Atomics appear only in ``random_s4`` at a low rate. The SC after an eviction of its
  reservation by the other thread's refill is not built.
* Ordering-hazard reports after probes and evictions are accepted whenever they name a
  live load. Whether a required report is missing is caught only through CoRR and stale
  values reaching commit.
* The sum of both threads' CSB occupancy is not checked, because the two counters are read
  in different cycles.
* The replay of Spike traces is not built.
* The litmus shapes have no address, data or control dependencies, so preserved program
  order rules 9 to 13 are neither modelled nor run. The AMO and LR/SC shapes fail until the
  atomics unit lands.
* The litmus L2 never holds a ReleaseData back on purpose while it probes the same line,
  and it sends the two GrantData beats back to back. Those cases are reached only through
  random back-pressure and in ``tb_top``.
* Every litmus access is 8 bytes and aligned. Mixed sizes on one location are not run.
* The secondary miss that merges in the cycle the last grant beat is written is left to
  the random tests.
* A probe that drops a write-back entry whose ReleaseData has not started cannot be told
  apart at the ports from a probe that takes the same dirty line from the cache, because
  both answer ProbeAckData. It is checked only for its consequences (no ReleaseData
  afterwards and the final image).
* The testbench has been run in Verilator and in the simulator, without coverage
  collection in either.
