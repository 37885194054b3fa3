gw_acct
=======

``gw_acct`` sizes each thread's share of the rename group, builds the group
(``o_r1``), keeps each thread's occupancy of the capped structures and owns the
checkpoint table. The share sizing is in ``gw_acct_share``, which has no state,
and the checkpoint table in ``gw_acct_ckpt``.

====================================================  ====================================================
Port                                                  Use
====================================================  ====================================================
``i_head_valid``, ``i_head_uop``, ``i_prio_order``,   queue heads and thread order of ``gw_tsel``
``i_eligible``
``o_take``, ``o_r1``                                  entries taken per thread, and the group in R1
``i_int_pre*``, ``i_fp_pre*``, ``i_rob_pre*``         registers and rows on offer
``i_cap``, ``i_miss_cap``, ``i_cfg``                  caps of ``gw_capctl`` and the miss hold settings
``i_head_missed``, ``i_park_active``                  missed reorder buffer heads, parked threads
``i_commit``, ``i_st_release*``                       commit and store release
``i_sched_release``, ``i_sched_kill``, ``i_ds_kill``  scheduler entries returned per thread
``i_resolve*``, ``i_flush``                           correct resolutions and recovery
``o_ckpt_valid``, ``o_ckpt_owner``, ``o_ckpt_seq``,   checkpoint table
``o_ckpt_ftag``
``o_seq_next``                                        next sequence number of each thread
``o_occ``, ``o_thread_empty``                         registered occupancy in ``res_e`` order, and threads
                                                      that hold nothing, unreleased stores included
``o_cap_fail``, ``o_stall``                           cap check failure and stall cause of R1
====================================================  ====================================================

Share sizing
------------

Every input of the sizing is a flop. For each thread and each prefix length n =
1 to 4 of its head entries the demand of each structure is computed in parallel.
Entry k needs an integer register for a valid destination that is not FP and not
x0, an FP register for a valid FP destination, a reorder buffer entry in bank
``(seq_next + k) mod 4``, a scheduler entry, a load or store queue entry by
class, and a checkpoint when ``ckpt`` is set. An entry with a decode exception
needs only its reorder buffer entry and sequence number. A prefix of length n
fits its thread when:

* the thread is uncapped, or occupancy plus demand is within the integer, FP,
  reorder buffer, scheduler, load queue and store queue caps,
* if entry n-1 requests a checkpoint, the prefix requests no more checkpoints
  than are pre-selected and, for a capped thread, its live checkpoints plus the
  requests are within its checkpoint cap,
* each pool covers the prefix (offered registers, free scheduler credits, free
  load and store queue entries, and offered row 0 in the bank of entry n-1).

``share_max[t]`` is the longest run of valid head entries whose prefixes all
fit. Caps are also checked at zero demand, so a thread above a cap takes nothing
until it drains below it, while the checkpoint cap only stops a request. The
first eligible thread in ``i_prio_order`` with a non-zero ``share_max`` takes
``n1 = share_max``. The next such thread takes the longest prefix
``n2 <= min(share_max, 4 - n1)`` whose demand added to the first share's fits
every pool, and a bank used by both threads needs offered rows 0 and 1. No third
thread is tried. The sizing does not read ``i_flush``, because ``gw_tsel``
clears ``i_eligible`` while a flush is pending (``a_flush_takes_nothing``).

The slot fields are those of :doc:`../design` (Rename). The k-th destination of
a file and the k-th checkpoint request are counted across both shares. ``offer``
is zero in a slot without a destination and ``ckpt`` in a slot without a
checkpoint request. ``o_take[t]`` is ``n1`` for the first thread, ``n2`` for the
second and zero for the others.

Accounting
----------

=================  ==============================  ===================================================
Structure          Allocation pointer              Return pointer
=================  ==============================  ===================================================
reorder buffer     ``seq_alloc`` (``o_seq_next``)  ``seq_commit``, every committed micro-op
integer registers  ``int_alloc``                   ``int_commit``, commits with an integer destination
FP registers       ``fp_alloc``                    ``fp_commit``, commits with an FP destination
load queue         ``lq_alloc``                    ``lq_commit``, committed loads
store queue        ``sq_alloc``                    ``sq_release``, by ``i_st_release_count``
=================  ==============================  ===================================================

``sq_commit`` also counts committed stores, because a full flush rewinds the
store queue to it. Occupancy is the registered pointer difference. Scheduler
occupancy is a counter that adds the accepted ``needs_sched`` slots and
subtracts ``i_sched_release``, ``i_sched_kill`` and ``i_ds_kill``. The scheduler
reports a freed entry one cycle late, so the counter and the free credits hold
each entry one cycle longer than the scheduler does, which errs on the safe
side. Checkpoint occupancy is the number of live checkpoints naming the thread
(DR-02). The free scheduler credits and load and store queue entries are the
size less the sum of the occupancies of all threads, registered the same way.
Pointers reset to zero and pools to their sizes.

Checkpoint table
----------------

Each of the ``NUM_CHECKPOINTS`` entries holds valid, owner, the branch's
sequence number and fetch tag, and the thread's integer, FP, load queue and
store queue allocation pointers through the branch. Only valid and owner are
reset. A restore sets ``seq_next`` to the branch's sequence number plus one. A
checkpoint is freed at the end of a cycle in which:

* a correct resolution names it with a matching valid, owner and sequence number
  (otherwise the resolution is ignored),
* a mispredict flush of its owner names it or an older branch of the thread,
* a full flush of its owner arrives.

Four free checkpoints (``MAX_CKPT_PER_CYCLE``) are pre-selected in registers,
entries 0 to 3 after reset, and the k-th request of a group takes entry k. At
the start of each cycle the number of valid entries is the number of free
checkpoints up to four. A checkpoint freed in cycle c can be taken in c+1,
because taking it in its resolution cycle would put ``i_resolve`` in front of
the grant.

At the end of a flush cycle the commit pointers first advance with the cycle's
commits. A mispredict of checkpoint k then loads the thread's allocation
pointers from k and frees k and every younger checkpoint of the thread. A full
flush loads them from the commit pointers (``sq_commit`` for the store queue)
and frees all checkpoints of the thread. The scheduler counter is not restored,
because the killed credits arrive on ``i_sched_kill`` and ``i_ds_kill``.

Caps in force
-------------

The caps and the miss hold follow :doc:`../interface` (Cap levels, Cap timing).
Caps apply while at least two threads have ``i_park_active`` low. A held thread
is checked against ``i_miss_cap``, and the held flag is registered, so it
follows ``i_head_missed`` one cycle late. A cap change seen at ``i_cap`` applies
to the group of that cycle.

Stall report
------------

``o_stall[t]`` and ``o_cap_fail[t]`` are combinational outputs of R1. A thread
reports a stall only while eligible. With m the entries it took, exactly one
cause is given if head entry m is valid.

==============  ===================================================================================================
Cause           Condition
==============  ===================================================================================================
``STALL_CKPT``  ``m = share_max`` and prefix m+1 failed its checkpoint check, or the thread is second and the first
                share used up the offered checkpoints
``STALL_CAP``   ``m = share_max`` and prefix m+1 exceeded one of the six other caps
``STALL_POOL``  ``m = share_max`` and prefix m+1 failed only a pool, or the thread is second and the two shares ran
                out of a pool
``STALL_SLOT``  any other case (not chosen, or the group was full)
==============  ===================================================================================================

``o_cap_fail[t]`` is high when the thread is eligible, head entry ``share_max``
is valid and prefix ``share_max + 1`` exceeds one of its caps (the checkpoint
cap only at a request), whether or not the thread was chosen.

Assertions
----------

The unit asserts that after an allocation each occupancy of a capped thread is
within the cap it was checked against (``a_within_cap``), that occupancies stay
within their structures and match the pointers and owner fields, and that the
group keeps the rules above: two prefixes of consecutive sequence numbers
matching ``o_take``, no entry or register given twice, no pool overdrawn, and
the k-th destination of a file on offer k (``a_offer_named``).
