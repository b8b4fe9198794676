=============
Known Issues
=============

1. List
=======

Each line names a test that fails, a target that is missed or a feature that is
not built yet, with the reason. A test named here in double back-quotes (named
as ``top.<test>.<mode>.<seed>``) does not fail the regression. The tests that
fail are listed in 1.2.

1.1 Features and Checks Not Built Yet
-------------------------------------

The items below are part of the block's requirements and are not yet in the
project.

.. list-table:: Not built yet
   :header-rows: 1
   :widths: 8 40 52

   * - No.
     - Item
     - Reason or state
   * - NB-1
     - Unbounded proof of the replay rule
     - ``make formal`` proves load queue order (k-induction, k = 6), forwarding
       (k = 3) and head progress (k = 3, bound 11 cycles) at four-entry queues,
       and checks the replay rule to depth 12 only. Induction for it needs
       replay-pipeline invariants not yet written, and PDR gave no result
       within 25 minutes.
   * - NB-2
     - Resets, faults and agent readers in two-hart runs
     - The two-hart random runs use neither resets nor faults, and agents act
       only as the IRIW writers.

1.2 Failing Tests and Missed Targets
------------------------------------

The tests below fail and are kept in the regression, which reports them as
known. Each one measures a requirement that the design does not meet yet.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 8 40 52

   * - No.
     - Test
     - Measured and cause
   * - KT-1
     - ``prog_rate.memmove.rvwmo.113``
     - 234.3 replays per thousand committed loads (target 50, other seeds 102
       to 217 in earlier runs). The byte-copy loops allocate about eight stores per seven
       cycles through the eight-wide frontend, above the single store-address
       port, so younger loads issue ahead of unresolved older stores and
       carry the unresolved flag.
   * - KT-2
     - ``prog_rate.list_walk.rvwmo.114``
     - 91.8 per thousand (other seeds 87 to 149 in earlier runs). The stores to each node and
       the load of the next pointer take their address from the same pointer
       load, and the load often issues first.
   * - KT-3
     - ``prog_rate.producer_consumer.rvwmo.117``
     - 219.7 per thousand (other seeds 184 to 278 in earlier runs). The ring-slot store takes
       its address from a just-loaded index through a multiply, and the next
       load of the index issues ahead of it.

The replay-rate misses share one cause. The no-unresolved-store filter replays
every load that passed an unresolved older store, whatever the store's address
turns out to be. A filter that also compares the address (for example a store
vulnerability window indexed by address) would remove most of these replays, but
it is not among the filter combinations that the block is built on, and it would
need its own design review.

1.3 Weaknesses
--------------

The items below were found by tests, probes or reading, and are not data
corruption or hangs seen in any run.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 8 40 52

   * - No.
     - Item
     - Reason
   * - KW-1
     - A split load whose first half alone sees a store wait or a DTLB miss is
       retried at once instead of parking on the event
     - The pipe has no wake-event inputs, so it writes the entry with the
       condition already met. It only costs pipe slots, but an older load tied
       to the same pipe could be delayed while the store drains.
   * - KW-2
     - The reordered flag can be set when every older entry has executed
     - The ordering pointer looks four entries ahead per cycle. A lagging
       pointer costs replays, not correctness.
   * - KW-3
     - Re-issue is not strictly oldest first
     - An offer held until the pipe accepts it is not replaced by an older
       entry that wakes later.
   * - KW-5
     - At store queues below 16 entries the MSHR id of a parked load is compared
       on its low bits only
     - The id shares the store pointer field. A load can wake early, never
       late.
   * - KW-9
     - With ideal clocks and fan-out wires, synthesis misses 360 MHz on input
       paths: -128 ps on the store-address add (``s_sta_offset`` to the S1
       address register) in one run, and -343 ps from ``s_head_tag`` into the
       store queue search group registers in a run after the replay-epoch
       change
     - The layout estimate meets the clock in both runs (+116 ps and +108 ps),
       the best run of the flush fix met with +11.6 ps, and the reduced-size
       layout (``make pnr``) meets the clock at both corners. The figures move
       with synthesis's area-for-time trade-off from run to run.
   * - KW-10
     - In the cycle after a flush the load queue window still reports the
       removed entries as valid
     - The tails move back one cycle after the flush, which keeps the tail
       recovery off the flush path. The replay unit passes only entries that
       have executed, and a removed entry never has, so no removed entry is
       checked.
   * - KW-11
     - A mode change that waits for empty queues takes effect one cycle later
       when a flush empties them
     - The tails move back in the cycle after the flush. The specification
       gives no cycle for the change, and the mode-change tests pass.
   * - KW-12
     - A replayed load whose read waits for an older store to reach the store
       buffer costs about five cycles
     - That store commits only after the older load's compare, so runs of
       replays mixed with stores do not flow back to back.
   * - KW-14
     - A filter write while loads are in flight can make a load at compare need
       a read that it was not given
     - It is read again through every stage, one rewind per write.
   * - KW-15
     - IO loads are left out of the two-hart constraint graph
     - A device read returns a value that no store wrote. Each hart's reference
       checks it against its own device read.
   * - KW-16
     - The testbench DTLB answers a fault as a miss half the time, with only
       its background walk to retry it
     - In random runs a fault can be recorded about 300 cycles late.
       ``top.head_faults`` drives faulting answers as hits and checks the exact
       timing.
   * - KW-17
     - The ROB model and the generator check the fault address of a split access
       leniently (either half's address)
     - Only ``top.head_faults`` checks the exact rule of the interface.
   * - KW-18
     - ``make pnr`` lays out the whole block at reduced sizes (LQ 4, SQ 4, store
       buffer 2, SSIT 64, LFST 8, 4-bit epochs), which is 50,507 cells after
       synthesis, above the 40,000 aimed at
     - About 24,000 cells sit in logic whose size does not follow the
       parameters. Every array is below the macro threshold at these sizes, so
       no register-file macro is placed.
   * - KW-19
     - The gate-level run of ``make pnr`` covers one test (``random``, RVWMO,
       seed 1) on the synthesized netlist
     - The routed netlist is proved equal to the RTL but not simulated. The
       equivalence check pairs registers by function, not by name.
   * - KW-20
     - The testbench L1D meets interface rules 3 and 5 by construction and does
       not assert them, and in two-hart runs a write to a line that the other
       hart holds locked is refused rather than deferred
     - Deferred invalidation of a locked line is exercised by the model's own
       random invalidations, which change no data.
   * - KW-21
     - A load that executes while an older replay read is in flight counts that
       read as an older replay
     - It costs replays, never correctness. Reads dropped after a miss, a
       mismatch or a rewind no longer count.
