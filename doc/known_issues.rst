Known issues
============

Each item is a missed target, a failing or unfinished check, or a weakness of a
check, with its reason. None of them fails CI.

Targets
-------

==================================  ========================  ============================================================
Item                                Make target               Reason
==================================  ========================  ============================================================
One-thread rate 3.999               ``make                    Missed as a whole-run figure only. Every lost slot falls in
                                    test-top-measure``        a cycle without room in the scheduler or the 16 checkpoints
                                    (``rename_1t``), commit   (``rename_1t_lost_with_room`` is 0), and ``rename_1t_free``
                                    b1faceb                   gives 4.000 on each of seeds 1 to 3.
Loads wait for older stores                                   Performance limitation until memory-dependence prediction. A
                                                              store waiting on its operands holds back every younger load
                                                              of its thread, which fills the scheduler in rare bursts of
                                                              measure-1t.
Isolation after reset               ``make                    0.805 against 0.85 on seed 1. The 4,000-cycle window with
                                    test-top-measure``        the miss chain falls on the first trial epochs after reset,
                                    (``isolation``), commit   in which the far trial down runs every thread at LOW. Over
                                    f072aca                   21 epoch ends ``make measure-isolation`` gives 0.999 or more
                                                              in per-thread mode.
Saturated one-thread rates          ``make                    3.967 and 3.998, missed with P0 and P1 (or P0 to P2)
                                    measure-rate-saturated``  saturated. Checkpoints are held by branches waiting for a
                                                              port, and a checkpoint freed in cycle c can be taken only in
                                                              c+1 (:doc:`interface`).
Thread levels near the best         ``make measure-caps``     Weakness. On the divide mixes the summed difference of two
                                                              pairs varies by 7% to 10% at equal levels, more than one
                                                              thread's step changes the total, so thread trials near the
                                                              best are kept almost at random and thread levels wander by a
                                                              step or two (:doc:`design_review`, R5-3).
Guard of per-thread trials                                    Weakness. Each accepted trial can lower a guarded thread to
                                                              its floor below its reference, and later trials take their
                                                              reference afresh, so losses can compound over successive
                                                              trials, each one bounded. The guard does not know the miss
                                                              hold (R5-6).
Drain longer than SETTLE                                      Weakness. The drain of a lowered thread that holds more than
                                                              its new caps for longer than SETTLE falls into the counted
                                                              window, so such a trial is judged partly on the drain
                                                              (R5-5).
Global mode against the long runs   ``make measure-caps``,    Weakness. Global mode has no target of its own and is within
                                    commit a107e7e            3% of the best long fixed level on no mix, 0.149 to 0.923.
                                                              On the mixes whose rate falls off a cliff above the best
                                                              level its step after each grace period carries the shared
                                                              level past the cliff (0.149 on ``l2_chains``).
Cap mixes                                                     Weakness. No mix has its best level reliably at HIGH.
==================================  ========================  ============================================================

Tests and checks
----------------

==================================  ========================  ============================================================
Item                                Make target               Reason
==================================  ========================  ============================================================
Register ownership scope            ``make                    Weakness. Ownership is proved unbounded only at the proof
                                    formal-owner-prove``      sizes (2 threads, 24 registers per file, 2 checkpoints, six
                                                              micro-ops per thread) and under the harness rules, which
                                                              simulation checks. Larger states are covered by the 6-step
                                                              bound on the small build and by simulation.
Register ownership bound            ``make                    Fails. Step 6 is undecided at the 20-minute limit of ``abc
                                    formal-owner-deep``,      bmc3``. The unbounded proof covers the same states. ``make
                                    ``make                    formal-owner-pdr`` does not converge, and was not run on
                                    formal-owner-pdr``        the present split invariants.
Reorder buffer chains, live poison  ``make formal``           Bounded to 5 and 6 steps. Live poison is proved on
                                                              ``gw_replay`` and ``gw_sched_delay`` only, the rest in
                                                              simulation.
Head progress                       ``make formal``           Proved for the age picker alone. The bound on a thread's
                                                              head is checked only in simulation (``a_head_progress``).
Head progress tests                 ``make                    Weakness. ``head-div-wait`` and ``head-late-report`` hold
                                    test-top-directed``       their waits against their own copy of ``HEAD_BOUND``, so a
                                                              larger bound in the bind would leave them passing. No test
                                                              restarts the count by a cancel of the head itself, and
                                                              ``HEAD_BOUND`` (32 cycles for each scheduler entry) is not
                                                              derived from the design.
Split ``gw_sched``                  ``make sched-eqy``        Not proved. eqy against the single module of commit 7f12961
                                                              does not finish.
Mutant M01                          ``make mutant-eqy``       Waived by reasoning. No eqy check with ``gw_acct`` in
                                                              context is run, M19 and M31 are proved on the small build
                                                              only, and M31 on the full build stopped after 48 of 715
                                                              partitions.
``gw_rob`` unit testbench           ``make test-rob``         Weakness. Fields are not compared while their valid is low,
                                                              and a miss mark, a completion or a DS write that meets a
                                                              claim or another report of the same entry in one cycle is
                                                              never driven, because the documents give no order for them.
Range checks of ``gw_rename_sva``   ``make sva-faults``       Weakness. ``INT_PREGS`` (256) fills ``preg_t`` in the full
                                                              build, so the integer out-of-range terms of ``a_cmt_range``,
                                                              ``a_spec_range`` and ``a_pre_range`` can fire only in the
                                                              small build.
Per-thread rules at the top level   ``make test-top-caps``    Weakness. The far retry, the joint phase after thread trials
                                                              and the skipped repeat trial are each reached once, on seed
                                                              1, the last two only after LOW and HIGH writes in mid-run,
                                                              and the far retry only with the miss hold off. A skip is
                                                              seen at the ports only as a level that does not move.
                                                              Top-level runs shorter than one epoch of 4,096 cycles check
                                                              the climber at its reset levels only.
Return arms of ``gw_capctl``        ``make coverage``         Weakness. Verilator 5.052 never counts an ``if`` arm that
                                                              ends in a return, so such arms are excluded and their reach
                                                              is shown by probes of the unit testbench only. The else arm
                                                              of line 451 of ``gw_capctl.sv`` is dead and excluded, and
                                                              should go in a later RTL change with its bound kept as an
                                                              assertion. The saturation of an epoch sum (line 88 of
                                                              ``gw_capctl_epoch.sv``) is reached only by ``make
                                                              test-capctl-saturate``, which is outside CI.
Random cap tests                    ``make test-capctl``      Weakness. Each random test requires every outcome at least
                                                              once, except guard refusals, far retries and evaluations
                                                              dropped by EPOCH 0, which some seeds of the two-thread build
                                                              never reach. The directed cases require them. Only the
                                                              global epoch total is saturated (``make
                                                              test-capctl-saturate``), not a per-thread reference sum.
Lost slots during a mispredict      ``make                    Weakness. With four threads the group is almost always full,
                                    test-top-measure``        so only the 12 to 14 open cycles per seed of the two-thread
                                                              runs can show a lost slot.
Neighbor rule of ``corner-meet``    ``make                    Weakness. The engine fills all four slots in every checked
                                    test-top-directed``       cycle, so the part of the rule for shorter groups is not
                                                              exercised.
Result-bus rule                                               Weakness. The testbench lets two issues on one port share a
                                                              result cycle when the earlier one is killed or cancelled by
                                                              the cycle of the later issue, which is looser than the rule
                                                              of :doc:`interface` (only in its own issue cycle).
Stall split                                                   Weakness. ``STALL_POOL`` is not checked against the pools,
                                                              which are not seen at the ports.
Isolation check                                               Weakness. After another thread's flush ``OCC_SCHED`` and
                                                              ``OCC_CKPT`` are held only to bounds, and the speculative
                                                              maps are seen only through later source tags.
Scheduler cap                                                 Weakness. It is checked against the engine's own
                                                              ``OCC_SCHED``, held only to a lower bound.
Caps in the small build             ``make test-top-small``   Weakness. At the reset level every cap equals the structure
                                                              size, so only the two ``caps-low`` runs hold a thread at a
                                                              cap.
Commit-log parser                   ``make test-top-iss``     Trap records come out with privilege 0, so the harness takes
                                                              the privilege of the last retired instruction.
Gate-level run checks               ``make gate-top``         The ownership check is off because synthesis ties the mapped
                                                              vectors to zero, and the RTL assertions are not in the
                                                              netlist. The cell models are compared with the platform
                                                              models in four-state Icarus, not in Verilator.
==================================  ========================  ============================================================

Implementation
--------------

==================================  ========================  ============================================================
Item                                Make target               Reason
==================================  ========================  ============================================================
Output and input budgets            ``make port-budgets``     Weakness. Budgets and minimum delays refer to the clock pin
                                                              of one register of the unit, so a register that the clock
                                                              reaches earlier or later than that one gains or loses the
                                                              difference, within the skew of the unit's tree.
Full build not placed               ``make synth``            Its setup slack of +100.2 ps at WC leaves out wire load,
                                                              and its hold slack is that of the repair, which inserts
                                                              buffers up to a 10 ps margin without parasitics or a clock
                                                              tree.
Paths between laid-out units        ``make pnr``              Weakness. Units are routed alone against budgets from the
                                                              unplaced small engine with 100 ps for each wire between
                                                              units. No routed path between units is timed, and the
                                                              whole engine is timed only after placement, with ideal
                                                              clocks (``small-place``).
Wiring of ``gw_top``                ``make pnr``              Weakness. The reset gate of the four commit valids and the
                                                              nets between units are placed in ``small-place`` but are
                                                              in no unit layout.
Netlist of the gate-level checks    ``make gate-top``,        Weakness. The runs use the hierarchical synthesis of the
                                    ``make gate-reset``       small build. The routed unit netlists, with their clock
                                                              trees, hold buffers and resized cells, are not simulated.
Flow dependencies                   ``make synth``,           Weakness. ``syn/config.mk`` and the ``gw_cfg.svh`` headers
                                    ``make pnr``              are not prerequisites of the flow runs, so after a change
                                                              to them the run directories under ``build/syn`` must be
                                                              removed by hand.
Size of the full build              ``make synth``            1,079,358 cells and 61,708 flops, 3.6 times the
                                                              architecture's estimate of 300,000 cells and above its
                                                              55,000 flops, mostly in the read and write ports of the
                                                              shared tables.
XOR cells of the corner libraries   ``make synth``            OpenSTA warns 28 times (14 arcs, each for min and max) that
                                                              an unconditional arc of XOR2, XNOR2 or HAxp5 in the FF
                                                              library has no SS counterpart. The BC delays come from the
                                                              conditional FF arcs, as in an FF-only run, and the
                                                              unconditional arc is unused, so BC hold through these cells
                                                              is about 1.3 ps less pessimistic (one XOR, OpenSTA 3.1.0).
==================================  ========================  ============================================================
