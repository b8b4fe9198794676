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
| `make pnr` | Layout of the whole block at reduced sizes, with sign-off checks (outside CI); `PNR_SIZE=full` lays out the full-size block from the same config and constraints |
| `make progs` | Build the test programs and check their traces |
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
- `pnr/README.rst`: the layout flow, the reduced sizes it takes, and the full-size attempts.
- `syn/README.rst`: full-size synthesis and its worst paths.

## Measured results

Each figure below names the make target that measured it. The performance
targets are the requirements' figures, and the replay rates are measured with
the address check on (FILTER bit 2), which software sets after reset. The
synthesis figures are of the full-size design. The release check of layout is
the reduced-size run of `make pnr`, which passes every check. The full-size run
(`make pnr PNR_SIZE=full`) routes cleanly and meets setup at both corners but
misses hold at the fast corner on the outputs, after two attempts in this
release (known issue KT-5).

| Figure | Value | Target or make target |
|---|---|---|
| Regression (unit, top-level with one and two harts, litmus, programs, Verilator, checker self-test) | 170 pass, none fails | `make test` |
| Load-to-use on an L1D hit, with SQ and with store buffer forwarding | 4 cycles in every case (16 of 16 loads each) | 4 cycles, `make test TEST=load_to_use SEED=91` |
| Two loads and one store committed per cycle, independent always-hitting RVWMO traffic, 20,000 cycles | 100.0% of cycles | at least 95%, `make test TEST=throughput SEED=93` |
| Replays per thousand committed loads, ISA-simulator programs with no invalidations | memmove 5.8, list_walk 6.0, store_loop 14.3, atomic_counter 32.5, producer_consumer 11.2, copy_align at six drawn alignments 0.0 to 0.8 | at most 50, `make test` (`prog_rate.*`) |
| Replays under two-hart traffic with one invalidation per 50 cycles | 15.4% of committed loads (13.2 per thousand for an unresolved store, 141.0 for an epoch, 180.5 removed by the check) | at most 25%, `make test TEST=mp_target SEED=47` |
| Replay-port use under the replay-all filter, always-hitting loads | 8,000 replay reads for 8,000 committed loads, 1.00 loads committed per cycle | `make test TEST=replay_port SEED=94` |
| Litmus MP under TSO, 10,000 runs with random timing | no forbidden outcome (r0=1 r1=0 never seen in 4,990 plain and 5,010 fenced runs) | `make test LITMUS=mp MODE=tso` |
| Litmus shapes MP, SB, LB, CoRR, 2+2W, IRIW (and IRIW with agent readers) in both modes, 500 runs each | no forbidden outcome, graph acyclic | `make test` (`litmus_*`) |
| One store and load pair with a true dependence through a late store address, 100 times in each of eight phases (clear period, address check, one group a pair or back to back) | 10 squashes in 800 pairs in each mode, one training squash a phase and one after each periodic clear | `make test TEST=pred_repeat MODE=rvwmo SEED=181` |
| Two-hart resets in mid-traffic that cut an LR, SC, AMO or IO load at the head, scoreboard told by the line-write and replay read ports | 11 of 18 hart resets in the four regression runs, 10 of them after the op's first request | `make test` (`top.mp_reset*`) |
| Lint (Verilator -Wall, slang) at full size and four-entry queues | clean | `make lint` |
| Elaboration check (latches, loops, undriven or multiply driven nets) | clean | `make elab` |
| Formal at four-entry queues: replay rule as worded (check off), checked replay rule and store numbering (check free), LQ order, forwarding, head progress (bound 11 cycles), unresolved flag and bound of the SQ search, split-load merge in the load pipe; search pick among groups at 16 entries | proved by k-induction (k = 2, 2, 6, 3, 3, 3, 5, 2) in 126, 396, 9, 131, 26, 122, 3 and 70 s, and the load pipe cover job reaches its 12 cases, in one `make -j4 formal` of the CI run | `make formal` |
| Mutants, 30 drawn across the units and 10 on the address check | 39 of 40 killed, 1 proved equivalent, none waived | `make mutants` |
| RTL line and branch coverage, top-level tests in Verilator | lines 100.0% (2,287 of 2,287), branches 99.7% (780 of 782), five exclusions, 133 runs | `make coverage` |
| Whole CI run (lint, elab, test, formal, mutants, coverage) on 8 cores | passed in 63.6 minutes on a clean clone with an empty HOME, on a machine shared with a layout run | `.ci/run` |
| Protocol model, two harts, eleven litmus programs, both modes, four filters | 845,092 states, no error | `make model` |
| Protocol model, load pipe, pipelined replay, store buffer and address check | 1,138,403 states, no error | `make model` |
| Synthesis at 360 MHz, ASAP7 slow corner: cells and area | 458,770 cells (84,330 registers, 2 macros), 66,099 um² | `make synth` |
| Synthesis: worst setup slack, fan-out wires and layout estimate, two runs | +148.4 ps and +151.2 ps in both | `make synth` |
| Layout at reduced sizes (release check): cells after synthesis and after layout | 100,897 and 125,155 | `make pnr` |
| Layout: worst setup slack WC / BC | +321.8 ps / +1,306.4 ps | `make pnr` |
| Layout: worst hold slack WC / BC; port paths at BC with the port clock at the BC tree latency | +91.1 ps / +15.6 ps; +41.4 ps | `make pnr` |
| Layout: hold buffers at the clock tree step and after global routing | 14,677 and 569 | `make pnr` |
| Layout: unrouted nets, router and final DRC violations | 0, 0 | `make pnr` |
| Layout: routed netlist against the RTL; synthesized netlist from X | equivalent; test passes with every control output known (17,324 cycles) | `make pnr` |
| Layout at full size (RTL of release 1.0, 30 ps hold margin): routing, setup WC / BC, hold WC / BC | every net routed, 0 DRC with both macros placed; +322.3 ps / +1,218.9 ps; +54.7 ps / −48.9 ps (missed, KT-5); equivalence gave no verdict; synthesized netlist from X passes | `make pnr PNR_SIZE=full` |

## Tools

The ISA simulator that produces the program traces is QEMU's RISC-V user-mode
emulation (Debian package `qemu-user`), which stands in for Spike because no
registry reachable from the build machines serves Spike. The tools that run
each step, and their versions, are listed in `tools/README.rst`.
