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
store_throughput_narrow      the same with 4-byte stores that leave half of each word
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
* The multi-core litmus suite with four instances and the replay of Spike traces are not
  built. Only SB between the two threads and CoRR against a virtual core are run.
* The secondary miss that merges in the cycle the last grant beat is written is left to
  the random tests.
* A probe that drops a write-back entry whose ReleaseData has not started cannot be told
  apart at the ports from a probe that takes the same dirty line from the cache, because
  both answer ProbeAckData. It is checked only for its consequences (no ReleaseData
  afterwards and the final image).
* The testbench has been run in Verilator and in the simulator, without coverage
  collection in either.
