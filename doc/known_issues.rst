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
   * - One-thread rename rate 3.995 against 4 per cycle (``make
       test-top-measure``, measure-1t)
     - Missed. At most two checkpoints are taken per cycle, so a group of
       the random mix with three branches renames fewer than four. The
       free-list pre-selection offers one register per bank of four and can
       offer fewer than four while more are free, which gives a few pool
       stalls with no branches in the mix.
   * - Per-thread mode within 3% of the best fixed cap on 8 of 10 mixes
     - Not measured. No level sweep and no team-built mixes have been run.
   * - Coverage (90% of lines and branches, test-plan cover points)
     - Not measured. No coverage build of the RTL exists yet.
   * - Formal proof of register ownership
     - Bounded at depth 6 on the small build (``make formal``), which does
       not reach a commit or a restore. No unbounded proof.
   * - Mutants
     - Only part of the table has been run (see :doc:`verification`). Rows
       that name a top-level test need a full Verilator build each, about
       eight minutes.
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
   * - Mispredict target, no lost rename slot on other threads
     - Not checked. Only the latency part of the target is measured.
   * - Top-level checks not made
     - Stall counters, the fetch gate except while parked, cap levels after an
       epoch end, miss hold, and the small build at the top level. See
       :doc:`verification_top`.
   * - Isolation with neighbors whose loads hit in L2
     - Not run. The isolation run has misses on thread 0 only, so the
       MISS_DELAY rule is not exercised at the top level.
   * - Verible lint
     - Not clean. Its default naming rule rejects upper-case localparams,
       which the house style requires. It is not part of ``make lint``.
   * - Commit-log parser
     - Trap records come out with privilege 0. The top-level harness takes the
       privilege of the last retired instruction instead.
