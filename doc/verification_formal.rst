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
they stand after each one, starting from the committed maps. The old register
invariant is one assertion per thread and list entry, and the snapshot
invariant one per checkpoint, file and architectural register.

=======================  ==========================================================================
Invariant                Statement
=======================  ==========================================================================
Stage counts             the window holds at most ``LIMIT`` micro-ops, and the harness's R2 and DS
                         counts match the valid slots of ``gw_rat``
Destinations             in range, one file only, an integer destination never x0 or register 0,
                         and a listed branch holds a valid checkpoint of its own thread
Old registers            the old register of every window and DS entry is the mapping of its
                         architectural register after all older micro-ops, and an R2 slot's the
                         mapping after the window and DS
Speculative maps         ``spec_r`` of each thread equals the maps after its window and DS
In-flight masks          ``inflight_r`` of each thread and file is exactly the destinations of its
                         listed micro-ops, and they are distinct
Checkpoint claims        every valid checkpoint is claimed by exactly one listed branch of its
                         owner, and no free one is claimed
Snapshots                the snapshot of a checkpoint whose branch has left R2 equals the maps
                         after that branch
Allocation masks         the mask of every valid checkpoint, in each file, is exactly the
                         destinations of its owner's micro-ops younger than the branch
Committed maps           in range, distinct, and x0 mapped to register 0
Speculative maps owned   in range, x0 mapped to register 0, and every mapping that differs from the
                         committed one in the thread's in-flight mask
Masks in flight          the mask of every valid checkpoint, in each file, inside its owner's
                         in-flight mask
Pre-selection            valid offers form a prefix of distinct free registers in range, as many
                         as are free up to four
Ownership and shares     the ownership property and the share order of R2, read in the same
                         cycle, because the clocked RTL assertions see the state a cycle late
=======================  ==========================================================================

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
holds. The groups are ids of the model's assertions (``OWNER_STEP_GROUPS``). The
script fails unless every assertion is in exactly one group and every query is
unsat, so a pass of both parts proves every assertion in every reachable state.
Each query is stopped after ``STEP_TIMEOUT`` (1,200 s), and a stopped query is
undecided and fails the target. The model has 105 assertions. Ids 0 to 22 are the window rules of the harness
and the invariants other than old registers and snapshots. Ids 23 to 50 are the
old registers, fourteen list entries per thread (six window, four DS, four R2).
Ids 51 to 82 are the snapshots, sixteen mappings per checkpoint. Ids 83 to 104
are the clocked assertions of ``gw_freelist_file`` and ``gw_rat``.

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
harnesses outside CI. Times are wall times on the shared eight-core machine at a
load of about 25, where each solver gets about a third of a core.

.. table:: ``make formal``, commit 79dfcf4

   ============================  ======================  =======  ==========================  =========
   Task                          Engine                  Depth    Result                      Wall time
   ============================  ======================  =======  ==========================  =========
   ``gw_owner`` bmc              ``abc bmc3``            6 steps  pass                        119 s
   ``gw_owner`` cover            ``smtbmc yices``        8 steps  all 6 cover points reached  39 s
   ``gw_pick_progress`` prove    ``smtbmc yices``        k = 1    proved, unbounded           30 s
   ``gw_ckpt_hold`` prove        ``smtbmc bitwuzla``     k = 1    proved, unbounded           102 s
   ``gw_rob_chain`` bmc          ``abc bmc3``            5 steps  pass                        56 s
   ``gw_poison_live`` bmc        ``abc bmc3``            6 steps  pass                        7 s
   ============================  ======================  =======  ==========================  =========

The whole target took 184 s with two jobs.

The ownership proofs at the proof sizes run outside CI, because none of them
finishes within the time of CI. A whole register lifetime fits in 9 steps, and
ownership is bounded to 6 steps (steps 0 to 5) at the proof sizes, so no bound
covers a lifetime.

.. table:: Ownership bound and lifetime at the proof sizes

   =====================================  ===================  ==============================================  =======
   Make target                            Engine               Result                                          Commit
   =====================================  ===================  ==============================================  =======
   ``formal-gw_owner-life``, 10 steps     ``smtbmc yices``     all 8 cover points reached, both lifetimes in   6f1b656
                                                               step 8, 14 s
   ``formal-gw_owner-deep``, 10 steps     ``abc bmc3``         steps 0 to 5 pass in 5 s, step 6 undecided at   6f1b656
                                                               the 1,200 s limit, so the target fails
   ``formal-gw_owner-base``, 2 steps      ``abc bmc3``         pass in 125 s                                   79dfcf4
   =====================================  ===================  ==============================================  =======

Other engines were run by hand on the ``deep`` task of commit 866dcec, some with
the invariants compiled in as further assertions, and were stopped. None passes
step 6. ``abc bmc3`` and ``smtbmc yices`` were slower with the invariants than
without them.

.. table:: Engines on the ``deep`` task

   ==========================================  ==============================================================
   Engine                                      Result
   ==========================================  ==============================================================
   ``abc bmc3 -c`` (CaDiCaL)                   steps 0 to 5 in 4 s, step 6 undecided after 6 minutes
   ``abc bmc3`` after ``dc2`` and ``scorr``    steps 0 to 5 in 6 s, step 6 undecided after 14 minutes
   ``btor btormc``                             steps 0 to 5 pass, in step 6 the first 8 of 26 assertions pass
                                               (``a_owner_unique`` of the FP file in 97 s), and
                                               ``a_release_once`` of the FP file is undecided after 7 minutes
   ``smtbmc yices``                            steps 0 to 5 pass, step 6 undecided after 7 minutes (commit
                                               79dfcf4)
   ``smtbmc bitwuzla``, with the invariants    steps 0 to 3 in 22 s, step 4 in 256 s, step 5 undecided after
                                               2 minutes
   ``smtbmc yices``, with the invariants       steps 0 to 2 in 3 s, step 3 undecided after 5 minutes
   ``abc bmc3``, with the invariants           steps 0 to 2 in 1 s, step 3 in 14 s, step 4 undecided after 1
                                               minute
   ==========================================  ==============================================================

Each id of ``make formal-owner-steps`` below was asked as a query of its own,
with ``STEP_FILTER`` of the script and the limit given, so the target has not
been run in one piece. The models of commits 174b3b1 and 8db2dc4 equal that of
commit 866dcec apart from source line numbers, except the one marked [#]_, and
``formal/gw_owner.sv`` and the RTL it reads are unchanged since commit 866dcec.
Ownership is proved unbounded at the proof sizes only when every id is unsat,
and it is not proved. No query is sat, so no counterexample to induction has
been found, and every id still open is undecided at its limit.

.. table:: Induction step of ``make formal-owner-steps`` at the proof sizes, bitwuzla

   ==========  ==================================================  ====================================  =======
   Ids         Assertions                                          Result                                Commit
   ==========  ==================================================  ====================================  =======
   0 to 4      window rules, shares of R2                          each unsat, 38 s to 53 s              8db2dc4
   5           committed maps distinct (``cmt_dup``)               undecided at the 1,200 s limit        866dcec
   6           integer ownership (``owner_bad``)                   undecided at the 1,200 s limit        866dcec
   7           FP ownership (``owner_bad``)                        undecided at the 1,200 s limit        866dcec
   8 to 10     pre-selection in range, prefix and supply           each unsat, 13 s to 27 s              866dcec
   11, 12      stage counts, destinations                          unsat, 58 s and 71 s                  8db2dc4
   13          speculative maps                                    unsat in 121 s                        866dcec
   14          integer in-flight masks                             undecided at the 1,200 s limit        866dcec
   15          FP in-flight masks                                  undecided at the 1,200 s limit        866dcec
   16          checkpoint claims                                   unsat in 16 s                         866dcec
   17, 18      allocation masks, integer and FP                    each undecided at the 300 s limit     866dcec
   19, 20      committed and speculative maps in range             unsat, 15 s and 17 s                  866dcec
   21          speculative maps owned                              undecided at the 300 s limit          866dcec
   22          masks in flight                                     unsat in 16 s                         866dcec
   23 to 36    old registers of thread 0                           unsat in 748 s                        174b3b1
   37 to 50    old registers of thread 1                           unsat in 1,109 s                      174b3b1
   51 to 82    snapshots, in groups of four                        all unsat, 127 s to 235 s each        8db2dc4
   83 to 104   clocked RTL assertions, except 88 and 96            each unsat, 13 s to 21 s              866dcec
   88          ``a_release_once`` of the FP file                   undecided at the 300 s limit          866dcec
   96          ``a_release_once`` of the integer file              undecided at the 1,200 s limit        866dcec
   ==========  ==================================================  ====================================  =======

.. [#] Ids 23 to 36 ran with the lifetime observer compiled in, which drives
   nothing that the assertions read.

.. table:: ``make formal-owner-pdr``, ``abc pdr`` under a limit of 1,200 s

   ==========  ==============================================  =======
   Task        Result                                          Commit
   ==========  ==============================================  =======
   ``pdr``     undecided at the limit, 14 of the 105 outputs   2f122ed
               proved
   ``pdrown``  undecided at the limit in frame 7, neither      2f122ed
               output proved
   ==========  ==============================================  =======
