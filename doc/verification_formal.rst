Formal verification
===================

SymbiYosys proves the bookkeeping invariants of the engine at small sizes. Each
proof drives one or two units from free inputs that a harness module in
``formal/`` shapes into legal traffic. Every assumption that a harness makes
about the units it stands in for is also a concurrent assertion in every
top-level simulation, so a behavior of the real neighbors outside a proof stops
a test.

Yosys reads the RTL with ``read_slang``, which takes immediate assertions and
clocked assertions of one expression. The RTL assertions of ``gw_freelist`` and
``gw_rat`` have that form and are proved as they stand. Other units assert
implications, so their harnesses read them with ``SYNTHESIS`` defined and
restate the property as immediate assertions.

Every harness runs the small build (``rtl/cfg/small``) except the ownership
proofs, which read ``formal/cfg/gw_cfg.svh``. Rename and commit width stay at
four in both, because ``gw_pkg`` fixes them for every build.

=================================  ===========  =====================
Size                               Small build  Ownership proof sizes
=================================  ===========  =====================
Threads                            2            2
Architectural registers per file   8            8
Physical registers per file        24           24
Checkpoints                        4            2
Ownership window per thread        20           6
Reorder buffer, scheduler entries  16, 8        16, 8 (not used)
=================================  ===========  =====================

The ``bmc`` and ``cover`` tasks of ``formal/gw_owner.sby`` run the small build.
The ``base``, ``prove``, ``pdr``, ``pdrown``, ``deep`` and ``life`` tasks and
the induction steps run the proof sizes. Two checkpoints are the fewest that
``gw_pkg`` can index. After reset each thread maps seven integer and eight FP
registers, leaving 9 integer and 8 FP registers free, and two threads of six
micro-ops can hold 12 destinations, so both free lists can run empty. Note that
states with more than six micro-ops of one thread in flight or more than two
checkpoints are checked only by the bounded proof on the small build.

Properties
----------

=====================  ===================================================================  ==============================  ======================================
Property               Statement                                                            Harness                         Simulation check
=====================  ===================================================================  ==============================  ======================================
Register ownership     Every physical register of each file is exactly one of free          ``formal/gw_owner.sv``          ``a_owner_unique`` of
                       (pre-selected included), mapped in some committed map (integer                                       ``gw_freelist_file``
                       register 0 included) or in one thread's in-flight mask.
Checkpoint holding     Every checkpoint is free or held by exactly one thread, whose        ``formal/gw_ckpt_hold.sv``      ``a_ckpt_held`` and
                       branch that took it is still in flight and unresolved or resolved                                    ``a_owner_ckpt_step`` of
                       as a mispredict.                                                                                     ``gw_owner_sva``
Reorder buffer chains  Every row is free or on exactly one thread's chain. Each chain of a  ``formal/gw_rob_chain.sv``      ``a_rob_row_owned_once`` and
                       bank runs from the head through the thread's live sequence numbers                                   ``a_rob_chain_in_order`` of
                       of that bank, four apart, and ends at the tail.                                                      ``gw_rob_sva``
Live poison            Every poison bit of a delay-line stage, a delayed broadcast and a    ``formal/gw_poison_live.sv``    ``a_poison_live`` of ``gw_sched_ready``,
                       selected load names a live shadow slot.                                                              ``gw_sched_delay`` and ``gw_busy``,
                                                                                                                            ``a_poison_names_live_slot`` of
                                                                                                                            ``gw_top_sva``
Head progress          An entry that requests on its port in every cycle is granted within  ``formal/gw_pick_progress.sv``  ``a_head_progress`` of ``gw_top_sva``
                       ``SCHED_ENTRIES - 1`` cycles.
=====================  ===================================================================  ==============================  ======================================

Register ownership harness
--------------------------

``formal/gw_owner.sv`` runs ``gw_rat`` and ``gw_freelist`` connected as in
``gw_top``. It stands in for ``gw_acct``, ``gw_rob`` and ``gw_flush`` with its
own checkpoint table and, per thread, a shift register of the dispatched
micro-ops with the oldest in entry 0. Free inputs choose the shares of each
group, the destinations and checkpoints of each slot, the commit count of each
thread and the recovery events. The harness generates only the traffic below,
and ``dv/sva/gw_owner_sva.sv``, bound into ``gw_top`` with the same window,
checks each rule in simulation with the named assertion.

* A rename group holds a prefix of slots in at most two shares, the first
  before the second and on another thread, and no slot of a thread in its flush
  cycle (``a_owner_r1_shares``).
* The n-th slot with an integer (FP) destination takes the n-th valid
  pre-selected register of that file and names that offer. An integer
  destination x0 takes no register, and no slot takes registers of both files
  (``a_owner_r1_offers``).
* A slot takes only a free checkpoint, and no checkpoint is taken twice in one
  group (``a_owner_r1_ckpt``).
* A thread holds at most ``LIMIT`` micro-ops from R1 to the apply stage of
  commit (``a_owner_window``). In the small build ``LIMIT`` is
  ``ROB_ENTRIES + COMMIT_WIDTH``, because an entry leaves the reorder buffer at
  the decide stage but leaves the window a cycle later.
* Commit takes the oldest dispatched micro-ops of at most two threads in program
  order, the first thread's before the second's, with the destination,
  architectural register and old register written at DS, and never passes a
  branch that still holds its checkpoint (``a_owner_commit``,
  ``a_owner_commit_order``).
* A mispredict names a dispatched, uncommitted branch of its thread that still
  holds its checkpoint, and the restore port of the thread names the same
  checkpoint (``a_owner_mispredict``, ``a_owner_restore``).
* A checkpoint becomes valid only when a slot takes it, owned by that slot's
  thread. It is freed only by a full flush of its owner, a mispredict of its
  own or an older branch, or the resolution of its dispatched branch
  (``a_owner_ckpt_step``).
* A full flush may come in any cycle, with commits of the same thread in that
  cycle.

For induction the harness adds the invariants below (``GW_OWNER_INVARIANTS``),
each an immediate assertion proved with the rest. They list the micro-ops of a
thread in age order (window, then DS, then R2) and carry the maps as they stand
after each one, starting from the committed maps. Most are split into one
assertion per register, list entry or mapping, because the solvers decide no
induction step over whole vectors within 20 minutes. Each assertion sits in a
named generate block (for example ``g_mask[1].g_fp[7].a_younger``), and the
induction queries are grouped by those names.

=======================  =============================================================================  ====================================================
Invariant                Statement                                                                      Assertions
=======================  =============================================================================  ====================================================
Stage counts             the window holds at most ``LIMIT`` micro-ops, and the R2 and DS counts of the  ``a_count``
                         harness match the valid slots of ``gw_rat``
Destinations             in range, one file only, an integer destination never x0 or register 0, and a  ``a_item``
                         listed branch holds a valid checkpoint of its own thread
Old registers            the old register of every window and DS entry is the mapping of its            ``g_old[t].g_entry[i].a_old``
                         architectural register after all older micro-ops, and that of an R2 slot the
                         mapping after the window and DS
Speculative maps         ``spec_r`` of each thread equals the maps after its window and DS              ``a_spec``
In-flight members        a register is in the in-flight mask of a thread exactly when a listed          ``g_thread[t].g_int[r].a_member`` and ``g_fp``
                         micro-op of that thread has it as destination
Distinct destinations    no listed destination repeats an older one of the same thread and file         ``g_thread[t].g_entry[i].a_repeat``
Checkpoint claims        every valid checkpoint is claimed by exactly one listed branch of its owner,   ``a_claim``
                         and no free one is claimed
Snapshots                the snapshot of a checkpoint whose branch has left R2 equals the maps after    ``g_snap[k].g_areg[a].a_int`` and ``a_fp``
                         that branch
Allocation masks         a register is in the mask of a valid checkpoint exactly when a micro-op of     ``g_mask[k].g_int[r].a_younger`` and ``g_fp``
                         its owner younger than the branch has it as destination
Maps owned               every mapping after a list entry equals the committed one or is in the         ``g_thread[t].g_entry[i].a_map_owned``
                         in-flight mask of the thread
Maps distinct            the maps after a list entry map no two architectural registers of a file       ``g_thread[t].g_entry[i].a_map_inject``
                         to one register
Committed maps           in range, x0 mapped to register 0, and no register named by two committed      ``a_cmt_range``, ``a_cmt_fp_range``, ``a_cmt_unique``
                         mappings or, for integer register 0, by any mapping but x0                     and ``g_int_reg[r].a_cmt``, ``g_fp_reg``
Ownership per register   each register is exactly one of free, mapped in a committed map or in one      ``g_int_reg[r].a_owner`` and ``g_fp_reg``
                         in-flight mask
Speculative maps owned   in range, x0 mapped to register 0, and every mapping that differs from the     ``a_spec_range``, ``a_spec_owned``
                         committed one in the in-flight mask of the thread
Masks in flight          the mask of every valid checkpoint, in each file, inside the in-flight mask    ``a_mask_inflight``
                         of its owner
Pre-selection            valid offers form a prefix of distinct free registers in range, as many as     ``a_pre_range``, ``a_int_pre``, ``a_fp_pre``
                         are free up to four
Ownership and shares     the ownership property and the share order of R2, read in the same cycle,      ``a_int_owner``, ``a_fp_owner``, ``a_r2_shares``
                         because the clocked RTL assertions see the state a cycle late
=======================  =============================================================================  ====================================================

In the names ``t`` is the thread, ``i`` the list entry (0 to 5 the window, 6 to
9 DS, 10 to 13 R2), ``k`` the checkpoint, ``r`` the register and ``a`` the
architectural register, and an indexed name stands for one assertion per
index. The split in-flight and allocation mask invariants state exactly what a
comparison of whole vectors with a count of destinations would, and the
per-register committed map invariants state ``cmt_dup`` of ``gw_rat``. The maps
distinct invariant follows from the others in the same cycle and is written out
because the solvers need it as an assumption.

The committed maps and the last four invariants use engine signals only, so
every top-level simulation checks them too. They reuse the checks that
``gw_rat`` and ``gw_freelist_file`` compute for their own assertions
(``r2_shares_ok``, ``cmt_dup``, ``owner_bad``, ``pre_bad``, ``supply_short``)
and add the range checks those units leave out. The range checks and the
speculative maps owned and masks in flight invariants form ``gw_rename_sva``.

``make formal-owner-prove`` runs the ``base`` task, which checks every
assertion, invariants included, in the first two cycles from reset, and then
``make formal-owner-steps``, the induction step at k = 1. For each group of
assertions ``formal/gw_step_check.sh`` asks bitwuzla, on the SymbiYosys model
written with the passes of ``smtbmc``, whether any of them can fail in a cycle
that follows one in which every assertion holds. ``OWNER_STEP_GROUPS`` gives the
groups as patterns on the assertion names, each with the number of assertions
per query. The model has 472 assertions in 65 queries.

Eight queries also assume parts of the invariants in the second cycle. The four
queries of maps distinct and those of ``a_int_owner``, ``a_fp_owner`` and
``a_cmt_unique`` assume the parts in ``OWNER_PARTS`` (in-flight members,
distinct destinations, destinations, committed maps and ownership per
register), and the query of ``a_spec_owned`` assumes speculative maps and maps
owned. Every assumed part is proved by a query that assumes nothing in the
second cycle, and the script fails a group whose assumed part has assumptions
of its own. If every assertion holds in one cycle, the parts therefore hold in
the next by their own queries, and the rest by theirs.

The script first asks the query without a goal, which must be sat, so that
assertions that contradict each other or the assumptions cannot make every step
unsat. It fails unless every assertion is in exactly one group and every query
is unsat, so a pass proves every assertion in every reachable state. A query
stopped after ``STEP_TIMEOUT`` (1,200 s) is undecided and fails the target.

``make formal-owner-pdr`` runs ``abc pdr`` at the proof sizes on the ``pdr``
task, which holds every assertion with the invariants, and on the ``pdrown``
task, which holds only the ``a_owner_unique`` assertions of both files, so the
engine must find its own strengthening. The assertions a model leaves out are
removed, not assumed, so a proof of either holds on its own.

With ``GW_OWNER_LIFE`` the harness follows the first integer register that slot
0 takes after reset through allocation in R1, dispatch, the committed map, the
free list and a second allocation, and notes a checkpoint taken by the thread
after the allocation and a mispredict of the thread before the second
allocation. The ``life`` task covers both lifetimes, with and without the
restore, each reached in step 8. The clocked assertions of ``gw_freelist_file``
see the state of the cycle before, so a bound of 10 steps (0 to 9) checks
ownership in every state of such a lifetime. The ``deep`` task is that bound,
run with ``abc bmc3`` under a limit of 20 minutes. It does not finish within the
limit, so it runs only in ``make formal-owner-deep`` with the ``life`` task.

Other harnesses
---------------

``formal/gw_ckpt_hold.sv`` runs ``gw_acct_ckpt`` alone and keeps, per thread,
a head, a next sequence number and a record of every branch given a
checkpoint. Resolutions and mispredicts name recorded branches, a full flush
empties the window, and commit never passes a recorded branch.

``formal/gw_rob_chain.sv`` runs ``gw_rob`` alone. Each rename slot takes the
next sequence number of its thread and an offered row of its bank, and reaches
DS two cycles later unless its thread is flushed. A mispredict names a
dispatched branch that has not reached the decide stage.

``formal/gw_poison_live.sv`` runs ``gw_replay`` and ``gw_sched_delay``. The LSU
reports exactly one status four cycles after each load issue, and the poison of
a selected load is a subset of the live slots of older loads of its thread,
closed over their own poison.

``formal/gw_pick_progress.sv`` runs the age matrix and picker of one port.
Entries are written only when free and request only while valid, and a granted
entry does not request again until it is written anew.

The bind modules are listed in ``dv/sva/gw_sva.f``. ``gw_owner_sva`` keeps the
ownership window from the DS slots, the commit port and the flush.

``a_head_progress`` of ``gw_top_sva`` counts, for each thread that is unparked
and has no recovery event, the cycles in which its head waits on the engine,
and fails when the count exceeds ``HEAD_BOUND`` (``4 + 32 * SCHED_ENTRIES``,
260 cycles in the small build and 2,052 in the full build). The count is held
at zero while the head has issued, is not cancelled and has no completion
report yet, and while it is complete or a missed load. It does not advance in a
cycle in which the head is a DIV or FDIV kept off its port by the unit busy of
two cycles before. Neither wait is counted, because :doc:`interface` bounds
neither the busy time of a unit nor the delay of a completion. The count also
starts from zero when the head changes. An issue is cancelled when
``o_spec_cancel`` names a bit of its poison or, for a load, its own shadow slot.
For this the module keeps the class, issue state and poison of every reorder
buffer entry from the R1 group, the issue ports, the completion ports, the late
buses and the clear and cancel masks. ``make test-top-directed`` (19 runs) and
``make test-top-small`` (14 runs) passed with these checks on commit 7b5d153.

Results
-------

``make formal`` runs the tasks below two at a time (``FORMAL_JOBS``), each
under the time limit of its ``.sby`` file, and fails on a failed, undecided or
timed-out task. ``make formal-cover`` reaches the cover points of the unit
harnesses outside CI. Times are wall times on the shared eight-core machine.

.. table:: ``make formal FORMAL_JOBS=1``, commit acbc6de

   ============================  ======================  =======  ==========================  =========
   Task                          Engine                  Depth    Result                      Wall time
   ============================  ======================  =======  ==========================  =========
   ``gw_owner`` bmc              ``abc bmc3``            6 steps  pass                        32 s
   ``gw_owner`` cover            ``smtbmc yices``        8 steps  all 6 cover points reached  13 s
   ``gw_pick_progress`` prove    ``smtbmc yices``        k = 1    proved, unbounded           6 s
   ``gw_ckpt_hold`` prove        ``smtbmc bitwuzla``     k = 1    proved, unbounded           28 s
   ``gw_rob_chain`` bmc          ``abc bmc3``            5 steps  pass                        18 s
   ``gw_poison_live`` bmc        ``abc bmc3``            6 steps  pass                        2 s
   ============================  ======================  =======  ==========================  =========

The whole target took 104 s with one job.

``make formal-owner-prove`` runs outside CI because it takes about 48 minutes
on two cores. On commit 7b33496 the base case passed all 472 assertions in 2
steps with ``abc bmc3`` in 47 s, and every query of the induction step below
was unsat, which proves register ownership unbounded at the proof sizes in
every state reachable from reset under the harness rules.

.. table:: Induction step of ``make formal-owner-steps`` at the proof sizes, bitwuzla, commit 7b33496

   ====================================  ==========  =======  =======  ===============
   Group                                 Assertions  Queries  Result   Time per query
   ====================================  ==========  =======  =======  ===============
   window rules                          4           1        unsat    38 s
   single invariants, each alone         12          12       unsat    37 s to 183 s
   old registers                         28          4        unsat    103 s to 132 s
   snapshots                             32          4        unsat    114 s to 174 s
   in-flight members                     96          8        unsat    44 s to 59 s
   distinct destinations                 26          2        unsat    46 s
   maps owned                            28          4        unsat    123 s to 145 s
   allocation masks                      96          8        unsat    53 s to 59 s
   ownership and committed maps per      96          8        unsat    89 s to 129 s
   register
   ``a_release_once``, both files        2           2        unsat    70 s and 72 s
   other ``gw_freelist_file`` and        22          4        unsat    40 s to 44 s
   ``gw_rat`` assertions
   maps distinct, with parts assumed     28          4        unsat    109 s to 371 s
   ``a_spec_owned``, with parts assumed  1           1        unsat    49 s
   ``a_int_owner``, ``a_fp_owner`` and   3           3        unsat    37 s to 42 s
   ``a_cmt_unique``, with parts assumed
   ====================================  ==========  =======  =======  ===============

The query without a goal was sat in 36 s. On commit abcf844, which has the same
harness, ``make formal-owner-prove FORMAL_JOBS=5`` passed again in 1,228 s, with
the base case passing, the query without a goal sat in 38 s and 65 of 65
queries unsat. On 7b33496 the 65 queries took 5,523 s of solver
time, and ``make formal-owner-prove FORMAL_JOBS=2`` took 2,864 s in all, the
base case included. The single invariants are ``a_r2_shares``, ``a_pre_range``,
``a_int_pre``, ``a_fp_pre``, ``a_count``, ``a_item``, ``a_spec``, ``a_claim``,
``a_cmt_range``, ``a_cmt_fp_range``, ``a_spec_range`` and ``a_mask_inflight``.

The ``deep`` bound stops at 6 steps (0 to 5), short of the 9 steps of a
lifetime, so the bounded proof alone covers no lifetime at the proof sizes.

.. table:: Ownership bound and lifetime at the proof sizes

   =====================================  ===================  ==============================================  =======
   Make target                            Engine               Result                                          Commit
   =====================================  ===================  ==============================================  =======
   ``formal-gw_owner-life``, 10 steps     ``smtbmc yices``     all 8 cover points reached, both lifetimes in   6f1b656
                                                               step 8, 14 s
   ``formal-gw_owner-deep``, 10 steps     ``abc bmc3``         steps 0 to 5 pass in 5 s, step 6 undecided at   6f1b656
                                                               the 1,200 s limit, so the target fails
   ``formal-gw_owner-base``, 2 steps      ``abc bmc3``         pass in 47 s                                    7b33496
   =====================================  ===================  ==============================================  =======

.. table:: ``make formal-owner-pdr``, ``abc pdr`` under a limit of 1,200 s

   ==========  ==============================================  =======
   Task        Result                                          Commit
   ==========  ==============================================  =======
   ``pdr``     undecided at the limit, 14 of the 105 outputs   2f122ed
               proved
   ``pdrown``  undecided at the limit in frame 7, neither      2f122ed
               output proved
   ==========  ==============================================  =======

The ``pdr`` row ran with the invariants as whole vectors in 105 assertions and
has not been run on the split form. The ``pdrown`` model holds no invariants
and differs from the present one only in the assertion names.
