==========================================
Naseberry-LSU Register Description
==========================================

1. Design
=========

The registers sit behind the APB slave port (``s_apb_*``), with 32-bit data and a
12-bit byte address, on ``clk`` and ``rst``. Every register is 32 bits wide and
word aligned. A transfer takes a setup cycle and one access cycle, because
``pready`` is always high outside reset. Read data and the error response are
captured in the setup cycle. ``pslverr`` is asserted in the access cycle of any
transfer to an address that is not in the map below, including an address that
is not word aligned. Writes to read-only registers are ignored without an error.
Bits not listed read as zero and ignore writes. The C header
``sw/include/nb_lsu_regs.h`` gives every offset and field.

2. Register Map
===============

The registers are listed in the following table.

.. table:: Registers

   ======  ==============  ======  ==========  ============================================
   Offset  Name            Access  Reset       Description
   ======  ==============  ======  ==========  ============================================
   0x000   ID              RO      0x4E420104  Block identifier
   0x004   MODE            RW      0x00000000  Requested mode, mode in force, pending flag
   0x008   FILTER          RW      0x00000000  Replay filter and address check enable
   0x00C   PRED_CTRL       RW      0x00000001  Dependence predictor enable
   0x010   PRED_CLEAR      RW      0x00010000  Predictor clear period in cycles
   0x014   CNT_CTRL        WO      0x00000000  Counter clear
   0x100   CNT0 to CNT19   RO      0x00000000  Event counters, one word each (section 4)
   ======  ==============  ======  ==========  ============================================

3. Fields
=========

3.1 ID
------

The ID register identifies the block and its release. Its fields are listed in
the following table.

.. table:: ID fields

   =====  =======  ======  ======  ==========================================================
   Bit    Name     Access  Reset   Description
   =====  =======  ======  ======  ==========================================================
   31:16  BLOCK    RO      0x4E42  Block code, ASCII "NB"
   15:8   MAJOR    RO      0x01    Major version
   7:0    MINOR    RO      0x04    Minor version
   =====  =======  ======  ======  ==========================================================

The reset value 0x4E420104 reads as release 1.4.

3.2 MODE
--------

The MODE register holds the requested mode and shows the mode in force. Its
fields are listed in the following table.

.. table:: MODE fields

   =====  =======  ======  =====  ==========================================================
   Bit    Name     Access  Reset  Description
   =====  =======  ======  =====  ==========================================================
   0      REQ      RW      0      Requested mode: 0 RVWMO, 1 TSO
   1      ACTIVE   RO      0      Mode in force
   2      PENDING  RO      0      A change is waiting for the queues to drain
   =====  =======  ======  =====  ==========================================================

A write whose REQ differs from the mode in force sets PENDING. While PENDING is
set, both allocation free counts read zero, so the LQ, the SQ and the store
buffer drain. In the first cycle in which all three are empty, ACTIVE takes the
value of REQ and PENDING clears, so allocation resumes in the next cycle. The
store buffer counts as empty only when it holds no line and no LR lock is held,
which is once the lock's unlock write has been answered. A change can therefore
wait until about 70 cycles after the locked read of an LR was answered. A write
of REQ equal to the mode in force clears PENDING and cancels a pending change.

3.3 FILTER
----------

The FILTER register selects the replay filter and enables the address check of
the unresolved flag. Its fields are listed in the following table.

.. table:: FILTER fields

   =====  ======  ======  =====  ==========================================================
   Bit    Name    Access  Reset  Description
   =====  ======  ======  =====  ==========================================================
   1:0    CODE    RW      0      Replay filter, coded as below
   2      ACHK    RW      0      Address check enable
   =====  ======  ======  =====  ==========================================================

A write takes effect in the cycle after its access phase. This is safe because every flag, stamp,
bound and granule table way is recorded whatever the setting, and each load
is decided with the setting in force at its decision. The interface
specification (section 5.4) gives the rule of the address check. The filter
codes are listed in the following table.

.. table:: FILTER codes

   ====  ====================================================
   Code  Filter
   ====  ====================================================
   0     No-unresolved-store with no-recent-snoop (reset)
   1     No-unresolved-store with no-recent-miss
   2     No-reorder
   3     Replay-all
   ====  ====================================================

3.4 PRED_CTRL and PRED_CLEAR
----------------------------

PRED_CTRL bit 0 enables the store-set predictor. While it is clear, no load is
predicted to wait and the predictor is not trained.

PRED_CLEAR holds the clear period in cycles. At the end of each period a
background sweep invalidates the SSIT, one row of each of the four banks per
cycle, which takes 512 cycles. The period is counted from the end of reset,
whether or not a sweep is running, so sweeps start every PRED_CLEAR cycles
(the first in cycle PRED_CLEAR after reset), and a period that ends during a
sweep starts none. A write does not restart the count. A write of a value P
while the count stands at P - 1 or more starts a sweep in the next cycle, and
a write of 0 holds the count at zero. Predictions made during a sweep remain hints. A
value of 0 stops the periodic clear. A sweep also runs after reset, because the
table contents are not reset, and no prediction is made until it has finished.

A squash that trains the predictor writes the load and store entries of its
store set. Allocation groups see them from the third cycle after the squash
(``m_squash_valid``) when the two entries sit in different SSIT banks, and from
the fourth when they share a bank. A squash that arrives while a training is in
progress does not train.

Each SSIT bank is read once per allocation cycle. Eight SSIT entries written by
training are also kept in flops, and an access whose entry is among them takes
it from there. A kept entry is marked when it serves an access that lost its
bank, and when a training's two entries share a bank, its load entry is marked
as it is kept. Training replaces unmarked entries first and clears the marks it
passes over. Any other access that meets a bank already taken in
its group, by an earlier access or by a training read, goes unpredicted. The
sweep drops a kept entry when it clears the entry's row, and a training that
reads an entry in the cycle the sweep clears its row treats the entry as
invalid. PRED_CONFLICT counts
every cycle in which a bank was asked twice, whether or not a kept entry served
the access.

3.5 CNT_CTRL
------------

Writing 1 to bit 0 clears every event counter. A clear wins over an increment
in the same cycle. The register reads as zero.

4. Event Counters
=================

Each counter is a 32-bit read-only register that wraps, and it can advance by up
to four in one cycle. Reset and CNT_CTRL clear it. The increments are
registered before they are added, so an event is seen in a read whose setup cycle
is at least two cycles after it. The counters are listed in the following table.

.. table:: Event counters

   ======  ================  ==================================================================
   Offset  Name              Counts
   ======  ================  ==================================================================
   0x100   LD_COMMIT         Committed LOAD ops, IO and faulting loads included
   0x104   REPLAY            Loads replayed
   0x108   SQUASH_UNRES      Squashes of loads that bypassed an unresolved store
   0x10C   SQUASH_EPOCH      Squashes of reordered loads whose stamp changed
   0x110   SQUASH_BOTH       Squashes with both causes
   0x114   FWD_SQ            Loads forwarded from the SQ
   0x118   FWD_SB            Loads that took bytes from the store buffer
   0x11C   STALL_LQ_FULL     Cycles with no free LQ entry
   0x120   STALL_SQ_FULL     Cycles with no free SQ entry
   0x124   STALL_SB_FULL     Cycles with the store buffer full
   0x128   STALL_WAIT_ST     Cycles with a load parked on an older store
   0x12C   STALL_PRED        Cycles with a load parked on a predicted store
   0x130   STALL_L1_RETRY    Cycles with a load parked on an L1D retry
   0x134   STALL_L1_MISS     Cycles with a load parked on an L1D miss
   0x138   STALL_TLB_MISS    Cycles with a load parked on a DTLB miss
   0x13C   PRED_CONFLICT     Allocation cycles in which an SSIT bank was asked twice
   0x140   SQUASH_OTHER      Squashes with neither cause flagged
   0x144   REPLAY_UNRES      Replays whose cause includes the unresolved flag
   0x148   REPLAY_EPOCH      Replays caused by the reorder or epoch term only
   0x14C   CHECK_SAVED       Flagged loads whose replay the address check removed
   ======  ================  ==================================================================

The LQ and SQ full counts leave out reset and the first cycle after it, a cycle
with a flush and the cycle after it, and a pending mode change, in which
allocation is stopped for other reasons.

5. Reset
========

During reset ``pready`` is low and no transfer is accepted. Reset returns every
register to the value in section 2. No transfer may be in its setup or access
phase in a cycle with ``rst`` high. A transfer may start with its setup cycle in
the first cycle after reset.
