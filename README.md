# Glowworm-SMT

Glowworm-SMT is the rename, dispatch, schedule and replay engine of a
four-thread SMT RV64GC core. It renames four micro-ops per cycle from any two
threads into 256 integer and 192 FP physical registers, keeps a shared
192-entry reorder buffer chained per thread and a 64-entry unified scheduler
issuing to six ports, replays the dependents of loads that miss or lose a bank
conflict, recovers each thread on its own, and caps every thread's share of
every shared structure adaptively. One clock, 384 MHz on ASAP7, one
synchronous active-low reset, and an APB4 register block.

```
 decode lanes (4 threads x 4 slots)                       APB4
        |                                                   |
  +-----v------+   +----------+   +-----------+       +-----v-----+
  |  gw_tsel   |-->|  gw_acct |<--| gw_capctl |<------|  gw_csr   |
  | rename     |   | shares,  |   | levels,   |       | registers,|
  | queues     |   | pointers,|   | caps      |       | counters  |
  +-----+------+   | ckpts    |   +-----------+       +-----------+
        |  R1      +----+-----+
        v               | r1 group
  +-----------+   +-----v------+   +-----------+
  | gw_freelist|-->|  gw_rat   |-->|  gw_rob   |--> commit (4), trap
  +-----------+   | R2, DS     |   | 4 banks,  |
                  +-----+------+   | chains    |
                        | DS       +-----^-----+
                  +-----v------+         | completion, late buses
                  |  gw_busy   |   +-----+-----+
                  +-----+------+   | gw_flush  |--> flush (per thread)
                        v          +-----^-----+
                  +------------+         | branch resolution, park
                  |  gw_sched  |--> issue P0..P5
                  +-----+------+
                        |  loads
                  +-----v------+
                  | gw_replay  |<-- LSU status, --> spec cancel and clear
                  +------------+
```

## Features

- Four renames per cycle from up to two threads, per-thread rename queues of
  eight with a registered decode ready.
- Per-thread integer and FP map tables, intra-group and cross-cycle bypass,
  16 shared checkpoints, up to four taken and two restored per cycle.
- Bit-vector free lists with a refilled buffer of four pre-selected registers
  per file, per-thread in-flight masks and per-checkpoint allocation masks.
- 192-entry reorder buffer in four banks, chained per thread, commit of four
  per cycle from two threads, precise traps per thread.
- 64-entry scheduler with one dispatch-order age matrix and a picker per port,
  one-cycle ALU wakeup, result-bus reservation, store-to-load ordering.
- Selective replay with ten shadow slots, hit clears and cancels announced to
  the execution units.
- Per-thread recovery of mispredicts, traps and park, with events on several
  threads in one cycle.
- Caps on every shared structure, from fixed, global (hill climber) or
  per-thread adaptive levels, with a miss hold for threads waiting on memory.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | the engine; `gw_full.f` (four threads) and `gw_small.f` (two threads, 24 registers) |
| `dv/` | testbenches, reference models, bound assertions (`dv/sva/`) and cover points (`dv/coverage/`), Murphi models, ISS flow, test programs (`dv/tests/cases/`), mutants |
| `doc/` | specification (`interface.rst`), microarchitecture (`design.rst`), units, review, verification |
| `syn/` | OpenROAD flow configuration, constraints and checks |
| `sw/include/gw_regs.h` | register header |
| `formal/` | SymbiYosys proofs of register ownership, checkpoint holding, reorder buffer chains, live poison and picker progress |

## Build and test

The test command is `make ci`. It runs `lint`, `elab`, the builds of both
top-level models, every target of `make test`, `make formal`, `make
mutants-ci` and `make coverage`, four at a time, and ends with the line `N
passed, M failed`. In CI the models and unit testbenches are built with line
coverage, and `coverage` reads the coverage files that the test parts leave.
Each part's log is kept in `build/ci`. `.ci/run` installs the Debian packages that the flow needs
(`ccache`, `gcc-riscv64-unknown-elf`, the Unicorn emulator) and calls
`make ci`. Other targets: `make model` (Murphi, outside CI), `make soak`,
`make measure-caps`, `make measure-isolation`, `make synth`, `make pnr`
(unit layouts, the reset check and the top-level runs on the small-build
netlist).

The top-level harness runs on both builds: the full build in `build/top` and
the small build (two threads, 24 registers per file) in `build/top-small`
(`make test-top-small`).

Spike is not served by the registries these machines reach. The reference
commit logs are produced at test time by the Unicorn emulator (Debian package
`python3-unicorn`) through `dv/iss/gw_iss_log.py`, in Spike's
`--log-commits` format, with the deviations listed in `dv/iss/README.rst`.
Its F and D results are checked against an independent model by
`make iss-check`.

## Measured results

Targets are the specification's. Every figure names the make target that
measured it, on the full build.

| Target | Specification | Measured | Make target |
| --- | --- | --- | --- |
| Renames per cycle, one thread, free resources, 100,000 cycles, ports 58% to 77% busy, groups of three and four branches | 4 | 3.999 on each of seeds 1 to 3 (missed by 97 to 110 slots, the scheduler full in a few bursts behind stores that wait on operands, see the known issues) | `make test-top-measure` (measure-1t) |
| The same at 35% branches, P0, P1 and the checkpoints saturated | 4 | 3.967, worst of seeds 1 to 3 (missed, every lost slot a checkpoint stall) | `make measure-rate-saturated` (measure-1t-35) |
| The same at 20% branches, P0 to P2 saturated | 4 | 3.998, worst of seeds 1 to 3 (missed, full scheduler and checkpoint tail) | `make measure-rate-saturated` (measure-1t-20) |
| Renames per cycle, four threads, ALU mix, no misses, 100,000 cycles | at least 3.6 | 4.000, worst of seeds 1 to 3 | `make test-top-measure` (measure-4t) |
| Mispredict resolution to first new-path micro-op in R1 | at most 4 cycles | at most 4, mean 3.00 to 3.01, over 967 mispredicts on seeds 1 to 3, four and two threads | `make test-top-measure` (measure-mispredict, measure-mispredict-2t) |
| Rename slots lost by other threads during a mispredict | 0 | 0 on seeds 1 to 3, four and two threads (42 window cycles with a free slot) | `make test-top-measure` (measure-mispredict, measure-mispredict-2t) |
| Neighbors' commits with thread 0 in a 300-cycle miss chain, ALU neighbors | at least 85% | 99.4%, seed 1 | `make test-top-measure` (measure-isolation) |
| The same with ALU, L2-hit, FP and two neighbors, 32,000-cycle windows in which 32 epochs of 1,024 cycles end, per-thread and global mode | at least 85% | per-thread mode lowest 0.998 (ALU), 0.929 (L2), 0.804 (FP, missed), 0.989 (two); global mode 0.997, 0.982, 0.998, 0.998; seeds 1 to 3 (commit 7b66bc8) | `make measure-isolation` |
| Per-thread mode within 3% of the best fixed cap, every level from 8 to 128 in STEP 8, 100 epochs of 512 cycles with THRESHOLD 5, reset LOW, HIGH, LEVEL_INIT and GRACE | 8 of 10 mixes | 5 of 10 mixes on the worst seed (missed; 7 of 10 on seed 1, 6 on seed 2, 5 on seed 3; misses on div_queue, fdiv_queue and l2_alone on every seed, div_pair on seeds 2 and 3, l2_pair on seed 3), per-thread and global mode on commit 7b66bc8, fixed levels on commit 7f12961; a bound trial added to the rules gave 2 of 10 on commit 520bdca and was taken out | `make measure-caps` |
| Line and branch coverage of `rtl/`, test-plan cover points | 90% | lines 100.0% (2,320 points) and branches 100.0% (486 points) of `rtl/` on commit 3530338, with the exclusions of `dv/coverage/exclusions.txt`. Cover points: 132 of 135 hit in the coverage part of `bash .ci/run` on commit ce16fa1, the other 3 listed in `dv/coverage/known_missed.txt` with the test that should hit each | `make coverage` |

| Check | Result | Make target |
| --- | --- | --- |
| Murphi, message model | 554,885 states, no error | `make model` |
| Murphi, cycle model | 322,980 states, no error | `make model` |
| Formal proofs, small build | register ownership bounded to 6 steps with 6 of 6 cover points; picker progress and checkpoint holding proved unbounded by k-induction (k = 1); reorder buffer chains to 5 steps, live poison to 6; all pass, about 6 minutes with two jobs on a loaded machine (commit e1685d1). Ownership unbounded: not closed (`make formal-owner-prove`, `make formal-owner-steps`) | `make formal` |
| Top-level random runs, every-cycle invariant checks on | 22 runs, 1,055,584 cycles over 22 seeds, all pass | `make test-top-random` |
| Directed top-level tests | 17 of 17 pass (commit ce16fa1) | `make test-top-directed` |
| Cap controller at the top: global trace over 40 epochs, miss hold after MISS_DELAY, uncapped thread, isolation on seed 1 | pass | `make test-top-caps` |
| Top-level runs on the small build | 12 of 12 pass | `make test-top-small` |
| Mutants (30 rows, deliberate test bugs) | all 30 rows run on commit ce16fa1: 27 killed, M19 and M31 survived and are proved equivalent by eqy, M01 survived and is waived by reasoning (`bash .ci/run`, 3,459 s for the part) | `make mutants-ci`, `make mutant-eqy` |
| Whole small engine placed (global placement and resizing), timed with placement parasitics | 120,567 cells, 8,497 flops, 14,654 um2; setup missed at WC, -38.2 ps on 60 endpoints, every one on a path from the reset port (+195.4 ps from a flop, see the known issues); +873.3 ps at BC; hold met, +73.9 and +36.7 ps (RTL and SDC of commit fd66d05) | `make small-place` |
| Unit layouts of the small build to detailed route, port budgets from the whole small engine | 4 of 11 units pass every check with the RTL and SDC of commit fd66d05 (gw_csr, gw_replay, gw_flush, gw_capctl; no unrouted net, no DRC violation, setup and hold met at WC and BC); the detailed route of gw_rat was stopped twice by the out-of-memory killer, gw_sched, gw_rob and gw_busy were stopped in detailed route, gw_freelist, gw_acct and gw_tsel not started; see the known issues | `make pnr-units`, `make pnr-check` |
| Top-level runs on the synthesized small-build netlist | 12 of 12 pass, 93,779 cycles, each run ending on the same cycle as on the RTL, the register ownership check off (RTL of commit fd66d05) | `make gate-top` |
| Reset from X on the synthesized small-build netlist | pass, 195 checks, 0 errors (RTL of commit fd66d05) | `make gate-reset` |
| Full-build synthesis and timing before placement | 1,073,917 cells, 60,674 flops, 122,708 um2; setup met, +110.5 ps at WC and +1061.8 ps at BC; hold met, +73.8 and +36.7 ps; units synthesized one by one, the longest (gw_sched) in 115 minutes (RTL of commit fd66d05) | `make synth` |
| Soak, 100 seeds of one million cycles | 100 runs, 100,029,399 cycles, 0 failures on the RTL of commit 8a5dd54 (seeds 1020 to 1035 and 1051 to 1086 run on commit 665b9e4 with the same RTL). On the present RTL only seeds 1001 to 1008 ran (8,002,419 cycles, all pass) before the soak was stopped; see the known issues | `make soak` |
| CI wall time | 75 minutes (4,507 s, 19 of 19 parts pass) for a local run of commit ce16fa1 on a clean clone with an empty HOME, on the shared machine while layouts ran. The CI run of commit fd66d05 took 4,441 s | `bash .ci/run` |

`make pnr` lays out the small build unit by unit (each unit a layout top, one
config and SDC), because the small build maps to about 130,000 cells. The
reset check and the top-level runs of `make gate-top` run on the synthesized
small-build netlist, with cell models that `syn/gate_models.py` writes from
the Liberty functions at build time. Synthesis, timing and
layout results are in `doc/implementation.rst`.


Known issues are listed in `doc/known_issues.rst`.
