Formal verification
===================

SymbiYosys proves the bookkeeping invariants of the engine on the small build
(two threads, 24 registers per file, 16 reorder buffer entries, four
checkpoints, ten shadow slots). Each proof drives one or two units from free
inputs that a harness module in ``formal/`` shapes into legal traffic. What a
harness assumes about the units it stands in for is written down below, and
every such assumption is also a concurrent assertion that runs in every
top-level simulation, so a behavior of the real neighbors that a proof does
not cover stops a test.

Yosys reads the RTL with ``read_slang``, which takes immediate assertions and
clocked assertions of one expression. The RTL assertions of ``gw_freelist``
and ``gw_rat`` have that form and are proved with the harness. Other units use
implications, so their harnesses read them with ``SYNTHESIS`` defined and
restate the checked property as immediate assertions.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 18 40 20 22

   * - Property
     - Statement
     - Harness
     - Simulation check
   * - Register ownership
     - Every physical register of each file is exactly one of free
       (pre-selected included), mapped in some committed map (integer
       register 0 included) or in one thread's in-flight mask.
     - ``formal/gw_owner.sv``
     - ``a_owner_unique`` of ``gw_freelist_file``
   * - Checkpoint holding
     - Every checkpoint is free or held by exactly one thread, whose branch
       that took it is still in flight and unresolved or resolved as a
       mispredict.
     - ``formal/gw_ckpt_hold.sv``
     - ``a_ckpt_held`` and ``a_owner_ckpt_step`` of ``gw_owner_sva``
   * - Reorder buffer chains
     - Every row is free or on exactly one thread's chain. Each chain of a
       bank runs from the head through the thread's live sequence numbers of
       that bank, four apart, and ends at the tail, so it is acyclic and in
       age order.
     - ``formal/gw_rob_chain.sv``
     - ``a_rob_row_owned_once`` and ``a_rob_chain_in_order`` of
       ``gw_rob_sva``
   * - Live poison
     - Every poison bit of a delay-line stage, a delayed broadcast and a
       selected load names a live shadow slot.
     - ``formal/gw_poison_live.sv``
     - ``a_poison_live`` of ``gw_sched_ready``, ``gw_sched_delay`` and
       ``gw_busy``, ``a_poison_names_live_slot`` of ``gw_top_sva``
   * - Head progress
     - An entry that requests on its port in every cycle is granted within
       ``SCHED_ENTRIES - 1`` cycles. In simulation, the head of an unparked
       thread that is not flushing issues within ``HEAD_BOUND`` cycles of
       becoming the head or of a cancel, unless it is a missed load.
     - ``formal/gw_pick_progress.sv``
     - ``a_head_progress`` of ``gw_top_sva``

Harnesses and their assumptions
-------------------------------

Register ownership
~~~~~~~~~~~~~~~~~~

``formal/gw_owner.sv`` runs ``gw_rat`` and ``gw_freelist`` connected as in
``gw_top``. It stands in for ``gw_acct``, ``gw_rob`` and ``gw_flush`` with its
own checkpoint table and a window per thread of the dispatched micro-ops in
program order. Free inputs choose the shares of each rename group, the
destinations and checkpoints each slot asks for, the commit count of each
thread and the recovery events. The window holds up to ``ROB_ENTRIES +
COMMIT_WIDTH`` micro-ops per thread, because an entry leaves the reorder
buffer at the commit decide stage but leaves the window one cycle later at the
apply stage.

The harness generates only the traffic below. Each rule is checked in
simulation by the named assertion of ``dv/sva/gw_owner_sva.sv``, which is bound
into ``gw_top`` and keeps the same window, fed from the DS slots, the commit
port and the flush.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Assumption
     - Checked by
   * - A rename group holds a prefix of slots in at most two shares, the first
       share before the second and on another thread, and no slot of a thread
       in its flush cycle.
     - ``a_owner_r1_shares``
   * - The n-th slot with an integer (FP) destination takes the n-th valid
       pre-selected register of that file and names that offer. An integer
       destination x0 takes no register, and no slot takes registers of both
       files.
     - ``a_owner_r1_offers``
   * - A slot takes only a free checkpoint, and no checkpoint is taken twice
       in one group.
     - ``a_owner_r1_ckpt``
   * - A thread holds at most ``ROB_ENTRIES + COMMIT_WIDTH`` micro-ops from R1
       to the apply stage of commit.
     - ``a_owner_window``
   * - Commit takes the oldest dispatched micro-ops of at most two threads in
       program order, the first thread's before the second's, with the
       destination, architectural register and old register written at DS,
       and never passes a branch that still holds its checkpoint.
     - ``a_owner_commit``, ``a_owner_commit_order``
   * - A mispredict names a dispatched, uncommitted branch of its thread that
       still holds its checkpoint, and the thread's restore port names the
       same checkpoint.
     - ``a_owner_mispredict``, ``a_owner_restore``
   * - A checkpoint becomes valid only when a slot takes it, with that slot's
       thread as owner. It is freed by a full flush of its owner, by a
       mispredict of its own or an older branch, or by the resolution of its
       dispatched branch, and by nothing else.
     - ``a_owner_ckpt_step``
   * - A full flush may come in any cycle, with commits of the same thread in
       that cycle.
     - no check needed

For k-induction the harness adds strengthening invariants, each an immediate
assertion proved with the rest (``GW_OWNER_INVARIANTS``). They list every
micro-op of a thread in age order, the window first, then DS, then R2, and
carry the maps as they stand after each one, starting from the committed maps.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Statement
   * - Stage counts
     - The window holds at most ``ROB_ENTRIES + COMMIT_WIDTH`` micro-ops, and
       the harness's R2 and DS counts match the valid slots of ``gw_rat``.
   * - Destinations
     - A destination is in range, takes one file only, and an integer
       destination is never x0 or register 0.
   * - Old registers
     - The old register of every window and DS entry is the mapping of its
       architectural register after all older micro-ops. An R2 slot's is the
       mapping after the window and DS.
   * - Speculative maps
     - ``spec_r`` of each thread equals the maps after its window and DS.
   * - In-flight masks
     - ``inflight_r`` of each thread and file is exactly the destinations of
       its listed micro-ops, and they are distinct.
   * - Checkpoint claims
     - Every valid checkpoint is claimed by exactly one listed branch of its
       owner, and no free one is claimed.
   * - Snapshots
     - The snapshot of a checkpoint whose branch has left R2 equals the maps
       after that branch.
   * - Allocation masks
     - The mask of every valid checkpoint, in each file, is exactly the
       destinations of its owner's micro-ops younger than the branch.
   * - Committed maps
     - The committed maps are in range, distinct, and map x0 to register 0.
   * - Pre-selection
     - Valid offers form a prefix of distinct free registers in range, as
       many as are free up to four.
   * - Ownership and shares
     - The ownership property and the share order of R2, checked in the same
       cycle, because the clocked RTL assertions see the state a cycle late.

Checkpoint holding
~~~~~~~~~~~~~~~~~~

``formal/gw_ckpt_hold.sv`` runs ``gw_acct_ckpt`` alone. The harness keeps each
thread's window as a head and a next sequence number at most ``ROB_ENTRIES``
apart, and a record of every branch that was given a checkpoint. Branches are
renamed in order with any gaps, up to four per cycle from either thread, on
the offered entries only. A correct resolution names a recorded branch. A
mispredict names a recorded branch of its thread, and the window restarts
after it. A full flush empties the thread's window. Commit never passes a
recorded branch. The property compares the table with the records.

Reorder buffer chains
~~~~~~~~~~~~~~~~~~~~~

``formal/gw_rob_chain.sv`` runs ``gw_rob`` alone. The harness keeps the next
sequence number of each thread as ``gw_acct`` does, gives each rename slot the
next sequence number of its thread and an offered row of its bank, and sends
every slot to DS two cycles later unless its thread is flushed. Completions
are free (``gw_rob`` ignores those that name no live entry). A mispredict
names a dispatched branch with a checkpoint that has not reached the commit
decide stage, and the thread's next sequence number restarts after it. A full
flush sets it to the head after that cycle's commits. Flush pending is free
and always raised in the flush cycle, as ``gw_flush`` asserts.

Live poison
~~~~~~~~~~~

``formal/gw_poison_live.sv`` runs ``gw_replay`` and ``gw_sched_delay``
together. The LSU reports exactly one status four cycles after each load
issue. A load is selected only into a free shadow slot. The poison of a
selected load or a delayed write is a subset of the live slots of older loads
of its own thread, closed over the poison those loads carried, which is what
the scheduler's wakeup union gives. A load's broadcast carries its own slot.
Sequence numbers of a thread stay within ``ROB_ENTRIES`` of a base taken at
reset, so the modulo age compare is defined.

Head progress
~~~~~~~~~~~~~

``formal/gw_pick_progress.sv`` runs the age matrix and picker
``gw_sched_age`` of one port, which decides when the head of a thread is
selected. Entries are written only when free, several per cycle with the
higher index younger, and request only while valid. An entry that is granted
has issued, and the harness keeps it from requesting again until it is
released and written anew, which is what an execution model that completes
every issued micro-op gives. The property is that an entry requesting in every
cycle is granted within ``SCHED_ENTRIES - 1`` cycles of waiting, one for each
older entry. The whole head of a thread in the engine, with dispatch, operand
wakeup, the unit busy inputs, the result-bus reservation and cancels, is
checked only in simulation (``a_head_progress``).

Simulation checks
-----------------

``dv/sva/gw_sva.f`` lists the bind modules, and both top-level builds compile
them with the RTL, so every top-level test runs them with assertions on.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Module
     - Bound into
     - Content
   * - ``gw_owner_sva``
     - ``gw_top``
     - a window of dispatched micro-ops per thread, fed from the DS slots,
       the commit port and the flush, and the assumptions of the ownership
       harness checked against it, with the checkpoint holding property
   * - ``gw_rob_sva``
     - ``gw_rob``
     - the chain property of the reorder buffer, read from its entry array,
       heads, tails and sequence numbers
   * - ``gw_top_sva``
     - ``gw_top``
     - live poison on the issue ports, the wakeup buses and the DS lookups,
       and head progress

An issue leaves the engine a cycle after its select, so an issue whose poison
meets ``o_spec_cancel`` of that cycle is dropped by the execution units and is
left out of the poison check. The progress bound is ``HEAD_BOUND = 4 + 32 *
SCHED_ENTRIES`` cycles (260 in the small build, 2,052 in the full build): four
cycles from R1 to the first select, and for each other scheduler entry at most
32 cycles of the port, which covers a DIV or FDIV behind the unit busy of the
testbench models (24 cycles at most) and the two-cycle gap after it. A head
that has issued waits on its execution unit, and a missed load at the head on
its fill, so neither is counted until a cancel returns it to waiting.

``make test-top-small`` passed all 12 runs with these checks on commit
516596b. The full build has not been run with them (``make test-top-smoke``,
``make test-top-random``).

Results
-------

``make formal`` runs the tasks below, two at a time (``FORMAL_JOBS``), each
under the time limit of its ``.sby`` file. A failed, undecided or timed-out
task fails the target. ``make formal-cover`` reaches the cover points of the
unit harnesses outside CI. The unbounded proofs of ownership and checkpoint
holding do not close within the time of CI and have their own targets
(``make formal-owner-prove``, ``make formal-ckpt-prove``), listed in
:doc:`known_issues`.

.. list-table:: ``make formal``
   :header-rows: 1
   :widths: 24 20 14 20 22

   * - Task
     - Engine
     - Depth
     - Result
     - Wall time (process time)
   * - ``gw_owner`` bmc
     - ``abc bmc3``
     - 6 steps
     - pass
     - 156 s (102 s)
   * - ``gw_owner`` cover
     - ``smtbmc yices``
     - 8 steps
     - all 6 cover points reached
     - 91 s (63 s)
   * - ``gw_pick_progress`` prove
     - ``smtbmc yices``, k-induction
     - k = 1
     - proved, unbounded
     - 26 s (15 s)
   * - ``gw_ckpt_hold`` bmc
     - ``abc bmc3``
     - 7 steps
     - pass
     - 28 s (20 s)
   * - ``gw_rob_chain`` bmc
     - ``abc bmc3``
     - 5 steps
     - pass
     - 55 s (39 s)
   * - ``gw_poison_live`` bmc
     - ``abc bmc3``
     - 6 steps
     - pass
     - 17 s (8 s)

The whole target took 206 s of wall time with two jobs on the shared
machine, on commit 5c45f37. The runs below set the depths and limits. They
ran on earlier states of the same harnesses, and their times are wall times on
eight cores shared with a soak and other builds, at a load of about 22, so the
solvers had a small share of a core.

.. list-table:: Deeper and unbounded runs
   :header-rows: 1
   :widths: 24 26 50

   * - Proof
     - Engine
     - Outcome
   * - Ownership, window of eight, no strengthening
     - ``abc pdr``
     - not converged, frame 6 after about 5 minutes, stopped
   * - Ownership, window of 16, strengthened
     - ``smtbmc yices``, k = 1
     - base case passed, induction step undecided after 12 minutes, stopped
   * - Ownership, window of 32 (``make formal-owner-prove``)
     - ``smtbmc yices``, k = 1
     - base case passed, induction step undecided after 50 minutes, stopped
   * - Checkpoint holding
     - ``abc pdr``
     - not converged, frame 12 after 9 minutes, stopped
   * - Checkpoint holding (``make formal-ckpt-prove``)
     - ``smtbmc yices``, k = 2
     - base case passed, induction step undecided after 5 minutes, stopped
   * - Checkpoint holding
     - ``abc bmc3``
     - 9 steps pass in 279 s, stopped in the tenth
   * - Reorder buffer chains
     - ``abc bmc3``
     - 5 steps pass, the sixth not finished within the 5-minute run
   * - Live poison
     - ``abc bmc3``
     - 6 steps pass in 12 s, the seventh not finished in 2.5 minutes

Earlier induction runs of the ownership harness gave counterexamples from
unreachable states, which set the last two rows of the invariant table: a
pre-selected register number out of range, and R2 shares and committed maps
that the clocked RTL assertions only constrain a cycle later.

The ownership bounded proof was failing before this harness was changed. A
slot of ``r1_slot_t`` names the pre-selection entry it took (``offer``) since
the R1 grant was rewritten, and the harness left it free, so
``a_take_free`` failed at step 2.
