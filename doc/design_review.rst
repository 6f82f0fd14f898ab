Design review
=============

The plan was reviewed before design work, apart from its writing. The review worked
concrete cases through it and reported the faults it could show. A second reading of
the plan and the requirements added rows 14 to 18, and rows 23 and 24 were found after
the first RTL was integrated. Rows 19 to 22 come from the review of the pipelined drain, which
changed the architecture of the committed store buffer. That review was given the
requirements and the drain's written plan. Its findings arrived after the first RTL of
the drain had been written, and the plan and the RTL were both changed for them. Rows
25 to 28 come from the review of the plan's port timing and grant acceptance, which
replaced one port latency range at both corners and a grant ready that followed the
grant's source. Rows P1 to P5 come from the review of the stride prefetcher's plan,
before its RTL was written. Each
row gives the failing case, its severity, the fix or the reason for none, and the test
or run that covers it. A test marked "planned" does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A dirty victim waits in the write-back buffer with its ReleaseData unsent. A
       miss to the same line holds its acquire until ReleaseAck. A probe answers
       ProbeAckData and drops the release, so no ReleaseAck ever comes and the load
       hangs.
     - High (hang)
     - The MSHR waits until the write-back entry for its line has left for any
       reason. A dropped release frees its entry once ProbeAckData is sent.
     - ``dropped_release_pending_miss``, message model
   * - 2
     - SB with fences. A committed store still waits in the SQ, or enters the CSB at
       the end of the cycle, so the FENCE sees an empty CSB, commits, and a younger
       load reads stale data.
     - High (RVWMO)
     - FENCE, atomics and SFENCE.VMA commit only when the thread has no committed
       store in the SQ and no CSB entry.
     - ``fence_sb``, ``tb_lsq``
   * - 3
     - Thread 1 loads x twice. The younger load reads 0, thread 0's store to x drains,
       the older load reads 1. Nothing flags the younger load, and CoRR fails across
       the two threads.
     - High (RVWMO)
     - Every array write by one thread notifies the other thread's LQ like a probe.
     - ``corr_two_thread``
   * - 4
     - Two misses to different lines of one set in one cycle pick the same victim way
       from the same stale row. The second fill overwrites the first line after a
       store made it M.
     - High (data loss)
     - Victim choice reads the live state, one choice a cycle, and excludes every
       reserved way.
     - ``same_set_double_miss``, ``tb_evict``
   * - 5
     - The drain pins a way in the cycle a victim choice picks it from stale state.
       The refill later overwrites the committed store.
     - High (data loss)
     - A victim choice and a maintenance lookup on one set in one cycle resolve as
       choice first, and the lookup sees a miss. The victim leaves the array in the
       cycle it is chosen.
     - ``victim_pending_store``, ``tb_array``
   * - 6
     - Both threads spin on an LR/SC lock. Their LR holds overlap, and a probe from
       the lock owner is never served.
     - High (deadlock)
     - No LR hold is granted or renewed while a probe waits for the line. The
       holder's SC may still lock the line and ends the hold, and other locks wait
       for the probe, so a probe waits for at most one hold and one lock.
     - ``lrsc_spin_probe``, ``lrsc_probe``, ``tb_amo``, probe wait and hold
       assertions in ``lw_amo_checker``
   * - 7
     - A wrong-path load starts a walk for page P. The thread writes a new PTE and runs
       SFENCE.VMA, which finds no entry. The old walk returns and installs the stale
       translation.
     - High (security)
     - SFENCE.VMA marks the thread's walks in flight as stale and clears its kept
       fault.
     - ``tb_dtlb``, ``tlb_sv39``
   * - 8
     - Thread 0 hits one bank every cycle during thread 1's miss storm. Refill writes
       win after 8 cycles, and thread 0 keeps about 68% of its throughput.
     - Medium (target)
     - Each macro (bank and half of the ways) is arbitrated alone, and the isolation
       target is measured with way masks 0xF0 and 0x0F.
     - ``isolation``
   * - 9
     - Dispatch and commit were two slots wide for loads and stores together, so two
       loads and a store per cycle ran at two thirds of the rate.
     - Medium (target)
     - Three dispatch and three commit slots, two for loads and one for the store
       class.
     - ``two_loads_per_cycle``
   * - 10
     - Thread 1's dirty miss storm holds its write-back share, and thread 0's third
       miss with a dirty victim waits about 28 cycles for its MSHR.
     - Medium (target)
     - The MSHR is allocated without a write-back entry and holds only its acquire.
       Each thread is guaranteed ``min(MSHR_FLOOR, 4)`` write-back entries.
     - ``isolation``, ``tb_evict``
   * - 11
     - A store to a missing line commits, and a load of the same bytes then replays
       for over 30 cycles, where before the commit it would have forwarded in 4.
     - Medium (latency)
     - CSB bytes are merged per byte over array and fill data, and a load fully
       covered by its CSB entry answers in 4 cycles on a miss.
     - ``fwd_from_csb``
   * - 12
     - Thread 1 fills all target slots of the MSHR for line X. Thread 0, below its
       floor, misses on X and can neither merge nor allocate.
     - High (isolation)
     - A thread fills at most ``TARGETS - 1`` slots of one MSHR.
     - ``tb_mshr``
   * - 13
     - The flop tag and state arrays with three read ports come to about 53,000
       cells, past the limit for full-size layout.
     - Low (flow)
     - The full-size block, with all 16 macros, goes through layout in the stock
       ASAP7 flow. The first two attempts were ended for lack of memory on the shared
       machine near the end of clock tree synthesis. The third routed with no DRC
       violation and met setup, hold, recovery and removal at both corners, and the
       reduced build routed too ("Timing constraints", section Layout). The design
       of release 1.0 was laid out for sign-off ("Timing constraints", section
       Sign-off layouts). Its layout routes every net with no DRC violation and meets
       setup, hold, recovery and removal at both corners (hold +62.3 ps at WC and
       +37.0 ps at BC). Its routed netlist passed the eight netlist tests from unknown
       values.
     - ``make layout``, ``make gls``
   * - 14
     - A probe invalidates a line one cycle after a younger load read its tags. The
       load is still in its pipe, is not yet performed, and is not flagged. An older
       load later misses and returns the new value, so the older load sees new data
       and the younger old data. The same happens to a load waiting as an MSHR target
       when the other thread's drain writes the line after the install.
     - High (RVWMO)
     - The LQ holds a hazard on issued loads as well as performed ones until the load's
       answer, flags the load when the answer is data, applies each notification in its
       arrival cycle and the next, and matches the loads in S2 of both pipes. A load
       waiting as an MSHR target takes the hazard from the drain and atomic writes.
       A store target is written into a line only after every load target of its MSHR
       is answered, and the drain skips lines held by an MSHR.
     - ``tb_lsq``, ``corr_two_thread``
   * - 15
     - Thread 0 holds a partial-word CSB entry and thread 1 runs an AMO on the same
       8-byte word. The drain reads the word, the AMO locks and updates it, and the
       drain then writes the merged old bytes back, so the AMO is lost.
     - High (data loss)
     - A drain keeps its pin from lookup to its last write. An atomic may lock a line
       only while no drain holds a pin on it, and no drain starts on a locked line.
     - ``amo_partial_drain``, lock and pin exclusion assertion in
       ``lw_amo_checker``
   * - 16
     - The SQ of thread 0 is full. A FENCE in the store slot stalls while a younger
       load in the same cycle is accepted. The load issues with no FENCE in the SQ and
       reads stale data, and SB with fences fails.
     - High (RVWMO)
     - A slot is accepted only if every older slot of the same thread in that cycle is
       accepted.
     - ``tb_lsq``, ``sq_full_isolation``
   * - 17
     - A committed store waits in the SQ while the thread retires more than 128
       operations. A younger load's ROB id then compares as older, the forwarding
       search skips the store, and the load reads the old value.
     - High (data loss)
     - Loads and stores record each other's queue positions at dispatch. Every
       committed SQ entry is older than every uncommitted load, and the youngest older
       store is chosen by queue position.
     - ``tb_lsq``
   * - 18
     - The MSHR lifetime adds up to 32 cycles, not 30, and with two cycles before a
       replayed load takes the freed MSHR twelve MSHRs give 22.6 bytes per cycle, below
       the 24 required.
     - Medium (target)
     - At the last grant beat the line's address and targets move into its fill
       buffer, which is searched like an MSHR, and the MSHR frees at once. GrantAck is
       identified by the line address.
     - ``refill_bw``, ``tb_mshr``
   * - 19
     - A thread stores to one line at least once every four cycles for ever, with no
       FENCE. The line's entry is always the thread's newest and the thread is never
       quiet for four cycles, so the entry never drains and its stores never become
       visible to the other thread or to other harts.
     - Medium (liveness)
     - The newest entry's hold also ends when every byte is written or after 16 cycles
       as the newest entry.
     - ``tb_csb`` (steady store stream)
   * - 20
     - A filled store miss is dropped in D1 because its own MSHR holds the line, and
       that MSHR waits for the entry's write before its GrantAck, so neither moves.
     - Low (deadlock in the plan text)
     - A filled entry skips the MSHR check in D1 and keeps the same-line check against
       D2 to D5 and the miss stage.
     - ``tb_csb``, ``store_miss_getm``, ``store_miss_upgrade``
   * - 21
     - A store commits into an open entry in the cycle the drain closes it. If the mask
       were taken at that point while the data took the store, its word would be
       written without a read or not at all.
     - Low (plan text)
     - The store merges into the closing entry. The entry closes when D2 takes its way,
       D2 adds a same-cycle store's bytes to the mask it reads, and D4 reads the data
       from the entry registers two cycles later.
     - ``tb_csb`` (exactly-once and mask assertions, and the run must see a store merge
       in the closing cycle)
   * - 22
     - Both threads keep entries for one hot line, and D1 drops each thread's entry
       while the other's is in D2 to D5. When thread 1 stores to the line every cycle or
       every other cycle, its next entry can be ready the moment the last one frees and
       win the turn, so thread 0's entry is dropped at every retry. Thread 0's FENCE,
       atomics and SFENCE.VMA then wait for as long as thread 1 keeps storing.
     - High (isolation, possible hang)
     - An entry that D1 drops for the other thread's entry on its line holds the line.
       The other thread's entries for it are not picked, and the holding entry is
       picked first, until it has written. The interface specification bounds the wait
       of a FENCE behind such a store at 64 cycles from the store's commit.
     - ``hot_line_fence_banks`` (the other thread's loads hold a bank of the line, so its
       drain writes wait, and the test fails without the hold), ``hot_line_fence``,
       ``tb_csb`` (one thread storing to the line every 1 to 4 cycles with bank grant
       delays, and the hot line bound assertion), ``corr_two_thread``
   * - 23
     - Found in code review of the first integrated RTL. The core commits a flagged older
       load and a younger store of one thread in one cycle. The load is refused and the
       thread flushes from it, but the store slot was accepted, so a store from the
       squashed path reaches memory.
     - High (data corruption)
     - A commit slot is accepted only if every older slot of its thread in that cycle
       qualifies, as at dispatch, with the order taken from the queue positions recorded
       at dispatch.
     - ``commit_order``, ``random_c1``, ``tb_lsq``
   * - 24
     - Found in the first measurements of the integrated RTL. Stores cycle over four lines held in
       M. A commit to a draining entry waited, and the drain took one line at a time, so
       the block took 0.197 stores per cycle against one.
     - Medium (target)
     - The drain is pipelined with one pick a cycle, and a commit to a draining line
       opens a second entry that drains after the first (rows 19 to 22).
     - ``store_throughput_interleaved``, ``store_throughput_4lines``,
       ``store_throughput_12lines``, ``store_throughput_12lines_loads``,
       ``store_throughput_narrow``
   * - 25
     - Port delays counted from the tree's spread on
       both sides (the latest insertion delay added to every maximum and the earliest
       taken from every minimum, with the pin mid-tree) count the spread twice: an S1
       input path loses about 20 ps of setup, inputs at WC need about twice the tree's
       hold padding, and an input-to-output path pays the spread twice.
     - High (timing)
     - Port delays count from a register clock pin near the early end of the tree at
       both corners, with two one-sided offsets: the late one (latest insertion delay
       less the pin's arrival) on maximum inputs and minimum outputs, the early one
       (the pin's arrival less the earliest insertion delay) on minimum inputs and
       maximum outputs.
     - ``make synth`` and ``make layout`` under the new constraints: in layout attempt 5
       the worst S1 input path has +115.2 ps at WC (+8.3 ps in attempt 4), and 58,878
       hold buffers were inserted (79,391 in attempt 4). In attempt 6, the layout of
       release 1.0 by ``make pnr``, the worst S1 input path has +210.8 ps and 57,478 hold
       buffers were inserted
   * - 26
     - The offsets are typed in before any tree exists, and the flow takes one value
       for both corners. With the BC spread (34.1 ps) used, every WC input setup path
       would read 11 ps better than it is, and a later, wider tree would be timed as
       optimistically with nothing to flag it.
     - Medium (timing)
     - Each offset is the larger of the two corners' figures from the last layout, with
       a margin. The layout report prints each corner's earliest and latest insertion
       delay and the pin's arrival, and fails when an offset no longer covers them.
     - ``make layout`` (its report's check of the offsets at both corners), ``make
       port-ref`` on a small design
   * - 27
     - With every fill buffer busy, the first beat of a GrantData is held, and its
       second beat then waits on the channel with ready low, which the block never did
       before.
     - Low (protocol)
     - The second beat waits on the channel. The interface specification allows cycles
       between the two beats of a grant, which the testbench's L2 model already sent
       (``beat_gap``), and the message model runs the two beats with any gap between
       them. This keeps the holding register at one beat of 256 bits instead of two.
     - ``grant_hold_data``, ``make model``
   * - 28
     - A ReleaseAck held while no fill buffer is free would keep ready low for its
       handling cycle, so the next message would wait a cycle and the write-back entry
       would free a cycle later.
     - Low (performance)
     - Ready stays high in the cycle a held ReleaseAck or unexpected message is
       handled, because its kind is registered and it always leaves. A message taken in
       that cycle goes into the register behind it.
     - ``grant_hold_rack``, ``grant_hold_unexpected``, the agent's checker
       (``a_gnt_held_rack_next_cycle``)
   * - P1
     - A miss to Y chooses dirty line X as its victim in the cycle a prefetch for X
       looks X up. The lookup sees the reserved way as a miss, X's WBB entry is only
       being written, and no MSHR holds X, so a prefetch MSHR would send GetS for X
       before X's ReleaseData.
     - High (coherence, data loss)
     - The lookup drops a line chosen as a victim in its cycle, the WBB and victim check
       is made again in the allocation cycle, and every MSHR holds its acquire while a
       WBB entry holds its line, checked when the acquire is sent.
     - ``pf_victim_same_cycle`` (a sweep of 45 offsets, judged by the L2 model's
       acquire checks and the final image), the port checker (``a_req_not_victim``,
       ``a_req_not_in_wbb``), ``tb_pf_port``, ``make model`` (write-back entry and a
       targetless prefetch MSHR)
   * - P2
     - A demand load merges into a targetless prefetch MSHR in the cycle its last beat
       is installed. A rule "GrantAck at install when there is no target" would free the
       MSHR while the late port is busy, and the load would never be answered.
     - High (hang)
     - No special case. GrantAck waits for the install and every target, as for any
       MSHR.
     - ``pf_merge_install``, ``make formal`` (``mshr_target_pf`` and the covers of
       ``mshr_pf_cover``)
   * - P3
     - In a dense unit-stride stream, merges into prefetch MSHRs did not train, loads
       issued out of order reset the stride, and a DEGREE of 2 gave two lines of lead,
       so the prefetcher could not reach 1.5 times the load rate without it.
     - Medium (target)
     - The first merge or fill buffer read of a prefetch MSHR trains. A mismatching
       delta only lowers confidence. DEGREE resets to 4, and the acceptance run uses 8.
     - ``pf_dense_stream`` (1.55 times the rate without the prefetcher)
   * - P4
     - Thread 0's prefetch refused at thread 0's floor reserve would open thread 1's
       fair-share window, so thread 1 would fall to 8 MSHRs while 4 sat idle.
     - Medium (isolation)
     - Only a demand miss refused below its own cap opens the fair-share window.
     - ``pf_reserve_refusal``, ``tb_mshr``, ``make formal`` (``mshr_floor_pf``)
   * - P5
     - At 4 MSHRs and the reset floor the floor reserves leave no prefetch grant
       reachable, so a floor proof with a free prefetch request would pass without a
       prefetch ever being granted.
     - Medium (flow)
     - The prefetch floor proof runs at MSHR_FLOOR 1, with covers that a prefetch
       grant is reachable and that a demand miss below its floor follows one.
     - ``make formal`` (``mshr_floor_pf``, ``mshr_pf_cover``)
