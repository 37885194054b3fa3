Verification
============

The engine is verified from the specification alone at two levels. The top level
runs ``gw_top`` against models of every neighbor and one transaction-level
reference model (:doc:`verification_top`). Unit testbenches are kept for
``gw_rat`` with ``gw_freelist`` (:doc:`verification_rename`), ``gw_sched`` with
``gw_busy`` and ``gw_replay`` (:doc:`verification_sched`), ``gw_rob`` (:doc:`verification_rob`), and the cap
controller and register block (:doc:`verification_caps`). The load replay
protocol is model-checked in Murphi (:doc:`replay_protocol`), and the
bookkeeping invariants are proved with SymbiYosys (:doc:`verification_formal`).
Every testbench is written without reading the RTL of the units it tests, and
its expected values come from its own model.

``make ci`` runs the CI parts four at a time (``CI_JOBS``) and ends with the
line ``N passed, M failed``. They are ``lint`` (Verilator ``-Wall``, slang and
the Verible format check on both builds), ``elab`` (Yosys reads both builds and
fails on a latch, a loop, or an undriven or multiply driven net), ``iss-check``
(FP results of the ISS against an independent model), the unit testbenches
(``test-rename``, ``test-sched``, ``test-rob``, ``test-capctl``, ``test-csr``), the top-level
tests (``test-top-*``), ``test-top-measure-known``, ``formal``, ``mutants-ci``
and ``coverage``. The tests run on fixed seeds, with random initial state and
reset under traffic. In CI the models and unit testbenches are the coverage
builds, and ``coverage`` reads the files that the test parts leave, so no test
runs twice. The long measurements, ``soak``, ``model``, ``mutant-eqy``,
``sched-eqy`` and the targets of :doc:`implementation` run outside CI. Every
assumption of a formal harness and every proved property is also a concurrent
assertion in ``dv/sva``, bound into both top-level builds.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults with their line, kind, old and
new text and the make target that must catch them. ``dv/mutants/draw.py`` draws
the lines from the unit files with ``shuf`` and a fixed random source, 15 from
control logic and 15 from data paths, and picks each fault from its fixed
operator list. A line is control logic when it holds an ``if``, a ``case``, a
``?:``, a logical operator or an equality test, or a name containing ``valid``,
``ready``, ``state``, ``pend``, ``flush``, ``kill`` or ``release``. The table is
committed before any row runs. A row leaves it only when its fault does not
build or its text is gone, and moves to ``dv/mutants/left.tsv`` with its reason,
and ``draw.py --append`` adds rows in its place.

``dv/mutants/run.sh`` applies each row to its own copy of the tree, following
the text when later edits have moved the line, builds the row's test at ``-O0``
and runs it. A failing test, or a top-level run ending on its own watchdog, is a
kill, and a build error or the time limit (``MUTANT_TIMEOUT``, 30 minutes) is
not. Rows of units without a unit testbench name ``make test-top-small``, and
rows of ``gw_sched`` run only the small configuration of its testbench.
``make mutants`` runs ``MUTANT_JOBS`` (4) rows at once and fails on any survivor
not in ``dv/mutants/waived.tsv``. A survivor gets a new test or is shown
equivalent by ``make mutant-eqy MUTANT=ID``, which cuts the unit at its
registers and leaves its inputs free. A fault masked only by unreachable states
gets a counterexample there and may be waived by reasoning, at most two rows in
all.

===============  =========================================  ==================  =====================================
Unit             Rows                                       Test                Result
===============  =========================================  ==================  =====================================
``gw_acct``      M05, M06, M07, M11, M14, M17, M18, M19,    ``test-top-small``  M19 and M31 equivalent, others killed
                 M23, M24, M26, M27, M28, M29, M31, M34 (6
                 control, 10 data)
``gw_rob``       M02, M04 (control)                         ``test-top-small``  killed
``gw_tsel``      M01 (control)                              ``test-top-small``  waived by reasoning
``gw_flush``     M21 (data)                                 ``test-top-small``  killed
``gw_sched``     M09, M13 (control), M25 (data)             ``test-sched``      killed
``gw_busy``      M32 (control)                              ``test-sched``      killed
``gw_freelist``  M20, M36 (data)                            ``test-rename``     killed
``gw_capctl``    M12, M38, M40 (control), M39 (data)        ``test-capctl``     killed
===============  =========================================  ==================  =====================================

===============================  =======================================================  ==============  ============
Check                            Result                                                   Make target     Commit
===============================  =======================================================  ==============  ============
the 30 rows                      27 killed, M01, M19 and M31 survived, within ``bash      ``mutants-ci``  f072aca
                                 .ci/run``
M01 on ``gw_tsel``, small        counterexample only from a queue count of 10 with a      ``mutant-eqy``  not recorded
                                 take of 4, which the queue of 8 cannot hold, 982 of 990
                                 partitions proved
M19 on ``gw_acct_share``, small  equivalent, 2,904 partitions by SAT                      ``mutant-eqy``  not recorded
M31 on ``gw_acct_ckpt``, small   equivalent, 195 partitions by SAT                        ``mutant-eqy``  not recorded
M31 on ``gw_acct_ckpt``, full    stopped after 48 of 715 partitions, none failed          ``mutant-eqy``  not recorded
===============================  =======================================================  ==============  ============

``syn/eqy_rev.sh`` proves with eqy that one unit of the tree is equivalent to a
gold version. Both sides are read through slang with ``SYNTHESIS`` defined, and
every partition is tried with SAT to depth 5 and then with SymbiYosys (smtbmc,
yices) to depth 10. The script prints ``equivalent`` and exits with 0 only when
eqy reports the designs equivalent, and with 1 on a failed or unfinished proof or the time-out
(``EQY_TIMEOUT``, 1800 s). ``-m ID`` takes the gold from the unit file and the gate from a copy
with mutant ID applied (``make mutant-eqy``), ``-l REV UNIT`` compares
``gw_pkg.sv`` and every ``UNIT*.sv`` of commit REV, flattened, with those of the
tree (``make sched-eqy``), and ``-r REV UNIT`` takes ``rtl/UNIT.sv`` of commit
REV with the other files of the tree as gold, in one partition matched by ports
and ``_r`` registers. ``-b`` selects the build (``small`` by default).

Planted faults
--------------

No test reaches the states that the reorder buffer chain checks, the range
checks and the head progress bound of ``dv/sva`` guard, so they are shown to
fire on deliberate faults.
``make sva-faults``, outside CI, first runs ``smoke`` 1 on the unchanged small
build, where it must pass. It then applies each row of ``dv/faults/faults.tsv``
to its own copy of the tree under ``build/sva-faults`` with
``dv/mutants/apply.sh``, builds the small model at ``-O0`` and runs ``smoke`` 1. A row passes only when the run fails and its
log holds the failure of the row's assertion (``FAULTS=F3`` runs one row). F3
runs with ``--skip-check=ownership``, because the harness ownership check
otherwise fails the run one cycle before the assertion samples. The integer
out-of-range terms can fire only in the small build (:doc:`known_issues`).

===  ========================  ============================================  =====================================
Row  Assertion                 Fault                                         Also fired
===  ========================  ============================================  =====================================
F1   ``a_rob_row_owned_once``  ``gw_rob.sv`` 402, a committed entry is       none
                               released with ``1'b0`` instead of ``1'b1``
F2   ``a_rob_chain_in_order``  ``gw_rob.sv`` 487, the link is written at     none
                               ``head_r`` instead of ``tail_r``
F3   ``a_cmt_range``           ``gw_rat.sv`` 355, ``cmt_r[t]`` reset to      ``a_cmt_unique``, ``a_owner_unique``,
                               ``'0`` instead of ``reset_maps(t)``           ``a_spec_owned``
F4   ``a_spec_range``          ``gw_rat.sv`` 354, ``spec_r[t]`` reset to     ``a_spec_x0``
                               ``'1`` instead of ``reset_maps(t)``
F5   ``a_pre_range``           ``gw_freelist_file.sv`` 356, ``pre_r`` reset  ``a_pre_prefix``
                               to ``'1`` instead of ``PRE_RESET``
F6   ``a_head_progress``       ``gw_rob.sv`` 438, completion reports of      none
                               report 0 are dropped, so a reported head is
                               never marked complete
===  ========================  ============================================  =====================================

On the small build at commit 07b3beb the baseline passes and rows F1 to F5
fire, and F6 fires at commit 7b5d153 (``make sva-faults``).

Coverage
--------

``make coverage`` builds the top-level models and unit testbenches with
``--coverage-line`` and ``--coverage-user`` (``COVERAGE=1``), runs each run of ``make test`` with
assertions and the every-cycle checks on, merges the files with
``verilator_coverage`` and checks the result with ``dv/coverage/report.py``.
Toggle coverage is not collected. A line is a source line that Verilator's line
points name, covered when any of its points was reached, and a branch is an arm
or a ``?:`` or ``if`` outcome, merged over instances and both builds. A unit is
``gw_X`` with its ``gw_X_*.sv`` files.

The report fails when a run left no coverage file, a line of a file is not a
coverage record, its counts differ from the summary of ``verilator_coverage``, a
file of ``rtl/`` has no points, an exclusion matches no text or point, a cover
point is unhit and not listed in ``dv/coverage/known_missed.txt``, or lines or
branches fall below 90%. Every exclusion is a line of
``dv/coverage/exclusions.txt`` with the file, the lines, the text of the first
line and the reason. It holds the ``ifndef SYNTHESIS`` blocks of assertions and
the logic only they read, constant functions run at elaboration, arms whose
statement is a ``return`` (which Verilator 5.052 never counts),
``gw_freelist.sv`` (instances only) and three guards that no test can reach: the
saturation of the miss run counter of ``gw_acct`` after 65,535 cycles, a
completion index beyond ``ROB_ENTRIES`` in ``gw_rob``, and an FP source tag
beyond ``FP_PREGS`` in ``gw_busy``, with the dead saturation of the run count
of ``gw_capctl``. The reach of the return arms of ``gw_capctl`` is shown by
probes of its unit testbench (:doc:`verification_caps`).

===============  ======================  ==================
Unit             Lines                   Branches
===============  ======================  ==================
``gw_acct``      556 of 556              69 of 69
``gw_busy``      89 of 89                15 of 15
``gw_capctl``    514 of 514              163 of 164
``gw_csr``       164 of 164              72 of 72
``gw_flush``     107 of 107              25 of 25
``gw_freelist``  153 of 153              27 of 27
``gw_pkg``       10 of 10                none
``gw_rat``       173 of 173              57 of 57
``gw_replay``    87 of 87                20 of 20
``gw_rob``       320 of 320              85 of 85
``gw_sched``     368 of 368              56 of 56
``gw_top``       17 of 17                none
``gw_tsel``      122 of 122              35 of 35
all of ``rtl/``  2,680 of 2,680 (100%)   624 of 625 (99.8%)
===============  ======================  ==================

The figures are from ``make coverage`` in ``bash .ci/run`` on commit 8fe8ef7,
with 34 exclusions, where all 150 cover points were hit. The branch not reached
is the saturation of an epoch sum in ``gw_capctl_epoch``. The lines and branches not reached are
listed in ``build/coverage/uncovered.txt``.

The cover points of the test plan are cover properties in the bind modules
``dv/coverage/gw_top_cover.sv``, ``gw_sched_cover.sv`` and
``gw_unit_cover.sv``, compiled only into the top-level coverage builds.
Verilator merges the points of a generate loop into one counter, so every
per-thread point is written out per thread through ``gw_thread_cover``. Each failing case of :doc:`design_review` has points named
after it (``c_dr01_restore_commit_append`` to ``c_dr15_thread_at_low``), and the
corner cases and invariants of the requirements have
``c_mispredict_commit_trap``, ``c_ckpt_all_held``, ``c_cap_lowered_below_held``,
``c_flush_with_replay``, ``c_park_releases``, ``c_parked``,
``c_int_preselect_dry``, ``c_fp_preselect_dry``, ``c_at_cap``,
``c_flush_beside_rename``, ``c_replay`` and ``c_spec_cancel``. Other points
cover flushes by kind, stall causes and starvation per thread, trap causes 1 to
15, two restores, two-thread commit, four checkpoints in a group, park with a
full window, trials accepted and refused, load misses and retries
(``c_load_retry``), two-port cancels, replay of a replayed entry and a cap
lowered in R1.
