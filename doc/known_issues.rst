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
     - Missed. Up to four checkpoints are now taken per cycle and the free
       list offers four registers whenever four are free, and seed 1 gives
       3.970 over 100,000 cycles (README for the worst of three seeds). The
       measurement mix has 35% branches, and the thread still waits 1,541
       cycles with all 16 checkpoints held (``STALL_CKPT``), because a
       checkpoint is held from R1 until its branch resolves. With 20%
       branches the same seed gives 3.998, with 45 ``STALL_CKPT`` and 24
       ``STALL_POOL`` cycles, which are not explained yet.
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
   * - Directed tests ``corner-meet``, ``corner-ckpt-full``,
       ``corner-replay-flush``, ``dr05-trap-park``, ``dr13-park-commit`` and
       ``r2-2-park-queue`` (``make test-top-directed``, seed 1)
     - Failing and not yet triaged, listed in
       ``dv/harness/known_failing.txt``. ``corner-meet`` stops at its
       neighbor check (C and D rename 3 with 12 queued), which may ask for
       more than the free pools of R1 allow. ``corner-ckpt-full`` and
       ``corner-replay-flush`` end at the watchdog and the three park tests
       at the cycle limit, which points at the scenario state machines
       rather than the engine. No case has been traced to a unit yet, so
       corner cases 1, 2 and 4 of the requirements and review rows DR-05,
       DR-13 and R2-2 have no passing directed test.
   * - Fetch gate high with no visible cause (every-cycle fetch gate check)
     - The rule that the gate is low when no park, recovery, cap failure or
       missed load can explain it fails about once every 10,000 to 50,000
       cycles (first seen in ``stress`` seed 1, gate of t3 in cycle 7,944
       after reset). It is not yet known whether the engine or the
       testbench's view of the reorder buffer head is wrong. The check stays
       in and is listed as ``check fetch-gate-low`` in
       ``dv/harness/known_failing.txt``, which turns its failures into a
       count on the ``invariants`` line.
   * - Stall split between ``STALL_CAP`` and ``STALL_POOL``
     - Not checked at the top, because the pools that R1 compares are not
       seen at the ports.
   * - Cap check near a miss hold (every-cycle caps check)
     - A thread that may be held at the miss caps is checked against the
       larger of its own and the ``MISS_LEVEL`` caps, and no thread is
       checked while every other unparked thread may be held, so a cap broken
       only around the edges of a miss hold is not seen. The scheduler and
       checkpoint caps are checked against bounds only.
   * - Caps in the small build (``make test-top-small``)
     - Weakness. At the reset level every cap of the small build equals the
       structure size, so only the two ``caps-low`` runs (fixed level 8)
       hold a thread at a cap in the small build.
   * - Soak (``make soak``)
     - Not run. ``make top-speed`` measured 1,351 cycles per second on the
       full build on a shared machine, so 100 seeds of one million cycles
       take about 21 hours of one core, or about 5.1 hours at four jobs. It
       is run on the final RTL of each landing that changes the RTL.
   * - Top-level ISS runs with the every-cycle checks
     - ``make test-top-iss`` runs in CI. It was not run by hand after the
       checks were added.
   * - Reorder buffer changes (per-bank commit reads, destination written
       at R1)
     - Tested only at the top level (``make test``). ``gw_rob`` has no unit
       testbench.
   * - Formal proof of register ownership (``make formal``)
     - Bounded at depth 6 on the small build, which does not reach a commit
       or a restore. No unbounded proof. Not run again after the free-list
       supply and the checkpoint changes.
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
   * - Full-size synthesis and timing (``make synth``)
     - Not complete. The flow now synthesizes the full build unit by unit,
       but only ``gw_busy`` finished (55 minutes, 4.1 GB, on a shared
       machine). A whole-design hierarchical run was ended by the machine
       running out of memory after 63 minutes in Yosys. No whole-engine
       timing, worst path groups or mapped cell count exist at full size.
   * - Size of the full build
     - About 1.1 million generic gates before ABC on the ten units measured
       (see :doc:`implementation`), far above the architecture's estimate of
       300,000 cells. Since then ``gw_rat``, ``gw_freelist_file``,
       ``gw_rob`` and ``gw_sched_delay`` were reduced unit by unit, but the
       largest structures of ``gw_busy`` and ``gw_sched`` (dispatch lookups,
       table writes, issue read-out, age matrix) were not.
   * - Setup slack of the small build before placement (``make small-sta``)
     - Not measured again after the port binding was taken off the dispatch
       cycle. The last run gave -216 ps at the slow corner on the binding
       path (55 logic levels). In Yosys generic gates the longest path of
       ``gw_sched`` in the small build went from 130 levels (``valid_r`` to
       ``port_r``) to 43 (``bind_count_r`` to ``bind_count_r``).
   * - Layout of every unit and the gate-level top-level test (``make pnr``)
     - Five units pass every layout check on an earlier RTL. gw_tsel, gw_rat,
       gw_busy, gw_rob and gw_sched were not laid out, and no top-level test
       runs on the netlist yet.
   * - gw_acct as a layout top
     - -463.5 ps after global route on a path from ``i_head_uop`` to
       ``o_r1`` straight through the unit, because the one SDC gives each
       side a quarter cycle. Inside the whole engine the path runs from flop
       to flop and does not fail before placement.
