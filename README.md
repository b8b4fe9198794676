# Naseberry-LSU

Naseberry-LSU is the load-store unit of a 64-bit RISC-V out-of-order server core.
Loads execute early against the store queue, the committed store buffer and the
L1D, and are checked in program order before commit by value-based replay. No
structure is searched by a store address or a snoop address. The memory model
(RVWMO or TSO) is chosen at run time through the register port.

```
              allocate / issue / commit / flush            APB
                         |                                  |
   +---------------------v----------------------------------v-----------+
   |  queue control   store-set predictor                   registers   |
   |        |                |                                          |
   |  +-----v-----+    +-----v------+      +-------------+              |
   |  | load pipe |x2  | load queue |----->| replay and  |--> squash,   |
   |  | L0..L3    |--->| 96 entries |      | compare     |    late value|
   |  +--+--+--+--+    +------------+      +------+------+              |
   |     |  |  |                                  | replay read         |
   |     |  |  +--> store queue (64) --drain--> store buffer (8 lines)  |
   |     |  |       two-stage search            head ops, line writes   |
   +-----|--|-----------------------------------------|-----------------+
        DTLB x3      L1D load x2, replay read, line write, events
```

## Features

- 96-entry load queue with no address CAM, 64-entry store queue.
- Two loads and one store address per cycle, four-wide allocation and commit.
- Two 4-stage load pipes with speculative wakeup, cancel and a 4-cycle load-to-use.
- Store-to-load forwarding from the youngest older covering store, two-stage search.
- In-order check with the value-based replay filters, one replay read per cycle and a 2-cycle squash.
- Address check of the unresolved flag: a table of store sequence numbers by granule, searched by no store or snoop, removes replays of loads that bypassed an unrelated unresolved store.
- Store-set dependence predictor (2,048-entry SSIT, 64-entry LFST) with eight recently trained entries kept in flops, so a load that shares an SSIT bank with its store in one allocation group is still held.
- Committed store buffer of eight lines, coalescing in RVWMO, ordered in TSO.
- FENCE, FENCE.TSO, LR/SC, AMOs and IO loads executed at the head.
- APB registers for the mode, the filter, the predictor and event counters.

## Use

| Command | What it does |
|---|---|
| `make test` | Unit and top-level regression on fixed seeds, with the target measurements |
| `make test MODE=tso SEED=17` | One constrained-random run of two harts, checked by the constraint graph |
| `make test LITMUS=sb MODE=rvwmo` | One litmus shape (`mp`, `sb`, `lb`, `corr`, `2+2w`, `iriw`) run 10,000 times (`ITER=`), with its outcome histogram |
| `make test PROG=sw/memmove.S` | Build a test program, run it on the ISA simulator, and feed its memory stream through the LSU in random issue order (`TEST=prog_rate` issues the oldest ready op first, as the replay-rate runs do) |
| `make test TEST=<name> MODE=<mode> SEED=<n>` | Any named test of the regression |
| `make lint` | Verilator and slang on the shipped builds |
| `make elab` | Elaboration check for latches, loops and undriven nets |
| `make model` | Murphi protocol models (needs the rumur package) |
| `make formal` | SymbiYosys proofs at four-entry queues |
| `make mutants` | One-line RTL faults from the mutant table against the unit tests |
| `make coverage` | Line and branch coverage of the RTL from the top-level tests |
| `make synth` | Synthesis of the full-size design at 360 MHz |
| `make pnr PNR_SIZE=full` | Layout of the whole full-size block with its sign-off checks, equivalence checks and gate-level tests, the release check of layout (outside CI, about an hour) |
| `make pnr` | The same steps on the block at reduced sizes, the quick layout run (about 20 minutes) |
| `make progs` | Build the test programs and check their traces |
| `make rate-sweep PLACEMENTS=4` | Every replay-rate run again at four more drawn page placements, with the mean and worst rate of each program (outside CI, `RULES=` adds the placement rules of `dv/tests/README.rst`) |
| `make tool-versions` | Print the versions of the simulator and the synthesis, layout and equivalence tools |

Test programs are kept in `dv/tests/cases/`, and `PROG=` finds a program there
by its name when the path given does not exist. Every run prints replays per
thousand committed loads, forwarding hits, stalls and squashes by cause, for
each hart.

## Documents

- `doc/interface.rst`: ports, timing and every case where requests meet.
- `doc/registers.rst`: register map. The C header is `sw/include/nb_lsu_regs.h`.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/known_issues.rst`: failing tests, missed targets and features not yet built.
- `dv/tb/README.rst`: the two-hart testbench and its constraint-graph scoreboard.
- `dv/tests/README.rst`: program traces and the issue models of the program runs.
- `pnr/README.rst`: the layout flow, its constraints, and the results at full and reduced size.
- `syn/README.rst`: full-size synthesis and its worst paths.

## Measured results

Each figure below names the make target that measured it, on the RTL of
release 1.4 (ID register 0x4E420104). The performance targets are the
requirements' figures, and the replay rates are measured with the address check
on (FILTER bit 2), which software sets after reset. The synthesis figures are of
the full-size design. The release check of layout is the full-size run, `make
pnr PNR_SIZE=full`, because it lays the block out as it is shipped, with both
RAM macros and every queue and table at its own size, and it passes every check.
The reduced-size run of `make pnr` stays as the quick run (`pnr/README.rst`,
section 8).

| Figure | Value | Target or make target |
|---|---|---|
| Regression (unit, top-level with one and two harts, litmus, programs, Verilator, checker self-test) | 191 pass, none fails | `make test` |
| Load-to-use on an L1D hit, with SQ and with store buffer forwarding | 4 cycles in every case (16 of 16 loads each) | 4 cycles, `make test TEST=load_to_use SEED=91` |
| Two loads and one store committed per cycle, independent always-hitting RVWMO traffic, 20,000 cycles | 100.0% of cycles | at least 95%, `make test TEST=throughput SEED=93` |
| Replays per thousand committed loads, ISA-simulator programs with no invalidations, each page at a physical page drawn from the run's seed (committed loads in parentheses) | memmove 6.7 (11,990), list_walk 5.1 (10,149), store_loop 0.1 (10,123, two replays), atomic_counter 3.3 (603, two replays, its loop bound by its atomics, known issue KW-32), producer_consumer 1.9 (10,081), copy_align at seven drawn alignments 0.0 to 0.1 (10,108 to 11,196), page_streams 0.0 (10,242, one replay) | at most 50, `make test` (`prog_rate.*`) |
| Replays per thousand committed loads with the data pages placed so that their set folds are equal (`fold_eq`) or differ in bit 1 (`fold_bit1`) | page_streams 0.0 under both, copy_align 0.0 (two runs under `fold_eq`, one under `fold_bit1`), memmove 6.7 under both | at most 50, `make test` (`prog_rate_fold_*`) |
| Replays per thousand committed loads over drawn page placements, every rate run of the regression (13 runs per placement) | 364 runs, none above 50: 20 drawn placements (260 runs) and 4 placements under each of `fold_eq` and `fold_bit1` (104 runs). Worst per program: memmove 6.7, list_walk 5.1, atomic_counter 3.3, producer_consumer 1.9, copy_align 0.1, store_loop 0.1, page_streams 0.0, the same at every placement | at most 50, `make rate-sweep PLACEMENTS=20` and `make rate-sweep PLACEMENTS=4 RULES="fold_eq fold_bit1"` |
| Replays under two-hart traffic with one invalidation per 50 cycles, pages at physical pages drawn from the seed | 14.6% of committed loads (2.0 per thousand for an unresolved store, 144.1 for an epoch, 197.5 removed by the check) | at most 25%, `make test TEST=mp_target SEED=47` |
| Replay-port use under the replay-all filter, always-hitting loads | 8,000 replay reads for 8,000 committed loads, 1.00 loads committed per cycle | `make test TEST=replay_port SEED=94` |
| Litmus MP under TSO, 10,000 runs with random timing | no forbidden outcome (r0=1 r1=0 never seen in 5,012 plain and 4,988 fenced runs) | `make test LITMUS=mp MODE=tso` |
| Litmus shapes MP, SB, LB, CoRR, 2+2W, IRIW (and IRIW with agent readers) in both modes, 500 runs each | no forbidden outcome, graph acyclic | `make test` (`litmus_*`) |
| One store and load pair with a true dependence through a late store address, 100 times in each of eight phases (clear period, address check, one group a pair or back to back) | 10 squashes in 800 pairs in each mode, one training squash a phase and one after each periodic clear | `make test TEST=pred_repeat MODE=rvwmo SEED=181` |
| Two-hart resets in mid-traffic that cut an LR, SC, AMO or IO load at the head, scoreboard told by the line-write and replay read ports | 10 of 18 hart resets in the four regression runs, 9 of them after the op's first request | `make test` (`top.mp_reset*`) |
| Lint (Verilator -Wall, slang) at full size and four-entry queues | clean | `make lint` |
| Elaboration check (latches, loops, undriven or multiply driven nets) | clean | `make elab` |
| Formal at four-entry queues: replay rule as worded (check off), checked replay rule and store numbering (check free, granule table of 8 sets of two ways), LQ order, forwarding, head progress (bound 11 cycles), unresolved flag and bound of the SQ search, split-load merge in the load pipe; search pick among groups at 16 entries | proved by k-induction (k = 2, 2, 6, 3, 3, 3, 5, 2) in 221, 1,552, 17, 163, 32, 208, 6 and 246 s, and the load pipe cover job reaches its 12 cases, in one `make formal` beside `make test` in the two-core CI run below | `make formal` |
| Mutants, 30 drawn across the units and 10 on the address check | 39 of 40 killed, 1 proved equivalent, none waived | `make mutants` |
| RTL line and branch coverage, top-level tests in Verilator | lines 100.0% (2,320 of 2,320), branches 99.8% (804 of 806), five exclusions, 143 runs | `make coverage` |
| Whole CI run (lint, elab, test with formal beside it, mutants, coverage) on a clean clone with an empty HOME, eight cores, release 1.3 tree (not repeated on release 1.4) | passed in 19.8 minutes (1,185 s): lint 20 s, elab 2 s, test 770 s with formal beside it (812 s), mutants 70 s, coverage 277 s | at most 30 minutes, `.ci/run` |
| Whole CI run on two cores on a clean clone with an empty HOME, final tree, while the placement sweeps and a litmus run loaded the other six cores | passed in 81.4 minutes (4,884 s): lint 22 s, elab 1 s, test 3,978 s with formal beside it, mutants 122 s, coverage 757 s. On an otherwise idle machine the release 1.3 tree took 46.4 minutes | under two hours, `taskset -c 0,1 .ci/run` |
| Protocol model, two harts, eleven litmus programs, both modes, four filters | 845,092 states, no error | `make model` |
| Protocol model, load pipe, pipelined replay, store buffer and address check (two sets of two ways) | 1,138,407 states, no error, 31 of 31 covers reached | `make model` |
| Synthesis at 360 MHz, ASAP7 slow corner: cells and area | 502,201 cells (87,195 registers, 2 macros), 72,122 um² | `make synth` |
| Synthesis: worst setup slack, fan-out wires and layout estimate | −112.9 ps (19 endpoints of the load queue's re-issue pick, known issue KW-40) and +83.7 ps | `make synth` |
| Layout at full size (release check): cells after synthesis and after layout, macros | 501,167 and 587,660, both RAM macros placed | `make pnr PNR_SIZE=full` |
| Layout at full size: worst setup slack WC / BC, worst hold slack WC / BC | +375.6 ps / +1,469.4 ps, +57.1 ps / +42.9 ps, with both RAM macros timed at both corners | `make pnr PNR_SIZE=full` |
| Layout at full size: hold buffers at the clock tree step and after global routing | 29,704 and 361 | `make pnr PNR_SIZE=full` |
| Layout at full size: unrouted nets, router and final DRC violations, antenna violations | 0, 0, 0 | `make pnr PNR_SIZE=full` |
| Layout at full size: RTL against the synthesized netlist, synthesized against the routed netlist | equivalent in 999 s, equivalent in 62 s (register by register) | `make pnr PNR_SIZE=full` |
| Layout at full size: synthesized netlist from X, test `random` in RVWMO and TSO | both pass, every control output known for 10,904 and 9,373 cycles | `make pnr PNR_SIZE=full` |
| Layout at reduced sizes (quick run): cells after synthesis and after layout | 132,143 and 152,437 | `make pnr` |
| Layout at reduced sizes: worst setup slack WC / BC, worst hold slack WC / BC | +453.7 ps / +1,537.8 ps, +61.0 ps / +46.7 ps | `make pnr` |
| Layout at reduced sizes: hold buffers at the clock tree step and after global routing | 5,231 and 761 | `make pnr` |
| Layout at reduced sizes: unrouted nets, DRC violations, equivalence, gate-level tests | 0, 0, both checks equivalent, both tests pass (16,623 and 12,650 cycles with every control output known) | `make pnr` |

## Tools

The ISA simulator that produces the program traces is QEMU's RISC-V user-mode
emulation (Debian package `qemu-user`), which stands in for Spike because no
registry reachable from the build machines serves Spike. The tools that run
each step, and their versions, are listed in `tools/README.rst`.
