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
   * - One-thread rename rate below 4 per cycle over the whole of
       measure-1t (``make test-top-measure``)
     - Missed as a whole-run figure. The target's condition, free
       resources, is met by measure-1t-free at 4.000 on seeds 1 to 3, with
       no structure short of room for the next group in any cycle. The
       rate of measure-1t is 3.999 on seeds 1 to 3 (105, 97 and 110 slots
       short of 400,000). Every lost slot falls in a cycle in which a full
       group waited and a structure had no room for it by the reference
       count: the scheduler (100, 89 and 107 slots) or the 16 checkpoints
       (5, 8 and 3 slots). No slot is lost with room in every structure
       (``rename_1t_lost_with_room`` is 0 on each seed). These figures come
       from the harness of commit 0616bce, run outside make on seeds 1 to 3.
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
     - Missed. With the reset LOW, HIGH, STEP, LEVEL_INIT and GRACE, EPOCH
       512 and THRESHOLD 5 over 100 epochs (per-thread and global mode on
       commit 7b66bc8, fixed levels on commit 7f12961), per-thread mode is
       within 3% on 5 of 10 mixes on the worst seed (7 on seed 1, 6 on seed
       2, 5 on seed 3). It misses on ``div_queue`` (0.849 to 0.858 of the
       best fixed total, at level 8), ``fdiv_queue`` (0.846 to 0.886, level
       8) and ``l2_alone`` (0.928 to 0.968, level 96 or 104) on every seed,
       on ``div_pair`` on seeds 2 and 3 (0.890 and 0.933, level 8) and on
       ``l2_pair`` on seed 3 (0.954, level 88). A trial is decided on the
       count of one 512-cycle epoch. In these mixes that count varies by 7%
       to 30% (one standard deviation over the epochs without a trial),
       while a step of all four threads changes the fixed total near the
       best level by 10.6% or less, so trials are accepted at rates that do
       not follow the best level. In ``div_queue`` no thread ran at level 8
       on any seed, the levels held ended between 48 and 88, and 8 of 27
       upward and none of 18 downward joint trials were accepted. In
       ``l2_alone`` thread 0 was never held above 72. The per-thread rules
       were changed once for this target, with the joint trial and the
       reversed flag (a first rejection only turns the candidate, a second
       starts a grace period). The same sweep with the earlier rules (``make
       measure-caps`` on commit 7f12961) also gave 5 of 10 on the worst
       seed, and 6 on seed 1. A second change, a bound trial that runs every
       thread at HIGH or at LOW, gave 2 of 10 on the worst seed (``make
       measure-caps`` on commit 520bdca, 2, 3 and 2 on seeds 1 to 3) and was
       taken out again, because a refused bound trial also spoils the epoch
       and the trial after it (see :doc:`verification_caps`). Every
       ``LEVEL`` read agreed with the reference climber.
   * - Isolation with per-thread mode acting, FP neighbors (``make
       measure-isolation``)
     - Missed at 0.804 (thread 3, seed 1) and 0.807 (thread 1, seed 2) on
       commit 7b66bc8, with EPOCH 1,024 so that 32 epochs end in each
       window. On seed 1 the FP neighbors stop at a cap in 22,451 to 27,396
       of the 32,000 window cycles, and the climber takes different paths
       with the chain and in the baseline, so one neighbor falls to 0.804
       while another rises to 1.383. The three neighbors together commit
       0.999 to 1.001 of their baseline. The joint trial and the reversed
       flag did not remove the miss, which the earlier rules also had
       (``make measure-isolation`` on commit fc55a98). The other variants
       are met in per-thread mode (lowest 0.929, ``l2``), and every variant
       in global mode (lowest 0.982).
   * - No cap mix with its best level reliably at HIGH (``make
       measure-caps``)
     - Weakness of the mix set. The best levels of ``l2_alone`` and
       ``l2_pair`` on seed 1 (fixed runs on commit 7f12961) are 96 and
       112, with the totals from 96 (80) up to 128 within 1.3% (0.5%) of
       each other.
   * - Coverage (90% of lines and branches, test-plan cover points)
     - Lines and branches are at 100% of ``rtl/``, and 132 of the 135 cover
       points are hit (``bash .ci/run`` on commit ce16fa1, its coverage part).
       The three unhit points are listed in ``dv/coverage/known_missed.txt``
       with the test that should hit each: the per-thread level at HIGH and
       at LOW at an epoch end, and the global level reaching LOW at an epoch
       end. ``caps-thread-bounds`` moves every thread's level in force onto
       both bounds but refuses every trial, while the cover points read the
       accepted level. ``caps-trace`` leaves per-thread mode only at epoch 22
       so that a joint trial runs, and its global level then turns only at
       HIGH. The cap lowered below the holdings of threads 1 to 3 is now hit
       by ``corner-cap-lower-t1`` to ``-t3``.
       Verilator 5.052 counts no arm that ends
       in a ``return``, so those arms are excluded and never measured, and
       an exclusion covers a whole source line, so a reached arm on an
       excluded line is dropped too.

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
     - Whether a ``STALL_POOL`` cycle really ran out of a pool is not
       checked, because the pools that R1 compares (pre-selected registers,
       rows and checkpoints) are not seen at the ports. A share that ended at
       a checkpoint request past the checkpoint cap alone is not checked,
       because either cause may be given.
   * - Lost rename slots during a mispredict (``make test-top-measure``)
     - Weakness. With four threads the group is full in nearly every window
       cycle (3 cycles with a free slot over seeds 1 to 3), so only the
       two-thread runs ``measure-mispredict-2t`` can see a lost slot, and
       they give 12 to 14 such cycles per seed.
   * - Isolation of one thread's events (every-cycle isolation check)
     - Weakness. After another thread's flush, ``OCC_SCHED`` is held only to
       bounds, and ``OCC_CKPT`` only when the thread took and freed no
       checkpoint in the three cycles up to the flush, because scheduler
       releases and the lag of the checkpoint count are not seen at the
       ports. A planted fault that added a scheduler entry was caught by the
       occupancy lower bound, not by the isolation bound. Another thread's
       speculative maps are seen only through the source tags of its later
       issues.
   * - Scheduler cap (every-cycle caps check)
     - Weakness. The scheduler holdings used by the caps check and the stall
       split are the engine's own ``OCC_SCHED``, held only to a lower bound
       (renamed micro-ops not yet issued).
   * - Miss hold, mode change and scheduler count at the ports
     - The interface specification does not give the cycle in which the
       miss hold starts and ends relative to the miss status, the cycle in
       which a ``MODE`` write with ``EPOCH`` 0 takes effect, or which cycle's
       ``OCC_SCHED`` the scheduler cap compares. The cap model of the
       testbench takes them from the unit descriptions of gw_acct and
       gw_capctl (hold from two cycles after ``MISS_DELAY`` has passed since
       the status, restart at the end of the cycle after the write, the same
       cycle's count), and the engine agrees in every run, but a different
       reading is not excluded by the specification.
   * - Caps in the small build (``make test-top-small``)
     - Weakness. At the reset level every cap of the small build equals the
       structure size, so only the two ``caps-low`` runs (fixed level 8)
       hold a thread at a cap in the small build.
   * - Soak (``make soak``) on the present RTL
     - Not completed. The 100 seeds ran on the RTL of commit 8a5dd54 (with
       the checks of 8a5dd54 and 665b9e4). On the present RTL (binary of
       commit 1624bea, before the head-row assertion of gw_rob was narrowed
       to live chains) the soak was stopped after 13 runs to free the machine:
       seeds 1001 to 1008 passed (8,002,419 cycles), seed 1009 (parks@rand)
       stopped at cycle 11 on ``a_chain_rows``, which then required the head
       row of an empty chain to be in range (the head of an empty chain keeps
       the stale link of its last entry, so the assertion was wrong and was
       narrowed), and seeds 1010 to 1013 were cut. The other 87 seeds were not
       run on the present RTL.
   * - Mutant M01 (gw_tsel)
     - Waived as equivalent by reasoning. eqy on gw_tsel alone gives a
       counterexample only from a queue count of 10, which the queue of
       eight cannot hold. No check with gw_acct in context was run. The eqy
       proofs of M19 and M31 are on the small build only, and M31 on the full
       build was stopped after 48 of 715 partitions.
   * - CI time (``bash .ci/run``)
     - Above the half hour that the requirements aim at. A local run of
       commit ce16fa1, on a clean clone with an empty HOME and so an empty
       ccache, passed all 19 parts in 75 minutes (4,507 s) on this machine
       while layouts ran beside it. The full coverage model took 2,759 s to
       build, the 30 mutant rows 3,459 s and ``test-sched`` 1,744 s. No change
       to shorten them was made.
   * - Reorder buffer changes (per-bank commit reads, destination written
       at R1)
     - Tested only at the top level (``make test``). ``gw_rob`` has no unit
       testbench.
   * - Unbounded register ownership (``make formal-owner-prove``)
     - Not closed. The induction step at k = 1 with the strengthening
       invariants of ``formal/gw_owner.sv`` was undecided after 50 minutes
       with yices and after 20 minutes with bitwuzla, and was stopped. Run
       one assertion at a time (``make formal-owner-steps``), none of the
       steps run so far has given a counterexample, so no unreachable start
       state is known that the invariants let through. On the harness before
       its two engine-level rows, the steps of the old registers and of the
       snapshots were undecided after 300 s, five others were unsat, and a
       bounded check from reset with the invariants passed three cycles and
       was stopped. On the present harness the run was stopped after two
       unsat steps, because all 47 would take over two hours on the shared
       machine, and the base case was not run. Alone, the old register step
       was undecided after 45 minutes and the snapshot step after 40
       minutes, so these two rows, which carry the maps along the window,
       are where the proof stands. The target runs bitwuzla under a one-hour
       limit. CI runs the bounded proof to 6 steps and its cover (``make
       formal``).
   * - Reorder buffer chains and live poison (``make formal``)
     - Bounded. The chains are proved to 5 steps on gw_rob alone, and the
       sixth step did not finish in 5 minutes. Live poison is proved to 6
       steps on gw_replay and gw_sched_delay only, and the poison in gw_busy
       and the scheduler sources is checked only in simulation.
   * - Head progress (``make formal``)
     - Proved unbounded for the age picker alone. The bound on the head of a
       thread's window is checked only in simulation (``a_head_progress``),
       and its DIV term relies on the unit-busy limit of the testbench
       models.
   * - Reorder buffer chain assertions (``dv/sva/gw_rob_sva.sv``)
     - Weakness. The assertions have not been seen to fire on a planted
       fault.
   * - Rename map and mask assertions (``dv/sva/gw_rename_sva.sv``)
     - Weakness. ``a_mask_inflight`` and ``a_spec_owned`` fired first in 6
       and 5 of the 12 runs of ``make test-top-small`` on copies of the tree
       with one planted fault each (masks that keep committed and cleared
       registers, and a full flush that restores the committed maps of the
       cycle before). The three range checks have not been seen to fire, and
       the full build has not been run with these assertions.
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
   * - Loads wait for every older store of their thread
     - Performance limitation. Without memory-dependence prediction, one
       store that waits on its operands holds every younger load of its
       thread and their dependents in the scheduler. It fills the scheduler
       in rare bursts of measure-1t, where full-scheduler cycles cost 89 to
       107 of 400,000 slots per seed (commit 0616bce, see the row of
       measure-1t above).
   * - Setup slack of the full build before placement (``make synth``)
     - Met with a thin margin. The RTL of commit fd66d05 gives +110.5 ps at
       WC and +1061.8 ps at BC with no failing endpoint, and hold is met. The
       worst path runs from the flush restore through gw_replay into the miss
       marks of gw_rob (62 logic levels), and the R1 grant into the free-list
       masks has +266.9 ps. Wire load is not counted before placement, and
       the full build has not been placed. See :doc:`implementation`.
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
       (+266.9 ps on the RTL of commit fd66d05).
   * - Size of the full build
     - 1,073,917 cells, 60,674 flops and 122,708 um2 before placement
       (``make synth``, RTL of commit fd66d05), about 3.6 times the
       architecture's estimate of 300,000 cells and above its 55,000 flops. The largest
       structures are the read and write ports of the shared tables: the
       dispatch reads of gw_busy, the issue read-out, wakeup compare and age
       matrix of gw_sched, the commit and completion ports of gw_rob and the
       map and checkpoint ports of gw_rat.
   * - Setup slack of the small build before placement (``make small-sta``)
     - Met. The RTL of commit fd66d05 gives +435.4 ps at WC and +1097.9 ps
       at BC with no failing endpoint, and hold is met (+73.8 and +36.7 ps).
       The worst group runs from ``u_rob/o_head_seq`` through the flush
       decision of gw_flush and the cancel mask of gw_replay and gw_busy into
       the wakeup poison flops of the scheduler (44 logic levels). The R1
       grant has +625.5 ps into the free-pool counts. Wire delay is not
       counted.
   * - Layout of every unit (``make pnr``)
     - Not complete. gw_csr, gw_replay (commit 86c31cd), gw_flush and
       gw_capctl (commit cebc706), all with the RTL and SDC of commit fd66d05,
       pass every check of ``make pnr-check`` (worst setup +293.0, +119.9,
       +89.1 and +483.7 ps at WC).
       The detailed route of gw_rat was stopped twice by the kernel's
       out-of-memory killer while other runs held the machine's memory
       (+438.7 ps at WC after global route). gw_sched (9,573 violations after
       the first pass of detailed route), gw_rob (in its second pass) and
       gw_busy (in its first pass) were stopped after up to 2.8 hours to free
       the machine, and gw_freelist, gw_acct and gw_tsel were not started.
       After global route gw_busy
       had +9.0 ps at WC (``i_cancel_mask`` to ``o_src_poison``), gw_rob
       +33.5 ps (a flop to ``o_head_valid``) and gw_sched +150.6 ps.
       See :doc:`implementation`.
   * - Output budgets against the ideal clock (``syn/constraint.sdc``)
     - Weakness. The output budgets of a unit are required against the ideal
       clock edge, while its own flops are clocked through its clock tree, so
       a path from a flop to an output is charged the unit's insertion delay
       (185 ps in gw_rob after global route). An input budget leaves out the
       insertion delay of the driving unit while the capturing flop is
       clocked late, which is optimistic by about as much. The budgets have
       not been corrected for either.
   * - Port budgets (``make port-budgets``)
     - ``syn/constraint.sdc`` holds the budgets of the engine of commit
       7f12961. Derived again on the RTL of commit fd66d05, 39 of 187 port
       groups differ by more than 50 ps. Three of them leave the unit less
       of the cycle (``o_flush_pend`` of gw_flush by 59 ps, ``o_eligible``
       and ``i_cap_fail`` of gw_tsel by 74 and 96 ps), and the other 36 gain
       up to 285 ps. The new budgets are not in the SDC. The minimum delays are the
       clock-tree defaults, not derived, because the engine is timed with
       ideal clocks. A path through a unit is charged the 100 ps wire
       allowance twice.
   * - Placed whole engine (``make small-place``)
     - Failing at WC on the RTL of commit fd66d05: 60 endpoints, worst
       -38.2 ps, every one on a path from the reset port. gw_flush gates its
       flush, flush-pending, restore, trap and parked outputs with
       ``i_rst_n``, and gw_rob its commit valids. From its 651 ps input delay
       the reset runs through ``o_flush_pend`` of gw_flush, gw_tsel and the R1
       grant of gw_acct into the FP free-list pre-selection (29 logic levels)
       and the rename queue of gw_tsel (-15.6 ps), and through ``o_commit``
       of gw_rob into the trial level of gw_capctl (-11.1 ps). From a
       flop the worst slack is +195.4 ps, setup at BC +873.3 ps, and hold is
       met (+73.9 and +36.7 ps). Parasitics are estimated from the placement
       and clocks are ideal. No change was made for this group yet. The
       gating is needed only on the engine's own ports (``o_flush_valid``,
       ``o_trap_valid``, ``o_parked``, ``o_cmt_valid``), so the fix is to
       take ``i_rst_n`` off the copies that other units read. ``make
       gate-reset`` and the reset assertions must then show that every port
       is still low in the first cycle of reset. See :doc:`implementation`.
   * - Corner libraries of the XOR cells
     - Weakness. OpenSTA reports 28 arcs of the XOR2, XNOR2 and HAxp5 cells of
       the FF library (``SIMPLE_RVT_FF_nldm_250407``) that do not match the SS
       library (``SIMPLE_RVT_SS_nldm_211120``) in ``make pnr-check`` and
       ``make small-place-sta``. How BC delays of those arcs are then taken
       has not been checked.
   * - Gate-level runs on the present RTL (``make gate-reset``, ``make
       gate-top``)
     - Both pass on the synthesized small build of the RTL of commit
       fd66d05: ``make gate-reset`` with 195 checks and no error, ``make
       gate-top`` with 12 of 12 runs, each ending on the same cycle as on the
       RTL, and the RTL of main is the same. Both run on the synthesized netlist, because the small build is not routed as
       a whole.
   * - Checks off in the gate-level runs (``make gate-top``)
     - Synthesis ties the committed-ownership vectors of gw_rat to zero, so
       the register ownership check and the mapped half of the isolation
       check's register test are off on the netlist. The netlist carries no
       RTL assertion, Verilator runs it with two states, and the cell models
       were compared with the platform models once, outside make.
