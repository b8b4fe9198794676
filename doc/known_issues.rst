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
   * - NB-5
     - Unbounded proofs of forwarding, the replay rule and head progress
     - ``make formal`` proves load queue order by induction and checks the
       other three properties to depths 8, 12 and 24 only (head progress bound
       11 cycles). The replay proof stops at depth 12 because each step of the
       replay pipeline roughly triples its run time.
   * - NB-6
     - ``make pnr`` of the whole block
     - ``make pnr`` lays out queue control at full size (routed, no DRC,
       setup +1,314.7 ps and hold +12.0 ps over the WC and BC corners, routed
       netlist equal to the RTL with registers compared by function). The
       other units, the reduced-size build of the whole block, the gate-level
       run from X and the top-level test on the netlist are not done.
   * - NB-7
     - Two-hart directed tests of DR-03, DR-05, DR-06 and SR-2, and a slow
       uncached device for SR-4
     - The two-hart testbench runs random traffic and the litmus shapes. The
       directed tests are not written yet. The unit tests and the protocol
       models cover the rules.
   * - NB-8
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
   * - KT-3
     - ``prog_rate.memmove.rvwmo.113``
     - 437 replays per thousand committed loads (target 50, seeds 113 and 201
       to 203 give 437 to 501). The byte-copy loops reach the single
       store-address port at two stores per cycle, so younger loads issue
       ahead of the store backlog and carry the unresolved flag.
   * - KT-4
     - ``prog_rate.list_walk.rvwmo.114``
     - 121 per thousand (121 to 153). The stores to each node and the load of
       the next pointer wait for the same pointer load, and the load often
       issues first.
   * - KT-5
     - ``prog_rate.producer_consumer.rvwmo.117``
     - 341 per thousand (272 to 341). The ring-slot store takes its address
       from a just-loaded index, and the next load of the index issues before
       it.
   * - KT-6
     - ``prog_rate.store_loop.rvwmo.115``
     - 50.3 per thousand (7 of 139 loads, up to 86 on other seeds). Scattered
       stores keep the store-address port busy, so younger loads pass them.
   * - KT-7
     - ``top.mp_target.rvwmo.47``
     - Two-hart traffic with one invalidation per 50 cycles replays 51.7% of
       committed loads (target at most 25%), and 47.1% with random
       invalidations off. Most replays come from loads issued ahead of
       unresolved older stores.
   * - KT-8
     - ``top.head_reservation.rvwmo.123``, ``top.head_reservation.tso.124``
     - An SC after its LR, with no AMO between them and no invalidation of its
       line, returns 1 where the specification gives 0.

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
   * - KW-7
     - The testbench L1D asserts rules 1, 2 and 4 of the interface and meets
       rules 3 and 5 by construction, never invalidates a locked line, and does
       not report permission gains as fills (model finding MF-1)
     - Deferred invalidations and the no-recent-miss filter are therefore not
       exercised at the top level.
   * - KW-9
     - The replay check pointer loop (from the LQ head pointer to the check
       register) is the worst path of the block, and every register-to-register
       path within 20 ps of the limit starts at the LQ head pointer
     - +11.6 ps with ideal clocks and fan-out wires, +124 ps by the layout
       estimate (``make synth``). Met in synthesis, not yet after layout of the
       whole block.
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
   * - KW-13
     - Replay reads dropped after a miss or mismatch still advance the replay
       epoch
     - Younger loads that executed before them count as reordered, which costs
       replays, never correctness (``top.random.rvwmo.1`` replays 634 loads per
       thousand, 520 with the earlier one-at-a-time replay).
   * - KW-14
     - A filter write while loads are in flight can make a load at compare need
       a read that it was not given
     - It is read again through every stage, one rewind per write.
