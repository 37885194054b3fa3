Rename unit verification
========================

The rename testbench ``dv/rename/gw_rename_tb.sv`` runs ``gw_rat`` and
``gw_freelist`` in Verilator, connected as in ``gw_top``, and plays ``gw_acct``
(R1 groups and the checkpoint table), ``gw_rob`` (commits in program order per
thread, decided one cycle before they are applied) and ``gw_flush``
(``flush_ctl_t`` per thread and the two restore ports). A second instance, of
``gw_acct`` alone, runs the checkpoint allocation tests against a pool model.
The reference model ``gw_rename_ref_pkg.sv`` and the tests are written from
:doc:`design` and :doc:`interface`.

The model renames every valid R1 slot in program order when the group is
accepted, which gives the intra-group and R2 bypasses without modelling them. It
keeps per thread a speculative and a committed map of both files and an
in-flight set per file, and per checkpoint its owner, age, map snapshot and
allocation masks. It checks in every cycle that these and the free sets form a
partition. The end of a cycle applies commits, then full flushes and restores,
then correct resolutions. Fields without meaning in a cycle are random.

==================  ================================================================================================
Event               Rule of the testbench
==================  ================================================================================================
R1 group            up to four slots from at most two threads, a prefix of each share, destinations within the valid
                    offers, at most four checkpoints not live in the cycle
Commit              decided one cycle before it is applied, at least four cycles after R1, never for a branch with a
                    live checkpoint or a decode exception
Correct resolution  at least three cycles after R1, freeing the checkpoint at the end of the cycle
Mispredict          at least four cycles after R1, at most two per cycle on different threads
Full flush          any cycle, always offered when the oldest micro-op has a decode exception
Flushed thread      no R1 slot and no commit decided in the flush cycle, R1 allowed from the next cycle
Reset               one or two cycles, idle or random inputs, anywhere in the traffic
==================  ================================================================================================

In each cycle the testbench checks ``o_ds`` field by field against the model
(except DS slots of a thread flushed in that cycle, and source tags of a slot
with a decode exception), ``o_ds_kill[t]`` against the ``needs_sched`` slots of
t in R2 and DS in flush cycles and zero otherwise, the free vectors against the
free sets, the mapped vectors against the union of the committed maps, and that
the valid offers are a prefix, distinct, free and never integer 0. The RTL
assertions of both units run, and every cover point must be hit by the end of
the run. After a restore or a full flush the testbench often probes every
architectural register of the thread, so the whole restored map is compared.

Tests
-----

Each run starts with the directed tests, each from a reset, and continues with
the random phases. Each test ends by committing or flushing all micro-ops.

========================  ===========================================================================================
Test                      Case
========================  ===========================================================================================
``reset_mapping``         probes of each thread right after reset
``dr02_ckpt_order``       checkpoints k1 and k2, k1 restored after k2 resolved and with k2 live, the free count equal
                          in both orders
``dr03_ds_kill``          groups in R2 and DS killed by a mispredict and a full flush, with a full flush of another
                          thread in the same cycle
``dr12_low_pool``         six free integer registers, groups taking every offer while four commits release others
``dr13_flush_commit``     four commits in the cycle of a full flush and of a mispredict of the same thread
``nested_restore``        three checkpoints per thread, two restores in one cycle, then an older restore
``ckpt_exhaustion``       each checkpoint held, a branch refused, then restores
``four_branch_groups``    groups of four dependent branches in back-to-back cycles until each checkpoint is held
``four_branch_restores``  a restore of each slot of a group of four, and two such restores in one cycle
``acct_ckpt_exhaustion``  ``gw_acct`` taking four checkpoints a cycle until all are held, resuming one cycle after
                          frees, then 400 cycles of 60% branches
``acct_ckpt_cap``         the same with a checkpoint cap of three eighths, lowered below the holdings halfway
``reset_first_cycle``     reset in traffic, a two-thread group in the first cycle after reset
``reset_active_inputs``   the same with random valid inputs during reset
========================  ===========================================================================================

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
harder. Its model keeps the free sets, per thread a window of micro-ops, the
maps and the live checkpoints, and a group can take the offers in any order and
up to four checkpoints. Each cycle it checks the free vectors, that the number
of valid offers is the smaller of four and the free count, that the offers are a
prefix, distinct and free, that each register taken is free (DR-12), the model's
partition and the RTL assertions. ``commit_one_bank`` and ``restore_one_bank``
put every free register or every release into one bank (register number modulo
four), ``park_all`` flushes a thread holding the whole file, ``pool_race`` takes
every offer while four commits release others, and ``random`` runs three phases
of 2,000 cycles times ``RENAME_SCALE``. The bank tests fail unless a cycle had
four or more free registers in fewer than four banks, which the small build
cannot reach.

The testbenches take these readings of the specification.

* A thread may have R1 slots in the cycle in which its event is registered,
  because ``flush_pend`` blocks rename in the flush cycle only. At the top level
  rename is also blocked in the registration cycle, so the testbench covers more
  than ``gw_top`` produces.
* A DS slot of a thread flushed in the same cycle may show valid on ``o_ds``,
  because its consumers discard it.
* The free vectors include the pre-selected registers, and ``o_int_mapped``
  includes integer register 0.

Results
-------

``make test-rename-build`` builds both configurations into ``build/vrename``
with ``--assert``, ``--x-initial unique`` and ``--x-assign unique``.
``make test-rename`` runs the rename testbench on seeds 1 to 4 of the full build
and 5 and 6 of the small build, and the free-list testbench on seeds 1 to 3 and
4 and 5, all with ``+verilator+rand+reset+2`` and ``RENAME_SCALE`` 3. A failed
check, missed cover point or RTL assertion fails the run.

==========================  ===================================================  ====================  ============
Run                         Result                                               Make target           Commit
==========================  ===================================================  ====================  ============
full build, seeds 1 to 4    304,997 cycles, 6,308,629 checks, 0 errors           ``make test-rename``  not recorded
small build, seeds 5 and 6  151,158 cycles, 2,553,235 checks, 0 errors           ``make test-rename``  not recorded
whole target                passed in ``bash .ci/run``, 19 of 19 parts           ``make test-rename``  ce16fa1
==========================  ===================================================  ====================  ============

The first two rows are rename testbench runs. Copies of the testbench with one
fault each in the model or the expected kill count fail on seed 1 of the full
build: a dropped map write, kills left out, a restored mask kept in other masks,
commits ignored by a full flush, two FP registers swapped at reset and a
snapshot taken before the destination of the branch.
