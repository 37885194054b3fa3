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
| `dv/` | testbenches, reference models, Murphi models, ISS flow, test programs (`dv/tests/cases/`), mutants |
| `doc/` | specification (`interface.rst`), microarchitecture (`design.rst`), units, review, verification |
| `syn/` | OpenROAD flow configuration, constraints and checks |
| `sw/include/gw_regs.h` | register header |
| `formal/` | SymbiYosys proof of register ownership |

## Build and test

The test command is `make ci`. It runs `lint`, `elab`, the builds of both
top-level models, every target of `make test` and `make mutants-ci`, four at
a time, and ends with the line `N passed, M failed`. Each part's log is kept
in `build/ci`. `.ci/run` installs the Debian packages that the flow needs
(`ccache`, `gcc-riscv64-unknown-elf`, the Unicorn emulator) and calls
`make ci`. Other targets: `make model` (Murphi, outside CI), `make formal`,
`make synth`, `make pnr`.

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
| The same with ALU, L2-hit, FP and two neighbors, per-thread mode at reset settings, 32,000-cycle windows | at least 85% | lowest 0.996 (ALU), 0.997 (L2), 1.000 (FP), 0.999 (two), seeds 1 to 3 | `make measure-isolation` |
| Per-thread mode within 3% of the best fixed cap | 8 of 10 mixes | 10 of 10 mixes, with a sweep in STEP 40 over 40 epochs of 512 cycles (the sweep in STEP 8 was not completed) | `make measure-caps` |
| Line and branch coverage | 90% | not measured | none |

| Check | Result | Make target |
| --- | --- | --- |
| Murphi, message model | 554,885 states, no error | `make model` |
| Murphi, cycle model | 322,980 states, no error | `make model` |
| Register ownership, small build | bounded proof to depth 6 passes (66 s), 6 cover points reached within 4 steps, among them a mispredict restore and a full flush each with commits of the same thread | `make formal` |
| Top-level random runs, every-cycle invariant checks on | 22 runs, 1,055,584 cycles over 22 seeds, all pass | `make test-top-random` |
| Directed top-level tests | 11 of 11 pass | `make test-top-directed` |
| Cap controller at the top: global trace over 40 epochs, miss hold after MISS_DELAY, uncapped thread, isolation on seed 1 | pass | `make test-top-caps` |
| Top-level runs on the small build | 12 of 12 pass | `make test-top-small` |
| Mutants (24 rows, deliberate test bugs) | 22 killed, 2 waived as equivalent (M01, M19) | `make mutants-ci` |
| Full-build synthesis and timing before placement | 1,141,777 cells, 64,720 flops, 129,708 um2; setup met, +58.4 ps at WC and +1061.8 ps at BC; hold met; units synthesized one by one, the longest (gw_sched) in 63 minutes | `make synth` |
| Soak, 100 seeds of one million cycles | not run at full length. On commit 8a5dd54, 48 of the 100 seeds ran to a million cycles each: 48,013,878 cycles, 0 failures | `make soak` (stopped after 48 seeds) |
| CI wall time | 36 min 42 s on a clean clone with an empty HOME, 8 cores shared with the soak runs; 17 parts passed | `bash .ci/run` |

`make pnr` lays out the small build unit by unit (each unit a layout top, one
config and SDC), because the small build maps to about 140,000 cells. The
reset check runs on the synthesized small-build netlist. Synthesis, timing and
layout results are in `doc/implementation.rst`.


Known issues are listed in `doc/known_issues.rst`.
