Leeward-LSU interface specification
===================================

Leeward-LSU is the load-store unit and L1 data cache of a two-thread RV64GC core.
The core hands it memory operations in program order at dispatch, issues them out of
order, and commits them in order. The block answers loads in four cycles on a hit,
keeps committed stores until they are written into a line held in M, and keeps the
cache coherent with an inclusive L2 over four channels. This note specifies what is
seen at the ports and registers. A testbench and a reference model can be written
from it alone.

Conventions
-----------

* One clock ``clk``, rising edge. One active-low reset ``rst_n``, asserted
  asynchronously and released inside the block through a two-flop synchronizer.
* A transfer on a valid/ready pair happens in a cycle where both are high. Unless a
  port says otherwise, ready may depend on valid and on the other inputs of the same
  cycle, and valid must not depend on ready. On the L2 channels a sender that has
  raised valid keeps it, with the same message, until the transfer.
* Ports without a ready (responses, order violation, late response, probe answers
  inside the block) must be taken by the receiver in the cycle they are valid.
* Per-slot fields of a multi-slot port are packed with slot 0 in the low bits
  (for example ``disp_ld_rob[ROB_W-1:0]`` is slot 0).
* Threads are numbered 0 and 1. ``thread`` fields are one bit.
* A ROB id is ``ROB_W`` bits: a ``ROB_W-1``-bit index and a wrap bit in the top bit.
  Id ``a`` is older than id ``b`` of the same thread when the indices differ and
  ``(a.index < b.index) == (a.wrap == b.wrap)``. The core keeps at most
  ``2**(ROB_W-1)`` operations of a thread in flight.
* An LQ or SQ index names an entry inside its thread's half of the queue.

Parameters
----------

========================= ======= ==================================================
Parameter                 Default Meaning
========================= ======= ==================================================
LQ_ENTRIES                32      load queue entries per thread
SQ_ENTRIES                24      store queue entries per thread
CSB_ENTRIES               16      committed store buffer entries, shared
CSB_THREAD_MAX            12      CSB lines one thread may hold
MSHRS                     16      miss status holding registers, shared
TARGETS                   8       targets per MSHR
FILL_BUFFERS              4       line fill buffers
WBB_ENTRIES               8       write-back buffer lines
WBB_THREAD_MAX            6       write-back lines one thread may hold
SETS                      64      cache sets (8 ways, 64-byte lines)
TLB_ENTRIES               32      DTLB entries
PA_W                      44      physical address width
ROB_W                     8       ROB id width
ASID_W                    16      address space id width
========================= ======= ==================================================

Index widths are ``$clog2`` of the entry counts. ``SRC_W`` is the larger of the MSHR
and write-back index widths.

Encodings
---------

The names below are localparams of the shared include file (``lw_defs.vh``).

============= ===== ===================================================================
Field         Value Meaning
============= ===== ===================================================================
size          0..3  1, 2, 4 or 8 bytes
store op      0     store
              1     FENCE (any kind is treated as FENCE RW,RW)
              2     LR
              3     SC
              4     AMO (function in ``disp_st_amo_func``)
AMO function  0..8  SWAP, ADD, XOR, AND, OR, MIN, MAX, MINU, MAXU
store pos     0     store is older than both load slots of its thread
              1     store is after load slot 0 and before load slot 1
              2     store is younger than both load slots
                    The store is younger than load slot k exactly when the value is
                    above k. A slot of the other thread is passed over.
load kind     0     data
              1     miss (data follows on the late port)
              2     replay (cause in ``ld_rsp_cause``)
              3     exception (cause in ``ld_rsp_cause``)
store kind    0     done
              2     replay (cause tlb_miss)
              3     exception
replay cause  0     tlb_miss
              1     bank
              2     mshr_quota
              3     order
              4     fwd_partial
              5     busy (line locked by an atomic)
exception     0     misaligned (the access crosses a 64-byte line)
              1     access fault
              2     page fault
late kind     0     load data
              1     atomic result
============= ===== ===================================================================

Core ports
----------

Dispatch
~~~~~~~~

================== === ============= =====================================================
Signal             Dir Width         Meaning
================== === ============= =====================================================
disp_ld_valid      in  2             load slot valid
disp_ld_thread     in  2             thread of each load slot
disp_ld_rob        in  2*ROB_W       ROB id
disp_ld_size       in  2*2           size
disp_ld_signed     in  2             sign-extend the result
disp_ld_ready      out 2             slot accepted when valid
disp_ld_lq_idx     out 2*LQ_IDX_W    LQ index given to the load, same cycle
disp_st_valid      in  1             store slot valid
disp_st_thread     in  1             thread
disp_st_rob        in  ROB_W         ROB id
disp_st_op         in  3             store op
disp_st_amo_func   in  4             AMO function
disp_st_size       in  2             size
disp_st_pos        in  2             place among the same-thread load slots
disp_st_ready      out 1             slot accepted when valid
disp_st_sq_idx     out SQ_IDX_W      SQ index given, same cycle
================== === ============= =====================================================

Operations of one thread are dispatched in program order. In one cycle, load slot 0
is older than load slot 1, and ``disp_st_pos`` places the store slot among the load
slots of the same thread. Slots of different threads are unordered.

A slot is accepted when its thread has a free entry in the queue it needs, counting
entries taken by older same-thread slots of that cycle, and every older slot of the
same thread presented in that cycle is accepted too. A thread that lacks room stalls
only its own slots. Indices are given in allocation order, so the LQ and SQ indices of
a thread advance by one per accepted operation and wrap at the queue size.

Load issue and response
~~~~~~~~~~~~~~~~~~~~~~~

================== === ============= =====================================================
Signal             Dir Width         Meaning
================== === ============= =====================================================
iss_ld_valid       in  2             issue on pipe 0 and pipe 1
iss_ld_thread      in  2             thread
iss_ld_lq_idx      in  2*LQ_IDX_W    LQ index
iss_ld_base        in  2*64          base register
iss_ld_offset      in  2*12          signed offset
iss_ld_ready       out 2             pipe takes an issue
ld_rsp_valid       out 2             response of each pipe
ld_rsp_thread      out 2             thread
ld_rsp_rob         out 2*ROB_W       ROB id of the load
ld_rsp_lq_idx      out 2*LQ_IDX_W    LQ index
ld_rsp_kind        out 2*2           load kind
ld_rsp_cause       out 2*3           replay cause or exception
ld_rsp_data        out 2*64          result, sign- or zero-extended to 64 bits
================== === ============= =====================================================

A load issued in cycle t on a pipe answers on the same pipe's response port in cycle
t+4, exactly, unless it is flushed first. ``iss_ld_ready[0]`` is high in every cycle
after reset. ``iss_ld_ready[1]`` is low only in the cycles in which the store
micro-TLB reads the DTLB (see the thread context section). The address is ``base + offset``. A load
may be issued again after a replay, as often as the core likes, and a replayed load
keeps its LQ entry. An issue to an LQ entry that holds no load is ignored, gives no
response and sets the core interface bit of STATUS.

The outcome is the first that applies:

#. exception misaligned, when the access crosses a 64-byte line (accesses that are
   misaligned inside a line are performed normally);
#. page or access fault from translation, then replay tlb_miss;
#. replay order, when an older FENCE of the thread is not yet committed, or an older
   LR, SC or AMO of the thread has not yet had its late answer;
#. replay fwd_partial, when the youngest older store of the thread that overlaps the
   load does not cover every byte of it;
#. data from that store, when it covers every byte;
#. replay busy, when the line is in the cache and locked by an atomic;
#. data, when the line is in the cache (any of S, E, M) and the load won its banks.
   Replay bank when it did not;
#. data, when the line is missing but every byte is in the thread's committed store
   buffer, or in a fill that has already received the bytes' beat;
#. replay fwd_partial, when the thread's committed store buffer holds some of the
   bytes and the rest has not arrived in a fill;
#. miss, when the load was merged into or allocated an MSHR. Its data comes on the
   late port;
#. replay mshr_quota, when neither an MSHR nor a target slot was available within the
   thread's share.

Committed stores of the load's own thread that are still in the block are merged per
byte over the cache data, so a load sees every older store of its own thread. It
never sees the other thread's committed stores before they are written into the line.

Bank conflicts between the pipes and between a pipe and background traffic are
resolved inside the block. Two loads on different banks never make each other replay.
A load also replays bank when an atomic's access, or a refill, drain, write-back or probe
access that has waited 8 cycles, takes one of its macros. The core should expect bank
replays when two loads in one cycle use the same bank, or the same bank pair, of the
same half of the ways.

Store issue and response
~~~~~~~~~~~~~~~~~~~~~~~~

================== === ============= =====================================================
Signal             Dir Width         Meaning
================== === ============= =====================================================
st_iss_valid       in  1             issue of a store, LR, SC or AMO
st_iss_thread      in  1             thread
st_iss_sq_idx      in  SQ_IDX_W      SQ index
st_iss_base        in  64            base register
st_iss_offset      in  12            signed offset
st_iss_data        in  64            store data (low bytes for smaller sizes)
st_iss_ready       out 1             issue taken
st_rsp_valid       out 1             response
st_rsp_thread      out 1             thread
st_rsp_rob         out ROB_W         ROB id
st_rsp_sq_idx      out SQ_IDX_W      SQ index
st_rsp_kind        out 2             store kind
st_rsp_cause       out 3             replay cause or exception
================== === ============= =====================================================

A store is issued once with its address and data, and answers in cycle t+3. Done
means the address and data are in the SQ. A replay (tlb_miss) asks the core to issue
it again. A store crossing a 64-byte line takes the misaligned exception. FENCE is
never issued. LR, SC and AMO are issued only when they are the oldest uncommitted
operation of their thread, and their results come on the late port.

When a store's address becomes known, every younger load of its thread that has
already obtained its address and overlaps the store's bytes has read a stale value.
The oldest such load is reported on the order violation port and will not be
committed. This includes a load in the same address cycle as the store.

Late response
~~~~~~~~~~~~~

================== === ============= =====================================================
Signal             Dir Width         Meaning
================== === ============= =====================================================
late_valid         out 1             a late answer
late_kind          out 1             late kind
late_thread        out 1             thread
late_rob           out ROB_W         ROB id
late_lq_idx        out LQ_IDX_W      LQ index (load data), zero on an atomic result
late_sq_idx        out SQ_IDX_W      SQ index (atomic result)
late_data          out 64            result, sign- or zero-extended
================== === ============= =====================================================

Every load answered miss receives exactly one late answer, unless it is flushed
first, in which case it receives none. Late answers come in any order.

Atomics
~~~~~~~

LR, SC and AMO travel through the store slot. The core issues one only when it is the
oldest uncommitted operation of its thread, and never flushes it once issued, unless it
was answered with an exception. Every atomic acts as if both aq and rl were set.

The store response in cycle t+3 reports translation and alignment only. Done means
the atomic was taken and its result will come on the late port with ``late_kind``
atomic, ``late_sq_idx`` and ``late_rob``. Replay tlb_miss asks for a new issue, and no
result follows. An exception ends the atomic, and no result follows. The checks are,
first match wins:

#. misaligned, when the address is not a multiple of the size (W is 4 bytes, D 8);
#. page or access fault from translation. LR is checked as a load (R, or X with MXR).
   SC and AMO are checked as a store (W and D). The U, SUM, A and PPN range rules are
   those of loads and stores;
#. replay tlb_miss.

An atomic answered with an exception or a replay does not execute, and the thread's
reservation stays as it was. A taken atomic executes once the thread has no committed store left in the block. The
block then obtains the line in M (by GetM when it is missing, by Upgrade when it is
held in S), reads and writes the addressed word, and answers. The late answer comes after the
write, so the line is no longer locked by that atomic. The commit of an LR, SC or AMO
is accepted only after its late answer. A commit presented in the cycle of the late
answer may be accepted.

============ ============================================================================
Operation    Late data
============ ============================================================================
LR.W, LR.D   the word read, W sign-extended
SC.W, SC.D   0 when the store was performed, 1 when it failed and wrote nothing
AMO          the old value of the word, W sign-extended. Memory gets the operation of
             the old value and the low ``size`` bytes of ``st_iss_data``. MIN and MAX
             compare signed, MINU and MAXU unsigned, at the operation's size.
============ ============================================================================

An AMO function value above 8 is performed as SWAP. When both threads have an atomic
ready to execute, they take turns.

Reservations
~~~~~~~~~~~~

Each thread has one reservation, on a 64-byte line. LR sets it on its line. SC
succeeds when the thread's reservation is valid, names the SC's line, and the line is
still held in M, and fails otherwise. Every SC clears the reservation of its thread, whether it
succeeds or fails. An SC that finds no valid reservation for its line, or finds the
line missing or not in M, fails without acquiring the line. The reservation is also
cleared by:

* a probe of the line, toS or toN;
* an eviction of the line, also one caused by the other thread's refill;
* a write to the line by the other thread (a drained store, a store target, an SC or
  an AMO).

An LR holds its line against probes until the thread's next SC executes, or for 64
cycles, whichever ends first. The 64 cycles count from the cycle the reservation is
set, and the SC ends the hold when it answers. A hold is never granted or renewed
while a probe waits for that line, so a probe waits for at most one hold. For these
rules a probe waits for its line from the cycle the block takes it until its answer,
and a probe to a line the block does not hold does not wait. An SC that executes
during its thread's hold therefore loses its reservation only to a write by the other
thread or to an eviction.

Line lock
~~~~~~~~~

An atomic locks its line from the read of the word to its write, at most 64 cycles.
An LR locks it for its read. While the line is locked a probe to it waits, it is
never chosen as a victim, and a load of either thread that hits it replays with cause
busy. No lock starts on a line that a probe waits for, except the lock of an SC whose
thread holds the line, which ends that hold. A probe therefore waits for at most one
hold and one lock, 128 cycles in all, before the block starts to answer it.

Atomics of the two threads execute one at a time. An atomic and a drained store of the
other thread to the same 8-byte word never mix bytes: each is performed whole, in some
order, and both results survive.

Order violation
~~~~~~~~~~~~~~~

=============== === ======= ==========================================================
Signal          Dir Width   Meaning
=============== === ======= ==========================================================
ordv_valid      out 1       a load must be re-executed
ordv_thread     out 1       thread
ordv_rob        out ROB_W   ROB id of the load; the core flushes from it and re-executes
=============== === ======= ==========================================================

A load is reported in two cases: a store-load violation as above, and an ordering
hazard. The second arises when a line is taken away by a probe or an eviction, or
written by the other thread's store, and a load of the same thread to that line has
already obtained its value while an older load of its thread has not. A load may also
be reported when it reads the line in the two cycles after the change, or when it read
the line before the change while an older load of its thread was not yet answered. Each
load is reported at most once. Its commit is refused (``cmt_ld_ready`` low for it) until
the core flushes it.

Commit
~~~~~~

================== === ============= =====================================================
Signal             Dir Width         Meaning
================== === ============= =====================================================
cmt_ld_valid       in  2             load commit slots
cmt_ld_thread      in  2             thread
cmt_ld_lq_idx      in  2*LQ_IDX_W    LQ index
cmt_ld_ready       out 2             commit accepted
cmt_st_valid       in  1             store-class commit slot
cmt_st_thread      in  1             thread
cmt_st_sq_idx      in  SQ_IDX_W      SQ index
cmt_st_ready       out 1             commit accepted
================== === ============= =====================================================

Loads commit in program order. A load may be committed once it has its data. A
commit of a load that is not the thread's oldest is ignored and sets the core interface
bit of STATUS. Stores, FENCE, LR, SC and AMO commit in program order through the
store slot. A committed store still counts as committed while it waits inside the
block.

The slots of one thread presented in one cycle must be that thread's oldest
uncommitted memory operations, one after another in program order. Slots of different
threads are unordered. Within a thread, load slot 0 is older than load slot 1, and a
load slot is older than the store slot when its load was dispatched before the
store-class operation, in an earlier cycle or in the same cycle as placed by
``disp_st_pos``. The commit port carries no order of its own. The block takes it from
the queue positions it gave at dispatch.

A slot qualifies on its own as follows:

* a load slot, unless the block has flagged the load for a report on the order
  violation port (the report comes in the cycle the load is flagged or later, and no
  later than the cycle after its first refusal unless an older flagged load of the
  thread is still unreported, whose report comes first);
* the store slot holding a store, always;
* the store slot holding a FENCE, when the thread has no committed store left in the
  block;
* the store slot holding an LR, SC or AMO, when the thread has no committed store left
  in the block and the atomic has had its late answer.

A commit slot is accepted when it qualifies and every older slot of its thread
presented in the same cycle qualifies too. A slot that does not qualify is therefore
refused together with every younger slot of its thread in that cycle, and the other
thread's slots are not affected. For example, a flagged load in slot 0 and the next
operation of its thread, a store, in the store slot are both refused, and the store
does not become committed. The core presents refused slots again in a later cycle, or
flushes them.

Store rate
~~~~~~~~~~

Committed stores leave the SQ for the block's store buffer at up to one per cycle.
These rates hold in a steady window, for stores of one thread to lines held in M, alone
and beside two loads per cycle on bank-disjoint hits:

============================================ ===========================
Stores                                       Sustained rate
============================================ ===========================
8-byte stores, cycling over 4 lines          one store per cycle
8-byte stores, cycling over 12 lines         one store per cycle
Narrower stores that need a read (see below) one store every two cycles
============================================ ===========================

A store narrower than 8 bytes needs a read when its 8-byte word is not filled by other
stores of its thread before it is written. The word is then read, merged and written
whole, because the data macros have no byte write. Two entries whose words share a
bank and a half of the ways take two accesses of one macro each, which sets the lower
rate. Narrow stores that fill whole words before they are written, such as a
unit-stride stream, count as 8-byte stores. Stores to lines not held in M wait for
their fill, and their rate is set by the L2.

Flush
~~~~~

================== === ============= =====================================================
Signal             Dir Width         Meaning
================== === ============= =====================================================
flush_valid        in  1             squash
flush_thread       in  1             thread
flush_rob          in  ROB_W         first ROB id squashed
================== === ============= =====================================================

A flush squashes every load and every uncommitted store-class operation of the thread
whose ROB id is ``flush_rob`` or younger. From the next cycle on no response, late
answer or order violation comes out for them. Their queue entries are free, and the
next dispatch of the thread reuses the indices from the first squashed entry on. A
dispatch slot of the flushed thread is refused in the flush cycle.
Committed stores, the other thread and an issued atomic not answered with an exception
are never touched. A fill
that a squashed load started still completes and the line is installed.

Thread context, SFENCE.VMA and page walker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================== === ============= =====================================================
Signal             Dir Width         Meaning
================== === ============= =====================================================
ctx_satp_mode      in  2*4           satp.MODE per thread (0 Bare, 8 Sv39)
ctx_asid           in  2*ASID_W      ASID per thread
ctx_priv           in  2*2           privilege per thread (0 U, 1 S, 3 M)
ctx_sum            in  2             mstatus.SUM per thread
ctx_mxr            in  2             mstatus.MXR per thread
sfence_valid       in  1             SFENCE.VMA request
sfence_thread      in  1             thread
sfence_asid_valid  in  1             rs2 was not x0
sfence_asid        in  ASID_W        ASID
sfence_va_valid    in  1             rs1 was not x0
sfence_va          in  64            virtual address
sfence_ready       out 1             SFENCE.VMA done
ptw_req_valid      out 1             walk request
ptw_req_ready      in  1             walker takes it
ptw_req_thread     out 1             thread
ptw_req_asid       out ASID_W        ASID
ptw_req_vpn        out 27            Sv39 VPN
ptw_rsp_valid      in  1             walk answer
ptw_rsp_thread     in  1             thread
ptw_rsp_ppn        in  44            leaf PPN
ptw_rsp_level      in  2             0 for 4 KiB, 1 for 2 MiB, 2 for 1 GiB
ptw_rsp_perm       in  8             PTE bits D A G U X W R V
ptw_rsp_fault      in  2             0 none, 1 page fault, 2 access fault
================== === ============= =====================================================

The context is static while the thread has memory operations in flight. Committed
stores still in the block do not count. They keep their translation. The block
registers it, so a change applies to operations issued from the next cycle on. In Bare
mode and in M-mode the physical address is the virtual address, and an address with bits
set above ``PA_W`` takes an access fault. In Sv39 a load that misses the DTLB replays
with tlb_miss and a walk request is sent, at most one per thread at a time. The
walker answers every request once. A leaf answered without fault has V set and never W
without R. Permissions follow the privileged architecture:
R for loads (X is enough with MXR), W and D for stores, U pages only in U-mode or in
S-mode with SUM, A must be set. A PPN with bits set above the physical address takes
an access fault. Faults are not cached. The block keeps the thread's last fault and
delivers it to the next access to that page.

SFENCE.VMA completes (``sfence_ready`` high while valid) once the thread has no
committed store left in the block. It invalidates that thread's entries matching the
ASID (global entries are kept when an ASID is given) and the address, discards the
answers of that thread's walks already in flight, and forgets the kept fault. The
other thread is never affected.

Stores translate through a 4-entry store micro-TLB, tagged by thread and ASID, which
is refilled from the DTLB through the lookup port of load pipe 1. It applies the
same checks as the DTLB (W and D, U with SUM, A, the PPN range) and delivers the
thread's kept fault in the same way. In Sv39 the store port behaves as follows:

* A store issued in cycle t with a canonical address, whose page is not in the
  micro-TLB and has no kept fault, replays with tlb_miss (or takes the misaligned
  exception when it crosses a line). In cycle t+2 the micro-TLB reads the DTLB, and
  ``iss_ld_ready[1]`` is low for that one cycle. This holds for every such store, also
  one that is flushed or crosses a line.
* A store of the same thread to the same 4 KiB page number (VA bits 38:12) issued in
  cycle t+1, t+2 or t+3 after such a store also misses and replays, and takes no cycle
  of pipe 1.
* If the DTLB holds the page in cycle t+2, a store of the thread to that page issued in
  cycle t+4 or later finds it in the micro-TLB, until a later refill replaces the
  entry or a clear below removes it. An entry covers the whole page of the DTLB entry it
  was refilled from (4 KiB, 2 MiB or 1 GiB).
* If the DTLB misses too, a walk request is sent as for a load. Once the walk has been
  answered, the next store to the page misses the micro-TLB once more and refills it
  as above.
* SFENCE.VMA of a thread clears every micro-TLB entry of that thread at the end of
  the cycle in which ``sfence_ready`` is high. A change of any ``ctx_*`` input of a
  thread clears its entries at the end of the cycle in which the new value is first
  seen. The other thread's entries are kept.

Stores in Bare mode or in M-mode do not use the micro-TLB.

Configuration bus and registers
-------------------------------

================== === ====== ========================================================
Signal             Dir Width  Meaning
================== === ====== ========================================================
csr_valid          in  1      access
csr_write          in  1      write when high, read when low
csr_addr           in  12     byte offset of a 64-bit register
csr_wdata          in  64     write data
csr_ready          out 1      access taken
csr_rvalid         out 1      read data valid, the cycle after a read is taken
csr_rdata          out 64     read data
status_error       out 1      high while any STATUS bit is set
================== === ====== ========================================================

============== ====== ======= ========================================================
Register       Offset Access  Content
============== ====== ======= ========================================================
WAY_MASK_T0    0x000  RW      ways thread 0 may allocate into, bits 7:0, reset 0xFF.
                              A write of zero stores 0xFF.
WAY_MASK_T1    0x008  RW      the same for thread 1
MSHR_FLOOR     0x010  RW      MSHRs reserved for each thread, bits 3:0, reset 4.
                              Values above 8 are stored as 8.
STATUS         0x018  RW1C    bit 0 protocol error on the L2 link, bit 1 core
                              interface misuse. Sticky.
counters T0    0x100  RO/WC   thread 0 counters, 8 bytes apart, in the order below
counters T1    0x180  RO/WC   thread 1 counters (atomics at 0x160 and 0x1E0, SC
                              failures at 0x168 and 0x1E8)
============== ====== ======= ========================================================

Bits that the table does not name read zero and ignore writes, except that MSHR_FLOOR
compares the whole written value with 8, so a write above 8 stores 8.

Counter order: LQ occupancy, SQ occupancy, CSB occupancy, MSHR occupancy (these four
read the current value and ignore writes), then replays by cause (tlb_miss, bank,
mshr_quota, order, fwd_partial, busy), load misses, dispatch stall cycles. Then atomics
answered on the late port, and SC failures (an SC whose late data is 1). Event
counters are 64 bits, wrap, and clear on any write. The replay counters count load
responses only. A load response counts once for its kind. A dispatch stall cycle is a
cycle in which a presented slot of the thread is refused. Unused offsets read zero. A
mask or floor change applies to the next allocation. Nothing already held is taken back.

Isolation
---------

Each thread owns half of the LQ and SQ. The shared pools are governed as follows.

* MSHRs: let F be the smaller of MSHR_FLOOR and ``MSHRS/2``. A thread holding fewer
  than F MSHRs is never refused one. A thread may hold at most ``MSHRS - F``. It takes
  one beyond its floor only while the free MSHRs exceed what the other thread still
  needs to reach its floor, and not at all while it holds ``MSHRS/2`` or more and the
  other thread was refused one in the last 64 cycles. The last MSHR left to a thread can
  be kept from its younger loads for an older refused load (section MSHR accounting).
* Targets: a thread fills at most ``TARGETS - 1`` target slots of one MSHR.
* CSB: a thread holds at most CSB_THREAD_MAX lines. A line counts once while the CSB
  holds committed stores of the thread to it, also while an earlier entry of the line
  is being written, and the CSB occupancy counter reads this count. A thread that holds
  CSB_THREAD_MAX entries or more takes no further entry while the other thread, holding
  fewer than CSB_ENTRIES - CSB_THREAD_MAX entries, waits for one. The wait counts from
  that thread's refusal until it takes an entry, and ends 64 cycles after its last
  refusal at the latest.
* Write-back buffer: each thread is guaranteed ``min(MSHR_FLOOR, 4)`` entries and holds
  at most WBB_THREAD_MAX.
* Ways: a thread allocates only into the ways of its mask. Hits are allowed in every
  way.
* Banks: no thread wins a contended bank twice in a row.

L2 link
-------

================ === ====== =============================================================
Signal           Dir Width  Meaning
================ === ====== =============================================================
acq_valid        out 1      acquire
acq_ready        in  1
acq_op           out 2      0 GetS, 1 GetM, 2 Upgrade
acq_addr         out PA_W   address of the first access; bit 5 names the critical beat
acq_source       out SRC_W  MSHR index, echoed on the grant
gnt_valid        in  1      grant channel
gnt_ready        out 1
gnt_op           in  2      0 GrantData, 1 Grant, 2 ReleaseAck
gnt_param        in  2      state granted (1 S, 2 E, 3 M). 3 on a Grant. Ignored on a
                            ReleaseAck.
gnt_source       in  SRC_W  acquire source, or write-back index for ReleaseAck
gnt_beat         in  1      half of the line in this beat (0 bytes 0-31, 1 bytes 32-63)
gnt_data         in  256    beat data, byte 0 of the beat in bits 7:0
rel_valid        out 1      release channel
rel_ready        in  1
rel_op           out 2      0 ReleaseData, 1 ProbeAck, 2 ProbeAckData, 3 GrantAck
rel_param        out 2      state kept after a probe (0 I, 1 S); 0 otherwise
rel_addr         out PA_W   line address, low 6 bits zero
rel_source       out SRC_W  write-back index (ReleaseData), acquire source (GrantAck)
rel_beat         out 1      half of the line in this beat
rel_data         out 256    beat data, zero on ProbeAck and GrantAck
prb_valid        in  1      probe
prb_ready        out 1
prb_op           in  1      0 toS, 1 toN
prb_addr         in  PA_W   line address
================ === ====== =============================================================

The L1 holds each line in MESI. The L2 is inclusive, is the point of coherence, and
serializes requests per line.

* GetS asks for a line in I. GrantData answers with S or E, or M. GetM asks for a line
  in I to write it. GrantData answers with M. Upgrade asks for M on a line held in S.
  Grant (no data) answers it, or GrantData with M when the L2 has meanwhile taken the
  S copy away with a probe.
* GrantData is two beats, the critical beat (named by ``acq_addr[5]``) first. No other
  message comes between the two beats of one grant on the channel, but cycles may
  separate them. The L2 may drop ``gnt_valid`` between the beats, and the L1 holds
  ``gnt_ready`` low for the second beat while the first beat waits in the holding
  register.
* ``gnt_ready`` is a function of the L1's registered state. It depends on no grant field
  and not on ``gnt_valid`` of the same cycle. A message taken while a fill buffer is free
  or the second beat of a GrantData is due is handled in the cycle it is taken. Any other
  message taken goes into the grant holding register. A held ReleaseAck or unexpected
  message is handled in the next cycle, and ``gnt_ready`` stays high in that cycle. A
  held GrantData beat or Grant is handled in the first cycle with a fill buffer free,
  and ``gnt_ready`` is low while it waits and in the cycle it leaves. A held message delays only the messages
  behind it on the channel.
* The L1 answers every grant with one GrantAck carrying the line address and the
  source. A grant holds one of the FILL_BUFFERS fill buffers from the cycle its first
  beat or its Grant is handled up to the cycle in which the release channel takes its
  GrantAck, and that fill buffer is free from the next cycle on. The L2 sends no probe
  for that line to this L1 between the grant and its GrantAck. The L2 must match a
  GrantAck by its line address, because the MSHR, and with it the source, is freed at
  the last grant beat and may already carry a new acquire for another line when the
  GrantAck leaves.
* A dirty line leaving the L1 sends ReleaseData (two beats, beat 0 first) and waits
  for ReleaseAck. Clean lines leave silently, so the L2 may probe a line the L1 no
  longer holds.
* Probe toS leaves the line in S at most, and toN leaves it in I. The answer is
  ProbeAckData (two beats, beat 0 first) when the L1 held the line in M, and ProbeAck
  otherwise. ``rel_param`` gives the state kept. A probe is answered from the L1's
  state at the time, also when an acquire for the line is outstanding.
* A probe that finds the line in the write-back buffer with its ReleaseData not yet
  started is answered with ProbeAckData, and that ReleaseData is never sent. A
  ReleaseData has started once its first beat has been presented on the release
  channel, whether or not the L2 has taken it. A started ReleaseData is completed, the
  probe is then answered with ProbeAck, and the ReleaseAck still follows. An L2 that
  holds a ReleaseData back while it probes the same line therefore receives the
  ReleaseData before the ProbeAck.
* The L1 never acquires a line while its ReleaseData or its write-back entry for that
  line is pending.
* The grant and release channels never wait on the acquire channel. The L1 sinks grant
  beats within a bounded time. The L2 must sink releases.
* Messages on one channel are taken in order. Messages on different channels are
  unordered.
* A message that the L1 does not expect in its state (a grant for a source with no
  acquire outstanding, a beat out of order, a ReleaseAck for nothing sent) is consumed
  and sets the protocol bit of STATUS.

Memory ordering
---------------

The block keeps RVWMO for its two threads, which behave as two harts, against every
other hart behind the L2.

* A store becomes visible to the other thread and to other harts at one point, when it
  is written into a line held in M. Until then only its own thread sees it.
* Loads of one thread to one address never return values out of order (CoRR), also
  when the other thread or another hart writes the address.
* FENCE orders every older memory operation of the thread before every younger one.
  Atomics act as if they had aq and rl set.
* Loads may perform out of order. The order violation port is how the block asks the
  core to re-execute a load whose value would break these rules.

Where requests meet
-------------------

* Two loads to one line in one cycle that both miss make one MSHR with two targets.
* A load to a line whose fill has received the load's beat returns data (hit under
  fill). A load to a beat not yet received is answered miss and then late. A beat handled
  in cycle t (taken from the channel in cycle t, or leaving the holding register in
  cycle t) counts as received for a load issued in cycle t-1 or later (S3 in cycle t+1
  or later). A load whose S3 is in cycle t merges as a target.
* A store and a younger load of the thread checking addresses in the same cycle: the
  load is reported on the order violation port if it overlaps.
* A committed store and a later load of its thread always meet in the block: the load
  sees the store's bytes.
* The two threads' committed stores to one line are written in some order. The order
  is free, but neither thread waits on the other without bound. Let a store of a thread
  commit in cycle c (``cmt_st_valid`` and ``cmt_st_ready`` high for it) to a line that
  the block holds in M, while that thread has no other committed store left in the
  block. A FENCE of the thread presented in the store slot from cycle c+1 on is then
  accepted in cycle c+64 or earlier, even when the other thread commits a store to the
  same line in every cycle. The bound holds when, from cycle c to the FENCE's
  acceptance, the L2 sends no probe for the line, neither thread misses in the line's
  set, and no LR, SC or AMO to the line is in flight.
* Committed stores of one thread to one line are written in commit order, also when a
  store commits while an earlier store to the line is being written.
* A probe and a committed store to one line: the store is either written before the
  probe reads the line (and goes with the probe's data), or after the line comes back
  in M. It is never lost.
* A probe that finds an acquire for its line outstanding is answered from the current
  state. The grant then answers the acquire.
* A victim choice and a drain lookup on one line in one cycle: the victim wins and the
  store goes through a new acquire.

Reset
-----

While ``rst_n`` is low, and until the synchronizer releases the block two clock edges
after ``rst_n`` rises, every ready output is low, every valid output is low, and the
block ignores its inputs. All queues, MSHRs, buffers and valid and MESI state bits are
cleared. Tags, data and replacement bits are not. The L2 side and the page walker must
be reset together with the block, and the walker answers no request taken before the
reset. In the first cycle after the release every ready is high again
(``disp_ld_ready``, ``iss_ld_ready`` and the others), and a transfer in that cycle is
taken. Inputs without a ready (flush, commit valid) must be low until then.

Stride prefetcher
-----------------

The block holds a stride prefetcher, off after reset. The other sections still hold with
it, and with both enable bits of PF_CTRL clear (their reset value) the block behaves
exactly as they say.

Each thread has its own prefetcher, trained only by the thread's own loads. It follows
strides in lines within a 4 KiB physical page and asks for lines ahead of the loads, at
most DEGREE strides beyond the line it last trained on and never outside that page. A
request that passes its checks takes an MSHR with no target, and that MSHR sends GetS.
Which lines are asked for, and when, belongs to the microarchitecture (Leeward-LSU
microarchitecture, section Stride prefetcher). Tests may rely only on the rules below.

Prefetch acquires
~~~~~~~~~~~~~~~~~

A prefetch acquire follows every rule of the L2 link section. In addition:

* It is a GetS. A prefetch never sends GetM or Upgrade.
* Its line lies in the 4 KiB physical page of a load of the same thread issued earlier.
* It is never sent for a line that is in the cache in any state, or held by an MSHR, a
  fill buffer or a write-back entry. A line chosen as a dirty victim in the cycle that the
  prefetch looks it up counts as held by a write-back entry.
* It carries an MSHR index in ``acq_source``, is answered like any GetS (S, E or M), and
  is installed and acknowledged like any refill. Probes, victim choice and the write-back
  buffer treat the line and its acquire as they treat those of a demand miss.

Nothing at the ports tells a prefetch acquire from a demand one. A GetS may therefore
arrive at the L2 with no load, store or atomic waiting for its line.

Loads and order reports
~~~~~~~~~~~~~~~~~~~~~~~

The prefetcher changes when a load finds its line, never what the load returns. With
the prefetcher on, every rule of the core ports holds as written. A load returns the
value that the memory ordering rules give, it is reported on the order violation port
in the two cases and the further reads listed there and in no others, and it replays
only for the causes and under the conditions of the outcome list. A line installed by a prefetch can evict another
line, and that eviction counts for the ordering hazard rule like any other.

Only the choice among allowed outcomes may differ. A load can be answered data where it
would have missed, or miss by merging into a prefetch MSHR where it would have allocated
one, and ``mshr_quota`` follows the accounting below. A test can therefore judge load
values, order reports and replay causes with the same reference model whether the
prefetcher is on or off, but it cannot expect the same response kinds or cycle counts.

Registers
~~~~~~~~~

============ ====== ====== ==============================================================
Register     Offset Access Content
============ ====== ====== ==============================================================
PF_CTRL      0x020  RW     bit 0 enable of thread 0, bits 7:4 DEGREE of thread 0, bit 8
                           enable of thread 1, bits 15:12 DEGREE of thread 1. Reset
                           0x4040 (both off, DEGREE 4).
PF_CNT_T0    0x200  WC     thread 0 prefetch counters, 8 bytes apart, in the order below
PF_CNT_T1    0x220  WC     thread 1 prefetch counters
============ ====== ====== ==============================================================

DEGREE is 1 to 8. A write of 0 stores 1, and a write of 9 to 15 stores 8. The other bits
of PF_CTRL read zero and ignore writes. A write of PF_CTRL applies from the cycle after it
is taken.

The existing counter blocks at 0x100 and 0x180 have 16 slots each, of which 14 are used.
The two free slots of a block cannot hold three counters, so the prefetch counters get
blocks of their own at 0x200 and 0x220, and the free slots stay for counters of the
existing blocks.

===== ======== ========================================================================
Index Counter  Counts
===== ======== ========================================================================
0     sent     prefetch acquires of the thread taken on the acquire channel
1     useful   prefetched lines first used by a load of the thread, each line once
2     dropped  prefetch requests of the thread that ended without an MSHR
===== ======== ========================================================================

The counters behave like the event counters of the existing blocks. They are 64 bits,
wrap, clear on any write, and count whether or not the enable is set.

A line counts as useful when a load uses it before it leaves the cache: the load is
answered miss as a target of the line's prefetch MSHR, or answered data read from the
line in its fill buffer or in the cache. Only the first such load counts, for its own
thread. A load answered from its thread's stores alone, a store and an atomic do not use
a line.

A request is dropped when its thread's queue of 4 requests is full, when it has waited 32
cycles, when its line is found in the cache, an MSHR, a fill buffer or a write-back entry
at its lookup or at allocation, when the MSHR allocator refuses it, and when its thread's
enable is cleared while it waits.

Clearing a thread's enable drops its waiting requests and stops its training and its
new requests. Prefetch MSHRs that the thread already holds send their acquires and
complete as usual, so prefetch acquires of the thread can still follow the write. A new
DEGREE applies to requests made after the write. Reset drops every request, frees the
prefetch MSHRs with the others, returns PF_CTRL to 0x4040 and clears the counters.

MSHR accounting
~~~~~~~~~~~~~~~

An MSHR allocated for a prefetch request is a prefetch MSHR until it is freed, also after
loads merge into it. Every other MSHR is a demand MSHR. For a thread t and the other
thread u, with N = MSHRS and F as in the Isolation section:

* D(t) is the number of demand MSHRs that t holds, P(t) the number of its prefetch MSHRs,
  and H(t) = D(t) + P(t).
* The floor reserve of t is R(t) = F - D(t) when that is positive, and 0 otherwise.
* The free MSHRs number N - H(t) - H(u).

With the prefetcher, the MSHR rule of the Isolation section reads as follows.

* Floor. The floor counts demand MSHRs only. A demand miss of t while D(t) < F is never
  refused for lack of an MSHR.
* Cap. The cap of N - F counts demand and prefetch MSHRs together, for demand misses
  too. Beyond its floor, a demand miss of t takes an MSHR only while H(t) < N - F and the
  free MSHRs exceed R(u), and not at all while H(t) >= N/2 and the fair-share window of u
  is open.
* Claim. A demand miss of t that is refused an MSHR makes its load the claimant of t,
  unless an older claimant of t stands. While the claim stands and no MSHR or fill buffer
  holds the claimant's line, the first MSHR that these rules leave to t is allocated for
  that line, in the cycle it is free and ahead of every demand miss of that cycle, unless
  the store-miss hold of t (below) keeps it back. It is a demand MSHR with no target, and the claimant merges into it when it comes back, as
  does any miss to that line, also in the allocation cycle. The claim ends at that
  allocation, when the claimant's load reaches the MSHRs and is not refused, when an MSHR
  or fill buffer is found holding its line, when it is flushed, or 16 cycles after its
  last refusal. One claim is allocated per cycle, and when both threads' claims could be
  allocated, the thread whose claim was not allocated last goes first.
* Store-miss hold. A store or atomic miss of t that the store-miss port offers and that
  gets no MSHR, while no MSHR or fill buffer holds its line, starts a hold of t. While
  the hold stands, a load miss of t with D(t) >= F takes no new MSHR (it still merges
  into an MSHR or fill buffer of its line, and a refused one can become the claimant),
  no claim of t is allocated while D(t) >= F, and no prefetch request of t is granted.
  The hold ends when a store or atomic miss of t is allocated an MSHR or finds its line
  held, and 16 cycles after the last refusal that started it. The first MSHR that the
  other rules leave to t after the refusal therefore stays free for the port, and a miss
  offered again within 16 cycles takes it at its first offer after it is free. The wait of
  a committed store miss is so bounded by the time until one of t's MSHRs frees, plus the
  drain's time to offer it again, and does not grow with the loads that t issues behind it.
* Last MSHR. When both pipes carry demand misses of t beyond its floor in one cycle, each
  needing a new MSHR for a different line, and only the last MSHR is left to t, the older
  of the two goes first. This holds whether or not a claim stands.
* Prefetch. A prefetch request of t is granted an MSHR only when, after the grant, the
  free MSHRs still number at least R(t) + R(u) and H(t) is at most N - F, when the
  fair-share window of u is closed, when no claim of t stands, and when no claim is
  allocated in that cycle. A request that is not granted in its cycle is dropped.
* Fair-share window. The window of a thread is open while a demand miss of that thread
  was refused an MSHR in the last 64 cycles with the thread holding fewer than N - F.
  A refused prefetch request never opens it, nor does a demand miss refused at its
  thread's cap or refused only for its thread's store-miss hold.

A demand miss below its floor can take a thread that holds prefetch MSHRs past N - F.
This is the only way for a thread to hold more than its cap. The MSHR occupancy counter
of a thread reads H(t).
