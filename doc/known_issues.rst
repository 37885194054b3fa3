Known issues
============

Each line is a failing test, a missed target, a check not run or a weakness
found by a probe, a testbench or by reading, with its reason. None of them
fails CI, and each stays until it is fixed or measured.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - One-thread rename rate 3.846 against 4 per cycle (``make
       test-top-measure``, measure-1t, worst of seeds 1 and 2)
     - Missed. At most two checkpoints are taken per cycle, so a group with
       three or four checkpoint requests, which about one queue head in nine
       of the measurement mix holds, renames fewer than four. The free-list
       pre-selection offers one register per bank of four and gives a few
       pool stalls as well.
   * - One-thread rename rate 3.995 against 4 per cycle (``make
       test-top-measure``, measure-1t)
     - Missed (measured before four checkpoints could be taken per cycle).
       The free-list pre-selection offers one register per bank of four and can
       offer fewer than four while more are free, which gives a few pool
       stalls with no branches in the mix.
   * - Top-level tests and measurements of four checkpoints per cycle, the
       per-bank commit reads and the claim-time destination write
     - Not run. These changes were run in ``make test-rename`` (the map
       table and the checkpoint allocation only), ``make lint`` and ``make
       elab``. The reorder buffer changes have no unit testbench.
   * - Per-thread mode within 3% of the best fixed cap on 8 of 10 mixes
     - Met at 10 of 10 mixes (``make measure-caps``), but measured only with
       a sweep in STEP 40 over 40 epochs of 512 cycles on one seed, far
       coarser and shorter than the reset settings. The sweep at the reset
       STEP of 8 was started and not completed.
   * - Coverage (90% of lines and branches, test-plan cover points)
     - Not measured. No coverage build of the RTL exists yet.
   * - Formal proof of register ownership
     - Bounded at depth 6 on the small build (``make formal``), which does
       not reach a commit or a restore. No unbounded proof.
   * - Mutants (``make mutants-ci``)
     - Not run in full. Every row is in CI, but of the 22 rows that name
       ``make test-top-small`` only M01 to M08, M11 and M15 have been run against
       it (see :doc:`verification`). M03 survived and has neither a new test
       nor a waiver, so ``make mutants-ci`` fails until it has one.
   * - Caps in the small build (``make test-top-small``)
     - Weakness. At the reset level every cap of the small build equals the
       structure size, so no small-build run holds a thread at a cap, and a
       mutant that only acts under a cap can survive it.
   * - Setup slack of the small build before placement (``make small-sta``)
     - Not measured again after the port binding was taken off the dispatch
       cycle. The last run gave -216 ps at the slow corner on the binding
       path (55 logic levels). In Yosys generic gates (``synth -flatten``,
       ``abc -g`` and ``ltp -noff`` on ``gw_sched`` of the small build) the
       longest path of the unit went from 130 levels (``valid_r`` to
       ``port_r``) to 43 (``bind_count_r`` to ``bind_count_r``).
   * - Seeds 2 to 4 of the full scheduler build, and the top-level smoke and
       random runs, on the present RTL
     - Not run. Seed 1 of the full build and seeds 5 and 6 of the small build
       ran after the port binding, the poison assertions and the delay-line
       trim were made (see :doc:`verification_sched`).
   * - Size of ``gw_busy``
     - Not reduced. Its 12 dispatch reads and its 12 table writes hold about
       191,000 generic cells at full size, and a merged form of the writes
       came out larger (see :doc:`units/gw_busy`).
   * - Full-size synthesis and timing (``make synth``)
     - Not complete. Yosys handed about 1.2 million gates to ABC, so the full
       build is near a million cells, far above the 300,000 the architecture
       estimates, and ABC had not finished after two hours.
   * - Layout of every unit and the gate-level top-level test (``make pnr``)
     - Five units pass every layout check. gw_tsel, gw_rat, gw_busy, gw_rob
       and gw_sched were not laid out, and no top-level test runs on the
       netlist yet.
   * - gw_acct as a layout top
     - -463.5 ps after global route on a path from ``i_head_uop`` to
       ``o_r1`` straight through the unit, because the one SDC gives each
       side a quarter cycle. Inside the whole engine the path runs from flop
       to flop and does not fail before placement.
   * - Top-level checks not made
     - Cap levels after an epoch end, the miss hold, and the small build at
       the top level. Of the stall counters, the split between ``STALL_CAP``
       and ``STALL_POOL`` is not checked, because the pools that R1 compares
       are not seen at the ports. See :doc:`verification_top`.
   * - Fetch gate high with no visible cause (every-cycle fetch gate check)
     - The rule that the gate is low when no park, recovery, cap failure or
       missed load can explain it fails about once every 10,000 to 50,000
       cycles (first seen in ``stress`` seed 1, gate of t3 in cycle 7,944
       after reset). It is not yet known whether the engine or the
       testbench's view of the reorder buffer head is wrong, so no case has
       been filed. The check stays in and is listed as ``check
       fetch-gate-low`` in ``dv/harness/known_failing.txt``, which turns its
       failures into a count on the ``invariants`` line.
   * - Cap check near a miss hold (every-cycle caps check)
     - A thread that may be held at the miss caps is checked against the
       larger of its own and the ``MISS_LEVEL`` caps, and no thread is
       checked while every other unparked thread may be held, so a cap broken
       only around the edges of a miss hold is not seen.
   * - Soak (``make soak``)
     - Not run on this branch. The simulation ran at about 400 cycles per
       second on the shared machine, so 100 million cycles did not fit.
   * - Isolation with neighbors whose loads hit in L2
     - Not run. The isolation run has misses on thread 0 only, so the
       MISS_DELAY rule is not exercised at the top level.
     - Stall counters, the fetch gate except while parked, the upper side of
       the scheduler and checkpoint caps, and the small build at the top
       level. See :doc:`verification_top`.
   * - Isolation against realistic neighbors (``make measure-isolation``)
     - Met for every variant on seeds 1 to 3 (lowest ratio 0.996), but only
       in per-thread mode at reset settings, where no epoch ends within the
       34,000-cycle runs, so the levels stay at LEVEL_INIT and only the miss
       hold acts.
   * - Poison invariant
     - The rule that every poison bit names a held, live shadow slot is
       checked by the Murphi models but is not an RTL assertion over the
       scheduler, the ready table and the delay lines.
   * - CI wall time (``time bash .ci/run``)
     - Not measured. The shared machine was too loaded for a run in which the
       parts are timed alone.
   * - Verible lint
     - Not clean. Its default naming rule rejects upper-case localparams,
       which the house style requires. It is not part of ``make lint``.
   * - Commit-log parser
     - Trap records come out with privilege 0. The top-level harness takes the
       privilege of the last retired instruction instead.
   * - Directed tests ``corner-meet``, ``corner-ckpt-full``,
       ``corner-replay-flush``, ``dr05-trap-park``, ``dr13-park-commit`` and
       ``r2-2-park-queue`` (``make test-top-directed``, seed 1)
     - Failing and not yet triaged, listed in
       ``dv/harness/known_failing.txt``. ``corner-meet`` stops at its
       neighbor check (C and D rename 3 with 12 queued), which may ask for
       more than the free pools of R1 (two reorder buffer rows per bank)
       allow. ``corner-ckpt-full`` and ``corner-replay-flush`` end at the
       watchdog and the three park tests at the cycle limit, which points at
       the scenario state machines rather than the engine. No case file has
       been written for any of them.
