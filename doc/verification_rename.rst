Rename unit verification
========================

The rename testbench ``dv/rename/gw_rename_tb.sv`` runs ``gw_rat`` and
``gw_freelist`` in Verilator, connected as in ``gw_top``. It plays ``gw_acct``
(R1 groups with sequence numbers, registers and checkpoints, and the checkpoint
table behind ``i_ckpt_valid`` and ``i_ckpt_owner``), ``gw_rob`` (commits decided
one cycle before they are applied, in program order per thread) and
``gw_flush`` (``flush_ctl_t`` per thread and the two restore ports). A second
instance, of ``gw_acct`` alone, is driven by its own stimulus for the checkpoint
allocation tests against a checkpoint pool model. The reference model
``gw_rename_ref_pkg.sv`` and the tests are written from :doc:`design` and
:doc:`interface`.

The model renames every valid R1 slot in program order when the group is
accepted. It keeps per thread a speculative and a committed map of both files
and an in-flight set per file, and per checkpoint its owner, age, map snapshot
and allocation masks. The free sets complete the partition, which the model
checks every cycle. Renaming the slots one after another gives the intra-group
and R2 bypasses without modelling them, and the expected ``ds_slot`` of a group
is checked two cycles later. The end of a cycle applies commits, then full
flushes and restores, then correct resolutions, so a full flush sees the maps
and sets after the cycle's commits. After reset thread t maps integer register i
to ``1 + (ARCH_REGS - 1) t + i - 1`` and FP register i to ``ARCH_REGS t + i``.

==================  ============================================================================================
Event               Rule of the testbench
==================  ============================================================================================
R1 group            up to four slots from at most two threads, a prefix of each share, destinations limited to
                    the valid pre-selected registers, at most four checkpoints not live in the cycle
Commit              decided one cycle before it is applied, at least four cycles after R1, never for a branch
                    with a live checkpoint or a decode exception
Correct resolution  at least three cycles after R1, frees the checkpoint at the end of the cycle
Mispredict          at least four cycles after R1, at most two per cycle on different threads
Full flush          any cycle, always offered when the oldest micro-op has a decode exception
Flushed thread      no R1 slot and no commit decided in the flush cycle, R1 allowed from the next cycle
Reset               one or two cycles, idle or random inputs, anywhere in the traffic
==================  ============================================================================================

Fields without meaning in a cycle (invalid slots, ``preg`` and ``offer`` without
a destination, ``ckpt`` without a checkpoint, idle flush and restore ports) are
driven with random values.

================  ==============================================================================================
Check             Rule
================  ==============================================================================================
``o_ds`` slots    equal the model's rename field by field in every cycle, except DS slots of a thread flushed in
                  that cycle
``o_ds_kill[t]``  equals the ``needs_sched`` slots of t in R2 and DS in flush cycles, zero otherwise
Free vectors      ``o_int_free`` and ``o_fp_free`` equal the model's free sets in every cycle
Mapped vectors    ``o_int_mapped`` and ``o_fp_mapped`` equal the union of the committed maps in every cycle
Pre-selection     valid pre-selected registers are a prefix, distinct, free and never integer 0
Assertions        the RTL assertions of both units in every cycle (``--assert``)
Cover points      every cover point is hit by the end of the run
================  ==============================================================================================

Source tags are not checked for a slot with a decode exception. After a restore
or a full flush the testbench often sends probes that read every architectural
register of the thread, so the whole restored map is compared.

Tests
-----

Each run starts with the directed tests, each from a reset, and continues with
the random phases. Every test ends by committing or flushing all micro-ops.

========================  ==========================================================================================
Test                      Case
========================  ==========================================================================================
``reset_mapping``         probes of every thread right after reset
``dr02_ckpt_order``       checkpoints k1 and k2, k1 restored after k2 resolved and with k2 live, the free count
                          equal in both orders
``dr03_ds_kill``          groups in R2 and DS killed by a mispredict and a full flush, with a full flush of another
                          thread in the same cycle
``dr12_low_pool``         six free integer registers, groups taking every offer while four commits release others
``dr13_flush_commit``     four commits in the cycle of a full flush and of a mispredict of the same thread
``nested_restore``        three checkpoints per thread, two restores in one cycle, then an older restore
``ckpt_exhaustion``       every checkpoint held, a branch refused, then restores
``four_branch_groups``    groups of four dependent branches in back-to-back cycles until every checkpoint is held
``four_branch_restores``  a restore of each slot of a group of four, and two such restores in one cycle
``acct_ckpt_exhaustion``  ``gw_acct`` taking four checkpoints a cycle until all are held, resuming one cycle after
                          frees, then 400 cycles of 60% branches
``acct_ckpt_cap``         the same with a checkpoint cap of three eighths, lowered below the holdings halfway
``reset_first_cycle``     reset in traffic, a two-thread group in the first cycle after reset
``reset_active_inputs``   the same with random valid inputs during reset
========================  ==========================================================================================

The random phases at ``RENAME_SCALE`` 1 are ``random_mixed`` (6,000 cycles,
two-thread groups and restores), ``random_ckpt_storm`` (3,000, checkpoints
exhausted), ``random_dry_pool`` (4,000, slow commits), ``random_recovery``
(6,000, nested restores, full flushes, traps) and ``random_reset`` (4,000, a
reset about every 700 cycles). The cover points (``COV_*``) require a two-thread
group, both bypasses, single, nested and dual restores, a restore after a
younger checkpoint resolved, commits in a flush cycle, kills from R2 and DS,
rename in the cycle after a flush, exhausted and reused checkpoints, a register
reused in the cycle after it was freed, dry and low pools, a pool race at eight
free registers, a decode exception and a group in the first cycle after reset.

``gw_freelist_tb.sv`` drives ``gw_freelist`` alone to load the pre-selection
harder than the rename testbench can. Its model, written from :doc:`design` and
:doc:`units/gw_freelist`, keeps the free sets, per thread a window of micro-ops,
the maps and the live checkpoints, and the committed maps drive
``i_int_mapped`` and ``i_fp_mapped``. A group can take the offers in any order
and up to four checkpoints. Every cycle it checks the free vectors, that the
number of valid offers is the smaller of four and the free count, that the
offers are a prefix, distinct and free, that every register taken is free
(DR-12), the model's partition and the RTL assertions. Its tests
``commit_one_bank`` and ``restore_one_bank`` put every free register or every
release into one bank (register number modulo four), ``park_all`` flushes a
thread holding the whole file, ``pool_race`` takes every offer while four
commits release others, and ``random`` runs three phases of 2,000 cycles times
``RENAME_SCALE``. The bank tests fail unless a cycle had four or more free
registers in fewer than four banks, which the small build cannot reach.

Results
-------

``make test-rename-build`` builds both configurations into ``build/vrename``
with ``--assert``, ``--x-initial unique`` and ``--x-assign unique``. ``make
test-rename`` runs the rename testbench on seeds 1 to 4 of the full build and 5
and 6 of the small build (``RENAME_SEEDS``, ``RENAME_SMALL_SEEDS``), and the
free-list testbench on seeds 1 to 3 and 4 and 5 (``FREELIST_SEEDS``,
``FREELIST_SMALL_SEEDS``), all with ``+verilator+rand+reset+2`` and
``RENAME_SCALE`` 3. A run fails on any failed check, missed cover point or RTL
assertion.

=====  ==========  ============  ============  ======================  ============
Build  Seeds       Cycles        Checks        Result                  Commit
=====  ==========  ============  ============  ======================  ============
full   1 to 4      304,997       6,308,629     0 errors                not recorded
small  5 and 6     151,158       2,553,235     0 errors                not recorded
=====  ==========  ============  ============  ======================  ============

The rows are rename testbench runs of ``make test-rename`` on the RTL with four
checkpoints per cycle. The whole target also passed as a part of the CI run of
commit ce16fa1 (``bash .ci/run``, 19 of 19 parts). Copies of the testbench with
one fault each in the model or the expected kill count (a dropped map write,
kills left out, a restored mask kept in other masks, commits ignored by a full
flush, two FP registers swapped at reset, a snapshot taken before the branch's
destination) each fail on seed 1 of the full build.

The testbench takes these readings of the specification.

* A thread may have R1 slots in the cycle in which its event is registered,
  because ``flush_pend`` blocks rename in the flush cycle only. At the top level
  rename is also blocked in the registration cycle, so the testbench covers more
  than ``gw_top`` produces.
* R1 slots of a thread are allowed in the cycle right after its flush.
* A DS slot of a thread flushed in the same cycle may show valid on ``o_ds``,
  because its consumers discard it.
* The free vectors include the pre-selected registers, and ``o_int_mapped``
  includes integer register 0.
