Rename unit verification
========================

The rename testbench runs ``gw_rat`` and ``gw_freelist`` together in
Verilator, connected as in ``gw_top``. The freelist's pre-selected registers
feed the R1 group, the committed-mapped vectors of ``gw_rat`` feed the
freelist, and both units take the same commit, flush and restore signals. The
testbench stands in for the three neighbors that drive these signals:

* ``gw_acct`` builds each ``r1_slot_t`` group, assigns sequence numbers,
  registers and checkpoints, and drives ``i_ckpt_valid`` and
  ``i_ckpt_owner`` from its own checkpoint table.
* ``gw_rob`` decides commits one cycle ahead of the apply stage and drives
  ``commit_t`` slots in program order per thread.
* ``gw_flush`` drives ``flush_ctl_t`` per thread and the two ``restore_t``
  ports in the flush cycle.

A second instance, of ``gw_acct`` alone, is driven by its own stimulus for
the checkpoint allocation tests. Its reference is a checkpoint pool model in
the same package, which gives the share each cycle should take from the
thread's head entries, the free checkpoints and the thread's checkpoint cap.

The reference model and the tests were written from :doc:`design` and
:doc:`interface`, without the RTL of the units. The testbench is in
``dv/rename``.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Content
   * - ``gw_rename_tb.sv``
     - top, neighbor stand-ins, checks, directed tests and random phases
   * - ``gw_rename_ref_pkg.sv``
     - reference model and random number generator
   * - ``rules.mk``
     - ``test-rename-build`` and ``test-rename``

Reference model
---------------

The model renames every valid R1 slot in program order at the moment the
group is accepted. It keeps per thread a speculative and a committed map of
both register files, an in-flight set per file, and for each checkpoint its
owner, age, map snapshot and allocation masks. The free sets complete the
partition. Processing the slots of a group one after another gives the
intra-group bypass and the bypass from the group in R2 without modelling
either, because the model's maps are always current. The expected
``ds_slot`` of a group is checked two cycles later.

The model applies the end of a cycle in this order: commits, then full
flushes and restores, then correct resolutions. A full flush therefore sees
the committed maps and in-flight sets after the cycle's commits. A restore of
checkpoint k frees mask k, removes it from the thread's in-flight set and
from every other allocation mask, and frees k and the thread's younger
checkpoints. The model checks its own partition (free, committed-mapped or in
flight, exactly once) every cycle.

After reset thread t maps integer register i to ``1 + (ARCH_REGS - 1) t + i -
1`` and FP register i to ``ARCH_REGS t + i``, which is the reset mapping of
:doc:`interface` written for either build.

Neighbor timing
---------------

.. list-table::
   :header-rows: 1

   * - Event
     - Rule used by the testbench
   * - R1 group
     - up to four slots from at most two threads, a prefix of each share,
       integer and FP destinations limited to the count of valid pre-selected
       registers, at most four checkpoints taken from those not live in the
       cycle
   * - Commit
     - decided one cycle before it is applied, at least four cycles after the
       micro-op's R1 cycle, never for a branch whose checkpoint is still live
       or for a micro-op with a decode exception
   * - Correct resolution
     - at least three cycles after the branch's R1 cycle, frees the checkpoint
       at the end of the cycle
   * - Mispredict
     - flush cycle at least four cycles after the branch's R1 cycle, at most
       two per cycle on different threads, with ``flush.seq`` the branch
   * - Full flush
     - any cycle, and always offered when the thread's oldest micro-op carries
       a decode exception
   * - Flushed thread
     - no R1 slot in the flush cycle, no commit decided in the flush cycle, R1
       allowed again from the next cycle
   * - Reset
     - one or two cycles, with idle or random inputs, anywhere in the traffic

Fields that have no meaning in a cycle are driven with random values: the
contents of invalid R1 slots, the ``preg`` and ``offer`` of a slot without a destination,
the ``ckpt`` of a slot that takes none, ``seq`` and ``ckpt`` of a thread
without a flush, ``ckpt`` of a full flush and idle restore ports.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - When
   * - Every ``o_ds`` slot equals the model's rename: thread, sequence number,
       reorder buffer entry, fetch tag, class, source valid bits and tags,
       destination valid, register and tag, ``old_preg``, flags, checkpoint,
       exception and payload. Empty slots and killed R2 slots are not valid.
     - every cycle, except DS slots of a thread flushed in that cycle
   * - ``o_ds_kill[t]`` equals the number of ``needs_sched`` slots of t in R2
       and DS in the flush cycle, and is zero otherwise
     - every cycle
   * - ``o_int_free`` and ``o_fp_free`` equal the model's free sets, with the
       pre-selected registers counted as free
     - every cycle
   * - ``o_int_mapped`` and ``o_fp_mapped`` equal the union of the committed
       maps (integer register 0 included)
     - every cycle
   * - Valid pre-selected registers form a prefix, are distinct, are free in
       the model and are never integer register 0
     - every cycle
   * - RTL assertions of both units
     - every cycle (``--assert``)
   * - Every cover point below is hit
     - end of run

Source tags are not checked for a slot with a decode exception, because such a
micro-op is never executed. After a restore or a full flush the testbench
often sends probe micro-ops that read every architectural register of the
thread, so the whole restored map is compared and not only the registers the
random traffic happens to read.

Tests
-----

Each run starts with the directed tests, each from a reset, and continues with
the random phases. Every test ends by committing or flushing all remaining
micro-ops.

.. list-table:: Directed tests
   :header-rows: 1

   * - Test
     - Case
   * - ``reset_mapping``
     - probes of every thread right after reset
   * - ``dr02_ckpt_order``
     - checkpoints k1 and k2 on one thread, k1 restored once after k2 resolved
       correctly and once with k2 live, the free count returning to the same
       value in both orders
   * - ``dr03_ds_kill``
     - groups of the flushed thread in R2 and DS (one with a decode
       exception) killed by a mispredict and by a full flush, with a full
       flush of another thread in the same cycle
   * - ``dr12_low_pool``
     - integer pool filled to six free registers, then groups that take every
       valid pre-selected register while four commits release theirs
   * - ``dr13_flush_commit``
     - four older commits applied in the cycle of a full flush and of a
       mispredict of the same thread
   * - ``nested_restore``
     - three checkpoints per thread, two restores in one cycle, the youngest
       restored first and the oldest later with younger ones live
   * - ``ckpt_exhaustion``
     - all checkpoints held, a branch refused, then restores
   * - ``four_branch_groups``
     - groups of four branches on one thread in back-to-back cycles, each
       branch writing a register that the next one reads, until every
       checkpoint is held
   * - ``four_branch_restores``
     - a group of four branches followed by a younger group, then a restore
       of slot 0, 1, 2 or 3 of the first group, and with eight or more
       checkpoints the same on two threads with both restores in one cycle
   * - ``acct_ckpt_exhaustion``
     - ``gw_acct`` with one uncapped thread of branch groups: four taken per
       cycle until all checkpoints are held, none while held, one and then
       two taken in the cycle after one and two are freed, then 400 cycles
       of 60% branches with random correct resolutions. Every cycle checks
       the take, the checkpoint occupancy, the checkpoint stall and that
       every taken checkpoint was free and is distinct in the group
   * - ``acct_ckpt_cap``
     - the same with caps on and a checkpoint cap of three eighths of the
       checkpoints, lowered to one below the holdings halfway
   * - ``reset_first_cycle``
     - reset in random traffic with idle inputs, a two-thread group in the
       first cycle after reset, then probes
   * - ``reset_active_inputs``
     - the same with random valid inputs during the reset cycle

.. list-table:: Random phases (cycles at ``RENAME_SCALE`` 1)
   :header-rows: 1

   * - Phase
     - Cycles
     - Emphasis
   * - ``random_mixed``
     - 6000
     - two-thread groups, commits, occasional restores
   * - ``random_ckpt_storm``
     - 3000
     - many branches resolved slowly, checkpoints exhausted
   * - ``random_dry_pool``
     - 4000
     - slow commits, register pools running dry
   * - ``random_recovery``
     - 6000
     - frequent and nested restores, full flushes, traps
   * - ``random_reset``
     - 4000
     - reset about every 700 cycles with a group right after it

.. list-table:: Cover points
   :header-rows: 1

   * - Point
     - Case
   * - ``COV_MIXED_GROUP``
     - group with two threads
   * - ``COV_INTRA_BYPASS``, ``COV_R2_BYPASS``
     - source written by an older slot of the group, or by the group in R2
   * - ``COV_RESTORE``, ``COV_NESTED_RESTORE``
     - restore, and restore with a younger checkpoint of the thread live
   * - ``COV_YOUNGER_RESOLVED``
     - restore of a checkpoint after a younger one resolved correctly
   * - ``COV_DUAL_RESTORE``
     - two restores in one cycle
   * - ``COV_RESTORE_COMMIT``, ``COV_FULL_COMMIT``
     - commit of the flushed thread in the flush cycle
   * - ``COV_KILL_R2``, ``COV_KILL_DS``
     - killed slot counted from R2 and from DS
   * - ``COV_RENAME_AFTER_FLUSH``
     - R1 slot of a thread in the cycle after its flush
   * - ``COV_CKPT_FULL``, ``COV_CKPT_REFUSED``
     - no free checkpoint, and a branch that had to wait
   * - ``COV_CKPT_REUSE``, ``COV_REG_REUSE``
     - checkpoint taken, or register allocated, in the cycle after a restore
       or resolution freed it
   * - ``COV_INT_DRY``, ``COV_FP_DRY``, ``COV_INT_LOW``
     - no valid pre-selected register, or fewer than four
   * - ``COV_POOL_RACE``
     - R1 takes integer registers while commits release others and at most
       eight are free
   * - ``COV_EXC_SLOT``
     - slot with a decode exception
   * - ``COV_RESET_GROUP``
     - group in the first cycle after reset

Running
-------

``make test-rename-build`` builds the full and small configurations into
``build/vrename/full`` and ``build/vrename/small`` with ``--assert``,
``--x-initial unique`` and ``--x-assign unique``. ``make test-rename`` runs
seeds 1 to 4 on the full build and seeds 5 and 6 on the small build, each
with ``+verilator+rand+reset+2``. ``RENAME_SEEDS``, ``RENAME_SMALL_SEEDS`` and
``RENAME_SCALE`` (a multiplier of the random phase lengths, 3 by default) can
be set on the command line. A run prints a line per test, the cover counts and a total, and
exits with an error on any failed check, missed cover point or RTL
assertion.

Readings of the specification
-----------------------------

The testbench relies on these readings where the specification leaves room:

* A thread may have R1 slots in the cycle in which its event is registered,
  because ``flush_pend`` blocks rename in the flush cycle only and the groups
  of the two cycles before a mispredict are killed in R2 and DS. The
  interface specification also blocks rename in the registration cycle at
  the top level, so the testbench covers more than ``gw_top`` can produce.
* R1 slots of a thread are allowed in the cycle right after its flush. At the
  top level the emptied rename queue delays them by at least one more cycle.
* A DS slot of a thread flushed in the same cycle may still show valid on
  ``o_ds``, because its consumers discard it. It is not checked.
* Valid pre-selected registers form a prefix, because the k-th destination
  takes pre-selected register k and the pool check counts the valid ones.
* The free vectors include the pre-selected registers, and
  ``o_int_mapped`` includes integer register 0.

Results
-------

The runs below were made with Verilator 5.052 by ``make test-rename`` on the
RTL with four checkpoints per cycle. Every run ended with no failed check,
every cover point hit and no RTL assertion. The longer runs of earlier
versions (seeds 10 to 27 at ``RENAME_SCALE`` 10) were not repeated on this
RTL.

.. list-table::
   :header-rows: 1

   * - Build
     - Seeds
     - ``RENAME_SCALE``
     - Cycles
     - Checks
     - Errors
   * - full
     - 1 to 4
     - 3
     - 304,997
     - 6,308,629
     - 0
   * - small
     - 5 and 6
     - 3
     - 151,158
     - 2,553,235
     - 0

The checks were shown to fail by running copies of the testbench, each with
one fault placed in the reference model or in the expected kill count. Every
copy failed on seed 1 of the full build. These copies were run on the RTL
before four checkpoints per cycle, and none was run for the checkpoint
allocation tests.

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - First failing test
   * - a write of integer x1 dropped from the speculative map
     - ``dr12_low_pool`` (source tag)
   * - killed R2 slots left out of the expected ``o_ds_kill``
     - ``dr03_ds_kill``
   * - restored mask not cleared from the other allocation masks
     - ``reset_first_cycle`` traffic (free vector)
   * - commits of the flush cycle ignored by a full flush
     - ``dr13_flush_commit`` (free and mapped vectors)
   * - FP registers f5 and f6 swapped in the reset mapping
     - ``reset_mapping``
   * - checkpoint snapshot taken before the branch's own destination
     - ``reset_first_cycle`` traffic (source tag)

The integer pool runs dry only a few times per run on the full build
(``COV_INT_DRY``), because the FP pool and the commit rate usually limit the
window first. ``dr12_low_pool`` covers the case directly.

Free-list testbench
-------------------

``gw_freelist_tb.sv`` drives ``gw_freelist`` alone and checks the supply of
pre-selected registers, which the rename testbench cannot load hard enough
because its groups follow the reorder buffer and commit timing. Its model was
written from :doc:`design` and :doc:`units/gw_freelist`. It keeps per file the
free set, per thread a window of micro-ops with their destinations and old
registers, the speculative and committed maps, and the live checkpoints. The
committed maps drive ``i_int_mapped`` and ``i_fp_mapped``, so the
ownership assertions of the unit run on every cycle.

The testbench stands in for ``gw_acct``, ``gw_rob`` and ``gw_flush`` under the
rules of the rename testbench, with two differences: a group can take the
offered registers in any order, and it can take up to four checkpoints. Each
slot with a destination names the offer it took in ``offer``.

.. list-table:: Checks, every cycle
   :header-rows: 1

   * - Check
     - Rule
   * - free vectors
     - ``o_int_free`` and ``o_fp_free`` equal the model's free sets
   * - supply
     - the number of valid pre-selected registers of a file is the smaller
       of four and the model's free count
   * - offers
     - the valid registers form a prefix, are distinct and are free in the
       model
   * - allocation
     - every register that a group takes is free in the model (DR-12)
   * - partition
     - every register of the model is exactly one of free, committed-mapped
       or in a window
   * - RTL assertions
     - ``--assert``

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Case
   * - ``commit_one_bank``
     - for each file and each bank (register number modulo four), thread 0
       takes every free register of the bank, all writing one architectural
       register whose reset mapping is in the bank. The other registers go
       to another thread. Thread 0 then commits, so every release is in
       the bank, while R1 takes one register a cycle and then four.
   * - ``restore_one_bank``
     - thread 0 takes a checkpoint, then every free register of one bank,
       another thread the rest. The restore returns the bank alone, and R1
       takes four a cycle.
   * - ``park_all``
     - one thread takes the whole file and is flushed in full.
   * - ``pool_race``
     - six registers free (fewer on the small build), R1 takes every offer
       while four commits release others in the same cycle.
   * - ``random``
     - three phases of 2,000 cycles times ``RENAME_SCALE``: groups of up to
       four slots from two threads with branches, commits, resolutions,
       up to two restores a cycle, full flushes, and in the last phase a
       reset about every 400 cycles.

A directed test on a bank with at least four free registers after reset
fails unless at least one cycle had four or more free registers in fewer
than four banks. The small build has too few registers per bank for that, and
its directed tests only check the rules above.

``make test-rename`` runs seeds 1 to 3 on the full build and seeds 4 and 5 on
the small build (``FREELIST_SEEDS``, ``FREELIST_SMALL_SEEDS``).

The testbench was also built with the earlier pre-selection, which offered
one register per bank of four, and run on seed 1. It stopped with errors in
``commit_one_bank`` from the first cycle with four free registers in one
bank, where one register was offered.
