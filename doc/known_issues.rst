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

The runs below exceed the replay-rate target of at most 50 replays per
thousand committed loads on the RTL of release 1.3. Its granule table is
direct mapped with 256 entries and no tag, while section 5.4 of the interface
specification gives sets of tagged ways. A flagged load therefore replays when
an in-bound store wrote a byte at the same place in any granule with the same index,
whatever its page. The figures are those printed by each run, with the
counters REPLAY_UNRES and CHECK_SAVED.

.. list-table:: Failing tests and missed targets
   :header-rows: 1
   :widths: 8 40 52

   * - No.
     - Test or target
     - Measured and cause
   * - KT-10
     - ``prog_rate_fold_eq.copy_align.rvwmo.214``
     - 97.1 per thousand (999 replays in 10,283 loads, REPLAY_UNRES 946,
       CHECK_SAVED 0). The copy runs forward 0x1001 bytes apart, so with equal
       page folds each source load shares its entry with the destination
       store just before it.
   * - KT-11
     - ``prog_rate_fold_eq.copy_align.tso.326``
     - 78.8 per thousand (851 replays in 10,791 loads, REPLAY_UNRES 807,
       CHECK_SAVED 467). The same copy shape at 0x1005 bytes in TSO mode.
   * - KT-12
     - ``prog_rate.copy_align.rvwmo.230``
     - 58.3 per thousand (602 replays in 10,318 loads, REPLAY_UNRES 567,
       CHECK_SAVED 692) at the default placement. The copy runs forward 0x80B
       bytes within one page. At an 8-bit index a granule ``g`` below 0x100
       in a page shares its entry with ``g + 0x101`` when ``g`` is even and
       with ``g + 0xFF`` when it is odd, whatever the page.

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
       which is about 100,000 cells after synthesis, above the 40,000 aimed at
     - Many units do not shrink with the parameters, and the granule table of
       the address check keeps its 256 entries. Every array is below the macro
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
       the registers at 259.2 ps to 317.6 ps and the reference pin at 272.4 ps
       to 297.1 ps (``make pnr PNR_SIZE=full``). The SDC stops the flow if the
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
