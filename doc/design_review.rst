==============
Design Review
==============

1. Method
=========

The plan was reviewed before design work by reviewers who had no part in it and
were given only the requirements and the plan. They worked concrete cases through
it and reported faults they could show. A second review of the plan added six
cases, and the two protocol models (``make model``) found four more. The change
from one replay at a time to the replay pipeline was reviewed in the same way and
added eight cases. The address check of the unresolved flag was reviewed in the
same way and added five cases, and the pipe model then found three more. The
change to the dependence predictor was reviewed in the same way after the two
cases that motivated it, and the review added seven. The plans for the layout's
port constraints, the chain of equivalence checks and the shorter CI run were
reviewed in the same way and added thirteen, and a review of the laid-out
release added seven. Each
finding names the failing case, its severity, the fix and the test or run that
covers it. Tests are named as the regression names them (``make test``), with
their seeds. Where the covering test is not yet written or does not pass, the
finding says so.

2. Findings
===========

The findings of the first review are listed below.

.. list-table:: First review
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - TSO ordered writes: a missing head entry refuses the resident entry behind it for order, and the resident entry waits for a fill that never comes. The same happens with no MSHR free.
     - Hang
     - Refusals carry a cause. A miss is retried after its MSHR's fill, busy after any fill or a fixed count, and order-refused entries are resent in age order behind the oldest refused one.
     - ``top.dr01_sb_refusal.tso.21``, ``top.dr01_sb_refusal.rvwmo.22``, ``unit.store_buffer`` (DR-01 and MSHR cases), model ``lsu_pipe``
   * - DR-02
     - A wake event (walk-done, a store leaving the SQ, a predicted store resolving) arrives while the load is still in the pipe, and the load parks after it and never wakes.
     - Hang
     - Walk-done follows the misses it answers. At L3 the pipe checks the wake condition against the current state, and the LQ applies the events of the park cycle to the entry it writes.
     - ``top.dr02_wake_race.rvwmo.24``, ``top.dr02_wake_race.tso.23``, ``unit.load_queue``, model ``lsu_pipe``
   * - DR-03
     - RVWMO ``sd A; fence.tso; sd F``: the barrier reaches the SB ahead of A, so F can drain first.
     - Ordering violation
     - FENCE.TSO takes an SQ entry and becomes the SB barrier when the SQ moves it there, in order with the stores.
     - ``top.dr03_fence_tso.rvwmo.71`` and ``top.dr03_fence_tso.tso.72`` (in each of 24 rounds store F waits writable behind the barrier for 40 cycles while the fill of A is held; graph and per-poll values), ``unit.store_buffer`` (barrier case), model ``lsu_replay``
   * - DR-04
     - A mismatching load and a younger store of its stale value are both counted commit-ready before the squash.
     - Data corruption
     - The load is commit-ready only from the cycle after its squash, and the ROB acts on a squash before any commit.
     - ``top.dr04_squash_commit.rvwmo.26``, ``top.dr04_squash_commit.tso.25``, ``unit.replay``, port checker
   * - DR-05
     - TSO MP: the invalidation of B is reported after the fill of A, so the ordering check sees B's bucket unchanged.
     - Ordering violation
     - L1D rule: an invalidation is reported in the cycle it takes effect, ahead of later fills, responses and acknowledges.
     - Testbench L1D model, ``top.dr05_tso_mp.tso.73`` and ``top.dr05_tso_mp.rvwmo.74`` (300 rounds; in 150 staged rounds the younger load reads B early, the other hart's write permission invalidates B, and A is filled after it; the other rounds draw residency, fill delay and invalidation rate)
   * - DR-06
     - An SC after the LR lock timed out, before the remote store's invalidation arrives, succeeds and loses the remote update.
     - Data corruption
     - The reservation is cleared in the cycle the timeout unlock is sent.
     - ``top.dr06_sc_timeout.rvwmo.75`` and ``top.dr06_sc_timeout.tso.76`` (the remote write is deferred by the lock in early rounds, and its write permission is held until the SC has answered in later ones), ``unit.store_buffer`` (head case), model ``lsu_pipe``
   * - DR-07
     - A store that misses the DTLB never resolves. A split store is resolved after its first half, and a younger load to the second line commits stale bytes.
     - Hang, data corruption
     - A store that misses parks in its SQ entry and is re-issued after walk-done. An entry is resolved only when every half has translated.
     - ``top.dr07_store_tlb.rvwmo.28``, ``top.dr07_store_tlb.tso.27``, ``unit.store_queue``
   * - DR-08
     - A counter wraps in the cycle a load in L1 stamps it, and after a full period the stamp reads unchanged.
     - Ordering violation (rare)
     - Stages L1 to L3 record a wrap of the counters they stamped and set the flag when L3 writes the entry.
     - ``unit.replay`` and ``unit.load_pipe`` with narrow counters (three-bit epochs in the load pipe test), ``make formal`` replay proof with one-bit epochs (bounded, depth 12).
   * - DR-09
     - A load searching in the cycle an older store resolves in S2 sees it unresolved, so half the loads replay.
     - Target missed
     - The L2 search also compares against the store in S2 of the same cycle.
     - ``top.dr09_same_cycle_resolve.rvwmo.29``, ``top.dr09_same_cycle_resolve.tso.30``, ``unit.store_queue``
   * - DR-10
     - The scoreboard binds a write-and-restore value to the latest store and finds a false cycle.
     - False failure
     - The checker tries every candidate store and fails only if none keeps the graph acyclic.
     - ``selftest.graph``
   * - DR-11
     - The L3 stage with a 64-entry select and a 64:1 data mux needs about 3.3 ns.
     - Timing failure
     - Group winners of eight in L2, final select of eight in L3.
     - ``make synth``: every path meets 2,778 ps by the layout estimate (worst +128 ps). With ideal clocks and unbuffered fan-out the worst search-stage path is -255 ps, from the flush compare ahead of the group select (known issue KW-9).
   * - DR-12
     - Eight SB entries held eight cycles each give one store per cycle with no slack.
     - Target missed
     - Selection in the insertion cycle, response two cycles after the request, two hold cycles.
     - ``unit.store_buffer`` (DR-12 case), ``top.throughput.rvwmo.93`` (stores at random offsets in three pages).
   * - DR-13
     - Two loads finishing together on the two pipes mark the younger one reordered.
     - Target missed
     - A load completing in the other pipe in the same cycle counts as executed.
     - ``top.dr13_pair_complete.rvwmo.31``, ``unit.load_queue``
   * - DR-14
     - A flush applied a cycle late leaves stale free counts, and the ROB allocates past the new tail.
     - Hang or corruption
     - The flush is applied in the cycle it arrives and the free counts read zero in the next cycle.
     - ``top.dr14_alloc_after_flush.rvwmo.33``, ``top.dr14_alloc_after_flush.tso.32``, ``top.alloc_after_flush.rvwmo.10``, ``unit.queue_ctrl``

The second review of the plan found the cases below.

.. list-table:: Second review
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - TSO, ``Ld C; Ld A; Ld B`` against remote ``A=1; C=1; B=1; A=0``: B is cleared of replay before A replays and reads the restored 0, so C=1, A=0, B=0 commits.
     - Ordering violation
     - The filter is applied at the in-order check after every older replay, and a load counts as reordered when an older load replayed after it executed (replay epoch).
     - Model ``lsu_replay`` (the case and its fix), ``unit.replay`` (older-replay rule)
   * - SR-2
     - A hart spinning on LR keeps its line locked, and the lock holder never gets write permission.
     - Hang
     - An LR or AMO first unlocks any held line, and the L1D performs deferred invalidations before granting a new lock.
     - ``top.sr2_spin.rvwmo.77`` and ``top.sr2_spin.tso.78``, model ``lsu_pipe``, ``unit.store_buffer`` (head case)
   * - SR-3
     - With a full window, a flush after the youngest op names the head tag and removes every op.
     - Hang
     - The ROB never sends a flush when no younger op exists, and the port checker asserts that the flush tag is not the head tag.
     - ``top.sr3_full_window.rvwmo.37``, ``top.sr3_full_window.tso.36``, port checker
   * - SR-4
     - A slow uncached read answered miss is repeated and reads the device twice.
     - Data loss, hang
     - An uncached read is performed once. The L1D keeps the data under the MSHR, and the repeated request collects it.
     - ``top.sr4_slow_device.rvwmo.65`` and ``top.sr4_slow_device.tso.66`` (the testbench device returns a new value on every read), ``unit.store_buffer``
   * - SR-5
     - A pending mode change never takes effect under steady traffic.
     - Hang
     - Free counts read zero while the change is pending, so the queues drain.
     - ``top.sr5_mode_change.rvwmo.38``, ``top.sr5_mode_change.tso.39``, ``unit.regs``, ``unit.queue_ctrl``
   * - SR-6
     - SC.aqrl does not order younger loads, because SC has no LQ entry.
     - Ordering violation
     - SC takes an LQ entry, which counts as not executed until the SC completes.
     - Model ``lsu_replay`` (SC order program)

The protocol models found the cases below, each a counterexample to an earlier form of the rules.

.. list-table:: Protocol models
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MF-1
     - TSO, no-unresolved-store with no-recent-miss: a line gains write permission without a fill event, so the fill epoch misses an incoming edge and a forbidden outcome commits.
     - Ordering violation
     - Every gain of write permission is reported as a fill, and granting it invalidates every other copy.
     - Model ``lsu_replay`` (SC order program), ``top.l1d_permission_fill.rvwmo.63`` and ``top.l1d_permission_fill.tso.64``
   * - MF-2
     - TSO, two SB entries for line A: the older is refused for a miss, and after the fill the L1D takes the younger as the refused line sent again, so the older value is left in memory.
     - Data corruption
     - No line write is sent while an older write to the same line is unanswered or refused, in either mode.
     - Model ``lsu_pipe``, port checker, ``unit.store_buffer``
   * - MF-3
     - A store is acknowledged, then a remote write invalidates its line. A load or replay that misses uses the held SB bytes and commits the overwritten value.
     - Data corruption
     - SB bytes complete a load only together with an L1D hit.
     - Model ``lsu_pipe``, ``unit.load_pipe`` (forward case)
   * - MF-4
     - A load in the L1D request cycle stamps its bucket after the cycle's invalidation, and the read hits in the invalidation cycle.
     - Ordering violation
     - Stamps are taken before the cycle's events, and a read requested in the invalidation cycle misses.
     - Model ``lsu_pipe``, ``unit.load_pipe``

The review of the replay pipeline found the cases below. Two of them show no
fault in the design as built, and the reason is given in place of a fix.

.. list-table:: Replay pipeline review
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR-1
     - Independent always-hitting loads with no replay: a compare stage that takes one load per cycle makes at most one load per cycle commit-ready.
     - Target missed
     - While no replay is in flight, the check pointer passes up to four loads per cycle that need none, straight from the window. Only loads behind a replay in flight go through the compare stage one per cycle.
     - ``unit.replay`` (four loads pass in one cycle), ``top.throughput.rvwmo.93`` (two loads and one store committed per cycle in at least 95% of cycles).
   * - PR-2
     - ``St X; FENCE; Ld Y`` on each of two harts: the read of Y is sent before the FENCE completes and is used after it, so both loads read 0.
     - Ordering violation
     - No fault. The read pointer stops at the first entry that has not executed, and barrier entries and IO loads count as not executed until they complete at the head, so no read is sent past them.
     - ``unit.replay`` (every request checks that all older entries have executed), ``make formal`` replay proof (same check on every request)
   * - PR-3
     - Two loads mismatch back to back. The second raises a squash and a late result for a tag that the first squash's flush removes, and reads of younger loads keep going out before the flush.
     - Data corruption
     - A mismatch at compare drops every younger load in flight in the same cycle. Nothing is read or passed until the ROB's flush arrives or no younger entry is left, so at most one squash is outstanding.
     - ``unit.replay`` (mismatch run), replay checker (no read while a squash is outstanding)
   * - PR-4
     - A load found at compare to need a read that was not sent is read after younger loads were read, so a younger value can precede it, and a pass and compare that disagree can loop.
     - Ordering violation
     - It is handled like a miss: every younger load in flight is dropped and the read pointer returns to it. The second selection sees the same stamps with more events, so it can only need more and the load is read.
     - ``unit.replay`` (random traffic with filter writes and events in flight), ``make formal`` replay proof (a replay counts only if sent after every older read)
   * - PR-5
     - The replay epoch counted at request also counts the load's own read and reads of younger loads, so under no-reorder every load read ahead replays.
     - Extra replays
     - The replay epoch counts only reads taken at compare (PR-8), which always belong to older loads. The select also counts older reads still in flight.
     - ``unit.replay`` (load needing none between replayed loads, older-replay cases)
   * - PR-6
     - Replay epoch wraps while a load is in L1 to L3 and no flag is set, so after a full period the load reads as unreordered.
     - Ordering violation (rare)
     - No fault. The load pipe latches a wrap of the replay epoch in L1 to L3 together with the snoop and fill wraps, and the load queue sets the flag in every executed entry. A split load takes its fill and replay stamps with its first line. The hold register keeps that line's wraps up to L3, and in the entry write cycle the second line's own L3 term adds the fill and replay wraps while the hold path adds the first line's bucket.
     - ``unit.load_pipe`` (each counter wrapping in L1, L2, L3 and the hold cycle of a split load at three-bit epochs, and re-issued loads with random wraps), ``unit.replay`` wrap case
   * - PR-7
     - A squash is driven in the cycle a flush at an older tag removes its load, and the ROB later flushes at a tag that may belong to a new op.
     - Undefined outcome
     - A squash and late result whose load is removed by a flush in the same cycle are not sent.
     - Replay checker (no squash of a removed load), ``unit.replay`` (flushes aimed at loads in flight)
   * - PR-8
     - Reads dropped after a miss, a mismatch or a rewind, and reads of loads that pass needing none, advance the replay epoch, so loads count as reordered for reads whose data was never used (``top.random.rvwmo.1`` replays 634 loads per thousand).
     - Target missed
     - The replay epoch counts a read when compare takes it. The select counts older reads still in flight as taken, and loads in flight are marked when an older read is taken.
     - ``unit.replay`` (dropped read marks nothing, read sent again after a miss marks earlier loads, epoch checked against every pass), ``make formal`` replay proof (reordered only by taken reads)

The review of the address check of the unresolved flag found the cases below.
The protocol model ``lsu_pipe`` was then run on the check with the fixes in
place, and the rows name what it showed.

.. list-table:: Address check review
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-15
     - ``fence.tso; sd a,0(x5); sd b,0(x6)`` with x6 late and equal to x5, and ``ld 0(x5)`` forwarding a from the first store. If FENCE.TSO took no number, the late store would leave with a number below the load's bound, and the load would commit a instead of b.
     - Data corruption
     - The sequence counter advances for every SQ entry that leaves, FENCE.TSO included. FENCE.TSO writes no granule.
     - ``top.achk_dr15.rvwmo.141`` and ``top.achk_dr15.tso.142``. Model ``lsu_pipe`` (numbering property with FENCE.TSO at every position). The model shows that with the bound held as a distance, a counter that skips FENCE.TSO only widens the window, so the directed test cannot fail on that fault alone. Only a numbering property can show it: ``make formal`` (job ``replay_check``) proves the numbering invariant with FENCE.TSO entries in the harness, and its simulation twin ``a_store_number`` runs in every top-level test.
   * - DR-16
     - Split ``ld`` at X+60: the first half bypasses an unresolved ``sw`` to X+60, and the second half forwards from a ``sw`` to X+64 with a later bound. Keeping the second half's bound and flag leaves the first store's bytes unchecked.
     - Data corruption
     - A split load keeps the older bound of its halves and the OR of their unresolved flags.
     - ``top.achk_dr16.rvwmo.143`` and ``top.achk_dr16.tso.144`` (the late store early, and in S2 during either half's search). Model ``lsu_pipe``, in which the second half's rule commits stale bytes when the store resolves during the second half's search. ``make formal``: job ``search`` proves each half's flag and bound on the store queue itself, including a store that resolves in S2 during a half's search, and job ``load_pipe`` proves on the load pipe itself that a split load writes the OR of its halves' flags and the older bound, with parks, re-issue and flushes between the halves. Their twins (``a_unres_flag``, ``a_unres_bound``, ``a_merge_split_flag``, ``a_merge_split_bound``) run in every top-level test.
   * - DR-17
     - The proof with the check on, as first worded, was too strong (a store older than the forwarding store need not cause a replay) and too weak (it kept the reordered condition, so in-order loads were unchecked), and a check that is on at reset breaks the requirements' property as worded.
     - Unsound proof
     - The check is off at reset. With it off, the property as worded. With it on, the property over every load bounded by the forwarding store, plus the numbering invariant, with FENCE.TSO and split accesses in the harness.
     - ``make formal``: job ``replay`` proves the rule as worded with the check off, and job ``replay_check`` proves the checked rule over every load and the numbering invariant with the check bit free in every cycle, both by k-induction at four-entry queues, with FENCE.TSO and split accesses in the harness. Their simulation twins (``a_replay_before_pass``, ``a_replay_checked_before_pass``, ``a_store_number``) run in every top-level test.
   * - DR-18
     - A copy with dst = src + 0x1080 puts store i-16 and load i on one page offset, so a hash of page-offset bits sends every flagged load to a hit, whatever the table size.
     - Target missed
     - The hash takes the whole physical granule address. The bound is the later of the store after the forwarding store and the oldest older unresolved store.
     - ``prog_rate.copy_align.rvwmo.211``, ``prog_rate.copy_align.rvwmo.212``, ``prog_rate.copy_align.rvwmo.213``, ``prog_rate.copy_align.rvwmo.214``, ``prog_rate.copy_align.rvwmo.215`` and ``prog_rate.copy_align.rvwmo.216`` (source and destination alignments and distance drawn per seed, replays per thousand committed loads against the target of 50), and ``prog.copy_align.rvwmo.201``, ``prog.copy_align.tso.202``, ``prog.copy_align.rvwmo.203``, ``prog.copy_align.tso.204``, ``prog.copy_align.rvwmo.205`` and ``prog.copy_align.tso.206`` (values only). All six rate runs meet the target since the table keeps the bytes written (``prog_rate.copy_align.rvwmo.211`` measured 53.0 with whole granules).
   * - DR-19
     - A split ``sd`` at X+60 and a younger ``lw`` at X+64 issue together. The load's L2 search meets the store's first pass in S2 and counts the store as resolved, so the load reads stale bytes with its unresolved flag clear.
     - Data corruption
     - The same-cycle S2 compare counts a store as resolved only on its last pass.
     - ``top.achk_dr19.rvwmo.145`` and ``top.achk_dr19.tso.146`` (load issued from one cycle before to two after the store), with the check off and on. Model ``lsu_pipe``, in which the first-pass rule commits stale bytes with the check off and on. ``make formal``: job ``search`` proves the design's flag and bound at four entries, including a split store's first pass in S2 in the search cycle, and a copy without the last-pass rule fails it at step 5.

The model also found the three faults below in forms of the check that the
plan does not use. The first is the rule for wrapped loads that the review
noted without a case.

.. list-table:: Address check model
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MF-5
     - A wrap of the sequence counter clears the table in the cycle in which the entry numbered all ones leaves, so that entry's own write is lost. A flagged load whose bound is that store passes the check and commits stale bytes.
     - Data corruption
     - The wrap marks every executed load and every load in L1 to L3 as wrapped, and a wrapped load with the unresolved flag is always replayed.
     - ``top.achk_wrap.rvwmo.155`` and ``top.achk_wrap.tso.156`` (the late store numbered all ones, seven-bit counter). Model ``lsu_pipe``, in which a wrap that marks no load commits stale bytes.
   * - MF-6
     - ``sw Y`` (address late), ``sd X+60`` across a line, FENCE.TSO, then ``lw Y``. If the counter advanced on each drain pass of the split store, the first store's number would lie four below the counter at the check while the load's bound distance is three, and the load would pass with stale bytes.
     - Data corruption
     - The counter advances once per SQ entry, and both drain passes of a split store write the same number.
     - Model ``lsu_pipe``. ``make formal`` job ``replay_check`` (numbering invariant, split stores in the harness) and its simulation twin ``a_store_number`` in every top-level test. No directed test.
   * - MF-7
     - Two stores to X+16, then ``sd X+4`` with a late address, and ``ld X+4`` across two granules. A flagged load decided at the ordering pointer, while the late store is still in the SQ, finds no table entry and passes with stale bytes.
     - Data corruption
     - A flagged load is decided only once every older SQ entry has left, and until then it neither passes nor replays.
     - Model ``lsu_pipe``. ``make formal`` job ``replay_check`` (checked rule), ``unit.replay`` (the undecided wait), and ``top.achk_same_granule.rvwmo.149`` and ``.tso.150``. No directed test of this exact sequence.

3. Dependence Predictor
=======================

A per-squash log of the program run ``prog_rate.producer_consumer.rvwmo.117``
(``+PRED_LOG``) and the directed test ``pred_repeat`` found the first two cases
below. The predictor was then changed to keep eight SSIT entries written by
training in flops and to write both entries of a training together, and that
change was reviewed by a reviewer who had no part in it, given the requirements
and the plan only.

.. list-table:: Dependence predictor
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SP-1
     - In the consume loop of producer_consumer, ``sw t0,0(s2)`` (PC 0x1009a) and the next ``lw t0,0(s2)`` (PC 0x10070) both map to SSIT bank 2 and are allocated in one group. The load loses the bank, goes unpredicted and squashes in every round (27 of 37 squashes). A store and load pair repeated back to back collides the same way, so the second pair of each group squashes again.
     - Target missed
     - Eight flop copies of SSIT entries written by training serve any access whose entry they hold, ahead of the table.
     - ``prog_rate.producer_consumer.rvwmo.117`` (54.9 replays per thousand committed loads before the fix, 11.2 after), ``top.pred_repeat.rvwmo.181`` and ``top.pred_repeat.tso.182`` (back-to-back phases), ``unit.store_sets``
   * - SP-2
     - The first pair allocated after the flush of a training squash, three cycles after the squash, reads the SSIT entries from before the training and squashes once more.
     - Target missed
     - Training reads a load and a store entry in different banks in one cycle and writes both entries and both copies in the next.
     - ``unit.store_sets`` (the earliest group that sees a training), ``top.pred_repeat.rvwmo.181`` and ``.tso.182`` (800 pairs, 10 squashes, all allowed)
   * - SP-3
     - The motivating pair shares a bank, so its two entries are read one after the other and allocation sees them only from the fourth cycle after the squash. A pair allocated in the third cycle squashes once more.
     - Target missed (one squash per training)
     - None. Starting the reads in the squash cycle puts the flush compare in front of the SSIT read. Listed as known issue KW-26.
     - ``unit.store_sets`` (earliest group for one bank and for two)
   * - SP-4
     - Copies replaced in turn hold the last four trainings whether or not they serve. A loop of five pairs, each with its store and load on one bank, evicts the copy that the next pair needs, and one load squashes in every iteration.
     - Target missed
     - Second-chance replacement. A copy is marked when it serves an access that lost its bank, the load copy of a one-bank training starts marked, and training replaces unmarked copies first.
     - ``unit.store_sets`` (the five-pair loop, no load unpredicted from the second pass on), assertions ``a_second_chance``, ``a_serving_copy_marked``, ``a_used_is_valid``
   * - SP-5
     - A training read of a row in the cycle the sweep clears it returns the old set id, which the training writes back, so the entry survives the clear. A training write and a sweep write in one cycle also meet on one write port.
     - Lesser (the predictor is a hint)
     - A training read of the row the sweep clears in that cycle reads as invalid. A training write wins and the sweep pauses for that cycle. The one-cycle-later read of a one-bank training is left as known issue KW-28.
     - ``unit.store_sets`` (a load read meeting the sweep, random traffic with sweeps), assertions ``a_swept_load_read_invalid``, ``a_swept_store_read_invalid``, ``a_sweep_drops_copies``
   * - SP-6
     - A copy without its own valid bit answers for a stale index after reset, and a load and store aliasing to one SSIT index could fill two copies with one index, which a later merge updates only in part.
     - Lesser
     - No change. Every copy has a valid bit that reset and the sweep clear, and the load entry of a training matches the store's new copy and updates it in place.
     - ``unit.store_sets``, assertion ``a_copy_equals_shadow`` (every valid copy equals the table entry for its index)
   * - SP-7
     - If the copy hit were registered and the copy read a cycle later, a training that replaces that copy in between would hand another index's entry to the access.
     - Lesser
     - No change. The copies are compared and the entry selected in the allocation cycle, against the copies as they stand, and the selected entry is registered with the bank read.
     - ``unit.store_sets``, assertion ``a_copy_equals_shadow``
   * - SP-8
     - A write of the clear period in the middle of a sweep, or a period below the 512 cycles of a sweep, is not specified.
     - Lesser
     - A write does not restart the count or a running sweep, and a period that ends during a sweep starts none (``doc/registers.rst``, PRED_CLEAR).
     - ``unit.store_sets`` (random traffic with sweeps every 700 cycles). No directed test of a write during a sweep.
   * - SP-9
     - The reviewer estimated 2.6 to 2.9 ns for the allocation path through the bank read, the copy select, the LFST read, the in-group bypass and the load queue write, which the budget table of the plan does not list.
     - Timing risk
     - No change. The copy compare runs beside the bank read, and the victim is picked one cycle before the training write.
     - ``make synth`` (worst paths of the top in ``syn/README.rst``, none in the predictor)


4. Layout Constraints, Equivalence and CI Run
=============================================

The plans of this release for the port constraints of the layout, the chain of
equivalence checks and the shorter CI run were reviewed in the same way before
the runs that the figures come from. The review found the cases below.

.. list-table:: Layout, equivalence and CI review
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-1
     - Before the clock tree is built, the timer adds the ideal latency of ``clk`` at the reference pin of an output delay but not at that of an input delay. Input paths therefore look shorter in setup by the latency (324 ps at the reduced size, 552 ps at full size) until the tree is built.
     - Timing risk, before the tree only
     - None in this release. From the clock tree step on, the reference pin's propagated arrival counts for inputs and outputs alike, and setup is repaired there and after routing. The comments of the SDC and the layout notes state the behaviour. Known issue KW-31.
     - Timing report of the placed reduced-size layout (``s_ld0_base[63]`` launched at 0 ps and captured at 324 ps), ``make pnr`` and ``make pnr PNR_SIZE=full`` (setup met at WC, +436.2 ps and +477.4 ps)
   * - RV-2
     - The sign-off port check looked up the virtual port clock, so removing that clock would fail ``make pnr`` at both sizes.
     - Check failure
     - The check now requires a minimum and a maximum delay from one register clock pin on every data port and a timed path on every connected port, and reports the arrival at the reference pin at each corner.
     - ``make pnr`` (2,973 of 2,973 ports), ``make pnr PNR_SIZE=full`` (3,027 of 3,027)
   * - RV-3
     - A reference pin that matches nothing is only a warning in synthesis but stops the flow's timer, and a register inside a generate loop or one removed as unobservable would do so at one size only.
     - Flow failure
     - The reference is ``u_regs.mode_hold_reg``, outside any generate loop in a unit that does not shrink. The SDC stops unless exactly one pin matches, and step 1 fails on any SDC warning other than the reading of the reference pin.
     - ``make pnr`` and ``make pnr PNR_SIZE=full`` (the same pin at both sizes)
   * - RV-4
     - A port clock latency per corner cannot be written for the stock flow, which reads one SDC after defining both corners, and the latency command has no corner option.
     - Plan fault
     - Not used. The register reference pin was taken, and the SDC says why.
     - None needed
   * - RV-5
     - The chain keeps the RTL's unknown bits in its first check. With them free it meets the undecided outputs again, with them as don't-care it proves no more than the earlier hand-run job, and at the reduced size no read passes an end, so a reduced-size pass says nothing about them.
     - No verdict
     - Every read of the load queue indexed past its last entry returns zero (ID register 1.2). Synthesis reports no such read at either size, and the first check keeps the unknown bits free with no reset named.
     - ``make pnr PNR_SIZE=full`` (RTL against the synthesized netlist equivalent), ``unit.load_queue``, ``make test``
   * - RV-6
     - The chain proves the routed netlist equal to the RTL only if both checks share their assumptions. A second check that leaves the first cycles unseen would pass a routed fault just after reset.
     - Proof gap
     - The second check pairs every register in strict mode with no reset assumed, with the same clock and Liberty files as the first, the macro's included, so it holds from any state.
     - ``make pnr`` and ``make pnr PNR_SIZE=full`` (verdict lines of mode strict, register by register)
   * - RV-7
     - Nothing ensured that both checks read the netlist that the layout read.
     - Proof gap
     - The second check first compares the flow's copy of its input with the synthesized netlist of step 1 and fails on any difference.
     - The files of both runs of this release were compared by hand and are identical. The compare in ``tools/pnr.mk`` was added after these runs and has not yet run in the target.
   * - RV-8
     - Batch runs of the simulator ignore a seed given as a plusarg, so a batch conversion would run every row on one seed.
     - Lost seeds
     - Batch runs are not used. Every run has its seed on its own command line, and runs of one model share its compiled work instead.
     - ``make test``
   * - RV-9
     - The unmodified unit tests ran seed 1 only while mutants run seeds 1 to 3, so a mutant failing seed 2 counted as killed even if the design failed that seed. Any error exit counts as a kill.
     - Wrong verdict
     - The unmodified unit tests now run all three seeds and must pass each. A kill is still any error exit of a copy that elaborates. Known issue KW-33.
     - ``make mutants``
   * - RV-10
     - The two-core budget was not shown, and the longer program runs add work.
     - Target risk
     - The whole CI run is measured on two cores and on eight, each on an otherwise idle machine. Both meet their budgets on the release 1.3 RTL.
     - ``taskset -c 0,1 .ci/run`` (46.4 minutes), ``.ci/run`` on eight cores (19.8 minutes)
   * - RV-11
     - The time-out of a mutant run counts wall-clock time with the compile included, so it depends on the machine's load.
     - Flaky CI
     - None. A time-out is no kill and fails the target, so it can fail CI but never pass a mutant. Seeds 2 and 3 reuse the row's compiled model. Known issue KW-33.
     - ``make mutants``
   * - RV-12
     - The one instrumented build is two (the sequence-wrap test needs its own), and the random start state needs the simulator's own option, so not every run can share a build.
     - Accounting
     - The shared models are counted as they are: one simulator model for the top-level and program runs, one for the wrap test, a build of its own for the random start state, and two instrumented builds, which also give the Verilator verdicts of ``make test``.
     - ``make test``, ``make coverage``
   * - RV-13
     - The Verilator build of the regression had no prerequisites, so a kept build folder would run old RTL after a change.
     - Stale verdict
     - The Verilator runs of ``make test`` use the instrumented build of ``make coverage``, which depends on every RTL, testbench and assertion source.
     - ``make test``, ``make coverage``

5. Review of the Laid-Out Release
=================================

The laid-out release was reviewed by working cases through the RTL, the
assertions and the sign-off scripts at full size and at the layout's reduced
sizes. Each case below has a test that fails on the earlier RTL or a run that
shows the weakness, and the fix was made before the full-size layout was run
again. Case RC-8 was found by running copy and store loops over many physical
page placements.

.. list-table:: Review of the laid-out release
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RC-1
     - A faulting LR or IO load is commit-ready before the head-op unit starts on it. The ROB commits it in the start cycle and allocates load H in the same cycle, and the unit's done mark then falls on H, which is counted commit-ready and replayed before it has executed.
     - Data corruption
     - The done mark needs the LQ head to hold the unit's own tag. The bound assertion ``a_hop_head`` checks it.
     - ``top.head_commit_alloc.rvwmo.221``, ``top.head_commit_alloc.tso.222``, and the commit-ready check of the ROB model in every top-level run
   * - RC-2
     - Under filter 1 an IO load answered hit brings outside data in without a fill, so a younger load reordered around it keeps a value older than the device read.
     - Data corruption
     - An uncached read answered hit advances the fill epoch and marks the loads in flight (interface specification, section 5.1). Assertion ``a_io_hit_counts_as_fill``.
     - ``top.io_fill_epoch.rvwmo.231``, ``top.io_fill_epoch.tso.232``
   * - RC-3
     - A younger branch flush that arrives between a squash and the squash's own flush ends the hold, so replay reads and commit-ready counts pass the squashed load.
     - Ordering
     - The hold ends only on a flush that removes the load after the squashed one, or when no younger entry is left. Assertion ``a_squash_hold``, and the replay proofs now allow any flush while a squash is pending.
     - ``top.squash_hold.rvwmo.233``, ``top.squash_hold.tso.234``, ``unit.replay``, ``make formal`` (replay, replay_check)
   * - RC-4
     - In the second cycle after a flush the LQ commit-ready count shows its value from before the flush while fewer entries remain.
     - Wrong count
     - The count formed in the recovery cycle is cut to the entries the flush kept. Assertions ``a_lq_cready_held`` and ``a_sq_cready_held``.
     - ``top.flush_cready.rvwmo.223``, ``top.flush_cready.tso.224``, ``unit.queue_ctrl``
   * - RC-5
     - With the address check on, a flagged load sent back by a stop at compare waits two cycles for a new lookup, and ``a_prog_wait_idle`` fired on legal traffic.
     - False failure
     - The step bounds grow by the lookup in that case only. ``a_head_passes`` keeps 11 cycles.
     - ``top.achk_relook.tso.241``, ``top.achk_relook.rvwmo.242``
   * - RC-6
     - The layout sign-off read no Liberty view of the RAM macro, so every path into and out of both macros went untimed at both corners.
     - Check gap
     - The macro's view is read at both corners, and the sign-off fails on any instance whose master has no Liberty cell at a corner (power-only physical cells excepted).
     - ``make pnr PNR_SIZE=full``
   * - RC-7
     - Any mention of a run id in double back-quotes in the known-issues list made its failure known, so three program replay-rate runs named among the weaknesses could fail unseen. The coverage target had the same rule.
     - Check gap
     - A failure is known only when a KT row of the failing-test table names it.
     - ``make test``, ``make coverage`` (shown failing on copies of the tree)
   * - RC-8
     - A load stream in one page and a store stream in another, at nearby offsets, with page folds that are equal or differ in bit 1. In the direct-mapped table of 256 untagged entries each flagged load met an in-bound store of the other page in its entry and kept its replay, at up to 390.7 replays per thousand committed loads against at most 50.
     - Missed target
     - The table has 64 sets of two tagged ways and an evicted number per set (interface specification, section 5.4), so a store to another granule counts only through the evicted number of a way written inside the load's bound. Known issue KW-38 gives the case that remains.
     - ``prog_rate_fold_eq.page_streams.rvwmo.250``, ``prog_rate_fold_bit1.page_streams.rvwmo.251``, ``prog_rate_fold_eq.copy_align.rvwmo.214``, ``prog_rate_fold_eq.copy_align.tso.326``, ``prog_rate.copy_align.rvwmo.230`` (each fails on the earlier table), ``unit.replay`` (table cases a to e), ``make formal`` (replay_check), model ``lsu_pipe``, ``make rate-sweep``
