=============
Known Issues
=============

1. List
=======

Each line names a test that fails, a target that is missed or a weakness, with
the reason. A test named here in double back-quotes (named as
``top.<test>.<mode>.<seed>``) does not fail the regression. Every feature of the
requirements is built, and no run shows data corruption or a hang.

1.1 Failing Tests and Missed Targets
------------------------------------

The tests and targets below are missed. The tests are kept in the regression,
which reports them as known.

.. list-table:: Failing tests and missed targets
   :header-rows: 1
   :widths: 8 40 52

   * - No.
     - Test or target
     - Measured and cause
   * - KT-5
     - Layout of the full-size block at 360 MHz (``make pnr PNR_SIZE=full``)
     - Four attempts missed, two in each release, and the reduced-size run
       stays the release check. The best run, with the port delays counted
       from a virtual port clock at the tree's insertion delay, the 60 ps skew
       limit and the scripted macro placement, routed every net with no DRC
       violation and met setup at both corners (WC +322.3 ps, BC +1,218.9 ps)
       and hold at WC (+54.7 ps), but missed hold at BC by 48.9 ps at 465
       output endpoints. The port clock keeps its WC latency at BC, so every
       output is padded with hold buffers that routing then shortened. Timed
       with the port clock at the BC tree latency, the port paths keep
       +53.5 ps. The equivalence check of that routed netlist had given no
       verdict when the run was reported, and the run was made on the RTL of
       release 1.0 (``pnr/README.rst``, section 7).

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
       checked.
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
     - ``make pnr`` lays out the whole block at reduced sizes (LQ 4, SQ 4, store
       buffer 2, SSIT 64, LFST 8, 4-bit epochs), which is about 100,000 cells
       after synthesis, above the 40,000 aimed at
     - Many units do not shrink with the parameters, and the granule table of
       the address check keeps its 256 entries. Every array is below the macro
       threshold at these sizes, so no register-file macro is placed there. The
       full-size run (``PNR_SIZE=full``) places both macros and is KT-5.
   * - KW-19
     - The gate-level run of ``make pnr`` covers one test (``random``, RVWMO,
       seed 1) on the synthesized netlist
     - The routed netlist is proved equal to the RTL but not simulated. The
       equivalence check pairs registers by function, not by name.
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
       ends. In ``prog_rate.producer_consumer.rvwmo.117``, 3 of the 6
       remaining squashes fall in that time. A load entry kept by the second
       case keeps its old set for one more clear period.
   * - KW-29
     - A cut SC or AMO that the two-hart graph lacked would be found only when
       a load or the final memory read its value
     - On a copy of the testbench with the graph entry of the cut op removed,
       ``mp_reset.tso.203`` and ``mp_reset.rvwmo.204`` still passed, because
       the bytes written were overwritten unread. The line write's mask and
       data and the value read by the AMO are checked directly at the reset.
   * - KW-30
     - The layout constraints give the port clock the WC insertion delay of the
       tree at both corners
     - One set of constraints serves both corners, and a minimum and maximum
       latency would act as early and late arrival on every port check. At BC
       the outputs are therefore padded with hold buffers up to the WC latency
       (14,677 hold buffers at the clock tree step of the reduced-size run),
       and input hold is optimistic by the difference, so ``pnr/signoff.tcl``
       times the port paths again with the port clock at the BC tree latency
       (+41.4 ps). Constraints per corner would remove both.

