# Glowworm-SMT

Glowworm-SMT is the rename, dispatch, schedule and replay engine of a
four-thread SMT RV64GC core. It renames four micro-ops per cycle from any two
threads into 256 integer and 192 FP physical registers, keeps a shared
192-entry reorder buffer chained per thread and a 64-entry unified scheduler
issuing to six ports, replays the dependents of loads that miss or lose a bank
conflict, recovers each thread on its own, and caps every thread's share of
every shared structure adaptively. It runs on one clock (384 MHz on ASAP7)
with one synchronous active-low reset and has an APB4 register block.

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
  +------------+  +-----v------+   +-----------+
  | gw_freelist|->|  gw_rat    |-->|  gw_rob   |--> commit (4), trap
  +------------+  | R2, DS     |   | 4 banks,  |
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

- Four renames per cycle from up to two threads, with per-thread rename queues
  of eight and a registered decode ready.
- Per-thread integer and FP map tables with intra-group and cross-cycle bypass,
  and 16 shared checkpoints, up to four taken and two restored per cycle.
- Bit-vector free lists with four pre-selected registers per file, per-thread
  in-flight masks and per-checkpoint allocation masks.
- A 192-entry reorder buffer in four banks, chained per thread, committing four
  per cycle from two threads with precise traps per thread.
- A 64-entry scheduler with a dispatch-order age matrix and a picker per port,
  one-cycle ALU wakeup, result-bus reservation and store-to-load ordering.
- Selective replay with ten shadow slots, hit clears and cancels announced to
  the execution units.
- Per-thread recovery of mispredicts, traps and park, with events on several
  threads in one cycle.
- Caps on every shared structure from fixed, global (hill climber) or
  per-thread adaptive levels, with a miss hold for threads waiting on memory.

## Build and test

`make ci` is the test command. It runs `lint`, `elab`, the builds of both
top-level models, every part of `make test`, `make formal`, `make mutants-ci`
and `make coverage`, four at a time, keeps each part's log in `build/ci` and
ends with the line `N passed, M failed`. `.ci/run` installs the Debian packages
the flow needs (`ccache`, `gcc-riscv64-unknown-elf`, `python3-unicorn`) and
calls `make ci`. Outside CI: `make model` (Murphi), `make soak`,
`make sva-faults`, `make measure-caps-fixed`, `make measure-caps`,
`make measure-isolation`, `make measure-rate-saturated`, `make synth` and
`make pnr`.

The RTL is in `rtl/`, with `gw_full.f` (four threads) and `gw_small.f` (two
threads, 24 registers per file). `dv/` holds the testbenches, reference models,
bound assertions, cover points, Murphi models, ISS flow, test programs
(`dv/tests/cases/`) and mutants, `formal/` the SymbiYosys proofs, `syn/` the
OpenROAD flow configuration, and `sw/include/gw_regs.h` the register header. The
specification is `doc/interface.rst`, and the rest of `doc/` gives the
microarchitecture, units, review, verification, implementation and known issues.

Spike is not served by the registries these machines reach. The reference
commit logs are written at test time by the Unicorn emulator (Debian package
`python3-unicorn`) through `dv/iss/gw_iss_log.py` in Spike's `--log-commits`
format, with the deviations listed in `dv/iss/README.rst`. Its F and D results
are checked against an independent model by `make iss-check`.

`make synth` synthesizes the full build unit by unit, gives the assembled
netlist its hold buffers at the engine ports and times it as one engine at
the slow and fast corners. `make pnr` works on the small build (two threads, 24
registers per file), which still maps to about 130,000 cells, so it is laid out
unit by unit from one config and SDC. It first checks that the unit port
budgets of the SDC hold for the present engine (`budget-check`) and places and
times the whole small engine (`small-place`), then takes each of the eleven
units through detailed route and checks routing, router DRC, the clock, the
port delays and setup and hold at both corners (`pnr-check`). It ends with the
gate-level reset check and the small top-level runs on the synthesized small
netlist. `gw_top` itself holds only wiring and the reset gate of the four
commit valids, which are placed in `small-place` but in no unit layout. Plain
`make pnr` takes about nine hours. `make -j3 pnr` lays out three units at once
and needs their memory peaks together, up to 12.6 GB for `gw_busy`.

## Targets

| Target | Specification | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| Renames per cycle, one thread, free resources | 4 | 4.000 on each of seeds 1 to 3, every structure below its size and cap in every cycle | `make test-top-measure` (measure-1t-free) | b1faceb |
| The same over the whole of measure-1t | 4 | 3.999 on each of seeds 1 to 3 (missed), 0 slots lost with room for the group | `make test-top-measure` (measure-1t) | b1faceb |
| The same with P0, P1 and the checkpoints saturated (35% branches) | 4 | 3.967, worst of seeds 1 to 3 (missed) | `make measure-rate-saturated` (measure-1t-35) | not recorded |
| The same with P0 to P2 saturated (20% branches) | 4 | 3.998, worst of seeds 1 to 3 (missed) | `make measure-rate-saturated` (measure-1t-20) | not recorded |
| Renames per cycle, four threads, ALU mix, no misses | at least 3.6 | 3.881, worst of seeds 1 to 3 | `make test-top-measure` (measure-4t) | b2770e9 |
| Mispredict resolution to first new-path micro-op in R1 | at most 4 cycles | at most 4, mean 3.00 to 3.01, seeds 1 to 3 | `make test-top-measure` (measure-mispredict, measure-mispredict-2t) | b2770e9 |
| Rename slots lost by other threads during a mispredict | 0 | 0 on seeds 1 to 3 | `make test-top-measure` (measure-mispredict, measure-mispredict-2t) | b2770e9 |
| Neighbors' commits with thread 0 in a 300-cycle miss chain, 4,000-cycle window after reset | at least 85% | 80.5%, seed 1 (missed, the window falls on the first far trial) | `make test-top-measure` (measure-isolation) | b2770e9 |
| The same with the controller acting, per-thread and global mode, 21 epoch ends in each window | at least 85% | 99.9% per-thread (`two`) and 98.6% global (`l2`), lowest of seeds 1 to 3 and of the four variants | `make measure-isolation` | 44e938f |
| Per-thread mode within 3% of the best fixed cap, the best from long fixed runs near the short sweep's best | 8 of 10 mixes on the worst seed | 10 of 10 on each of seeds 1 to 3, lowest ratio 0.978 | `make measure-caps`, `make measure-caps-long` | 44e938f, fd660ce |
| Line coverage of `rtl/` | 90% | 100% after 34 listed exclusions | `make coverage` | 8fe8ef7 |
| Branch coverage of `rtl/` | 90% | 99.8% | `make coverage` | 8fe8ef7 |
| Test-plan cover points | every point | 150 of 150 | `make coverage` | 8fe8ef7 |

## Checks

| Check | Result | Make target | Commit |
| --- | --- | --- | --- |
| Murphi, message model | 554,885 states, no error | `make model` | not recorded |
| Murphi, cycle model | 322,980 states, no error | `make model` | not recorded |
| Formal proofs, small build | pass in 104 s with one job: ownership bounded to 6 steps, picker progress and checkpoint holding unbounded (k-induction, k = 1), reorder buffer chains to 5 steps, live poison to 6 | `make formal` | acbc6de |
| Register ownership, unbounded, at the proof sizes (2 threads, 24 registers per file, 2 checkpoints, a window of 6) | proved: base case of 2 steps passes all 472 assertions, the induction premise is sat, and 65 of 65 induction queries are unsat, 1,228 s with five jobs | `make formal-owner-prove` | abcf844, 7b33496 |
| Ownership bound at the proof sizes | fails: steps 0 to 5 pass in 5 s with `abc bmc3`, step 6 undecided at the 20-minute limit (the unbounded proof covers these states) | `make formal-owner-deep` | 6f1b656 |
| Top-level random runs | 22 runs over 22 seeds, 1,056,360 cycles, all pass | `make test-top-random` | 8b275d1 |
| Directed top-level tests | 19 of 19 pass | `make test-top-directed` | 8b275d1 |
| Cap controller and register block unit tests | test-capctl 22 of 22 on the full build, seeds 1 to 3, and on the small build, seed 7, 0 divergences from the reference package; test-csr 9 of 9 on seeds 1 to 3, register header 132 checks | `make test-capctl`, `make test-csr` | a107e7e, f622a71 |
| Cap controller at the top | 10 of 10 pass with no level error (caps-trace, caps-hold, caps-uncapped, caps-floor, caps-park, caps-thread-bounds, caps-thread-low, caps-far-retry, caps-run-joint, caps-repeat-skip) | `make test-top-caps` | a107e7e, 8fe8ef7 |
| Reorder buffer unit test | 17 of 17 cases on full-build seeds 1 to 3 and small-build seeds 4 and 5, 0 failed checks; the fault rows M02, M04, F1 and F2 each fail its checks | `make test-rob`, `make test-rob-faults` | a107e7e, ebd4d67 |
| Top-level runs on the small build | 14 of 14 pass, 93,556 cycles | `make test-top-small` | 8b275d1 |
| Mutants (deliberate test bugs) | 30 rows: 27 killed, M19 and M31 equivalent by eqy, M01 waived by reasoning | `make mutants-ci` | 8fe8ef7 |
| Assertions on planted faults | baseline passes, 6 of 6 faults fire their assertion (reorder buffer chains, map and pre-selection ranges, head progress) | `make sva-faults` | 07b3beb, 7b5d153 |
| Soak, 100 seeds of a million cycles, on the final RTL | 100 runs, 100,030,789 cycles, 0 failures | `make soak` | 3ac65c9 |
| Full-build synthesis and timing before placement, hold buffers at the engine ports | 1,080,510 cells (1,152 hold buffers), 61,708 flops, setup +100.2 ps at WC and +1060.4 ps at BC, hold +21.5 and +10.0 ps, no failing endpoint | `make synth` | 6d78068 |
| Small engine placed, placement parasitics, reset gated at the engine ports only | 126,168 cells, 9,158 flops, 15,407.7 um2, setup +61.8 ps at WC and +861.4 ps at BC, hold +35.6 and +13.6 ps, no port delay problem or unconstrained endpoint | `make small-place` (in `make pnr`) | 4c21278 |
| Unit layouts to detailed route | 11 of 11 pass every check, every net routed, no router DRC violation, worst setup +13.2 ps at WC (gw_busy), worst hold +2.6 ps at BC (gw_acct), with minimum port delays of -5 ps in and -45 ps out against one register of the unit and the unit budgets of the present engine | `make pnr` | 4c21278 |
| Top-level runs on the synthesized small netlist | 14 of 14 pass, 93,556 cycles, the same as on the RTL | `make gate-top` | 6d78068 |
| Generated cell models against the platform models | 192 cells, 53,899 vectors, 0 mismatches | `make gate-models-check` | 6d78068 |
| Reset from X on the synthesized small netlist, every control output | pass, 432 checks, 0 errors | `make gate-reset` | 6d78068 |
| CI wall time | 977 s (16 minutes), 20 of 20 parts passed, on a clean clone with an empty HOME, eight cores, four parts at once | `bash .ci/run` | 4c21278 |

Missed targets, unfinished checks and their reasons are listed in
`doc/known_issues.rst`. Details of every figure are in `doc/`.
