=============
Known Issues
=============

1. List
=======

Each line names a test that fails, a target that is missed or a weakness, with
the reason. A run that fails is reported as known, and does not fail the
regression, only when its id in double back-quotes
(``top.<test>.<mode>.<seed>``) opens the second cell of a KT row in the
failing-test table of section 1.1. Every feature of the requirements is built, and no run shows
data corruption or a hang.

1.1 Failing Tests and Missed Targets
------------------------------------

No test of the regression fails and no target is missed, so this section
holds no table.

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
   * - KW-2
     - The reordered flag can be set when every older entry has executed
     - The ordering pointer looks four entries ahead per cycle. An exact
       executed-up-to point gave the same replay figures on every program-rate
       run (``prog_rate.*``) with the check on and under the no-reorder filter,
       so the lookahead is kept. A lagging pointer costs replays, never
       correctness.
   * - KW-5
     - At store queues below 16 entries the MSHR id of a parked load is compared
       on its low bits only
     - The id shares the store pointer field. A load can wake early, never
       late.
   * - KW-10
     - In the cycle after a flush the load queue window still reports the
       removed entries as valid
     - The tails move back one cycle after the flush, which keeps the tail
       recovery off the flush path. The replay unit passes only entries that
       have executed, and a removed entry never has, so no removed entry is
       checked. The LQ commit-ready count formed in that cycle is cut to the
       kept entries, because the check pointer is pulled back only with the
       tail.
   * - KW-11
     - A mode change that waits for empty queues takes effect one cycle later
       when a flush empties them
     - The tails move back in the cycle after the flush. The specification
       gives no cycle for the change, and the mode-change tests pass.
   * - KW-12
     - A replayed load whose read waits for an older store to reach the store
       buffer costs about five cycles, and so does a load whose unresolved flag
       waits for the address check
     - That store commits only after the older load's compare, so runs of
       replays mixed with stores do not flow back to back.
   * - KW-14
     - A filter write while loads are in flight can make a load at compare need
       a read that it was not given, and a write of the address check bit can
       decide a split load again between its two line reads
     - The load is read again through every stage, one rewind per write. A
       split load decided again by the check bit passes or is read again, and
       either outcome is sound. The progress assertions take such a write as a
       break of their rules, as they do a filter write.
   * - KW-15
     - IO loads are left out of the two-hart constraint graph
     - A device read returns a value that no store wrote. Each hart's reference
       checks it against its own device read.
   * - KW-18
     - The quick layout run (``make pnr``) takes the whole block at reduced
       sizes (LQ 4, SQ 4, store buffer 2, SSIT 64, LFST 8, 4-bit epochs),
       which is about 132,000 cells after synthesis, above the 40,000 aimed at
     - Many units do not shrink with the parameters, and the granule table of
       the address check keeps its 64 sets of two tagged ways. Every array is below the macro
       threshold at these sizes, so no register-file macro is placed there. The
       release check is the full-size run (``make pnr PNR_SIZE=full``), which
       places both macros and passes every check of ``make pnr``.
   * - KW-19
     - The gate-level runs of ``make pnr`` cover the test ``random`` on the
       synthesized netlist, in RVWMO (seed 1) and TSO (seed 2)
     - The routed netlist is not simulated. It is proved equal to the
       synthesized netlist register by register, and that netlist is proved
       equal to the RTL with registers matched by function, because synthesis
       removes constant and unread registers and merges equal ones. In every
       gate-level log the known-output checker of the second hart
       (``tb.hart1.dut``) counts no cycle, because the second hart gets no
       clock in single-hart tests, and the pass rule reads the first hart's
       count. No two-hart test runs at gate level.
   * - KW-21
     - A load that executes while an older replay read is in flight counts that
       read as an older replay
     - It costs replays, never correctness. Reads dropped after a miss, a
       mismatch or a rewind no longer count.
   * - KW-24
     - The replay proofs model the load queue, the load pipes and the store
       queue search in their harness
     - The design's own unresolved flag and bound are proved on the store
       queue with its store-address pipe at four entries (job ``search``),
       the pick among groups of the search at sixteen entries
       (``search_groups``), and the merge of a split load's halves on one
       load pipe (``load_pipe``). These proofs are not joined to the replay
       proofs, so the path from the search to the replay unit is checked
       whole only in simulation. The pick among groups at 64 entries, the SQ
       resolve event, the wrap marking in L1 to L3, SC, AMO, IO and faulted
       entries in the replay proofs, and the full-width counter and table are
       in no proof (``formal/README.rst``).
   * - KW-26
     - A training whose load and store entries share an SSIT bank is seen by
       allocation only from the fourth cycle after the squash
     - The two entries are read one after the other, so a pair allocated in
       the third cycle after the squash can squash once more. Entries in two
       banks are seen from the third cycle. Starting the reads in the squash
       cycle would put the flush compare in front of the SSIT read (review
       SP-3).
   * - KW-27
     - An access that meets a taken SSIT bank goes unpredicted when its entry
       is not among the eight kept in flops
     - Each bank has one read per cycle. Kept entries that serve such accesses
       are replaced last, so a loop needs no more than eight of them. It costs
       squashes, never correctness.
   * - KW-28
     - No training is done during the first SSIT sweep after reset (512
       cycles), and a one-bank training can write back the set of a load entry
       that the sweep cleared in the cycle after its read
     - The table is not reset, so nothing is trained until the first sweep
       ends. In the shorter form of ``prog_rate.producer_consumer.rvwmo.117``
       of release 1.1, 3 of its 6 squashes fell in that time. The run that now
       commits 10,081 loads was not broken down in the same way. A load entry
       kept by the second case keeps its old set for one more clear period.
   * - KW-29
     - A cut SC or AMO that the two-hart graph lacked would be found only when
       a load or the final memory read its value
     - On a copy of the testbench with the graph entry of the cut op removed,
       ``mp_reset.tso.203`` and ``mp_reset.rvwmo.204`` still passed, because
       the bytes written were overwritten unread. The line write's mask and
       data and the value read by the AMO are checked directly at the reset.
   * - KW-30
     - The layout's port delays count from the clock's arrival at one register
       (``u_regs.mode_hold_reg``), which stands for every register
     - A port check is off by the skew between the reference register and the
       port's own register. At full size after routing the BC tree reaches
       the registers at 291.8 ps to 345.6 ps and the reference pin at 312.5 ps
       to 331.8 ps (``make pnr PNR_SIZE=full``). The SDC stops the flow if the
       pin is missing, and synthesis reads the pin as the clock itself.
   * - KW-31
     - Before the clock tree is built, input delays do not see the ideal
       latency of ``clk`` at the reference pin, while outputs and registers do
     - Until the tree is built, input paths look shorter in setup by the ideal
       latency (324 ps at the reduced size, 552 ps at full size) and longer in
       hold, which misleads timing-driven placement. From the clock tree step
       on, the propagated arrival at the reference pin counts for inputs and
       outputs alike, and both layouts meet setup and hold at both corners.
       Dropping the ideal latency would make the steps before the tree
       consistent, but it was found after the runs of this release.
   * - KW-32
     - ``prog_rate.atomic_counter.rvwmo.116`` commits 603 loads, below the
       10,000 of the other program runs
     - Each round of its loop holds two LR/SC pairs and five AMOs, which run
       at the head one at a time, and three plain loads, so a round takes
       about 145 cycles. 10,000 loads would need about 3,300 rounds and some
       480,000 cycles. One replay moves its figure by 1.7 per thousand.
   * - KW-33
     - A mutant is killed by any error exit of a copy that elaborates, and its
       time-out counts wall-clock time with the compile included
     - A crash of the simulator would count as a kill. The kills of this
       release were read in the logs of ``make mutants``, and each ends in a
       failed check or assertion of the unit test. A time-out under heavy load
       is no kill and fails the target, so it can fail CI but never pass a
       mutant.
   * - KW-34
     - Nearly every load of ``prog_rate.store_loop.rvwmo.115`` lies in its
       compare loop after each batch of stores
     - The scatter loop holds stores only, so the figure measures loads that
       follow recently drained stores.
   * - KW-35
     - With the address check on, the progress bounds are checked in
       simulation only
     - The progress proof runs with the check off. With the check on, a
       flagged load sent back by a stop at compare waits two cycles for a new
       lookup, and the step assertions allow these cycles in that case only.
       ``a_head_passes`` keeps 11 cycles in every case, and no run of
       ``make test`` has exceeded it. An induction run of the progress harness
       with the check on ended undecided and is not part of ``make formal``.
   * - KW-36
     - A faulting SC or AMO is counted commit-ready only four to five cycles
       after it reaches the LQ head
     - The head-op unit marks it done at the head, while a faulting LR or IO
       load is counted as soon as it is written back. This costs latency on a
       trap, never a wrong value, and section 2.5 of the interface
       specification allows a count that is lower than it could be.
   * - KW-37
     - At BC the layout's timer leaves out one arc of the XOR2 and XNOR2 cells
       (x1 and x2)
     - The fast library gives these cells an A-to-Y arc with no condition
       beside the two conditional arcs, and the slow library, which the timer
       links first, has no such arc. The conditional arcs of both senses are
       timed at both corners, so no path goes untimed, but the sign-off does
       not fail on arcs that the corners do not share.
   * - KW-38
     - A flagged load replays when three granules of one of its sets were
       written inside its bound, whatever their pages
     - The third write evicts a way written inside the bound, and the set's
       evicted number then covers every granule of the set. No program run
       or placement rule of the regression or of ``make rate-sweep`` has
       shown it above the replay target, and ``unit.replay`` checks both
       outcomes. The table has two ways per set, so three streams of stores
       whose pages fold to one set can still cost such replays.
   * - KW-39
     - ``memmove.S`` and ``store_loop.S`` keep their data in one area, so
       their placed runs do not move a load stream and a store stream into
       separate pages
     - Their placed runs give the figures of the drawn runs. The streams of
       a copy and of a store loop through separate pages are run by
       ``page_streams.S`` and ``copy_align.S`` under ``fold_eq`` and
       ``fold_bit1``.
   * - KW-40
     - ``make synth`` times 19 endpoints of the load queue's re-issue pick
       below the clock with fan-out wires, by up to 112.9 ps
     - The path from ``u_load_queue.u_issue.rei_idx_reg`` to
       ``rei_sq_pos_reg`` is mapped as a chain of about twenty AND-OR cells
       behind an unbuffered net of fan-out 62, in logic that release 1.4 does
       not change. The layout estimate of the same run is +83.7 ps, the
       synthesis of ``make pnr PNR_SIZE=full`` gives +1.2 ps with fan-out
       wires, and the routed layout meets setup with +375.6 ps at WC and
       +1,469.4 ps at BC.
   * - KW-41
     - A wrap of the 8-bit replay epoch marks every load in flight as wrapped,
       so a run with many replays adds epoch replays of its own
     - Any epoch wrap marks the loads in flight, as section 5.1 of the
       interface specification gives, so each reads its stamps as changed and
       counts as reordered, and filter 0 replays it. A flagged load marked
       wrapped also keeps its unresolved term (section 5.4). The replay epoch
       wraps once every 256 replay reads, and no program run of the
       regression replays often enough for this to show.
