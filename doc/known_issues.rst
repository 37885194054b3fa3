Known issues
============

Each item is a missed target, a failing or unfinished check, or a weakness of a
check, with its reason. None of them fails CI.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - One-thread rename rate 3.999 over the whole of measure-1t (``make
       test-top-measure``, ``rename_1t``)
     - Missed as a whole-run figure, not at free resources. Every lost slot
       falls in a cycle in which the scheduler or the 16 checkpoints had no
       room for the waiting group (``rename_1t_lost_with_room`` is 0), and
       ``rename_1t_free`` gives 4.000.
   * - Loads wait for every older store of their thread
     - Performance limitation until memory-dependence prediction. One store
       that waits on its operands holds every younger load of its thread and
       their dependents in the scheduler, which fills it in rare bursts of
       measure-1t.
   * - Saturated one-thread rates 3.967 and 3.998 (``make
       measure-rate-saturated``)
     - Missed with P0 and P1 (or P0 to P2) saturated. Checkpoints are held by
       branches waiting for a port, and a checkpoint freed in cycle c can be
       taken only in c+1 (:doc:`interface`).
   * - Per-thread mode within 3%, 5 of 10 mixes (``make measure-caps``)
     - A trial is decided on one 512-cycle epoch whose count varies by 7% to
       30%, more than a step changes the total, so ``div_queue``,
       ``fdiv_queue`` and ``l2_alone`` miss on every seed.
   * - Isolation with per-thread mode acting, ``fp`` 0.804 (``make
       measure-isolation``)
     - The climber takes different paths with the miss chain and in the
       baseline. The three neighbors together commit 0.999 to 1.001 of their
       baseline.
   * - Cap mixes
     - Weakness. No mix has its best level reliably at HIGH.
   * - Three cover points unhit (``make coverage``)
     - ``caps-thread-bounds`` refuses every trial while
       ``c_dr15_thread_at_high`` and ``_low`` read the accepted level, and the
       global level of ``caps-trace`` turns only at HIGH
       (``c_dr15_global_at_low``).

Tests and checks
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Soak on the present RTL (``make soak``)
     - Not completed. Seeds 1001 to 1008 passed on the binary of commit
       1624bea, whose head-row assertion of gw_rob was later narrowed, before
       the soak was stopped to free the machine.
   * - CI time 75 minutes (``bash .ci/run``)
     - Above the half hour aimed at. The full coverage model takes 2,759 s to
       build, the mutants 3,459 s and ``test-sched`` 1,744 s.
   * - Unbounded register ownership (``make formal-owner-prove``)
     - Not closed. The induction step was undecided after 50 minutes with yices
       and 20 with bitwuzla, and the steps of the old registers and snapshots
       alone after 45 and 40 minutes (``make formal-owner-steps``).
   * - Reorder buffer chains and live poison (``make formal``)
     - Bounded to 5 and 6 steps. Live poison is proved on ``gw_replay`` and
       ``gw_sched_delay`` only, the rest in simulation.
   * - Head progress (``make formal``)
     - Proved for the age picker alone. The bound on a thread's head is checked
       only in simulation (``a_head_progress``).
   * - Split ``gw_sched`` (``make sched-eqy``)
     - Not proved. eqy against the single module of commit 7f12961 did not
       finish.
   * - Mutant M01
     - Waived by reasoning. No eqy check with ``gw_acct`` in context was run,
       M19 and M31 are proved on the small build only, and M31 on the full
       build was stopped after 48 of 715 partitions.
   * - ``gw_rob``
     - No unit testbench. Its per-bank commit reads and R1 field writes are
       tested at the top level only.
   * - Reorder buffer chain assertions (``dv/sva/gw_rob_sva.sv``)
     - Not seen to fire on a planted fault.
   * - Rename map and mask assertions (``dv/sva/gw_rename_sva.sv``)
     - The three range checks were not seen to fire on a planted fault, and the
       full build has not run with these assertions.
   * - Lost slots during a mispredict
     - Weakness. With four threads the group is almost always full, so only the
       12 to 14 open cycles per seed of the two-thread runs can show a lost
       slot.
   * - Neighbor rule of ``corner-meet``
     - Weakness. The engine filled all four slots in every checked cycle, so
       the part of the rule for shorter groups is not exercised.
   * - Stall split
     - Weakness. ``STALL_POOL`` is not checked against the pools, which are not
       seen at the ports.
   * - Isolation check
     - Weakness. After another thread's flush ``OCC_SCHED`` and ``OCC_CKPT``
       are held only to bounds, and the speculative maps are seen only through
       later source tags.
   * - Scheduler cap
     - Weakness. It is checked against the engine's own ``OCC_SCHED``, held
       only to a lower bound.
   * - Miss hold and mode change timing
     - The specification does not give the cycles of the miss hold, of a
       ``MODE`` write with ``EPOCH`` 0, or which ``OCC_SCHED`` the scheduler
       cap reads, so the testbench takes them from the unit descriptions.
   * - Caps in the small build (``make test-top-small``)
     - Weakness. At the reset level every cap equals the structure size, so
       only the two ``caps-low`` runs hold a thread at a cap.
   * - Commit-log parser
     - Trap records come out with privilege 0, so the harness takes the
       privilege of the last retired instruction.
   * - Gate-level runs (``make gate-top``)
     - The register ownership check is off because synthesis ties the mapped
       vectors to zero, the RTL assertions are not in the netlist, and the
       generated cell models were compared with the platform models once,
       outside make.

Implementation
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Placed small engine (``make small-place``)
     - Fails at WC by -38.2 ps on 60 endpoints, every one from ``i_rst_n``
       through the reset-gated outputs of ``gw_flush`` and ``gw_rob``. The gate
       is needed only on the engine's own ports, so the copies that other units
       read are to lose it, after which ``make gate-reset`` must still pass.
   * - Unit layouts (``make pnr-units``)
     - Seven of eleven not finished. The detailed route of ``gw_rat`` was
       stopped twice by the out-of-memory killer, ``gw_sched``, ``gw_rob`` and
       ``gw_busy`` were stopped in detailed route to free the machine, and
       ``gw_freelist``, ``gw_acct`` and ``gw_tsel`` were not started.
   * - Port budgets (``make port-budgets``)
     - The SDC holds the budgets of commit 7f12961. On commit fd66d05, 39 of
       187 port groups differ by more than 50 ps, and three leave their unit
       less of the cycle (``o_flush_pend`` of gw_flush by 59 ps, ``o_eligible``
       and ``i_cap_fail`` of gw_tsel by 74 and 96 ps).
   * - Output and input budgets
     - Weakness. Output budgets are required against the ideal clock, so a
       unit's own insertion delay (185 ps in gw_rob) is charged to them, and
       input budgets leave out the driver's insertion delay.
   * - ``gw_acct`` as its own top (``make synth-unit-sta-gw_acct``)
     - Fails by -269.3 ps (commit 0a13714), because the SDC gives each side of
       a unit a quarter cycle. In the engine both ends are flops and the path
       passes.
   * - Full build (``make synth``)
     - Not placed. Its slack of +110.5 ps at WC leaves out wire load.
   * - Size of the full build (``make synth``)
     - 1,073,917 cells and 60,674 flops, 3.6 times the architecture's estimate
       of 300,000 cells and above its 55,000 flops, mostly in the read and
       write ports of the shared tables.
   * - XOR cells of the corner libraries
     - OpenSTA reports 28 arcs of XOR2, XNOR2 and HAxp5 in the FF library that
       do not match the SS library, and how BC delays of those arcs are taken
       has not been checked.
