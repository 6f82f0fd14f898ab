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
figures in the form of ``store_throughput`` and measure over the same steady window, which
starts 16 cycles after the first and ends 16 cycles before the last load value, or store
response when no loads run. The target is one 8-byte store per cycle, and two loads per cycle
where loads run beside the stores.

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
============================== =================================================================

Before the commit slot rule and the pipelined drain were built, ``commit_order`` and
``random_c1`` failed on the rule and the three new throughput tests on their figures (0.207,
0.416 and 0.379 stores per cycle). With both built, all of them pass. The other tests were
shown to fail for the reason they check by one deliberate test bug each, applied to a copy of
the testbench and never committed:

====================================== ================================ =====================
Deliberate test bug                    Test                             Failure seen
====================================== ================================ =====================
no SFENCE.VMA after the remap          ``utlb_sfence``                  stale word read back
no SFENCE.VMA after D is cleared       ``utlb_dirty``                   store done where the
                                                                        model expects a fault
L2 keeps its old copy on ProbeAckData  ``probe_during_partial_drain``,  L2 word differs from
                                       ``victim_takes_upgrade_way``,    the model
                                       ``store_miss_after_load_fill``
last grant beat with one byte flipped  ``merge_last_beat``              load value differs
                                                                        from the model
walker answers the next PPN            ``utlb_walk``                    load value differs
                                                                        from the model
====================================== ================================ =====================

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
testbench build about three minutes. The short AMO and LR/SC runs (``litmus_amo``,
``litmus_lrsc``) pass, and so do their long versions in ``make litmus``.

Litmus results
~~~~~~~~~~~~~~

Every outcome of ``make litmus`` was allowed by the model. The table gives how often the
outcome that only a relaxed order explains was seen, out of 150 iterations per placement.
For CoRR it is the forbidden outcome. The fenced shapes never showed their forbidden
outcomes, which the run checks.

========== ============================ ============ ============
Shape      Outcome                      cross        pair
========== ============================ ============ ============
MP         r0=1 r1=0                    1            2
SB         r0=0 r1=0                    94           123
LB         r0=1 r1=1                    0            0
CoRR       r0=1 r1=0 (forbidden)        0            0
2+2W       x=1 y=1                      7            0
IRIW       r0=1 r1=0 r2=1 r3=0          0            0
========== ============================ ============ ============

Three relaxed outcomes are never reached, so the perturbation does not show that the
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

The planted bug ``m035`` (``dv/mutants/table.tsv``) drops the ordering notification of
probes. ``litmus_corr`` kills it: CoRR in the cross placement reads r0=1 r1=0 in iteration
1 of its fixed seed. The catch is rare. In 40 cross iterations per seed, seed 44 failed
twice and seeds 7 and 9 never, and the pair placement and CoRR with fences never failed.
No other shape was run against it. Before the first issue of a litmus access was delayed
at random, 60 iterations per placement of CoRR, and of MP and IRIW with fences, did not
catch it.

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

Before ``make regress`` existed, every top-level test ran on simulator seed 1. On most
other seeds every random test stopped at the first rising edge, before reset was
released, on a reset assertion of a bound checker (in the CSB or the DTLB). A reset
synchronizer whose output starts low gives its flops no reset edge in simulation, so they
clear only at that first edge. ``tb_litmus`` already skipped the checkers there, and
``tb_top`` now does the same.

``make regress`` with ``JOBS=3`` gave the counts below for the random tests. They ran
before the ROB id limit described next was added to the core model. The failing seed
passes with it and stays in the test list as ``random_a2_s606007``, and the other seeds
have not been run again since.

============ ===== ======
Test         Seeds Passed
============ ===== ======
random_s1    50    50
random_s2    50    50
random_s3    50    50
random_s4    50    50
random_a1    50    50
random_a2    50    49
random_c1    50    50
============ ===== ======

Seed 606007 of ``random_a2`` failed on a testbench fault, and fails the same way on
simulator seed 1. An atomic of thread 0 waited at the head for the stores ahead of it to
drain, while random flushes behind it each restarted the core model's ROB ids one above
the flushed id. The thread then had ids 22 to 174 in flight, more than the 128 operations
the interface specification allows, so the block and the model squashed different entries
on a flush from id 25 and the next SQ index differed. The core model now stops dispatching
a thread whose next id would be 128 or more above its oldest uncommitted one.

The litmus part of that run did not build, because the shared disk was full at the time.
``make litmus`` was then run on its own with the ROB id limit in place, and all 14 long
runs passed. The litmus results above come from that run.

Not covered yet
---------------

* No functional coverage is collected. Bank replays, way choice, MSHR floor and cap, the
  write-back buffer share and bank fairness are not observed directly, only through the
  isolation and fairness figures.
* Whether a probe met a locked line is inferred from its timing against the AMO's issue
  and answer. The lock itself is not visible at the ports. Busy replays are counted and
  printed by ``probe_locked_line`` but not required.
* ``amo_partial_drain`` does not measure whether the AMO and the drain actually met on
  the word. The lock and pin exclusion itself is asserted in every top-level test.
* ``lrsc_spin_probe`` stops at a watchdog of 200,000 cycles. The specification states no
  cycle bound for a spin of this size, only the per-probe wait of 128 cycles.
* Ordering-hazard reports after probes and evictions are accepted whenever they name a
  live load. Whether a required report is missing is caught only through CoRR and stale
  values reaching commit.
* The sum of both threads' CSB occupancy is not checked, because the two counters are read
  in different cycles.
* Whether a secondary miss merged at a given cycle is seen only through its answer (miss and
  a late answer, or data). ``merge_last_beat`` shows offset 0, but which cycle the array
  write takes inside the block is not visible at the ports.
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
* The testbench has been run in Verilator and in the simulator, without coverage
  collection in either.
* Directed tests, unit testbenches and the litmus runs use simulator seed 1 and one
  generator seed each, in ``make regress`` as well. Only the random tests run on other
  seeds, so the directed scenarios never start from another random initial state.
* The bound checkers and the testbench's quiet check skip the first rising edge, so an
  output that is high on that edge alone is not caught.
* The core model keeps the ROB ids in flight of a thread within 128 of its oldest. Whether
  any run reaches that limit, where the age compare is tightest, is not measured.
* The reference model does not yet apply the commit slot ordering rule of the interface
  specification, and no directed test commits a flagged load together with a younger
  store of its thread. Random tests pair load and store commits of one thread only in
  the throughput runs. The rule is checked in the LSQ unit testbench, whose core model
  presents younger operations behind a flagged load or a FENCE that may be refused, and
  by the LSQ checker, which orders the slots from each store's LQ position at dispatch.
* The reference model does not predict ``iss_ld_ready[1]``, so the refill cycle of the
  store micro-TLB and the first cycle a reissued store hits are checked only in the DTLB
  unit testbench, together with superpage entries, read permission for LR, and the clear
  on a context change. ``store_throughput_sv39`` only requires at least one refill
  cycle.
