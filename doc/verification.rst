Verification
============

The engine is verified from the specification alone at two levels. The top
level runs ``gw_top`` against models of every neighbor and one
transaction-level reference model (:doc:`verification_top`). Unit testbenches
are kept for the hardest units, ``gw_rat`` with ``gw_freelist``
(:doc:`verification_rename`), ``gw_sched`` with ``gw_busy`` and ``gw_replay``
(:doc:`verification_sched`), and the cap controller and register block
(:doc:`verification_caps`). The load replay protocol is model-checked in Murphi
(:doc:`replay_protocol`), and the bookkeeping invariants are proved with
SymbiYosys (:doc:`verification_formal`). Every testbench is written without
reading the RTL of the units it tests, and its expected values come from its
own model.

===============  ==============================================================  ======
Part             Make targets and content                                        In CI
===============  ==============================================================  ======
lint             ``lint``: Verilator ``-Wall``, slang and the Verible format     yes
                 check on both builds
elaboration      ``elab``: Yosys reads both builds and fails on a latch, a       yes
                 loop, or an undriven or multiply driven net
ISS              ``iss-check``: FP results of the ISS against an independent     yes
                 model, decoder table
unit tests       ``test-rename``, ``test-sched``, ``test-capctl``,               yes
                 ``test-csr``: both builds, fixed seeds, random initial state
top-level tests  ``test-top-smoke``, ``test-top-random``, ``test-top-iss``,      yes
                 ``test-top-small``, ``test-top-directed``, ``test-top-caps``:
                 fixed seeds, random initial state, reset under traffic
targets          ``test-top-measure-known``: the measured targets, a listed      yes
                 miss reported as a known issue
formal           ``formal``: SymbiYosys proofs on the small build with their     yes
                 cover points
mutants          ``mutants-ci``: the mutant table, four rows at a time           yes
coverage         ``coverage``: lines, branches and cover points over every run   yes
                 of ``make test``
long runs        ``measure-caps``, ``measure-isolation``,                        no
                 ``measure-rate-saturated``, ``soak``
models           ``model``: Murphi models of the replay protocol                 no
equivalence      ``mutant-eqy``, ``sched-eqy``                                   no
implementation   ``synth``, ``pnr`` and the targets of :doc:`implementation`     no
===============  ==============================================================  ======

``make ci`` runs every CI part, four at a time (``CI_JOBS``), and ends with the
line ``N passed, M failed``. In CI the models and unit testbenches are the
coverage builds, and the ``coverage`` part reads the coverage files that the
test parts leave, so no test runs twice. Every assumption of a formal harness
and every proved property is also a concurrent assertion in ``dv/sva``, bound
into both top-level builds, so every top-level test checks them.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults, each with its line, kind, old
and new text and the make target that must catch it. ``dv/mutants/draw.py``
draws the lines from the unit files with ``shuf`` and a fixed random source, 15
from control logic and 15 from data paths, and picks each fault from the fixed
operator list of the script. A line is control logic when it holds an ``if``, a
``case``, a ``?:``, a logical operator or an equality test, or a name containing
``valid``, ``ready``, ``state``, ``pend``, ``flush``, ``kill`` or ``release``.
The table is committed before any row runs. A row leaves it only when its fault
does not build or its text is gone, and moves to ``dv/mutants/left.tsv`` with
its reason. ``draw.py --append`` adds rows from the same pool for the rows that
left, numbered after the highest id used.

``dv/mutants/run.sh`` applies each row to its own copy of the tree, follows the
text when later edits have moved the line, builds the row's test at ``-O0`` and
runs it. A failing test, or a top-level run ending on its own watchdog, is a
kill. A build error or the time limit (``MUTANT_TIMEOUT``, 30 minutes) is not.
Rows of units without a unit testbench name ``make test-top-small``, which stops
at its first failing run, and rows of ``gw_sched`` build and run only the small
configuration of the ``gw_sched`` testbench. ``make mutants`` runs
``MUTANT_JOBS`` (4) rows at once and fails on any row that is not killed, except
a survivor in ``dv/mutants/waived.tsv``, and on a row whose text is gone. A
survivor gets a new test or is shown equivalent by ``make mutant-eqy
MUTANT=ID``, which cuts the unit at its registers and leaves its inputs free. A
fault masked only by unreachable states gets a counterexample there and may be
waived by reasoning. At most two rows are waived, and the reason of every
accepted survivor is in ``dv/mutants/waived.tsv``.

===  ==============================  =======  ==================  ==================================
Id   Line                            Kind     Test                Result
===  ==============================  =======  ==================  ==================================
M01  ``gw_tsel.sv`` 89               control  ``test-top-small``  survived, waived by reasoning
M02  ``gw_rob.sv`` 283               control  ``test-top-small``  killed
M04  ``gw_rob.sv`` 200               control  ``test-top-small``  killed
M05  ``gw_acct.sv`` 290              control  ``test-top-small``  killed
M06  ``gw_acct.sv`` 355              control  ``test-top-small``  killed
M07  ``gw_acct.sv`` 422              control  ``test-top-small``  killed
M09  ``gw_sched.sv`` 728             control  ``test-sched``      killed
M11  ``gw_acct_share.sv`` 121        control  ``test-top-small``  killed
M12  ``gw_capctl.sv`` 48             control  ``test-capctl``     killed
M13  ``gw_sched_wakeup.sv`` 83       control  ``test-sched``      killed
M14  ``gw_acct_ckpt.sv`` 227         control  ``test-top-small``  killed
M17  ``gw_acct_share.sv`` 137        data     ``test-top-small``  killed
M18  ``gw_acct.sv`` 371              data     ``test-top-small``  killed
M19  ``gw_acct_share.sv`` 407        data     ``test-top-small``  survived, proved equivalent by eqy
M20  ``gw_freelist_file.sv`` 38      data     ``test-rename``     killed
M21  ``gw_flush.sv`` 98              data     ``test-top-small``  killed
M23  ``gw_acct.sv`` 314              data     ``test-top-small``  killed
M24  ``gw_acct_share.sv`` 139        data     ``test-top-small``  killed
M25  ``gw_sched_wakeup.sv`` 99       data     ``test-sched``      killed
M26  ``gw_acct_share.sv`` 212        data     ``test-top-small``  killed
M27  ``gw_acct.sv`` 345              data     ``test-top-small``  killed
M28  ``gw_acct.sv`` 348              data     ``test-top-small``  killed
M29  ``gw_acct.sv`` 158              data     ``test-top-small``  killed
M31  ``gw_acct_ckpt.sv`` 204         control  ``test-top-small``  survived, proved equivalent by eqy
M32  ``gw_busy.sv`` 169              control  ``test-sched``      killed
M34  ``gw_acct_share.sv`` 216        data     ``test-top-small``  killed
M36  ``gw_freelist_file.sv`` 213     data     ``test-rename``     killed
M37  ``gw_busy.sv`` 183              control  ``test-sched``      killed
M38  ``gw_capctl.sv`` 237            control  ``test-capctl``     killed
M39  ``gw_capctl.sv`` 560            data     ``test-capctl``     killed
===  ==============================  =======  ==================  ==================================

Line numbers are those of the draw. M31 to M36 come from a second draw, for
M03, M08, M15, M16 and M30, whose lines are gone, and M22, which does not build.
M37 to M39 are drawn on commit 0c46b58 for M10, M33 and M35, whose lines left
``gw_capctl`` with the per-thread rules of :doc:`units/gw_capctl`. Every row
that left is in ``dv/mutants/left.tsv`` with its reason.

===============================  ==============================================  ================  ============
Check                            Result                                          Make target       Commit
===============================  ==============================================  ================  ============
the 30 rows                      27 killed, M01, M19 and M31 survived (M19 and   ``mutants-ci``    56ee0ec
                                 M31 equivalent by eqy, M01 waived), 2,099 s
                                 within ``bash .ci/run``
M01 on ``gw_tsel``, small        counterexample only from a queue count of 10    ``mutant-eqy``    not recorded
                                 with a take of 4, which the queue of 8 cannot
                                 hold, 982 of 990 partitions proved
M19 on ``gw_acct_share``, small  equivalent, 2,904 partitions by SAT             ``mutant-eqy``    not recorded
M31 on ``gw_acct_ckpt``, small   equivalent, 195 partitions by SAT               ``mutant-eqy``    not recorded
M31 on ``gw_acct_ckpt``, full    stopped after 48 of 715 partitions, none        ``mutant-eqy``    not recorded
                                 failed
===============================  ==============================================  ================  ============

Equivalence checks
------------------

``syn/eqy_rev.sh`` proves with eqy that one unit of the tree is equivalent to a
gold version of it. Both sides are read through slang with ``SYNTHESIS``
defined, which leaves the assertions out. Every partition is tried with SAT to
depth 5 and then with SymbiYosys (smtbmc, yices) to depth 10. The script prints
``equivalent`` and exits with 0 only when eqy reports the designs equivalent,
and a failed or unfinished proof or a time-out exits with 1. ``-b`` selects the
build (``small`` by default), ``-j`` the eqy jobs and ``EQY_TIMEOUT`` the limit
(1800 s).

===============  ========================================  ====================================
Option           Gold                                      Gate
===============  ========================================  ====================================
``-r REV UNIT``  ``rtl/UNIT.sv`` of commit REV with the    the tree, one partition, ports and
                 other files of the tree                   ``_r`` registers matched
``-l REV UNIT``  ``gw_pkg.sv`` and every ``UNIT*.sv`` of   the same files of the tree (``make
                 REV, flattened                            sched-eqy``)
``-m ID``        the unit file of mutant row ID            a copy with the row applied (``make
                                                           mutant-eqy``)
===============  ========================================  ====================================

Planted faults
--------------

No test reaches the states that the reorder buffer chain checks and the range
checks of ``dv/sva`` guard, so they are shown to fire on deliberate faults.
``make sva-faults``, outside CI, first runs every run of the table on the
unchanged small build, where it must pass. It then applies each row of
``dv/faults/faults.tsv`` to its own copy of the tree under ``build/sva-faults``
with ``dv/mutants/apply.sh``, builds the small model at ``-O0`` and runs the
row's run. A row passes only when that run fails and its log holds the failure
of the row's assertion. ``make sva-faults FAULTS=F3`` runs one row. Every row
runs ``smoke:1``. F3 runs with ``--skip-check=ownership``, because the harness
ownership check otherwise fails the run one cycle before the assertion samples.
The integer out-of-range terms cannot fail in the full build (see
:doc:`known_issues`).

===  ========================  ==============================================  ================
Row  Assertion                 Fault                                           Also fired
===  ========================  ==============================================  ================
F1   ``a_rob_row_owned_once``  ``gw_rob.sv`` 402, a committed entry is         none
                               released with ``1'b0`` instead of ``1'b1``
F2   ``a_rob_chain_in_order``  ``gw_rob.sv`` 487, the link is written at       none
                               ``head_r`` instead of ``tail_r``
F3   ``a_cmt_range``           ``gw_rat.sv`` 355, ``cmt_r[t]`` reset to        ``a_cmt_unique``,
                               ``'0`` instead of ``reset_maps(t)``             ``a_owner_unique``,
                                                                               ``a_spec_owned``
F4   ``a_spec_range``          ``gw_rat.sv`` 354, ``spec_r[t]`` reset to       ``a_spec_x0``
                               ``'1`` instead of ``reset_maps(t)``
F5   ``a_pre_range``           ``gw_freelist_file.sv`` 356, ``pre_r`` reset    ``a_pre_prefix``
                               to ``'1`` instead of ``PRE_RESET``
===  ========================  ==============================================  ================

==================================  ==========================  ===============  =======
Check                               Result                      Make target      Commit
==================================  ==========================  ===============  =======
F1 to F5 on the small build         baseline passes, all five   ``sva-faults``   07b3beb
                                    rows fire
==================================  ==========================  ===============  =======

Coverage
--------

Line and branch coverage comes from Verilator's own instrumentation, and the
cover points of the test plan are cover properties in bind modules. ``make
coverage`` builds the top-level models and unit testbenches with
``--coverage-line`` and ``--coverage-user`` (``COVERAGE=1`` selects these
builds, which sit in their own ``-cov`` folders), runs every run of ``make
test`` with assertions and the every-cycle checks on, merges the files with
``verilator_coverage`` and checks the result with ``dv/coverage/report.py``.
Toggle coverage is not collected.

Verilator 5.052 gives every block of statements and every arm of an ``if``,
``else`` or ``case`` a line point, and an ``if`` without ``else`` and each side
of ``?:`` a branch point per outcome. The report counts as lines the source
lines that these points name, covered when any of their points was reached, and
as branches every arm and branch point. Points are merged over instances and
both builds. A unit is ``gw_X`` with its ``gw_X_*.sv`` files. Verilator 5.052
never counts an arm whose statement is a ``return``, so such arms are excluded.

The report fails when a run left no coverage file, a line of a file is not a
coverage record, its own counts differ from the summary of
``verilator_coverage``, a file of ``rtl/`` has no points, an exclusion does not
match its text or any point, a cover point is unhit and not listed in
``dv/coverage/known_missed.txt``, or lines or branches fall below 90%. The
merged file, the annotated sources and ``uncovered.txt`` are left in
``build/coverage``, and ``make coverage-report`` prints the hits of every point.

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the file, the
lines, the text of the first line and the reason. It holds the ``ifndef
SYNTHESIS`` blocks of assertions and the logic only they read, constant
functions that run at elaboration, the ``return`` arms, ``gw_freelist.sv``
(instances only) and three guards that no test can reach: the saturation of the
miss run counter of ``gw_acct`` after 65,535 cycles, a completion index beyond
``ROB_ENTRIES`` in ``gw_rob``, and an FP source tag beyond ``FP_PREGS`` in
``gw_busy``.

===============  ==============  ==============
Unit             Lines           Branches
===============  ==============  ==============
``gw_acct``      556 of 556      69 of 69
``gw_busy``      85 of 85        17 of 17
``gw_capctl``    386 of 392      120 of 125
``gw_csr``       156 of 156      70 of 70
``gw_flush``     107 of 107      21 of 21
``gw_freelist``  153 of 153      27 of 27
``gw_pkg``       8 of 8          none
``gw_rat``       173 of 173      57 of 57
``gw_replay``    87 of 87        20 of 20
``gw_rob``       320 of 320      85 of 85
``gw_sched``     368 of 368      56 of 56
``gw_top``       17 of 17        none
``gw_tsel``      122 of 122      35 of 35
all of ``rtl/``  2,538 of 2,544  577 of 582
                 (99.8%)         (99.1%)
===============  ==============  ==============

The figures are from ``make coverage`` in the coverage part of ``bash .ci/run``
on commit 1810f83, where all 150 cover points were hit. The lines and branches
of ``gw_capctl`` not reached are listed in ``build/coverage/uncovered.txt``.

The cover points are in ``dv/coverage/gw_top_cover.sv`` (bound to ``gw_top``),
``gw_sched_cover.sv`` and ``gw_unit_cover.sv``, and only the top-level coverage
builds compile them. Verilator merges the points of a generate loop into one
counter, so every per-thread point is written out per thread through an
instance of ``gw_thread_cover``, and every trap cause has a point of its own.

==========================  ==================================================================
Plan item                   Cover points
==========================  ==================================================================
DR-01, DR-03, DR-05, DR-13  ``c_dr01_restore_commit_append``, ``c_dr03_ds_kill``,
                            ``c_dr05_idle_park``, ``c_dr05_trap_in_park``,
                            ``c_dr13_park_commit``, per thread
DR-02, DR-12                ``c_dr02_younger_ckpt_freed``, ``c_dr12_preselect_partial``
DR-04, DR-14                ``c_dr04_lookup_on_status``, ``c_dr04_broadcast_cleared``,
                            ``c_dr14_select_on_status``
DR-06, DR-10                ``c_dr06_queue_full``, ``c_dr10_hold_on``, ``c_dr10_hold_off``,
                            per thread
DR-07, DR-08                ``c_dr07_unit_hold``, ``c_dr08_bus_reserved``
DR-09, DR-11                ``c_dr09_killed_load_slot``, ``c_dr09_slot_held_dead``,
                            ``c_dr11_conflict_retry``, ``c_load_retry``
DR-15                       ``c_dr15_global_at_high``, ``c_dr15_global_at_low``,
                            ``c_dr15_grace_ends``, ``c_dr15_thread_at_high``,
                            ``c_dr15_thread_at_low``
corner cases 1 to 5         ``c_mispredict_commit_trap``, ``c_ckpt_all_held``,
                            ``c_cap_lowered_below_held``, ``c_flush_with_replay``,
                            ``c_park_releases``, ``c_parked``
invariants 1 to 4           ``c_int_preselect_dry``, ``c_fp_preselect_dry``, ``c_at_cap``,
                            ``c_flush_beside_rename``, ``c_replay``, ``c_spec_cancel``
other plan items            flushes by kind, stall causes and starvation per thread, trap
                            causes 1 to 15, two restores, two-thread commit, four checkpoints
                            in a group, park with a full window, trial accepted and refused,
                            load miss, two-port cancel, replay of a replayed entry, cap
                            lowered in R1
==========================  ==================================================================
