Known issues
============

Each line is a failing test, a missed target, a check not run or a weakness
found by a probe, a testbench or by reading, with its reason. None of them
fails CI, and each stays until it is fixed or measured.

Targets and measurements
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - One-thread rename rate below 4 per cycle (``make
       test-top-measure``, measure-1t)
     - Missed by about a hundred slots in 400,000. The mix of measure-1t
       keeps every port at most 77% busy and holds 3.6 of the 16 checkpoints
       on average, and its groups take three and four checkpoints 1,496 to
       1,576 and 184 to 246 times per seed. The rate is 3.999 on seeds 1 to 3
       (105, 97 and 110 slots short of 400,000). Every lost slot is a full
       scheduler (``STALL_POOL``, 41 to 60 cycles per seed) or all 16
       checkpoints held (``STALL_CKPT``, 1 to 5 cycles), in bursts of a few
       cycles in which no other pool is short. In 125 of the 159 scheduler
       stalls ready loads wait behind an older store that waits on its
       operands, because a load issues only after every older store of its
       thread, and the other entries wait on operand chains. Scheduler
       releases are counted one cycle after the entry is freed, which adds
       about four entries to the mean scheduler count (27.5 on seed 1) and
       raised the lost slots from 41 to 82 per seed before that change. The
       scheduler count matches the testbench's split of its holders in every
       stall cycle.
   * - One-thread rename rate with saturated ports (``make
       measure-rate-saturated``, measure-1t-35 and measure-1t-20)
     - Missed, and not a free-resource case. At 35% branches (measure-1t-35)
       the rate is 3.967 to 3.972 on seeds 1 to 3, and every lost slot is a
       ``STALL_CKPT`` cycle (1,406 to 1,602 per seed). P0 and P1 take the
       branches and issue 0.96 and 0.94 micro-ops per cycle. The thread
       takes 1.25 checkpoints per cycle and holds each for 7.1 cycles on
       average (four from R1 to the issue port, 1.3 on operands, 1.8 waiting
       for P0 or P1), so 8.9 of the 16 are held on average and 13 or more in
       11% of cycles, when a group of three or four requests no longer fits.
       Every free checkpoint is pre-selected and none is held after its
       resolution. 1,272 of the 1,541 stalls of seed 1 would fit if a
       checkpoint could be taken in the cycle of its resolution, which the
       rule of :doc:`interface` (freed in c, taken in c+1) does not allow and
       which would put ``i_resolve`` in front of the R1 grant. At 20%
       branches and 45% ALU (measure-1t-20) the rate is 3.998 on each seed,
       with 24 to 54 ``STALL_POOL`` cycles (a full scheduler, with P0 to P2
       issuing 0.95, 0.93 and 0.83 micro-ops per cycle) and 45 to 75
       ``STALL_CKPT`` cycles from the tail of the checkpoint lifetimes (up to
       34 cycles).
   * - Per-thread mode within 3% of the best fixed cap (``make
       measure-caps``)
     - Met at 10 of 10 mixes, but with a sweep in STEP 40 over 40 epochs of
       512 cycles on one seed, far coarser and shorter than the reset
       settings. The sweep in the reset STEP of 8 has not been completed.
   * - Isolation against realistic neighbors (``make measure-isolation``)
     - Met for every variant on seeds 1 to 3, but only in per-thread mode at
       reset settings, where no epoch ends within the 34,000-cycle runs. The
       levels stay at LEVEL_INIT and only the miss hold acts.
   * - Coverage (90% of lines and branches, test-plan cover points)
     - Not measured. No coverage build of the RTL exists yet.

Tests and checks
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Neighbor rule of ``corner-meet``
     - Weakness. The rule allows a neighbor fewer slots when at most two
       threads may share a group, but in all 132 cycles that the test checks
       the engine filled all four slots, so that part of the rule has never
       been exercised.
   * - Stall split between ``STALL_CAP`` and ``STALL_POOL`` (every-cycle
       stall split check)
     - Checked only in cycles that the caps decide for sure. Whether a
       ``STALL_POOL`` cycle really ran out of a pool is not checked, because
       the pools that R1 compares (pre-selected registers, rows and
       checkpoints) are not seen at the ports.
   * - Lost rename slots during a mispredict (``make test-top-measure``)
     - Weakness. With four threads the group is full in nearly every window
       cycle (3 cycles with a free slot over seeds 1 to 3), so only the
       two-thread runs ``measure-mispredict-2t`` can see a lost slot, and
       they give 12 to 14 such cycles per seed.
   * - Isolation of one thread's events (every-cycle isolation check)
     - The hash taken around a flush covers the reference model only and
       cannot fail on the engine. The requirement is checked at the ports by
       the exact occupancy, source tag, commit and ownership checks.
   * - Cap check near a miss hold (every-cycle caps check)
     - A thread that may be held at the miss caps is checked against the
       larger of its own and the ``MISS_LEVEL`` caps, and no thread is
       checked while every other unparked thread may be held, so a cap broken
       only around the edges of a miss hold is not seen. The scheduler and
       checkpoint caps are checked against bounds only.
   * - Cap level past the first epoch end (every-cycle caps check)
     - Weakness. The caps check takes the level from the engine. The cap
       level check holds it to ``LEVEL_INIT`` only up to the first epoch end
       and only in runs that write no level setting, and the cap model of
       ``make test-top-caps`` checks the level only in its own runs. A soak
       run of a million cycles passes about 15 epoch ends with its caps
       checked against levels that nothing compares with a reference.
   * - Caps in the small build (``make test-top-small``)
     - Weakness. At the reset level every cap of the small build equals the
       structure size, so only the two ``caps-low`` runs (fixed level 8)
       hold a thread at a cap in the small build.
   * - Soak (``make soak``)
     - Not run at its length. On commit 8a5dd54, 48 of its 100 seeds ran to
       one million cycles each (seeds 1001 to 1019, 1036 to 1050 and 1087 to
       1100, every kind at least four times), 48,013,878 cycles with no
       failure, before the runs were stopped for the landing. At about 2,300
       cycles per second per job on a free core the whole soak takes about
       12 core hours.
   * - Mutant table (``make mutants-ci``)
     - 24 rows against the 30 that the requirements ask for. Six rows left
       the table (one did not build, five lines are gone after rewrites of
       ``gw_freelist_file``, ``gw_acct`` and ``gw_acct_share``), and
       ``dv/mutants/draw.py`` has no mode yet that adds a later draw to the
       table.
   * - Reorder buffer changes (per-bank commit reads, destination written
       at R1)
     - Tested only at the top level (``make test``). ``gw_rob`` has no unit
       testbench.
   * - Formal proof of register ownership (``make formal``)
     - Bounded at depth 6 on the small build. The cover run reaches a
       restore and a full flush with commits of the same thread within 4
       steps, so both are inside the bound, but longer sequences (a
       checkpoint held across several restores, a park) are not. A run at
       depth 12 did not finish its seventh step in 18 minutes and was
       stopped. No unbounded proof.
   * - Commit-log parser
     - Trap records come out with privilege 0. The top-level harness takes the
       privilege of the last retired instruction instead.

Implementation
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Setup slack of the full build before placement (``make synth``)
     - Met with a thin margin. Commit 8a5dd54 gives +58.4 ps at WC and
       +1061.8 ps at BC with no failing endpoint, and hold is met. The worst
       path runs from the flush restore into the miss marks of gw_rob (64
       logic levels), and the R1 grant into the free-list masks has
       +175.7 ps. Wire load is not counted before placement, and the engine
       has not been laid out. See :doc:`implementation`.
   * - R1 grant of gw_acct as a unit top (``make synth-unit-sta-gw_acct``)
     - Failing as a unit top only, -269.3 ps on commit 0a13714
       (``i_miss_cap`` to ``o_r1``, 41 logic levels), because the one SDC
       gives each side of a unit a quarter cycle. In the whole engine both
       ends are flops and the path passes.
   * - R1 slot to the free-list masks (``make synth-unit-paths-gw_freelist``)
     - Weakness. Since commit 0a13714 the allocation masks and in-flight
       vectors are about 150 ps further behind the R1 slots (819 to 840 ps),
       because each taken-entry bit drives a whole register vector through
       a buffer tree. The grant ahead of them became about 620 ps shorter,
       and in the whole engine the masks are the second worst group
       (+175.7 ps).
   * - Size of the full build
     - 1,141,777 cells, 64,720 flops and 129,708 um2 before placement
       (``make synth``, commit 8a5dd54), about four times the architecture's
       estimate of 300,000 cells and above its 55,000 flops. The largest
       structures are the read and write ports of the shared tables: the
       dispatch reads of gw_busy, the issue read-out, wakeup compare and age
       matrix of gw_sched, the commit and completion ports of gw_rob and the
       map and checkpoint ports of gw_rat.
   * - Entry array of gw_rob (``make synth``)
     - Defect in area. Yosys maps the 192-entry array ``data_r`` as a memory
       of 256 words of 64 bits, so 64 words that no index reaches are built
       (4,096 flops with their write enables and read multiplexers). gw_rob
       grew from 249,650 to 319,386 cells and 13,962 to 18,154 flops when the
       entries were moved from a generate loop into the array for
       simulation speed.
   * - Setup slack of the small build before placement (``make small-sta``)
     - Met with little margin. Commit 8ba36e1, synthesized with ``make
       gate-netlist``, gives +5.2 ps at WC and no failing endpoint. The worst
       group is the R1 grant of gw_acct into the free-list pre-selection, from
       ``u_acct/held_r`` to ``u_freelist.u_fp/o_pre`` (56 logic levels). The
       worst path from gw_flush into gw_acct has +340.2 ps, through the park
       flag and the grant into ``sq_free_r``. The scheduler occupancy has
       +576.4 ps from gw_flush (``sched_free_r``) and +510.4 ps
       (``o_occ``). Commit 1570f38 gave -639.5 ps with 2,171 failing
       endpoints. Placement and routing will add wire delay to these paths.
       The small build was not synthesized again after the R1 grant was
       restructured (commit 0a13714).
   * - Layout of every unit and the gate-level top-level test (``make pnr``)
     - Five units pass every layout check on an earlier RTL. gw_tsel, gw_rat,
       gw_busy, gw_rob and gw_sched were not laid out, and no top-level test
       runs on the netlist yet.
   * - gw_acct as a layout top
     - -463.5 ps after global route on a path from ``i_head_uop`` to
       ``o_r1`` straight through the unit, because the one SDC gives each
       side a quarter cycle. Inside the whole engine the path runs from flop
       to flop, and on commit 1570f38 the grant into the free-list
       pre-selection fails there too (item on ``make small-sta`` above).
