==========================================
Naseberry-LSU Interface Specification
==========================================

1. Design
=========

Naseberry-LSU is the load-store unit of a 64-bit RISC-V out-of-order core with a
256-entry window and 8-bit ROB tags. Loads execute early against the store queue
(SQ), the committed store buffer (SB) and the L1D, record what they saw in a FIFO
load queue (LQ), and are checked in program order before they commit. A load is
re-executed (replayed) only when its filter state says its early value may be
stale, and a value mismatch squashes every younger operation. No structure is
searched by a store address or by a snoop address.

The block has one clock (``clk``) and one synchronous, active-high reset
(``rst``). Every port is sampled on the rising edge of ``clk``. A cycle number in
this document counts clock edges from the cycle in which a request is presented.
The clock and reset ports are listed in the following table.

.. table:: Clock and reset

   ===========  =====  ====  ==================================================
   Signal       Dir    Bits  Description
   ===========  =====  ====  ==================================================
   ``clk``      in     1     Core clock, rising edge
   ``rst``      in     1     Synchronous reset, active high (section 8)
   ===========  =====  ====  ==================================================

The block ends at four interfaces, each modelled by the testbench: the core and
ROB, three DTLB ports, the L1D, and the APB register port.

1.1 Parameters
--------------

The storage sizes are top-level parameters. The default values are the product
configuration. The formal proofs use four-entry queues, so no size needs to be a
power of two.

.. table:: Top-level parameters

   ================  =======  ===============================================
   Parameter         Default  Meaning
   ================  =======  ===============================================
   ``LQ_DEPTH``      96       Load queue entries
   ``SQ_DEPTH``      64       Store queue entries
   ``SB_ENTRIES``    8        Committed store buffer lines
   ``SSIT_ENTRIES``  2048     Store-set identifier table entries
   ``LFST_ENTRIES``  64       Last-fetched store table entries
   ``EPOCH_W``       8        Width of each snoop, fill and replay epoch counter
   ================  =======  ===============================================

The top also declares ``LQ_IDX_W`` and ``SQ_IDX_W``, which default to
``ceil(log2(LQ_DEPTH))`` and ``ceil(log2(SQ_DEPTH))`` (7 and 6), and the
pointer widths ``LQ_PTR_W`` and ``SQ_PTR_W``, one bit wider. They size the index
ports, and the units derive their own copies from the depths, so they must not
be overridden. The port tables give widths at the default sizes.

1.2 Encodings
-------------

Widths, field encodings and counter indices are defined once in
``rtl/include/nb_lsu_defs.vh``. The op classes are listed below.

.. table:: Op classes (``s_alloc_op``)

   =====  ==============  ==========  ==========  =========================
   Code   Op              LQ entry    SQ entry    Issued on
   =====  ==============  ==========  ==========  =========================
   0      LOAD            yes         no          a load port
   1      STORE           no          yes         store-address and data
   2      LR              yes         no          a load port
   3      SC              yes         yes         store-address and data
   4      AMO             yes         yes         store-address and data
   5      FENCE           yes         no          never
   6      FENCE.TSO       yes         yes         never
   =====  ==============  ==========  ==========  =========================

Sizes are 0 to 3 for 1, 2, 4 and 8 bytes. ``s_alloc_func`` holds the AMO function
in bits 3:0 (swap 0, add 1, and 2, or 3, xor 4, min 5, max 6, minu 7, maxu 8) and,
for FENCE, the predecessor set in bits 7:4 and the successor set in bits 3:0
(I, O, R, W from bit 3 down to bit 0). Fault causes are RISC-V exception codes.

2. Core and ROB Interface
=========================

2.1 Allocate
------------

Up to four memory micro-ops are allocated per cycle, in program order, in slots
0 to 3 with no holes. Slot ``i`` uses bits ``[i*W +: W]`` of each packed field.

.. table:: Allocate group

   ===================  =====  ====  ==================================================
   Signal               Dir    Bits  Description
   ===================  =====  ====  ==================================================
   ``s_alloc_valid``    in     4     Slot valid
   ``s_alloc_tag``      in     4x8   ROB tag
   ``s_alloc_op``       in     4x3   Op class
   ``s_alloc_func``     in     4x8   AMO function or FENCE sets
   ``s_alloc_size``     in     4x2   Access size
   ``s_alloc_signed``   in     4     Sign-extend the loaded value
   ``s_alloc_aq``       in     4     Acquire bit of LR, SC, AMO
   ``s_alloc_rl``       in     4     Release bit of LR, SC, AMO
   ``s_alloc_pc``       in     4x64  PC, indexes the dependence predictor
   ``s_alloc_lq_idx``   out    4x7   LQ index given to the slot (same cycle)
   ``s_alloc_sq_idx``   out    4x6   SQ index given to the slot (same cycle)
   ``s_alloc_lq_free``  out    3     LQ entries the ROB may fill this cycle (0 to 4)
   ``s_alloc_sq_free``  out    3     SQ entries the ROB may fill this cycle (0 to 4)
   ===================  =====  ====  ==================================================

The index outputs are combinational. The index of a slot is the queue's tail
plus the number of earlier valid slots that take an entry in that queue. An index
is meaningful only for a slot that takes an entry in that queue.

The free counts are registered. The ROB must not allocate, in one cycle, more LQ
or SQ entries than the counts shown in that cycle. The counts read zero during
reset, in the first cycle after reset, in the cycle after any cycle with
``s_flush_valid``, and while a mode change is pending (section 6.2). The ROB must
not allocate in a cycle in which it sends a flush, because the indices of that
cycle are computed from the tail before the flush.

2.2 Issue
---------

Two load ports (``s_ld0_*``, ``s_ld1_*``) take LOAD and LR ops. The store-address
port (``s_sta_*``) takes STORE, SC and AMO ops, and the store-data port
(``s_std_*``) takes their data. Each port transfers when valid and ready are both
high. The virtual address is base plus offset.

.. table:: Issue ports

   ========================  =====  ====  ===========================================
   Signal                    Dir    Bits  Description
   ========================  =====  ====  ===========================================
   ``s_ldN_valid``           in     1     Load request
   ``s_ldN_ready``           out    1     Port can take a request (registered)
   ``s_ldN_tag``             in     8     ROB tag
   ``s_ldN_lq_idx``          in     7     LQ index returned at allocation
   ``s_ldN_base``            in     64    Base register value
   ``s_ldN_offset``          in     64    Immediate offset
   ``s_sta_valid``           in     1     Store-address request
   ``s_sta_ready``           out    1     Port can take a request (registered)
   ``s_sta_tag``             in     8     ROB tag
   ``s_sta_sq_idx``          in     6     SQ index returned at allocation
   ``s_sta_base``            in     64    Base register value
   ``s_sta_offset``          in     64    Immediate offset
   ``s_std_valid``           in     1     Store-data request
   ``s_std_ready``           out    1     Port can take data (registered)
   ``s_std_sq_idx``          in     6     SQ index returned at allocation
   ``s_std_data``            in     64    Store data, right-aligned
   ========================  =====  ====  ===========================================

An op may be issued from the cycle after its allocation. Store address and store
data are independent and may come in either order. A load ready output is low in
a cycle in which its pipe's next stage is taken by a re-issued load or by the
second half of a line-crossing load. The store-address ready output is low in a
cycle in which its pipe is taken by the second half of a line-crossing store or
by a store re-issued after a DTLB miss. Every ready output is low during reset
and in the first cycle after it.

Misaligned loads and stores are supported. An access that crosses a 64-byte line
takes two passes through its pipe, one per line, and a page crossing is
translated twice. A misaligned LR, SC or AMO raises an address-misaligned fault.

2.3 Load Results
----------------

Each load pipe has a result port with no backpressure.

.. table:: Load result port (N = 0, 1)

   =====================  =====  ====  ============================================
   Signal                 Dir    Bits  Description
   =====================  =====  ====  ============================================
   ``m_ldN_wake_valid``   out    1     Speculative wakeup, cycle 1 after issue
   ``m_ldN_wake_tag``     out    8     Tag of the woken load
   ``m_ldN_wb_valid``     out    1     Data writeback
   ``m_ldN_wb_tag``       out    8     Tag of the written-back or cancelled load
   ``m_ldN_wb_data``      out    64    Loaded value, sign- or zero-extended
   ``m_ldN_wb_fault``     out    1     The load faulted, data is meaningless
   ``m_ldN_cancel``       out    1     The load did not complete
   =====================  =====  ====  ============================================

A load issued in cycle 0 that hits in the L1D, with or without forwarding from the
SQ or SB, is written back in cycle 3, so a dependent op issued in cycle 4 receives
its data (load-to-use of four cycles). The wakeup for that load is given in cycle
1. When a woken load cannot complete, ``m_ldN_cancel`` is asserted in cycle 3 with
the load's tag. A cancelled LOAD is written back later by the same pipe. An LR or
an IO load is always cancelled and its value is returned on the late result port.
Bytes found in the SB complete a load only together with an L1D hit, because an
acknowledged SB entry may still hold bytes of a line invalidated since. Bytes
forwarded from the SQ need no L1D hit. A line-crossing load is given no early wakeup and is written back one cycle later
than an aligned load. A load removed by a flush after its wakeup is still
cancelled in its cycle 3, which is at most two cycles after the flush, so a woken
consumer is always told. A flushed load is never written back. The ROB ignores a
cancel whose tag belongs to no issued op, which covers a tag reallocated after the
flush. A faulting load is written back with ``m_ldN_wb_fault``
asserted, and the fault is also recorded in the oldest-fault register.

2.4 Late Result
---------------

.. table:: Late result port

   =================  =====  ====  ==============================================
   Signal             Dir    Bits  Description
   =================  =====  ====  ==============================================
   ``m_late_valid``   out    1     Late value
   ``m_late_tag``     out    8     Tag
   ``m_late_data``    out    64    Value
   =================  =====  ====  ==============================================

The late port carries the value of an IO load, the value of an LR, the result of
an SC (0 on success, 1 on failure), the old memory value of an AMO, and the
replayed value of a load that mismatched. It has no backpressure. Every op that
uses it produces exactly one late result per execution.

2.5 Commit and Commit-Ready
---------------------------

.. table:: Commit and commit-ready

   ======================  =====  ====  ============================================
   Signal                  Dir    Bits  Description
   ======================  =====  ====  ============================================
   ``s_commit_valid``      in     4     Commit slot valid, in program order
   ``s_commit_tag``        in     4x8   Tags of committed memory ops
   ``m_cready_lq``         out    3     LQ entries from the LQ head that may commit
   ``m_cready_sq``         out    3     SQ entries from the first uncommitted one
                                        that may commit
   ``m_fault_valid``       out    1     Oldest-fault register holds a fault
   ``m_fault_tag``         out    8     Tag of the oldest faulting op
   ``m_fault_cause``       out    4     RISC-V exception code
   ``m_fault_vaddr``       out    64    Faulting virtual address
   ======================  =====  ====  ============================================

The commit-ready counts are registered. In a cycle they count consecutive entries
from the heads that may commit, after every commit of earlier cycles. The ROB may
commit in a cycle only ops that lie within those counts, oldest first. An op with
both an LQ and an SQ entry (SC, AMO, FENCE.TSO) must lie within both. A load is
commit-ready once it has passed the in-order check (section 5). A store is
commit-ready once its address has translated in every half and its data has
arrived. A head op is commit-ready once it has completed. A faulting op is
commit-ready, and the ROB takes the trap when it reaches commit. Both counts read
zero during reset, in the first cycle after reset and in the cycle after any
cycle with ``s_flush_valid``.

The oldest-fault register keeps the faulting op with the smallest age. It is
cleared when a flush removes that op or when that op commits. The register does
not keep a fault younger than the one it holds. Once the ROB has flushed the ops
younger than a faulting op, it must allocate nothing before the cycle in which
that op commits. For a line-crossing access the register shows the fault of a
half that faults. The low half's fault is shown with the access's own address,
and the high half's with the start of the second line. When both halves fault,
either may be shown.

2.6 Flush, Head Tag and Squash
------------------------------

.. table:: Flush, head tag and squash

   ==================  =====  ====  ============================================
   Signal              Dir    Bits  Description
   ==================  =====  ====  ============================================
   ``s_flush_valid``   in     1     Remove every op at or after the tag
   ``s_flush_tag``     in     8     Oldest tag removed
   ``s_head_tag``      in     8     Tag of the oldest uncommitted instruction
   ``m_squash_valid``  out    1     A load's replayed value differed
   ``m_squash_tag``    out    8     Tag of that load
   ==================  =====  ====  ============================================

The age of a tag is its distance from the head tag, ``(tag - s_head_tag) mod 256``.
A flush at tag T removes every LQ and SQ entry and every op in flight whose age is
at least the age of T, in the cycle the flush arrives. Committed stores, the SB
and a head op that has started are never removed. The ROB never sends a flush
that would remove a head op the LSU has started, and it never sends a flush when
no op younger than the mispredicted instruction exists, so the flush tag is never
the head tag.

A squash names a load whose replayed value differed from its early value. The
replayed value is sent on the late result port in the same cycle or earlier. The
ROB keeps the load, commits it with the replayed value, and removes every younger
op with a flush at the next younger tag when one exists. It commits nothing
younger than the load before that flush. The load becomes commit-ready in the
cycle after the squash at the earliest.

3. DTLB Ports
=============

Each of the three AGUs (load pipe 0, load pipe 1, store address) has its own DTLB
port, ``m_tlbN_*``. A request in cycle c is answered in cycle c+1. There is no
backpressure.

.. table:: DTLB port (N = 0, 1, 2)

   =======================  =====  ====  =========================================
   Signal                   Dir    Bits  Description
   =======================  =====  ====  =========================================
   ``m_tlbN_req_valid``     out    1     Translation request
   ``m_tlbN_req_vaddr``     out    64    Virtual address
   ``m_tlbN_req_store``     out    1     Store, SC or AMO access
   ``m_tlbN_resp_hit``      in     1     Translation found (cycle c+1)
   ``m_tlbN_resp_paddr``    in     48    Physical address
   ``m_tlbN_resp_fault``    in     2     0 none, 1 page fault, 2 access fault
   ``m_tlbN_resp_io``       in     1     Uncached IO page
   ``m_tlb_walk_done``      in     1     A page walk finished (shared)
   =======================  =====  ====  =========================================

A response with hit low is a miss, whatever its fault field holds. The access is
parked and tried again after the next ``m_tlb_walk_done`` pulse. The DTLB must
report walk-done strictly after every miss response that the walk answers. A fault
is reported with hit high, and the physical address is then ignored. A non-canonical address (bits 63 to 47 not all equal)
raises a page fault without regard to the DTLB response.

An LR, SC or AMO whose translation hits without a fault on an IO page raises an
access fault, cause 5 for an LR and cause 7 for an SC or AMO, with the op's own
address. It is recorded like any other fault, so an LR is written back with
``m_ldN_wb_fault``, an SC or AMO sends no late result, and the op never reaches
the L1D. A misaligned or non-canonical address and a DTLB fault take precedence.

4. L1D Ports
============

The L1D is 64 KiB, 16-way, with 64-byte lines. Its set index lies inside the 4 KiB
page offset, so a load can start before translation.

4.1 Load Read Ports
-------------------

.. table:: Load read port (N = 0, 1)

   ==========================  =====  ====  ======================================
   Signal                      Dir    Bits  Description
   ==========================  =====  ====  ======================================
   ``m_l1ldN_req_valid``       out    1     Request (cycle c)
   ``m_l1ldN_req_offset``      out    12    Page offset of the first byte
   ``m_l1ldN_req_size``        out    2     Access size
   ``m_l1ldN_tag_ppn``         out    36    Physical page number (cycle c+1)
   ``m_l1ldN_tag_kill``        out    1     Abandon the request (cycle c+1)
   ``m_l1ldN_resp_valid``      in     1     Response (cycle c+2)
   ``m_l1ldN_resp_code``       in     2     0 hit, 1 miss, 2 retry
   ``m_l1ldN_resp_mshr``       in     4     MSHR of a miss
   ``m_l1ldN_resp_data``       in     128   16 bytes from the 8-byte-aligned address
   ==========================  =====  ====  ======================================

Byte ``i`` of the response data is memory byte ``(addr & ~7) + i``. Bytes past the
end of the line are don't-care. A killed request gets no response and never
allocates an MSHR. A miss allocates an MSHR whose fill is later reported on the
event port. A retry allocates nothing.

4.2 Replay Read Port
--------------------

.. table:: Replay read port

   ============================  =====  ====  ====================================
   Signal                        Dir    Bits  Description
   ============================  =====  ====  ====================================
   ``m_l1rp_req_valid``          out    1     Request (cycle c)
   ``m_l1rp_req_addr``           out    48    Physical address
   ``m_l1rp_req_kind``           out    2     0 replay, 1 uncached, 2 locked
   ``m_l1rp_req_mshr_valid``     out    1     Collect an uncached result
   ``m_l1rp_req_mshr``           out    4     MSHR holding that result
   ``m_l1rp_resp_valid``         in     1     Response (cycle c+2)
   ``m_l1rp_resp_code``          in     2     0 hit, 1 miss, 2 retry
   ``m_l1rp_resp_mshr``          in     4     MSHR of a miss
   ``m_l1rp_resp_data``          in     128   16 bytes from the 8-byte-aligned address
   ============================  =====  ====  ====================================

A replay read is an ordinary cached read. An uncached read is performed at the
device exactly once. When the device cannot answer by cycle c+2 the L1D answers
miss with an MSHR, keeps the returned data under it, and reports a fill of that
MSHR when the data is there. The LSU then repeats the request with
``m_l1rp_req_mshr_valid`` and the MSHR, and the L1D answers hit with the kept data
without a new device access. A locked read gains write permission for the line and
defers every external invalidation of it until a line write with unlock. A
deferred invalidation is reported no earlier than the cycle of the response that
answers the unlocking write. Before it grants a new lock on a line the L1D
performs the invalidations it deferred for that line. The LSU holds at most one lock, and it always unlocks a held line
before it sends another locked read.

4.3 Line-Write Port
-------------------

.. table:: Line-write port

   ============================  =====  ====  ====================================
   Signal                        Dir    Bits  Description
   ============================  =====  ====  ====================================
   ``m_l1wr_req_valid``          out    1     Write request (cycle c)
   ``m_l1wr_req_line``           out    42    Line address (PA bits 47:6)
   ``m_l1wr_req_data``           out    512   Line data, byte j in bits 8j+7:8j
   ``m_l1wr_req_mask``           out    64    Byte enables
   ``m_l1wr_req_ordered``        out    1     Ordered write (TSO)
   ``m_l1wr_req_unlock``         out    1     Release the lock on this line
   ``m_l1wr_req_uncached``       out    1     IO write
   ``m_l1wr_resp_valid``         in     1     Response, exactly cycle c+2
   ``m_l1wr_resp_code``          in     2     0 done, 1 miss, 2 order, 3 busy
   ``m_l1wr_resp_mshr``          in     4     MSHR whose fill answers a miss
   ============================  =====  ====  ====================================

The port takes one request per cycle and answers every request exactly two
cycles later. Done means the write is performed. Miss means the line is not
writable and an MSHR was allocated. Busy means no MSHR was free. Order means an
earlier ordered write was refused. Ordered writes are performed in request order.
After refusing one, the L1D refuses every later ordered write until the refused
line is sent again. The LSU never sends a line write while an older write to the
same line is unanswered or refused, in either mode, so a resent line is always
the oldest one for its address. A write with unlock and an empty mask only releases the lock.
A locked line keeps write permission until its unlock, so the unlocking write is
always done.

4.4 Event Port
--------------

.. table:: Event port

   =========================  =====  ====  =======================================
   Signal                     Dir    Bits  Description
   =========================  =====  ====  =======================================
   ``s_l1ev_inv_valid``       in     1     External invalidation or eviction
   ``s_l1ev_inv_line``        in     42    Its line address
   ``s_l1ev_fill_valid``      in     1     A fill completed
   ``s_l1ev_fill_line``       in     42    Its line address
   ``s_l1ev_fill_mshr``       in     4     The MSHR it answers
   =========================  =====  ====  =======================================

The event port has no backpressure. One invalidation and one fill can be reported
per cycle. A fill is reported for every line that enters the L1D from outside and
for every gain of write permission, including the permission granted to a locked
read or to a line write that missed, because the no-recent-miss filter counts
these as incoming edges. Granting write permission invalidates every other copy
of the line.

4.5 L1D Timing Rules
--------------------

The LSU depends on five rules, which the testbench L1D asserts.

1. A fill is reported strictly after every miss or refusal response that it
   answers.
2. A locked line keeps write permission until its unlock.
3. An invalidation or eviction is reported in the cycle it takes effect, ahead of
   every fill, read response and write acknowledgement that the L1D produces after
   it.
4. A read requested in or after the cycle in which an invalidation of its line is
   reported misses that line.
5. A read requested after the response that acknowledges a line write sees that
   write.

5. Ordering and Replay
======================

5.1 In-Order Check
------------------

Every load records, when it executes, a reordered flag (an older LQ entry had not
executed), an unresolved flag (an older store address had not translated), a snoop
stamp per line touched (the value of the snoop epoch bucket of that line), a fill
stamp (the fill epoch) and a replay stamp (the replay epoch). The snoop epoch is
kept in 64 buckets, one for each line of the 4 KiB page, and the bucket of a line
is its address bits 11:6. Each invalidation increments the bucket of its line,
each cycle with a fill or with an uncached read answered hit increments the fill
epoch once, and each replay read taken at compare increments the replay epoch. A
load completing in the other pipe in the same cycle counts as executed. LR, SC,
AMO, FENCE, FENCE.TSO and IO loads count as not executed until they complete at
the head.

Loads are then checked in program order. The filter is applied at the check,
after every older load has passed it, and a load counts as reordered also when
an older load was replayed after it executed (its replay stamp differs from the
replay epoch). A counter wrap sets a flag that makes every affected stamp read as
changed.

.. table:: Filters (register FILTER)

   =====  ==================================  =========================================
   Code   Filter                              The load is replayed when
   =====  ==================================  =========================================
   0      No-unresolved-store with            unresolved, or reordered and a snoop
          no-recent-snoop (reset default)     stamp changed
   1      No-unresolved-store with            unresolved, or reordered and the fill
          no-recent-miss                      stamp changed
   2      No-reorder                          reordered or unresolved
   3      Replay-all                          always
   =====  ==================================  =========================================

A replay waits until every older store has left the SQ, reads the L1D replay port
for each line of the load, and merges the SB bytes sampled in the request cycle.
When the replayed bytes differ from the early value, the LSU sends the replayed
value on the late result port and raises the squash in the same cycle, at most two
cycles after the replay data arrived. The load then commits with that value and is
never replayed again. A remote write and restore of the same value between early
execution and replay therefore causes no squash. IO loads, LR, SC, AMO, fences and
faulting ops are never replayed.

5.2 Replay Pipeline
-------------------

Two pointers walk the LQ in program order. The read pointer stops at the first
entry that has not executed, so no read is sent past a barrier entry or an IO load
before it completes at the head. While no replay is in flight, the check pointer
moves with the read pointer and passes up to four loads per cycle that need no
replay. A load that needs a replay, once every older store has left the SQ, is
given a read, and the read pointer moves on to the next load. From then on every
load, replayed or not, goes through the stages below one per cycle, so a run of
replayed loads sends one read per cycle.

.. table:: Replay stages

   =======  ==================================================================
   Stage    Work
   =======  ==================================================================
   Select   Filter decision at the read pointer, request registered
   Request  Replay read on the port unless a head-op read takes it, SB search
   Merge    SB bytes and premature value arrive
   Data     L1D response, SB bytes merged
   Compare  Final filter decision, value compare, pass or stop
   =======  ==================================================================

A head-op read always takes the port, and the replay request waits in its stage.
A split load sends its two reads in consecutive cycles, first line first.

The replay epoch counts only reads whose data is used, which are the reads of
loads that need a replay and reach the compare stage with every line hit, so a
read dropped after a miss, a mismatch or a rewind is not counted and the read
sent again counts when it is taken. A load that executed before a taken read of
an older load counts as reordered, and one that executed while that read was in
flight may count it too.

The filter is applied again at the compare stage, after every older load has
passed. The replay stamp is checked against the replay epoch when the read
pointer selects the load, and the select counts every older read still in flight
as taken. At compare the load counts as reordered only when its stamp differed
at the select or an older read was taken since. Snoop and fill events that
arrive while the load is in flight are applied to it directly. The compare stage
then does one of the following:

- A load that needs no replay passes, and a read sent for it is dropped.
- A load whose read hit and matches passes.
- A load whose read hit and differs raises the squash in the next cycle in which
  no head-op result holds the late port, and passes in that cycle.
- A load that needs a replay whose read missed, was retried or was not sent is
  read again. A missed line is read again after the fill of its MSHR.

In the last two cases every younger load in flight is dropped and the read
pointer returns to the load after the squashed one or to the load that is read
again, so reads stay in program order and a load is never compared with data
read before an older load's read. After a squash nothing is read or passed until
the ROB's flush arrives or no younger entry is left.

A flush drops every load in flight at or after its tag in the flush cycle, and
both pointers are pulled back to the new tail. A squash whose load is removed by
a flush in the same cycle is not sent. The commit-ready count follows the check
pointer, so a squashed load is commit-ready from the cycle after its squash.

5.3 Modes
---------

In both modes every load stays ordered with every older load, which RVWMO allows
but does not require. In RVWMO mode the SB merges stores into any open entry for
the line and drains entries in any order, keeping two entries for one line in age
order. A FENCE.TSO becomes a barrier in the SB, so younger stores neither merge
into nor drain ahead of older entries. In TSO mode the SB merges only into its
youngest entry and drains oldest first with ordered line writes, and a FENCE.TSO
has no effect. In TSO mode an AMO, LR or SC waits for the SB to drain, as in
RVWMO.

5.4 Address Check
-----------------

The unresolved flag alone replays every load that searched the SQ while an older
store address was still unknown, whatever that address turns out to be. The
address check narrows this term without searching any queue. It is enabled by
FILTER bit 2 (ACHK), which is clear after reset, so out of reset the filters of
section 5.1 apply exactly. The check changes only which loads replay. A load
whose early value may be stale through an older store is still replayed, so
every committed value is the same with the check on or off.

Every SQ entry takes a store sequence number as it leaves the SQ. The number is
the value of a ``SEQ_W``-bit counter, which is zero after reset and advances by
one for every entry that leaves, whatever its kind (store, IO store, SC, AMO,
FENCE.TSO or a faulted entry). An entry that writes memory (store, IO store, SC
and AMO, but not FENCE.TSO or a faulted entry) also writes its number into a
granule table, for every 8-byte granule (``PA[47:3]``) in which it
writes a byte. A store that crosses a line does this on each of its two passes,
with one number. When the counter steps from all ones to zero, every way and
evicted number of the table is invalidated, the invalidation winning over a write in the same cycle,
and every load in flight is marked wrapped, exactly as for an epoch wrap. The
marking is done whatever ACHK, so a load in flight at such a wrap also reads its
stamps as changed, and a squash of it counts both causes.

The table has ``2**GRAN_SET_W`` sets of two ways. Each way holds a valid bit, a
tag, a number and a mask of the bytes written, and each set also holds an
evicted number with its own valid bit and a bit that names the way written
last. Bit ``i`` of the set index of granule ``g`` is the XOR of every bit
``g[j]`` with ``j mod GRAN_SET_W == i``, and its tag is ``g[44:GRAN_SET_W]``,
so the set and the tag name the granule exactly. ``GRAN_SET_W`` is at least 3,
so the two granules written by one pass, which lie in one line, fall in
different sets.

A write of granule ``g`` goes to the way of its set that holds its tag, when
one is valid. Otherwise it takes an invalid way (way 0 first), or else the way
not written last. When that way was valid, its number becomes the set's
evicted number, which is marked valid. The number of a way only grows between
two counter wraps, so the evicted number is never older than the one it
replaces. The way written takes the tag and the new number, and becomes the
way written last. In a way that held the tag, the write merges its bytes into
the mask, unless the way's number lies two or more blocks behind, in which
case the mask takes the new bytes alone, as in a way that took a new tag. A
block is ``2**k`` numbers with ``k = ceil(log2(SQ_DEPTH))``, and the test is
``((N >> k) - (n >> k)) mod 2**g >= 2`` for the new number ``N``, the way's
number ``n`` and ``g = min(4, SEQ_W - k)`` (with ``g < 2`` the mask is always
merged). Bytes are dropped only from stores at least ``SQ_DEPTH`` numbers older
than ``N``, which no load still to be checked can reach. The parameters of the
check are listed in the following table.

.. table:: Address check parameters

   ================  =======  ===============================================
   Parameter         Default  Meaning
   ================  =======  ===============================================
   ``SEQ_W``         16       Width of the store sequence number
   ``GRAN_SET_W``    6        Granule table set index width (64 sets of two
                              ways, 128 granules)
   ================  =======  ===============================================

A load reads the table at one or two granules: the granule of its first byte
and, when it touches a second granule, that one too (the first granule of the
second line for a line-crossing load, the next granule otherwise). At its SQ
search a load also records a bound distance ``d``. Let ``P`` be the load's SQ
position (the SQ tail at its allocation), ``U`` the oldest older store whose
address was unresolved and ``F`` the store it forwarded from. Then
``d = P - U`` when the load did not forward and ``d = min(P - F - 1, P - U)``
when it did, counted in SQ entries. A line-crossing load keeps the larger ``d``
of its two halves and the OR of their unresolved flags.

With ACHK set, a load whose unresolved flag is set is held at the check pointer,
neither passed nor read, until every older store has left the SQ. It is decided
no earlier than the cycle after the one in which the SQ head reaches ``P``. Its
unresolved term is then true only when the load is marked wrapped, or when one
of its granules meets one of two tests. In the first, a valid way of the
granule's set holds its tag, a number ``n`` with
``1 <= (S - n) mod 2**SEQ_W <= d``, where ``S`` is the counter value at the
decision (the number that the entry at ``P`` will take), and a mask that shares
a byte with the load's bytes in that granule. In the second, the set's evicted
number is valid and lies inside the same bound. The byte test applies to a load
that was first in the check window when its entries were read. For any other
load a write to any byte of the granule counts. The filter code then applies as in
section 5.1 with that term in place of the flag. The same term
selects the squash cause and decides whether a mismatch trains the predictor.
Loads without the flag, and every load while ACHK is clear, are decided as in
section 5.1. Up to four loads are decided per cycle either way.

The check is sound because, with no remote write, an early value can be stale
only through an older store that was unresolved at the load's search and younger
than the store it forwarded from. Such a store has left the SQ before the
decision and has written every granule it touches with a number inside the
load's bound and its bytes in the mask, and no younger store can leave before
the load commits. At the decision the granule is either still in a way of its
set, with its tag, a number at least as young and those bytes in the mask, or
it was evicted since, and then the evicted number is at least the store's
number and older than ``S``, so inside the bound. A store to another granule
therefore makes a load replay only when the way that it evicted from the load's
set had been written inside the load's bound, which takes three granules of
one set written within ``d`` numbers. Such evictions, bytes merged from older
stores and whole-granule tests only cost replays.

ACHK is read at the decision, like the filter code, and a write takes effect in
the cycle after its APB access phase. This is safe because the counter, the
table and every load's bound and granules are maintained whatever the bit, so a
load decided just after the bit is set meets a complete table. A load already decided, or already in the replay
pipeline, completes under the setting of its decision.

The check adds three counters to the register description. Their rules are
listed in the following table.

.. table:: Address check counters

   =============  ==================================================================
   Counter        Counted
   =============  ==================================================================
   REPLAY_UNRES   Each replay counted by REPLAY whose unresolved term held (after
                  the check when ACHK is set)
   REPLAY_EPOCH   Each replay counted by REPLAY whose unresolved term was clear and
                  whose reorder or epoch term held (replay-all has no such term)
   CHECK_SAVED    Each load with the unresolved flag set that passed without a
                  replay because ACHK was set and its unresolved term was false
   =============  ==================================================================

The check meets other requests in the cases below.

.. table:: Address check outcomes

   =============================================  ==============================================
   Case                                           Outcome
   =============================================  ==============================================
   Counter wrap and a table write in one cycle    Every way and evicted number is invalid
                                                  afterwards.
   Last older store leaves the SQ                 The load is decided at the earliest in the
                                                  cycle after the SQ head reaches ``P``.
   ACHK written while flagged loads wait          Each load is decided with the bit in force
                                                  at its decision.
   Line-crossing load, one half flagged           The load is flagged, with the larger bound.
   =============================================  ==============================================

5.5 Dependence Predictor
------------------------

Every load and store is looked up in the store-set predictor at allocation,
using ``s_alloc_pc``. A load whose store set names a store allocated before it
that is still in the SQ records that store. When the load reaches cycle 1 of
its pipe and the recorded store's address has not resolved (every half
translated), the load is cancelled in cycle 3 like any load that cannot complete
and is parked on that store. It is woken when the store resolves, leaves the
SQ or is removed by a flush, and is then re-issued by its pipe ahead of new
issue, so it is written back later with the value it reads then. A load is
never held on a store that is younger than itself or no longer in the SQ, and
every flush clears the last-fetched store table, so no load allocated after a
flush waits on a store removed by it.

The predictor is trained by a squash of a load whose unresolved flag was set,
as ``doc/registers.rst`` (PRED_CTRL and PRED_CLEAR) describes with the cycle
from which allocation sees the training. A prediction is a hint only. Whether a
load waits changes when it completes and how often it replays, never the value
it commits, so the testbench may check a prediction only against the rules of
that section and of this one.

.. table:: Predictor cases

   =============================================  ==============================================
   Case                                           Outcome
   =============================================  ==============================================
   Two accesses of one group on one SSIT bank     The later one is unpredicted unless its entry
                                                  is among the eight kept in flops.
   Store and load of one set in one group         The load sees the store allocated earlier in
                                                  the same cycle.
   Recorded store resolves in the cycle the load  The load does not wait, or is woken at once.
   is in cycle 1 or parks
   Recorded store removed by a flush              The load is woken, or is removed by the same
                                                  flush.
   Squash during a training in progress           The squash does not train.
   Squash during the sweep after reset            The squash does not train.
   =============================================  ==============================================

6. Head Operations and Modes
============================

6.1 Head Operations
-------------------

FENCE, FENCE.TSO, LR, SC, AMO and IO loads execute only when their tag equals
``s_head_tag``. Each one except FENCE.TSO first waits until every committed store
has left the SQ and the SB is empty.

.. table:: Head operations

   ==========  ===========================================================================
   Op          Execution
   ==========  ===========================================================================
   FENCE       Completes after the drain
   FENCE.TSO   Completes at once; its SQ entry becomes an SB barrier in RVWMO mode
   LR          Unlock of any held line, locked read, value on the late port, reservation
               set, lock released by the SC or 64 cycles after its locked read was
               answered
   SC          Line write with unlock and result 0 when the reservation is valid and
               on the same line, else result 1; the reservation is cleared
   AMO         Unlock of any held line, locked read, ALU, line write with unlock, old
               value on the late port
   IO load     Uncached read, value on the late port, never replayed
   ==========  ===========================================================================

The reservation is cleared by an SC, by an invalidation of its line, and whenever
its lock is released other than by the SC: when the 64-cycle lock timeout queues
its unlock, and when a later LR or AMO unlocks the line before its own locked
read. An LR/SC pair with another LR or an AMO between them is not a constrained
sequence, so its SC may fail. The unlock write waits for the line-write
port to be clear of store buffer writes, so it is sent at most 68 cycles after
the locked read was answered.

6.2 Mode Change
---------------

A write to the MODE register that changes the mode makes the change pending. While
it is pending both free counts read zero. When the LQ, the SQ and the SB are all
empty the new mode takes effect, the status field shows it, and allocation
resumes. The SB counts as empty only when it holds no line and no LR lock is
held, which is once the lock's unlock write has been answered. A change can
therefore wait until about 70 cycles after the locked read of an LR was
answered.

7. Requests That Meet
=====================

The table below gives the outcome wherever two requests meet on one address,
entry or port in the same cycle, or the order in which they are seen.

.. table:: Outcomes of meeting requests

   =============================================  ==============================================
   Case                                           Outcome
   =============================================  ==============================================
   Store address resolves (S2) in the cycle a     The load sees the store as resolved and checks
   younger load searches the SQ (L2)              it for overlap.
   Store address resolves in the cycle after a    The load is flagged unresolved and will replay.
   younger load searched the SQ
   A store moves from the SQ to the SB in the     The load sees the store in exactly one of them.
   cycle a load searches both
   Line-write acknowledge in the cycle a load's   The entry stays searchable for two cycles after
   L1D request is sent                            the acknowledge, so the load finds the bytes.
   Invalidation in the cycle a load stamps its    The stamp is taken before the event is
   bucket (L1)                                    counted, so the load sees a change.
   Counter wrap while a load is in L1 to L3       The load records the wrap and reads as changed.
   Fill of an MSHR and a miss response naming it  The fill is always later (L1D rule 1).
   Walk-done and a DTLB miss response             Walk-done is always later than the misses it
                                                  answers. A walk-done in the cycle a load parks
                                                  wakes it.
   Store leaves the SQ, resolves or receives      The parked load is woken at once.
   data in the cycle a load parks on it
   Flush and allocation in the same cycle         Not allowed. Free counts read zero in the
                                                  cycle after a flush, and allocation resumes in
                                                  the cycle after that.
   Flush and a head op that has started           The ROB never sends it.
   Flush and a head op that has not started       The op is removed like any other.
   Squash and commit in the same cycle            The ROB acts on the squash first and commits
                                                  nothing younger than the squashed load.
   Two loads of one group complete together       Neither is reordered with respect to the other.
   Two stores to one line in the SB               RVWMO: merged, or drained in age order.
                                                  TSO: merged only into the youngest entry.
   Store-data and store-address for one entry     Either order; the entry resolves when both
                                                  halves translate and is ready when data came.
   Reservation line invalidated and SC            An invalidation in or before the SC's check
   in the same cycle                              cycle fails the SC.
   Two issue ports naming one LQ index            Not allowed; the ROB issues each op once.
   =============================================  ==============================================

8. Reset
========

Reset is synchronous and active-high, and the block has a single clock domain, so a
reset always resets the whole block. The load port ready outputs, the load
pipes' DTLB, L1D, wakeup, writeback and cancel outputs, the free counts, the
commit-ready counts and APB ``pready`` are gated by ``rst``, so they are low in
every cycle in which it is high. The other outputs are driven from registers, so
they follow ``rst`` from the first clock edge at which it is sampled high. From
the cycle after that edge until reset ends, every valid bit, pointer and state
machine is clear, every ready output and free count is low, no request is driven
on any port and every result port is idle. No port accepts a transfer in any
cycle in which ``rst`` is high. In the first cycle after reset the ready outputs and free
counts are still low, and they rise from the second cycle. RAM contents are not
reset, and nothing depends on their initial values. APB ``pready`` is low during
reset. The mode returns to RVWMO, the filter to its default and every counter to
zero.

A reset of the LSU forgets its L1D lock, its reservation and every request it
has in flight, so the L1D must act as follows at an LSU reset. In every cycle in
which ``rst`` is high, the L1D releases a lock held for the LSU and from that
cycle on reports the invalidations it deferred for that line. A request not
answered before the first cycle with ``rst`` high, or presented while ``rst`` is
high, is dropped, whenever its answer would fall. A dropped line write is not
performed, a dropped uncached read does not reach the device, data kept for an
uncached miss is discarded, and a refusal of an ordered write is forgotten. A
line write answered done before reset has been performed, even if its late
result was never sent, so an SC or AMO cut by a reset after its write was
answered has changed memory. Committed stores still in the SQ or the store
buffer at reset are lost.

9. Register Port
================

The register port is an APB slave with 32-bit data and a 12-bit address, on
``clk`` and ``rst``. The registers are specified in the register description.
No transfer may be in its setup or access phase in a cycle with ``rst`` high.

.. table:: APB port

   ====================  =====  ====  ==========================================
   Signal                Dir    Bits  Description
   ====================  =====  ====  ==========================================
   ``s_apb_psel``        in     1     Select
   ``s_apb_penable``     in     1     Access phase
   ``s_apb_pwrite``      in     1     Write
   ``s_apb_paddr``       in     12    Byte address
   ``s_apb_pwdata``      in     32    Write data
   ``s_apb_prdata``      out    32    Read data
   ``s_apb_pready``      out    1     Transfer completes
   ``s_apb_pslverr``     out    1     Unmapped address
   ====================  =====  ====  ==========================================
