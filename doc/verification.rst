Verification
============

The engine is verified at two levels from the specification alone. The top
level runs ``gw_top`` against models of every neighbor and one transaction-level
reference model (:doc:`verification_top`). Unit testbenches are kept for the
hardest units: ``gw_rat`` with ``gw_freelist`` (:doc:`verification_rename`),
``gw_sched`` with ``gw_busy`` and ``gw_replay`` (:doc:`verification_sched`),
and the cap controller and register block (:doc:`verification_caps`). The
load replay protocol is model-checked in Murphi (:doc:`replay_protocol`), and
the bookkeeping invariants are proved with SymbiYosys
(:doc:`verification_formal`). Every
testbench was written without reading the RTL bodies of the units it tests,
and its expected values come from its own model.

.. list-table:: Make targets
   :header-rows: 1

   * - Target
     - Content
     - In CI
   * - ``lint``
     - Verilator ``-Wall`` and slang on the full and small builds
     - yes
   * - ``elab``
     - Yosys reads both builds, fails on latches, loops, undriven or
       multiply driven nets
     - yes
   * - ``iss-check``
     - FP results of the ISS against an independent model, decoder table
     - yes
   * - ``test-rename``, ``test-sched``, ``test-capctl``, ``test-csr``
     - unit testbenches, full and small builds, fixed seeds, random initial
       state
     - yes
   * - ``test-top-smoke``, ``test-top-random``, ``test-top-iss``
     - top-level runs, fixed seeds, random initial state, reset under traffic
     - yes
   * - ``test-top-small``
     - top-level runs on the small build (two threads, 24 registers per
       file), fixed seeds, parks, reset under traffic, random initial state
     - yes
   * - ``test-top-measure``
     - the four measured targets of the specification
     - yes, a missed target is reported as a known issue
   * - ``test-top-caps``
     - cap level trace against the reference climber, miss hold, the
       uncapped thread, isolation variants on seed 1
     - yes, a run in ``dv/caps/known_failing.txt`` or a missed isolation
       target in ``dv/harness/known_missed.txt`` is reported as a known issue
   * - ``measure-caps``, ``measure-isolation``
     - level sweep of the ten mixes, isolation variants on three seeds
     - no
   * - ``model``
     - Murphi models of the replay protocol
     - no
   * - ``formal``
     - SymbiYosys proofs on the small build: register ownership, checkpoint
       holding, reorder buffer chains, live poison, with their cover points
     - yes
   * - ``mutants``, ``mutants-ci``
     - deliberate one-line faults (test bugs) against their catching tests,
       four rows at once
     - yes
   * - ``coverage``
     - line and branch coverage of the RTL and the test plan's cover points,
       over every run of ``make test`` on the coverage builds
     - yes, reading the runs of the test parts
   * - ``mutant-eqy``
     - eqy of one mutant row against the present RTL, on its own unit
     - no
   * - ``sched-eqy``
     - eqy of the split ``gw_sched`` against the single module of 7f12961
     - no
   * - ``synth``, ``pnr``
     - synthesis and timing of the full build, layout of the small build
     - no

Formal
------

The proofs, their harnesses and assumptions, engines, depths and results are
in :doc:`verification_formal`. Every assumption of a harness and every proved
property is also a concurrent assertion in ``dv/sva``, bound into ``gw_top``
and ``gw_rob`` in both top-level builds, so each top-level test checks them.

Equivalence checks
------------------

``syn/eqy_rev.sh`` proves with eqy that one unit of the present tree is
equivalent to a gold version of it. The gold version is given by one of three
options. Both sides are read through slang with ``SYNTHESIS`` defined, which
leaves the assertions out, because Yosys does not take the concurrent SVA of
the units.

.. list-table:: Gold and gate of ``syn/eqy_rev.sh``
   :header-rows: 1

   * - Option
     - Gold
     - Gate
     - Caller
   * - ``-r REV UNIT``
     - ``rtl/UNIT.sv`` of commit REV, read with the other files of the
       build from the tree
     - the build's files of the tree
     - changes meant to keep a unit's logic
   * - ``-l REV UNIT``
     - ``gw_pkg.sv`` and every ``UNIT*.sv`` of REV's file list, flattened
     - the same files of the tree, flattened
     - ``make sched-eqy``
   * - ``-m ID``
     - the unit file of mutant row ID, with ``gw_pkg.sv``
     - a copy of that file with the row applied
     - ``make mutant-eqy``

``-b`` selects the build (``small`` by default, or ``full``), ``-j`` the
number of eqy jobs (1 by default) and ``EQY_TIMEOUT`` the wall-clock limit
(1800 s by default). ``syn/eqy_rev.sh UNIT REV small`` is the same check as
``-r``. With ``-r``, only the ports and the ``_r`` registers are matched and
the unit is one partition, because a cut at every net of the same name gives
thousands of partitions. With ``-m``, eqy partitions the unit by its own
rules. ``-s FILE`` gives eqy sections of its own in place of these. ``make
sched-eqy`` passes ``dv/sched/eqy_match.txt``, which places the registers of
the single-module ``gw_sched`` of commit 7f12961 in the split and merges the
unit into one partition.

Every partition is tried with SAT to depth 5 and then with SymbiYosys
(smtbmc, yices) to depth 10. The script prints ``equivalent`` and exits with
0 only when eqy exits with 0 and reports the designs proved equivalent. A
failed or unfinished proof and a time-out print ``not proved`` or ``no result
within`` and exit with 1. The work folder is ``build/eqy/UNIT-BUILD`` (``-r``),
``build/eqy/UNIT-files-BUILD`` (``-l``) or ``build/eqy/ID-BUILD`` (``-m``).

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` is a list of deliberate test
bugs: one-line faults planted in copies of the RTL to show that the tests
catch them. No mutant is ever part of the product. Each row names the line,
its kind, the old and new text and the make target that must catch it.

Drawing the table
~~~~~~~~~~~~~~~~~

``dv/mutants/draw.py`` draws the lines from the unit files with ``shuf`` and
a fixed random source, 15 from control logic and 15 from data paths, and
picks each fault from the fixed operator list of the script. A line is
control logic (the ``kind`` column) when it holds an ``if``, a ``case``, a
``?:``, a logical operator or an equality test, or a name containing
``valid``, ``ready``, ``state``, ``pend``, ``flush``, ``kill`` or
``release``. The table is committed before any of its rows is run. A row
leaves the table only when its fault does not build or its text is gone from
the file, and it is then moved to ``dv/mutants/left.tsv`` with its reason and
keeps its id.

Later draws only add rows. ``draw.py --append dv/mutants/mutants.tsv`` draws
from the same pool by the same method, leaves out every line named by a row
of either table, takes as many lines of each kind as the table lacks of 15,
and numbers the new rows after the highest id ever used. Without
``--append`` the script refuses to overwrite an existing table.

Running the rows
~~~~~~~~~~~~~~~~

``dv/mutants/run.sh`` applies each row to its own copy of the tree, follows
the text to the nearest copy when later edits have moved the line, builds the
row's test and runs it. A failure of the test is a kill, and so is the end of
a top-level run on its own cycle watchdog. A build error or the wall-clock
limit of the script (``MUTANT_TIMEOUT``, 30 minutes by default) is never a
kill. Rows of units with a unit testbench name that testbench. Rows of
``gw_tsel``, ``gw_acct``, ``gw_rob`` and ``gw_flush``, which have none, name
``make test-top-small``, the top-level runs on the small build, whose model
compiles far quicker than the full build.

Every row runs in CI under ``make mutants-ci``, which is ``make mutants``.
``MUTANT_JOBS`` rows run at once (four by default), each in a lane folder
``build/mutants/laneN`` that is refilled from the tree for every row. The
model of a copy is compiled without optimization and one ``.cpp`` file at a
time, and ccache returns every object that the fault leaves unchanged. The
target fails on any row that is not killed, except a survivor listed in
``dv/mutants/waived.tsv``, and on a row whose text is gone, so that the table
is kept in step with the RTL. Results are in ``build/mutants/results.tsv``.

Equivalent rows
~~~~~~~~~~~~~~~

A row that survives gets a new test that kills it or is shown to be
equivalent. ``make mutant-eqy MUTANT=M19`` (``syn/eqy_rev.sh -m M19``)
applies the row to a copy of its unit file and runs eqy on that unit alone,
with the present file as gold and the copy as gate, in the small build unless
``MUTANT_BUILD=full`` is given. It fails unless every partition is proved.
eqy cuts the unit at its registers and leaves the unit's inputs and register
values free. It therefore proves a fault that is masked for every value,
while a fault masked only by the states that the engine can reach gets a
counterexample from an unreachable state. Such a row may be waived by
reasoning, and at most two rows may be. ``dv/mutants/waived.tsv`` gives the
proof or the reason for every accepted survivor.

.. list-table:: Mutant table (deliberate test bugs)
   :header-rows: 1
   :widths: 6 22 8 25 25 14 12

   * - Id
     - Line
     - Kind
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - ``gw_tsel.sv`` 89
     - control
     - ``if (i + n < RQ_DEPTH && i_take[t] == SLOT_CNT_W'(n)) begin``
     - ``if (i + n <= RQ_DEPTH && i_take[t] == SLOT_CNT_W'(n)) begin``
     - ``make test-top-small``
     - survived, waived as equivalent by reasoning
   * - M02
     - ``gw_rob.sv`` 283
     - control
     - ``if (append[t][b] && !live_after[t][b]) head_nxt[t][b] = append_row[t][b];``
     - ``if (append[t][b] && live_after[t][b]) head_nxt[t][b] = append_row[t][b];``
     - ``make test-top-small``
     - killed
   * - M04
     - ``gw_rob.sv`` 200
     - control
     - ``o_head_valid[t] = live[t] != '0;``
     - ``o_head_valid[t] = live[t] == '0;``
     - ``make test-top-small``
     - killed
   * - M05
     - ``gw_acct.sv`` 290
     - control
     - ``commit_int[t]   = commit_int[t] + commit_cnt_t'(i_commit[c].dst_valid && !i_commit[c].dst_fp);``
     - ``commit_int[t]   = commit_int[t] + commit_cnt_t'(i_commit[c].dst_valid || !i_commit[c].dst_fp);``
     - ``make test-top-small``
     - killed
   * - M06
     - ``gw_acct.sv`` 355
     - control
     - ``occ_nxt[t][RES_SQ] = (sq_base - sq_release_nxt[t]) + ptr_t'(used[t][RES_SQ]);``
     - ``occ_nxt[t][RES_SQ] = (sq_base - sq_release_nxt[t]) - ptr_t'(used[t][RES_SQ]);``
     - ``make test-top-small``
     - killed
   * - M07
     - ``gw_acct.sv`` 422
     - control
     - ``o_thread_empty[t] = occ[t] == '0;``
     - ``o_thread_empty[t] = occ[t] != '0;``
     - ``make test-top-small``
     - killed
   * - M09
     - ``gw_sched.sv`` 728
     - control
     - ``o_release[t] = count_ones(release_r & of_thread);``
     - ``o_release[t] = count_ones(release_r | of_thread);``
     - ``make test-sched``
     - killed
   * - M10
     - ``gw_capctl.sv`` 178
     - control
     - ``if (trial_valid_r && trial_thread_r == thread_t'(t)) begin``
     - ``if (trial_valid_r && trial_thread_r != thread_t'(t)) begin``
     - ``make test-capctl``
     - killed
   * - M11
     - ``gw_acct_share.sv`` 121
     - control
     - ``&& i_head_uop[t][k].dst.areg != '0;``
     - ``|| i_head_uop[t][k].dst.areg != '0;``
     - ``make test-top-small``
     - killed
   * - M12
     - ``gw_capctl.sv`` 48
     - control
     - ``if (dir == DIR_UP) begin``
     - ``if (dir != DIR_UP) begin``
     - ``make test-capctl``
     - killed
   * - M13
     - ``gw_sched_wakeup.sv`` 83
     - control
     - ``if (!i_rst_n) begin``
     - ``if (i_rst_n) begin``
     - ``make test-sched``
     - killed
   * - M14
     - ``gw_acct_ckpt.sv`` 227
     - control
     - ``o_restore_seq_next[t] = seq_r[i_flush[t].ckpt] + 1'b1;``
     - ``o_restore_seq_next[t] = seq_r[i_flush[t].ckpt] - 1'b1;``
     - ``make test-top-small``
     - killed
   * - M17
     - ``gw_acct_share.sv`` 137
     - data
     - ``demand[t][n][RES_LQ]    = demand[t][n-1][RES_LQ] + count_t'(need_load[t][n-1]);``
     - ``demand[t][n][RES_LQ]    = demand[t][n-1][RES_LQ] - count_t'(need_load[t][n-1]);``
     - ``make test-top-small``
     - killed
   * - M18
     - ``gw_acct.sv`` 371
     - data
     - ``sched_held = sched_held + SUM_W'(sched_occ_nxt[t]);``
     - ``sched_held = sched_held - SUM_W'(sched_occ_nxt[t]);``
     - ``make test-top-small``
     - killed
   * - M19
     - ``gw_acct_share.sv`` 407
     - data
     - ``ckpt_hit    = 1'b0;``
     - ``ckpt_hit    = 1'b1;``
     - ``make test-top-small``
     - survived, proved equivalent by eqy
   * - M20
     - ``gw_freelist_file.sv`` 38
     - data
     - ``free[r] = (r >= FIRST_FREE);``
     - ``free[r] = (r > FIRST_FREE);``
     - ``make test-rename``
     - killed
   * - M21
     - ``gw_flush.sv`` 98
     - data
     - ``mispredict_win[r] = 1'b0;``
     - ``mispredict_win[r] = 1'b1;``
     - ``make test-top-small``
     - killed
   * - M23
     - ``gw_acct.sv`` 314
     - data
     - ``seq_commit_nxt[t] = seq_commit_r[t] + seq_t'(commit_seq[t]);``
     - ``seq_commit_nxt[t] = seq_commit_r[t] - seq_t'(commit_seq[t]);``
     - ``make test-top-small``
     - killed
   * - M24
     - ``gw_acct_share.sv`` 139
     - data
     - ``demand[t][n][RES_CKPT]  = demand[t][n-1][RES_CKPT] + count_t'(need_ckpt[t][n-1]);``
     - ``demand[t][n][RES_CKPT]  = demand[t][n-1][RES_CKPT] - count_t'(need_ckpt[t][n-1]);``
     - ``make test-top-small``
     - killed
   * - M25
     - ``gw_sched_wakeup.sv`` 99
     - data
     - ``o_poison[e] = o_poison[e] | poison_r[e][s];``
     - ``o_poison[e] = o_poison[e] & poison_r[e][s];``
     - ``make test-sched``
     - killed
   * - M26
     - ``gw_acct_share.sv`` 212
     - data
     - ``first_oh[t] = 1'b1;``
     - ``first_oh[t] = 1'b0;``
     - ``make test-top-small``
     - killed
   * - M27
     - ``gw_acct.sv`` 345
     - data
     - ``int_alloc_nxt[t] = int_base + ptr_t'(used[t][RES_INT]);``
     - ``int_alloc_nxt[t] = int_base - ptr_t'(used[t][RES_INT]);``
     - ``make test-top-small``
     - killed
   * - M28
     - ``gw_acct.sv`` 348
     - data
     - ``sq_alloc_nxt[t] = sq_base + ptr_t'(used[t][RES_SQ]);``
     - ``sq_alloc_nxt[t] = sq_base - ptr_t'(used[t][RES_SQ]);``
     - ``make test-top-small``
     - killed
   * - M29
     - ``gw_acct.sv`` 158
     - data
     - ``caps_on        = unparked_count >= 2;``
     - ``caps_on        = unparked_count > 2;``
     - ``make test-top-small``
     - killed
   * - M31
     - ``gw_acct_ckpt.sv`` 204
     - control
     - ``pre_valid_r[j] <= j < NUM_CHECKPOINTS;``
     - ``pre_valid_r[j] <= j <= NUM_CHECKPOINTS;``
     - ``make test-top-small``
     - survived, proved equivalent by eqy
   * - M32
     - ``gw_busy.sv`` 169
     - control
     - ``if (k == FP_SRC) begin``
     - ``if (k != FP_SRC) begin``
     - ``make test-sched``
     - killed
   * - M33
     - ``gw_capctl.sv`` 176
     - control
     - ``dir_after_eval[t]   = (dir_r[t] == DIR_UP) ? DIR_DOWN : DIR_UP;``
     - ``dir_after_eval[t]   = (dir_r[t] != DIR_UP) ? DIR_DOWN : DIR_UP;``
     - ``make test-capctl``
     - killed
   * - M34
     - ``gw_acct_share.sv`` 216
     - data
     - ``demand[t][n][RES_FP]    = demand[t][n-1][RES_FP] + count_t'(need_fp[t][n-1]);``
     - ``demand[t][n][RES_FP]    = demand[t][n-1][RES_FP] - count_t'(need_fp[t][n-1]);``
     - ``make test-top-small``
     - killed
   * - M35
     - ``gw_capctl.sv`` 247
     - data
     - ``grace_nxt[t] = grace_after_eval[t] - 1'b1;``
     - ``grace_nxt[t] = grace_after_eval[t] + 1'b1;``
     - ``make test-capctl``
     - killed
   * - M36
     - ``gw_freelist_file.sv`` 213
     - data
     - ``commit_old[c][i_commit[c].old_preg] = 1'b1;``
     - ``commit_old[c][i_commit[c].old_preg] = 1'b0;``
     - ``make test-rename``
     - killed

Results
~~~~~~~

The six rows M31 to M36 were added by a later draw (commit da6a340), three
of each kind, because six rows had left the table. M03, M08, M15, M16 and
M30 left because their lines are gone after rewrites of ``gw_acct``,
``gw_acct_share`` and ``gw_freelist_file``, and M22 because it gave two
enumeration values the same encoding and did not build.

All 30 rows ran in ``make mutants-ci`` of ``bash .ci/run`` on commit
0dc3e6e, four rows at a time on a clean clone with an empty HOME, on a
machine loaded by other work. 27 rows were killed, and M01, M19 and M31
survived and are waived (below). The part took 3,130 s. Every row whose
unit changed since the draw was found by its text: M09 now lies at line 188
of ``gw_sched.sv``, and the rows of ``gw_acct_share``, ``gw_capctl``,
``gw_rob`` and ``gw_tsel`` kept their texts. The line numbers in the table
are those of the draw.

.. list-table:: Equivalence checks of the surviving rows
   :header-rows: 1

   * - Row
     - Unit and build
     - Outcome (``make mutant-eqy``)
     - Wall time
   * - M01
     - ``gw_tsel``, small
     - Counterexample. 982 of 990 partitions were proved. The other 8 fail
       from a queue count of 10 with a take of 4, which reads entry 8 of an
       8-entry queue. The count never exceeds ``RQ_DEPTH`` (8) and the take
       never exceeds the count, so the row is waived by reasoning.
     - 6 min
   * - M19
     - ``gw_acct_share``, small
     - Proved equivalent, all 2,904 partitions by SAT
     - 12 min
   * - M31
     - ``gw_acct_ckpt``, small
     - Proved equivalent, all 195 partitions by SAT
     - 4 min
   * - M31
     - ``gw_acct_ckpt``, full
     - Not finished. Stopped after 48 of 715 partitions, none failed.
     - 10 min

M01 is the only row waived by reasoning. No check of M01 in the context of
``gw_acct``, which alone bounds the take, was run. M19 and M31 were proved on
the small build, which the row's test runs, and not on the full build.

M29 (caps on only above two unparked threads) failed 11 of the 12 runs of
``make test-top-small``, ``caps-low`` on the cap check and the others on the
every-cycle check of the reported stall cause.

Coverage
--------

Line and branch coverage of the RTL is taken from Verilator's own
instrumentation, and the cover points of the test plan are SystemVerilog cover
properties in bind modules. ``make coverage`` builds the full and small
top-level models and the unit testbenches with ``--coverage-line`` and
``--coverage-user`` (toggle coverage is not collected), runs every run of
``make test`` on them, merges the coverage files with ``verilator_coverage``
and checks the result with ``dv/coverage/report.py``. ``COVERAGE=1`` selects
the coverage builds, which sit in folders of their own (``build/top-cov``,
``build/top-small-cov``, ``build/vrename-cov``, ``build/vsched-cov`` and
``build/caps-cov``), so that ``make test`` and ``make coverage`` never rebuild
each other's models. The RTL assertions (``--assert``) and the every-cycle
checks of the harness stay on. Each run writes its coverage file next to its
log, named with ``+verilator+coverage+file+``.

In CI the builds and test parts of ``make test`` are the coverage builds
(``CI_COVERAGE_PARTS`` in the Makefile). The ``coverage`` part waits for the
test parts and reads the files that their runs left (``COVERAGE_REUSE``), so
no test runs twice. A failed test part also fails the coverage part.

The coverage builds cost more than the plain ones. In a ``bash .ci/run`` of
commit 3530338 on a clean clone with an empty ccache, the full coverage model
took 2,500 s to build (its two largest generated files compile for about 25
minutes each), the small one 145 s, and the ``gw_sched`` testbench with its
runs 2,208 s. The runs of the full-build test parts took 4 to 233 s each.

Counting
~~~~~~~~

Verilator 5.052 gives every block of statements a line point and every arm of
an ``if``, ``else`` or ``case`` a line point of its own. An ``if`` without
``else`` gets a branch point for each outcome, and so does each side of
``?:``. The report counts as lines the source lines that these points name,
and a line is covered when any point that names it was reached. It counts as
branches every arm point and every branch point. Points are merged over
instances and over the two builds, so a line reached in either build is
covered. A unit is ``gw_X`` together with its own ``gw_X_*.sv`` files. Note
that Verilator 5.052 never counts an arm whose statement is a ``return``,
although the arm runs (shown on a two-line function with ``if (c == B)
return``), so such arms are listed as exclusions.

The report fails when a run of the make lists left no coverage file, when a
line of a coverage file is not a coverage record, when its own counts of line,
branch and user points differ from the summary printed by
``verilator_coverage``, when a file of ``rtl/`` has no points and is not
listed as such, when an exclusion no longer matches the text of its first line
or matches no point, when a cover point is never hit and is not listed in
``dv/coverage/known_missed.txt``, and when the lines or branches of ``rtl/``
fall below 90%. The merged file, the annotated sources and the list of
unreached lines and branches (``uncovered.txt``) are left in
``build/coverage``.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the file, the
lines, the text of the first line and the reason. The list holds the
``ifndef SYNTHESIS`` blocks of assertions and the logic that only they read,
the constant functions that compute localparams and run only at elaboration,
the ``return`` arms that Verilator does not count, ``gw_freelist.sv``, which
holds instances only, and the following lines that no test can reach.

.. list-table:: Exclusions of lines that no test can reach
   :header-rows: 1
   :widths: 22 78

   * - Lines
     - Reason the code stays
   * - ``gw_acct.sv`` 171 to 175
     - The miss run counter saturates after 65,535 cycles of one missed
       head, far beyond any miss of the LSU model. Without the saturation a
       longer miss would wrap the counter and end the hold.
   * - ``gw_rob.sv`` 158
     - Guard against a completion that names a reorder buffer index beyond
       ``ROB_ENTRIES``, which no legal neighbor sends. The arm also ends in a
       ``return``, which Verilator does not count.
   * - ``gw_busy.sv`` 170
     - Guard against an FP source tag beyond ``FP_PREGS``, which the rename
       never hands out. The line is excluded whole, the reached arm with it.

Results
~~~~~~~

The figures below were measured by ``make coverage`` in the ``coverage``
part of a ``bash .ci/run`` on commit 3530338, over every run of ``make test``
on the coverage builds of both builds and the unit testbenches. Every line
point and branch point of ``rtl/`` outside the exclusions was reached. 129 of
the 135 cover points were hit. That run failed on the other six, which were
then listed in ``dv/coverage/known_missed.txt`` with the test that should hit
each, and ``make coverage-report`` on the same coverage files passed.

.. list-table:: Line and branch coverage of rtl/ (``make coverage``, commit 3530338)
   :header-rows: 1

   * - Unit
     - Lines
     - Lines covered
     - Branches
     - Branches covered
   * - ``gw_acct``
     - 578 of 578
     - 100.0%
     - 69 of 69
     - 100.0%
   * - ``gw_busy``
     - 85 of 85
     - 100.0%
     - 17 of 17
     - 100.0%
   * - ``gw_capctl``
     - 165 of 165
     - 100.0%
     - 43 of 43
     - 100.0%
   * - ``gw_csr``
     - 146 of 146
     - 100.0%
     - 66 of 66
     - 100.0%
   * - ``gw_flush``
     - 107 of 107
     - 100.0%
     - 21 of 21
     - 100.0%
   * - ``gw_freelist``
     - 153 of 153
     - 100.0%
     - 27 of 27
     - 100.0%
   * - ``gw_pkg``
     - 8 of 8
     - 100.0%
     - none
     - none
   * - ``gw_rat``
     - 173 of 173
     - 100.0%
     - 57 of 57
     - 100.0%
   * - ``gw_replay``
     - 87 of 87
     - 100.0%
     - 20 of 20
     - 100.0%
   * - ``gw_rob``
     - 315 of 315
     - 100.0%
     - 85 of 85
     - 100.0%
   * - ``gw_sched``
     - 369 of 369
     - 100.0%
     - 48 of 48
     - 100.0%
   * - ``gw_top``
     - 17 of 17
     - 100.0%
     - none
     - none
   * - ``gw_tsel``
     - 117 of 117
     - 100.0%
     - 33 of 33
     - 100.0%
   * - all of ``rtl/``
     - 2320 of 2320
     - 100.0%
     - 486 of 486
     - 100.0%

Cover points
~~~~~~~~~~~~

The cover points are in ``dv/coverage/gw_top_cover.sv`` (bound to
``gw_top``), ``gw_sched_cover.sv`` and ``gw_unit_cover.sv`` (bound to
``gw_sched``, ``gw_replay``, ``gw_busy``, ``gw_acct``, ``gw_tsel`` and
``gw_capctl``), and only the top-level coverage builds compile them. Verilator
merges the points of a generate loop into one counter, so every per-thread
point is written out per thread, through one instance of ``gw_thread_cover``
for each thread, and every trap cause has a point of its own.

Over every run of ``make test`` on both builds (the coverage part of ``bash
.ci/run``, commit ce16fa1) 132 of the 135 points were hit. The three points
that no run hits are listed in ``dv/coverage/known_missed.txt`` with the test
that should hit each: the per-thread level at HIGH and at LOW at an epoch end
(``caps-thread-bounds`` refuses every trial) and the global level reaching
LOW at an epoch end (``caps-trace`` leaves global mode at HIGH). An earlier
run (``make coverage``, commit 3530338) also missed a cap lowered below the
holdings of threads 1 to 3 and a trap and a park in one cycle on thread 3. The table
below gives the hit counts of the small build alone, from its twelve runs on
commit edf8221 (the RTL of commit 3530338), which reached 78 of its 91 points. The full
build's counts of every point are printed by ``make coverage-report``.

.. list-table:: Cover points (small build, ``make test-top-small`` with ``COVERAGE=1`` on commit edf8221)
   :header-rows: 1
   :widths: 30 14 40 10

   * - Cover point
     - Plan item
     - Event
     - Hits
   * - ``c_dr10_hold_off_t0``
     - DR-10, plan
     - miss hold released, thread 0
     - 113
   * - ``c_dr10_hold_off_t1``
     - DR-10, plan
     - miss hold released, thread 1
     - 97
   * - ``c_dr10_hold_on_t0``
     - DR-10, plan
     - miss hold engaged, thread 0
     - 113
   * - ``c_dr10_hold_on_t1``
     - DR-10, plan
     - miss hold engaged, thread 1
     - 97
   * - ``c_dr04_lookup_on_status``
     - DR-04
     - dispatch lookup reads a poison bit cleared or cancelled in that cycle
     - 457
   * - ``c_dr15_global_at_high``
     - DR-15
     - global level reaches HIGH
     - 0
   * - ``c_dr15_global_at_low``
     - DR-15
     - global level reaches LOW
     - 0
   * - ``c_dr15_grace_ends``
     - DR-15
     - last epoch of a global grace period
     - 0
   * - ``c_dr15_thread_at_high``
     - DR-15
     - a per-thread level reaches HIGH
     - 0
   * - ``c_dr15_thread_at_low``
     - DR-15
     - a per-thread level reaches LOW
     - 0
   * - ``c_trial_accepted``
     - plan
     - per-thread trial accepted
     - 0
   * - ``c_trial_refused``
     - plan
     - per-thread trial refused
     - 0
   * - ``c_dr09_killed_load_slot``
     - DR-09
     - live shadow slot of a killed load
     - 222
   * - ``c_dr09_slot_held_dead``
     - DR-09
     - shadow slot held by a dead load until its delay line frees it
     - 668
   * - ``c_dr11_conflict_retry``
     - DR-11
     - bank conflict status reissues the load
     - 791
   * - ``c_dr14_select_on_status``
     - DR-14
     - load selected with a poison bit cleared or cancelled in that cycle
     - 54
   * - ``c_load_miss``
     - plan
     - load miss reported
     - 815
   * - ``c_two_port_cancel``
     - plan
     - status of one port cancels the load reporting on the other
     - 1581
   * - ``c_dr07_unit_hold``
     - DR-07
     - ready P2 request held off by the DIV unit hold
     - 2487
   * - ``c_dr08_bus_reserved``
     - DR-08
     - ready P2 request held off by a result bus reservation
     - 23
   * - ``c_flush_with_replay``
     - corner case 4, plan
     - flush kills a scheduler entry that was replayed and waits to reissue
     - 21
   * - ``c_load_retry``
     - DR-11
     - load kept for reissue after a bank conflict
     - 791
   * - ``c_replay``
     - invariant 4
     - issued entry sent back to wait
     - 979
   * - ``c_replay_again``
     - plan
     - replay of an entry already replayed
     - 91
   * - ``c_ckpt_all_held``
     - corner case 2
     - all checkpoints held
     - 122
   * - ``c_dr02_younger_ckpt_freed``
     - DR-02
     - a checkpoint freed while an older one of the thread is held
     - 344
   * - ``c_dr04_broadcast_cleared``
     - DR-04
     - broadcast carries a poison bit cleared or cancelled in that cycle
     - 1207
   * - ``c_dr12_preselect_partial``
     - DR-12
     - integer pre-selection partly empty
     - 42126
   * - ``c_flush_beside_rename``
     - invariant 3
     - flush of one thread while another renames
     - 439
   * - ``c_four_ckpt_group``
     - plan
     - four checkpoints taken in one group
     - 1
   * - ``c_fp_preselect_dry``
     - invariant 1
     - no FP register pre-selected
     - 72
   * - ``c_int_preselect_dry``
     - invariant 1
     - no integer register pre-selected
     - 31483
   * - ``c_park_window_full``
     - plan
     - park flush with the reorder buffer full
     - 27
   * - ``c_spec_cancel``
     - invariant 4
     - speculative wakeup cancelled
     - 1581
   * - ``c_trap_cause_1``
     - plan
     - trap with this cause 1
     - 10
   * - ``c_trap_cause_10``
     - plan
     - trap with this cause 10
     - 6
   * - ``c_trap_cause_11``
     - plan
     - trap with this cause 11
     - 11
   * - ``c_trap_cause_12``
     - plan
     - trap with this cause 12
     - 13
   * - ``c_trap_cause_13``
     - plan
     - trap with this cause 13
     - 16
   * - ``c_trap_cause_14``
     - plan
     - trap with this cause 14
     - 18
   * - ``c_trap_cause_15``
     - plan
     - trap with this cause 15
     - 18
   * - ``c_trap_cause_2``
     - plan
     - trap with this cause 2
     - 10
   * - ``c_trap_cause_3``
     - plan
     - trap with this cause 3
     - 16
   * - ``c_trap_cause_4``
     - plan
     - trap with this cause 4
     - 15
   * - ``c_trap_cause_5``
     - plan
     - trap with this cause 5
     - 35
   * - ``c_trap_cause_6``
     - plan
     - trap with this cause 6
     - 16
   * - ``c_trap_cause_7``
     - plan
     - trap with this cause 7
     - 18
   * - ``c_trap_cause_8``
     - plan
     - trap with this cause 8
     - 17
   * - ``c_trap_cause_9``
     - plan
     - trap with this cause 9
     - 4
   * - ``c_two_restores``
     - plan
     - two restores on two threads in one cycle
     - 1
   * - ``c_two_thread_commit``
     - plan
     - commit from two threads in one cycle
     - 1810
   * - ``c_at_cap``
     - invariant 2
     - occupancy equal to a cap below the structure size, thread 0
     - 7531
   * - ``c_cap_lowered_below_held``
     - corner case 3
     - a cap lowered below the thread's holdings in the R1 cycle of its group, thread 0
     - 0
   * - ``c_cap_lowered_in_r1``
     - plan
     - a cap lowered in the R1 cycle of the thread's group, thread 0
     - 0
   * - ``c_dr01_restore_commit_append``
     - DR-01
     - restore of the thread with its commit and another thread renaming, thread 0
     - 76
   * - ``c_dr03_ds_kill``
     - DR-03
     - micro-ops in R2 and DS killed by a flush, thread 0
     - 244
   * - ``c_dr05_idle_park``
     - DR-05
     - park flush with redirect clear, thread 0
     - 5
   * - ``c_dr05_trap_in_park``
     - DR-05
     - trap flush while park is requested, thread 0
     - 0
   * - ``c_dr13_park_commit``
     - DR-13
     - park flush of the thread in a cycle with its commit, thread 0
     - 12
   * - ``c_flush_mispredict``
     - plan
     - mispredict flush, thread 0
     - 363
   * - ``c_flush_park``
     - plan
     - park flush, thread 0
     - 65
   * - ``c_flush_trap``
     - plan
     - trap flush, thread 0
     - 115
   * - ``c_mispredict_commit_trap``
     - corner case 1
     - mispredict flush of the thread with its own commit and a trap on another thread in the same cycle, thread 0
     - 0
   * - ``c_park_releases``
     - corner case 5
     - park flush of a thread that still holds resources, thread 0
     - 56
   * - ``c_parked``
     - corner case 5
     - the thread reports parked, thread 0
     - 65
   * - ``c_stall_cap``
     - plan
     - STALL_CAP, thread 0
     - 25246
   * - ``c_stall_ckpt``
     - plan
     - STALL_CKPT, thread 0
     - 1284
   * - ``c_stall_pool``
     - plan
     - STALL_POOL, thread 0
     - 51494
   * - ``c_stall_slot``
     - plan
     - STALL_SLOT, thread 0
     - 695
   * - ``c_at_cap``
     - invariant 2
     - occupancy equal to a cap below the structure size, thread 1
     - 7688
   * - ``c_cap_lowered_below_held``
     - corner case 3
     - a cap lowered below the thread's holdings in the R1 cycle of its group, thread 1
     - 0
   * - ``c_cap_lowered_in_r1``
     - plan
     - a cap lowered in the R1 cycle of the thread's group, thread 1
     - 1
   * - ``c_dr01_restore_commit_append``
     - DR-01
     - restore of the thread with its commit and another thread renaming, thread 1
     - 69
   * - ``c_dr03_ds_kill``
     - DR-03
     - micro-ops in R2 and DS killed by a flush, thread 1
     - 203
   * - ``c_dr05_idle_park``
     - DR-05
     - park flush with redirect clear, thread 1
     - 1
   * - ``c_dr05_trap_in_park``
     - DR-05
     - trap flush while park is requested, thread 1
     - 1
   * - ``c_dr13_park_commit``
     - DR-13
     - park flush of the thread in a cycle with its commit, thread 1
     - 15
   * - ``c_flush_mispredict``
     - plan
     - mispredict flush, thread 1
     - 301
   * - ``c_flush_park``
     - plan
     - park flush, thread 1
     - 69
   * - ``c_flush_trap``
     - plan
     - trap flush, thread 1
     - 108
   * - ``c_mispredict_commit_trap``
     - corner case 1
     - mispredict flush of the thread with its own commit and a trap on another thread in the same cycle, thread 1
     - 0
   * - ``c_park_releases``
     - corner case 5
     - park flush of a thread that still holds resources, thread 1
     - 66
   * - ``c_parked``
     - corner case 5
     - the thread reports parked, thread 1
     - 69
   * - ``c_stall_cap``
     - plan
     - STALL_CAP, thread 1
     - 18486
   * - ``c_stall_ckpt``
     - plan
     - STALL_CKPT, thread 1
     - 1323
   * - ``c_stall_pool``
     - plan
     - STALL_POOL, thread 1
     - 51923
   * - ``c_stall_slot``
     - plan
     - STALL_SLOT, thread 1
     - 663
   * - ``c_dr06_queue_full_t0``
     - DR-06
     - rename queue full, thread 0
     - 61036
   * - ``c_dr06_queue_full_t1``
     - DR-06
     - rename queue full, thread 1
     - 56966
   * - ``c_starved_t0``
     - plan
     - thread past its starvation age, thread 0
     - 20815
   * - ``c_starved_t1``
     - plan
     - thread past its starvation age, thread 1
     - 19345
