gw_acct
=======

``gw_acct`` sizes each thread's share of the rename group, builds the group
(``o_r1``), keeps every thread's occupancy of the capped structures and owns the
checkpoint table. The share sizing is in ``gw_acct_share``, which has no state,
and the checkpoint table is in ``gw_acct_ckpt``.

Share sizing
------------

Every input of the sizing logic is a flop: the queue heads and thread order of
``gw_tsel``, the occupancy registers below, the caps of ``gw_capctl``, the
pre-selected registers of ``gw_freelist``, the pre-selected rows of ``gw_rob``
and the four pre-selected checkpoints. For each thread and each prefix length
n = 1 to 4 of its head entries the demand of every structure is computed in
parallel.

================  ==================================================
Structure         An entry needs one when
================  ==================================================
integer register  destination valid, not FP, not ``x0``
FP register       destination valid and FP
reorder buffer    always, in bank ``(seq_next + k) mod 4``
scheduler         always
load queue        class ``LOAD``
store queue       class ``STORE``
checkpoint        ``ckpt`` set
================  ==================================================

A micro-op with a decode exception needs only its reorder buffer entry and
sequence number. A prefix of length n fits its thread on its own when all of
these hold:

* the thread is uncapped, or ``occ + demand <= cap`` for the integer, FP,
  reorder buffer, scheduler, load queue and store queue caps,
* if entry n-1 requests a checkpoint, the prefix requests no more checkpoints
  than are pre-selected and, for a capped thread, its live checkpoints plus
  those requested are within its checkpoint cap,
* each pool covers the prefix (pre-selected integer and FP registers, free
  scheduler credits, free load and store queue entries, and pre-selected row 0
  in the bank of entry n-1).

``share_max[t]`` is the longest run of valid head entries whose prefixes all
fit. A cap is checked with a zero demand too, so a thread holding more than a
cap takes nothing until it drains below it. The checkpoint cap only stops a
checkpoint request.

The first thread is the first eligible thread in ``i_prio_order`` with
``share_max > 0`` and takes ``n1 = share_max``. The next such thread takes the
longest prefix ``n2 <= min(share_max, 4 - n1)`` whose demand, added to the
first share's, fits every pool. A bank used by both threads needs pre-selected
rows 0 and 1. No third thread is tried. ``gw_tsel`` clears ``i_eligible`` while
a flush is pending, so the sizing does not look at ``i_flush``
(``a_flush_takes_nothing``).

Grant and group assembly
------------------------

For every thread and capped structure ``cap_headroom`` forms ``cap - occ`` once
and keeps it as a thermometer of five bits, bit d set when d more entries fit.
The pools are kept the same way, so every check is a select of one headroom bit
by a demand of at most four. The second share is checked for every possible
first thread f and first length m (``joint_run[t][f][m][k]``), and the one-hot
first thread and length select among the results at the end.

Each slot has a fixed list of sources, entry s of the first thread or entry s-m
of the second thread behind a first share of length m from thread f. The
register, offer index, row and checkpoint of every source are worked out in
advance (``place_of``), and the slot is an OR tree (``pick``) over sources
selected by AND terms of one-hot and thermometer bits, so an invalid slot is
zero without a separate gate.

The slot fields follow the slot table of :doc:`../design`. The k-th destination
of a file and the k-th checkpoint request are counted across both shares.
``offer`` is zero in a slot without a destination and ``ckpt`` in a slot
without a checkpoint request. ``o_take[t]`` is ``n1`` for the first thread,
``n2`` for the second and zero for the others.

Accounting
----------

=================  ====================================  ============================================
Structure          Allocation pointer                    Return pointer
=================  ====================================  ============================================
reorder buffer     ``seq_alloc`` (``o_seq_next``)        ``seq_commit``, every committed micro-op
integer registers  ``int_alloc``                         ``int_commit``, commits with ``dst_valid``
                                                         and not ``dst_fp``
FP registers       ``fp_alloc``                          ``fp_commit``, commits with ``dst_valid``
                                                         and ``dst_fp``
load queue         ``lq_alloc``                          ``lq_commit``, committed loads
store queue        ``sq_alloc``                          ``sq_release``, the count of
                                                         ``i_st_release``
=================  ====================================  ============================================

``sq_commit`` also counts committed stores, because a full flush rewinds the
store queue to it. Occupancy is the pointer difference. To keep the subtraction
out of R1 the difference of the next-state pointers is registered in ``occ_r``,
with the group's own counts added last.

Scheduler occupancy is a counter that adds the accepted ``needs_sched`` slots
and subtracts ``i_sched_release``, ``i_sched_kill`` and ``i_ds_kill`` (counted
in the flush cycle). ``gw_sched`` reports a release or kill in the cycle after
it frees the entry, which keeps the population counts and these sums off the
flush and replay path. The counter and the free credits therefore keep each
freed entry one cycle longer than the scheduler does. The error is
conservative, because a thread is never taken above its cap and dispatch never
finds the scheduler full. Checkpoint occupancy is the number of live
checkpoints that name the thread, registered by ``gw_acct_ckpt``. The free
scheduler credits and load and store queue entries are the size less the sum of
every thread's occupancy, registered the same way.

``o_occ[t][r]`` is the registered occupancy in ``res_e`` order.
``o_thread_empty[t]`` is high when every occupancy of the thread is zero,
committed stores not yet released included.

Checkpoint table
----------------

Each of the ``NUM_CHECKPOINTS`` entries holds valid, owner, the branch's
sequence number and fetch tag, and the thread's integer, FP, load queue and
store queue allocation pointers through the branch. The restored ``seq_next``
is the branch's sequence number plus one. A checkpoint is freed at the end of a
cycle in which:

* a correct resolution names it and its valid, owner and sequence number match
  (otherwise the resolution is ignored),
* a mispredict flush of its owner names it or an older branch of the thread,
* a full flush of its owner arrives.

Up to four free checkpoints (``MAX_CKPT_PER_CYCLE``) are pre-selected in
registers, and the k-th request of a group takes entry k. Entries the group
does not use move to the front, and the others are filled with the lowest, the
highest, the second lowest and the second highest entry that is free after this
cycle's frees and not already selected. Entries 0 to 3 are selected after
reset. The search does not wait for the group, so at the start of every cycle
the number of valid entries is the number of free checkpoints up to four. A
checkpoint freed in cycle c can be taken in c+1, because taking it in its
resolution cycle would put ``i_resolve`` in front of the grant.

At the end of a flush cycle the commit pointers advance with that cycle's
commits. A mispredict of checkpoint k loads the thread's allocation pointers
from k and frees k and every younger checkpoint of the thread. A full flush
loads them from the commit pointers after this cycle's commits (``sq_commit``
for the store queue) and frees every checkpoint of the thread. The scheduler
counter is not restored, because the killed credits arrive on
``i_sched_kill`` and ``i_ds_kill``.

Caps in force
-------------

Caps apply while at least two threads have ``i_park_active`` low. A thread is
held when ``miss_hold_en`` is set and its reorder buffer head has been a missed
load for more than ``miss_delay`` consecutive cycles. The held flag is
registered, so it follows ``i_head_missed`` one cycle late, and after the last
cycle c in which the condition held the thread stays held through cycle
``c + max(miss_hold, 1)``. A held thread is checked against ``i_miss_cap``.
When exactly one unparked thread is not held, it is uncapped. A cap change seen
at ``i_cap`` applies to the group of that cycle.

Stall report
------------

``o_stall[t]`` and ``o_cap_fail[t]`` are combinational outputs of the R1 cycle.
A thread reports a stall only while eligible. With m the entries it took, if
head entry m is valid exactly one cause is given.

==============  ==============================================================
Cause           Condition
==============  ==============================================================
``STALL_CKPT``  ``m = share_max`` and prefix m+1 failed its checkpoint check,
                or the thread is second and ran out of pre-selected
                checkpoints with the first share
``STALL_CAP``   ``m = share_max`` and prefix m+1 exceeded one of the six other
                caps
``STALL_POOL``  ``m = share_max`` and prefix m+1 failed only a pool, or the
                thread is second and the two shares ran out of a pool
``STALL_SLOT``  any other case (not chosen, or the group was full)
==============  ==============================================================

``o_cap_fail[t]`` is high when the thread is eligible, head entry ``share_max``
is valid and prefix ``share_max + 1`` exceeds one of its caps (the checkpoint
cap only at a request), whether or not the thread was chosen.

Registers
---------

==============================================  ======================  ==============  ===============================
Register                                        Width                   Reset           Content
==============================================  ======================  ==============  ===============================
``seq_alloc_r``, ``seq_commit_r``               ``SEQ_W`` per thread    0               sequence pointers
``int_*``, ``fp_*``, ``lq_*``, ``sq_*``         ``OCC_W`` per thread    0               allocation, commit and release
                                                                                        pointers
``occ_r``                                       ``OCC_W`` per           0               registered pointer differences
                                                structure
``sched_occ_r``                                 ``SCHED_CNT_W``         0               scheduler entries held
``sched_free_r``, ``lq_free_r``, ``sq_free_r``  ``OCC_W``               structure size  free pools
``miss_run_r``, ``hold_left_r``                 ``HOLD_W`` per thread   0               cycles of the miss, hold cycles
                                                                                        left
``held_r``                                      1 per thread            0               held at the miss caps
``valid_r``, ``owner_r``                        per checkpoint          0               live checkpoint and owner
checkpoint payload                              per checkpoint          not reset       sequence number, fetch tag,
                                                                                        pointers
``live_r``                                      ``CKPT_CNT_W`` per      0               live checkpoints owned
                                                thread
``pre_valid_r``, ``pre_r``                      four entries            entries 0 to 3  pre-selected checkpoints
==============================================  ======================  ==============  ===============================

Assertions
----------

``a_within_cap``
   After an allocation each occupancy of a capped thread is within the cap
   it was checked against.
``a_within_size``, ``a_rob_occ``, ``a_store_order``
   No occupancy exceeds its structure, and no return pointer passes its
   allocation pointer.
``a_ptr_occ``, ``a_pool_registers``
   Registered occupancies and pools equal the pointer differences and sums.
``a_sched_no_underflow``
   Scheduler returns never exceed the credits held.
``a_live_is_owner_count``
   The live count equals the owner fields naming the thread.
``a_pre_free``, ``a_pre_prefix``, ``a_pre_distinct``, ``a_pre_when_free``
   Pre-selected checkpoints are free, distinct, a prefix, and as many as the
   free checkpoints up to four.
``a_slots_prefix``, ``a_second_follows_first``, ``a_shares_dense``
   The group is two prefixes of consecutive sequence numbers from
   ``seq_next``.
``a_take_matches_slots``, ``a_take_within_heads``, ``a_group_width``
   ``o_take`` matches the slots, stays within valid heads of eligible
   threads and names at most two threads.
``a_rob_unique``, ``a_preg_unique``, ``a_rob_rows``, ``a_group_pools``
   No entry or register is given twice and no pool is overdrawn.
``a_offer_named``
   The k-th destination of a file names offer k, which holds its ``preg``.
``a_int_pre_prefix``, ``a_rob_pre_prefix``
   The neighbors' pre-selected registers and rows are prefixes.
``a_flush_takes_nothing``
   Nothing is allocated to a thread in its flush cycle.
