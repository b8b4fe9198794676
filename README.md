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
- In-order check with the value-based replay filters and a 2-cycle squash.
- Committed store buffer of eight lines, coalescing in RVWMO, ordered in TSO.
- FENCE, FENCE.TSO, LR/SC, AMOs and IO loads executed at the head.
- APB registers for the mode, the filter, the predictor and event counters.

## Use

| Command | What it does |
|---|---|
| `make test` | Unit and top-level regression on fixed seeds |
| `make test MODE=tso SEED=17` | One constrained-random run |
| `make lint` | Verilator and slang on the shipped builds |
| `make elab` | Elaboration check for latches, loops and undriven nets |
| `make model` | Murphi protocol models (needs the rumur package) |
| `make formal` | SymbiYosys proofs at four-entry queues |
| `make mutants` | Thirty one-line RTL faults against the unit tests |
| `make coverage` | Line and branch coverage of the RTL from the top-level tests |
| `make synth` | Synthesis of the full-size design at 360 MHz |
| `make progs` | Build the test programs and check their traces |

## Documents

- `doc/interface.rst`: ports, timing and every case where requests meet.
- `doc/registers.rst`: register map. The C header is `sw/include/nb_lsu_regs.h`.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/known_issues.rst`: failing tests, missed targets and features not yet built.

## Measured results

The table below gives the figures measured so far and the make target that
measured each. The block's performance targets (load-to-use, commit rate and
replay rates) are not measured yet and are listed in `doc/known_issues.rst`.

| Figure | Value | Target |
|---|---|---|
| Regression (unit, top-level in both simulators, checker self-test) | 41 of 41 pass | `make test` |
| Lint (Verilator -Wall, slang) at full size and four-entry queues | clean | `make lint` |
| Elaboration check (latches, loops, undriven or multiply driven nets) | clean | `make elab` |
| Protocol model, two harts, eleven litmus programs, both modes, four filters | 845,092 states, no error | `make model` |
| Protocol model, load pipe, replay stage and store buffer | 539,965 states, no error | `make model` |
| Formal, load queue program order at four entries | proved (k-induction) | `make formal` |
| Formal, forwarding, replay rule and head progress at four entries | bounded, depths 8, 20 and 24 | `make formal` |
| Mutants, thirty one-line faults across the units | 30 of 30 killed | `make mutants` |
| RTL line and branch coverage, top-level tests in Verilator | lines 99.7%, branches 98.5% (1,879 lines and 661 branches carry points) | `make coverage` |
| Synthesis at 360 MHz, ASAP7 slow corner: cells | 391,029 (73,949 registers, 2 macros) | `make synth` |
| Synthesis: area | 56,123 um2 | `make synth` |
| Synthesis: worst setup slack, ideal clock and fan-out wires | -358 ps (flush age compares from `s_head_tag`) | `make synth` |
| Synthesis: worst setup slack, layout estimate | +128 ps (replay check pointer) | `make synth` |
| Random traffic, RVWMO, seed 1: replays per thousand committed loads | 520 (random issue order, unresolved stores) | `make test` |

## Tools

The ISA simulator that produces the program traces is QEMU's RISC-V user-mode
emulation (Debian package `qemu-user`), which stands in for Spike because no
registry reachable from the build machines serves Spike. The tools that run
each step, and their versions, are listed in `tools/README.rst`.
