Formal verification
===================

SymbiYosys proves the bookkeeping invariants of the engine at small sizes. Each
proof drives one or two units from free inputs that a harness module in
``formal/`` shapes into legal traffic. Every assumption of a harness about the
units it stands in for is also a concurrent assertion that runs in every
top-level simulation, so a behavior of the real neighbors that a proof does not
cover stops a test.

Yosys reads the RTL with ``read_slang``, which takes immediate assertions and
clocked assertions of one expression. The RTL assertions of ``gw_freelist`` and
``gw_rat`` have that form and are proved with the harness. Other units use
implications, so their harnesses read them with ``SYNTHESIS`` defined and
restate the checked property as immediate assertions.

Every harness runs the small build (``rtl/cfg/small``) except the ownership
proofs, which read their own configuration header (``formal/cfg/gw_cfg.svh``),
the small build with two checkpoints and a window of six micro-ops per thread.
Rename and commit width stay at four, because ``gw_pkg`` fixes them for every
build.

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
registers, so 9 integer and 8 FP registers are free, and two threads with six
micro-ops each can hold 12 destinations, so both free lists can run empty. Note
that these proofs cover no state with more than six micro-ops of one thread in
flight or more than two checkpoints. Such states are checked only by the bounded
proof on the small build.

Properties
----------

=====================  ============================================  ==============================  ============================
Property               Statement                                     Harness                         Simulation check
=====================  ============================================  ==============================  ============================
Register ownership     Every physical register of each file is       ``formal/gw_owner.sv``          ``a_owner_unique`` of
                       exactly one of free (pre-selected included),                                  ``gw_freelist_file``
                       mapped in some committed map (integer
                       register 0 included) or in one thread's
                       in-flight mask.
Checkpoint holding     Every checkpoint is free or held by exactly   ``formal/gw_ckpt_hold.sv``      ``a_ckpt_held`` and
                       one thread, whose branch that took it is                                      ``a_owner_ckpt_step`` of
                       still in flight and unresolved or resolved                                    ``gw_owner_sva``
                       as a mispredict.
Reorder buffer chains  Every row is free or on exactly one thread's  ``formal/gw_rob_chain.sv``      ``a_rob_row_owned_once`` and
                       chain. Each chain of a bank runs from the                                     ``a_rob_chain_in_order`` of
                       head through the thread's live sequence                                       ``gw_rob_sva``
                       numbers of that bank, four apart, and ends
                       at the tail.
Live poison            Every poison bit of a delay-line stage, a     ``formal/gw_poison_live.sv``    ``a_poison_live`` of
                       delayed broadcast and a selected load names                                   ``gw_sched_ready``,
                       a live shadow slot.                                                           ``gw_sched_delay`` and
                                                                                                     ``gw_busy``,
                                                                                                     ``a_poison_names_live_slot``
                                                                                                     of ``gw_top_sva``
Head progress          An entry that requests on its port in every   ``formal/gw_pick_progress.sv``  ``a_head_progress`` of
                       cycle is granted within ``SCHED_ENTRIES -                                     ``gw_top_sva``
                       1`` cycles.
=====================  ============================================  ==============================  ============================

Register ownership harness
--------------------------

``formal/gw_owner.sv`` runs ``gw_rat`` and ``gw_freelist`` connected as in
``gw_top``. It stands in for ``gw_acct``, ``gw_rob`` and ``gw_flush`` with its
own checkpoint table and a window per thread of the dispatched micro-ops in
program order, a shift register with the oldest micro-op in entry 0. Free inputs
choose the shares of each rename group, the destinations and checkpoints each
slot asks for, the commit count of each thread and the recovery events. The
harness generates only the traffic below. Each rule is checked in simulation by
the named assertion of ``dv/sva/gw_owner_sva.sv``, which is bound into
``gw_top`` and keeps the same window.

* A rename group holds a prefix of slots in at most two shares, the first share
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
  the commit decide stage but leaves the window a cycle later.
* Commit takes the oldest dispatched micro-ops of at most two threads in program
  order, the first thread's before the second's, with the destination,
  architectural register and old register written at DS, and never passes a
  branch that still holds its checkpoint (``a_owner_commit``,
  ``a_owner_commit_order``).
* A mispredict names a dispatched, uncommitted branch of its thread that still
  holds its checkpoint, and the thread's restore port names the same checkpoint
  (``a_owner_mispredict``, ``a_owner_restore``).
* A checkpoint becomes valid only when a slot takes it, with that slot's thread
  as owner. It is freed by a full flush of its owner, by a mispredict of its own
  or an older branch, or by the resolution of its dispatched branch, and by
  nothing else (``a_owner_ckpt_step``).
* A full flush may come in any cycle, with commits of the same thread in that
  cycle.

For induction the harness adds the invariants below (``GW_OWNER_INVARIANTS``),
each an immediate assertion proved with the rest. They list every micro-op of a
thread in age order, the window first, then DS, then R2, and carry the maps as
they stand after each one, starting from the committed maps. Most invariants are
written as many small assertions, one per register, list entry or mapping, as the
table gives, because the solvers decide no induction step of the whole vectors
within 20 minutes. Each assertion sits in a named generate block (for example
``g_mask[1].g_fp[7].a_younger``), and the induction queries are grouped by those
names.

=======================  ==========================================================  ====================================
Invariant                Statement                                                   Assertions
=======================  ==========================================================  ====================================
Stage counts             the window holds at most ``LIMIT`` micro-ops, and the       ``a_count``
                         harness's R2 and DS counts match the valid slots of
                         ``gw_rat``
Destinations             in range, one file only, an integer destination never x0    ``a_item``
                         or register 0, and a listed branch holds a valid
                         checkpoint of its own thread
Old registers            the old register of every window and DS entry is the        ``g_old[t].g_entry[i].a_old``, one
                         mapping of its architectural register after all older       per thread and list entry
                         micro-ops, and an R2 slot's the mapping after the window
                         and DS
Speculative maps         ``spec_r`` of each thread equals the maps after its window  ``a_spec``
                         and DS
In-flight members        a register is in the in-flight mask of a thread exactly     ``g_thread[t].g_int[r].a_member``
                         when a listed micro-op of that thread has it as             and ``g_fp``, one per thread, file
                         destination                                                 and register
Distinct destinations    no listed destination repeats an older one of the same      ``g_thread[t].g_entry[i].a_repeat``,
                         thread and file                                             one per thread and list entry
Checkpoint claims        every valid checkpoint is claimed by exactly one listed     ``a_claim``
                         branch of its owner, and no free one is claimed
Snapshots                the snapshot of a checkpoint whose branch has left R2       ``g_snap[k].g_areg[a].a_int`` and
                         equals the maps after that branch                           ``a_fp``, one per mapping
Allocation masks         a register is in the mask of a valid checkpoint exactly     ``g_mask[k].g_int[r].a_younger``
                         when a micro-op of its owner younger than the branch has    and ``g_fp``, one per checkpoint,
                         it as destination                                           file and register
Maps owned               every mapping after a list entry equals the committed one   ``g_thread[t].g_entry[i].a_map_owned``
                         or is in the thread's in-flight mask                        one per thread and list entry
Maps distinct            the maps after a list entry map no two architectural        ``g_thread[t].g_entry[i].a_map_inject``
                         registers of a file to one register                         one per thread and list entry
Committed maps           in range, x0 mapped to register 0, and no register named    ``a_cmt_range``, ``a_cmt_fp_range``,
                         by two committed mappings or, for integer register 0, by    ``a_cmt_unique`` and
                         any mapping but x0                                          ``g_int_reg[r].a_cmt``, ``g_fp_reg``
Ownership per register   each register is exactly one of free, mapped in a           ``g_int_reg[r].a_owner`` and
                         committed map or in one in-flight mask                      ``g_fp_reg``, one per register
Speculative maps owned   in range, x0 mapped to register 0, and every mapping that   ``a_spec_range``, ``a_spec_owned``
                         differs from the committed one in the thread's in-flight
                         mask
Masks in flight          the mask of every valid checkpoint, in each file, inside    ``a_mask_inflight``
                         its owner's in-flight mask
Pre-selection            valid offers form a prefix of distinct free registers in    ``a_pre_range``, ``a_int_pre``,
                         range, as many as are free up to four                       ``a_fp_pre``
Ownership and shares     the ownership property and the share order of R2, read in   ``a_int_owner``, ``a_fp_owner``,
                         the same cycle, because the clocked RTL assertions see      ``a_r2_shares``
                         the state a cycle late
=======================  ==========================================================  ====================================

In the assertion names ``t`` is the thread, ``i`` the list entry (0 to 5 the
window, 6 to 9 DS, 10 to 13 R2), ``k`` the checkpoint, ``r`` the register and
``a`` the architectural register. The in-flight and allocation mask invariants
state exactly what a comparison of whole vectors with a count of destinations
would, in one assertion per bit and one per entry. The per-register ownership
and committed map invariants state the ownership property and ``cmt_dup`` of
``gw_rat`` for one register each. The maps distinct invariant follows from the
others in the same cycle, and it is written out because the solvers need it as
an assumption.

The committed maps and the last four invariants are stated on engine signals
only, and every top-level simulation checks them too. The harness reads the
checks that ``gw_rat`` and ``gw_freelist_file`` compute for their own assertions
(``r2_shares_ok``, ``cmt_dup``, ``owner_bad``, ``pre_bad`` and
``supply_short``) and adds the range checks, which those units leave out. The
range checks and the invariants of speculative maps owned and masks in flight
are the assertions of ``gw_rename_sva``.

``make formal-owner-prove`` is the unbounded proof at the proof sizes. The
``base`` task checks every assertion, the invariants included, in the first two
cycles from reset. ``make formal-owner-steps`` then runs the induction step at
k = 1 (``formal/gw_step_check.sh``). It writes the SymbiYosys model with the
passes of ``smtbmc`` and asks bitwuzla, for each group of assertions, whether
any of them can fail in a cycle that follows a cycle in which every assertion
holds. ``OWNER_STEP_GROUPS`` names the groups by patterns on the assertion names,
each with the number of assertions asked in one query. The model has 472
assertions in 65 queries.

Eight of the queries also assume parts of the invariants in the second cycle.
The four queries of the maps distinct invariants and those of ``a_int_owner``,
``a_fp_owner`` and ``a_cmt_unique`` assume the parts listed in ``OWNER_PARTS``
(in-flight members, distinct destinations, destinations, committed maps and
ownership per register). The query of ``a_spec_owned`` assumes the speculative
maps and maps owned invariants. Every assumed part is proved by a query that assumes
nothing in the second cycle, and the script fails a group that assumes a part
with assumptions of its own. If every assertion holds in one cycle, the parts
therefore hold in the next by their own queries, and the rest by theirs.

The script first asks the query without a goal, which must be sat, so that
assertions which contradict each other or the assumptions cannot make every
step unsat. It fails unless every assertion is in exactly one group and every
query is unsat, so a pass of both parts proves every assertion in every
reachable state. Each query is stopped after ``STEP_TIMEOUT`` (1,200 s), and a stopped
query is undecided and fails the target.

``make formal-owner-pdr`` runs ``abc pdr`` on two models at the proof sizes.
The ``pdr`` task holds every assertion with the invariants, and the ``pdrown``
task only the ``a_owner_unique`` assertions of both files, without the
invariants, so that the engine must find its own strengthening. A proof of
either model holds on its own, because every assertion that it leaves out is
removed and none becomes an assumption.

With ``GW_OWNER_LIFE`` the harness follows the first integer register that slot
0 takes after reset, through allocation in R1, dispatch, the committed map, the
free list and a second allocation. It also notes a checkpoint taken by the same
thread after the allocation and a mispredict of that thread before the second
allocation. The ``life`` task covers both lifetimes, with and without the
restore. Each is reached in step 8, so a whole lifetime spans steps 0 to 8. The
clocked assertions of ``gw_freelist_file`` see the state of the cycle before, so
a bound of 10 steps (steps 0 to 9) checks ownership in every state of such a
lifetime. The ``deep`` task is that bound. It runs ``abc bmc3`` under a limit of
20 minutes, and only in its own target (``make formal-owner-deep``, with the
``life`` task), because it does not finish within that limit.

Other harnesses
---------------

``formal/gw_ckpt_hold.sv`` runs ``gw_acct_ckpt`` alone, with each thread's
window kept as a head and a next sequence number and a record of every branch
given a checkpoint. Resolutions and mispredicts name recorded branches, a full
flush empties the window, and commit never passes a recorded branch.

``formal/gw_rob_chain.sv`` runs ``gw_rob`` alone. Each rename slot takes the
next sequence number of its thread and an offered row of its bank, and reaches
DS two cycles later unless its thread is flushed. A mispredict names a
dispatched branch that has not reached the commit decide stage.

``formal/gw_poison_live.sv`` runs ``gw_replay`` and ``gw_sched_delay``. The LSU
reports exactly one status four cycles after each load issue, and the poison of
a selected load is a subset of the live slots of older loads of its thread,
closed over their own poison.

``formal/gw_pick_progress.sv`` runs the age matrix and picker of one port.
Entries are written only when free and request only while valid, and a granted
entry does not request again until it is written anew.

``dv/sva/gw_sva.f`` lists the bind modules, which both top-level builds compile,
so every top-level test runs them. ``gw_owner_sva`` keeps the ownership window
from the DS slots, the commit port and the flush, and checks the harness
assumptions and checkpoint holding against it. ``gw_rename_sva`` checks the map
ranges, speculative mappings in flight, offers in range and masks in flight.
``gw_rob_sva`` checks the reorder buffer chains, and ``gw_top_sva`` live poison
and head progress within ``HEAD_BOUND`` (260 cycles in the small build, 2,052 in
the full build). ``make test-top-small`` passed all 12 runs with these checks on
commit 05d364f.

Results
-------

``make formal`` runs the tasks below, two at a time (``FORMAL_JOBS``), each
under the time limit of its ``.sby`` file. A failed, undecided or timed-out task
fails the target. ``make formal-cover`` reaches the cover points of the unit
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

Register ownership is proved unbounded at the proof sizes by ``make
formal-owner-prove``, which runs outside CI because it takes about 48 minutes on
two cores. On commit 7b33496 the base case passed all 472 assertions in 2 steps
with ``abc bmc3`` in 47 s, and the induction step below was unsat for every
query. The proof holds
at 2 threads, 24 registers per file, 2 checkpoints and a window of six micro-ops
per thread, and it covers every state reachable from reset under the rules of
the harness.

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

The query without a goal was sat in 36 s. The 65 queries took 5,523 s of solver
time, and ``make formal-owner-prove FORMAL_JOBS=2`` took 2,864 s in all, the
base case included. The single invariants are ``a_r2_shares``, ``a_pre_range``,
``a_int_pre``, ``a_fp_pre``, ``a_count``, ``a_item``, ``a_spec``, ``a_claim``,
``a_cmt_range``, ``a_cmt_fp_range``, ``a_spec_range`` and ``a_mask_inflight``.

The bounded targets below are kept for their own sake. A whole register lifetime
fits in 9 steps, and the ``deep`` bound stops at 6 steps (steps 0 to 5), so the
bounded proof alone covers no lifetime at the proof sizes.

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

The ``pdr`` result is that of the earlier form of the invariants, with whole
vectors in 105 assertions, and that task has not been run on the split form.
The ``pdrown`` model holds no invariants and is unchanged apart from the
assertion names.
