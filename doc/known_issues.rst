=============
Known Issues
=============

1. List
=======

Each line names a test that fails, a target that is missed or a feature that is
not built yet, with the reason. A test named here in double back-quotes (named
as ``top.<test>.<mode>.<seed>``) does not fail the regression. No test of the
regression fails at present.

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
     - Two-hart testbench, ``make test MODE=tso SEED=17`` against a second hart
     - The testbench drives one LSU. The constraint-graph checker and the litmus
       shapes exist and pass their self-test (``selftest.graph``), but no run
       drives them through two LSU instances yet.
   * - NB-2
     - ``make test LITMUS=<shape>``
     - Depends on NB-1.
   * - NB-3
     - ``make test PROG=<program>`` feeding the trace through the LSU
     - The programs and the trace builder run (``make progs``). The testbench
       does not yet read a trace (``+TEST=prog``).
   * - NB-4
     - Measured targets: load-to-use, two loads and one store committed in 95%
       of cycles, replay rates on programs and under two harts
     - Not measured. The random tests print replays per thousand committed
       loads, but on random traffic with unresolved stores, not on the target
       workloads.
   * - NB-5
     - Unbounded proofs of forwarding, the replay rule and head progress
     - ``make formal`` proves load queue order by induction and checks the
       other three properties to depths 8, 20 and 24 only. Induction did not
       close without invariants that exclude unreachable parked-store and
       replay-engine states.
   * - NB-6
     - ``make pnr``
     - Not started. The load queue, store queue, predictor and store buffer
       each exceed 40,000 cells, so layout needs reduced sizes.
   * - NB-7
     - Two-hart directed tests of DR-03, DR-05, DR-06 and SR-2, and a slow
       uncached device for SR-4
     - Depend on NB-1. The unit tests and the protocol models cover the rules.

1.2 Weaknesses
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
   * - KW-4
     - One load replays at a time, about five cycles each
     - Enough for the replay-rate targets, costly under the replay-all filter.
   * - KW-5
     - At store queues below 16 entries the MSHR id of a parked load is compared
       on its low bits only
     - The id shares the store pointer field. A load can wake early, never
       late.
   * - KW-6
     - AMO, LR and SC to an IO address are treated as cacheable
     - Not specified yet.
   * - KW-7
     - The testbench L1D asserts rules 1, 2 and 4 of the interface and meets
       rules 3 and 5 by construction, never invalidates a locked line, and does
       not report permission gains as fills (model finding MF-1)
     - Deferred invalidations and the no-recent-miss filter are therefore not
       exercised at the top level.
   * - KW-8
     - Load queue, store queue, load pipe and store buffer files are above the
       style's 600 lines of logic
     - Not yet split.
   * - KW-9
     - Flush age compares from the head tag are the longest paths in synthesis
       (about 30 cells deep), and the replay check pointer loop is the worst
       register-to-register path
     - Met with margin by the synthesis estimate, not yet after layout.
