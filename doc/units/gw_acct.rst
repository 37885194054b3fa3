gw_acct
=======

``gw_acct`` sizes each thread's share of the rename group, builds the group
(``o_r1``), keeps every thread's occupancy of the capped structures and owns
the checkpoint table. The share sizing is in ``gw_acct_share``, which has no
state, and the checkpoint table is in ``gw_acct_ckpt``.

Share sizing
------------

Every input of the sizing logic is a flop: the queue heads and thread order of
``gw_tsel``, the occupancy registers below, the caps of ``gw_capctl``, the
pre-selected registers of ``gw_freelist``, the pre-selected rows of
``gw_rob`` and the four pre-selected checkpoints. For each thread and each
prefix length n = 1 to 4 of its head entries the demand of every structure
is computed in parallel. An entry needs:

.. list-table::
   :header-rows: 1

   * - Structure
     - Entry needs one when
   * - integer register
     - destination valid, not FP, not ``x0``
   * - FP register
     - destination valid and FP
   * - reorder buffer
     - always, in bank ``(seq_next + k) mod 4``
   * - scheduler
     - always
   * - load queue
     - class ``LOAD``
   * - store queue
     - class ``STORE``
   * - checkpoint
     - ``ckpt`` set

A micro-op with a decode exception needs only the reorder buffer entry and its
sequence number. Every other need is cleared.

A prefix of length n fits its thread on its own when all of these hold:

* the thread is uncapped, or ``occ + demand <= cap`` for the integer, FP,
  reorder buffer, scheduler, load queue and store queue caps,
* if entry n-1 requests a checkpoint, the checkpoints requested by the prefix
  are no more than the valid pre-selected checkpoints, and, for a capped
  thread, its live checkpoints plus those requested are within its checkpoint
  cap,
* each pool covers the prefix: valid pre-selected integer and FP registers,
  free scheduler credits, free load and store queue entries, and pre-selected
  row 0 in the bank of entry n-1.

``share_max[t]`` is the longest run of valid head entries whose prefixes all
fit. Note that a cap is checked with a zero demand too, so a thread holding
more than a cap in any structure takes nothing until it drains below that
cap. The checkpoint cap is the exception and only stops a checkpoint request.

The first thread is the first eligible thread in ``i_prio_order`` with
``share_max > 0``, and it takes ``n1 = share_max``. The second thread is the
next such thread in priority order. No third thread is tried. It takes the
longest prefix ``n2`` with ``n1 + n2 <= 4`` and ``n2 <= share_max`` whose
demand, added to the first share's, fits every pool. For the reorder buffer a
bank used by both threads needs pre-selected rows 0 and 1. A thread is never
eligible in its flush cycle, because ``gw_tsel`` clears ``i_eligible`` while
the flush is pending and ``gw_flush`` raises the pending flag with every
flush. ``i_flush`` is therefore not looked at by the share sizing, which
keeps the recovery decision off the grant path, and ``a_flush_takes_nothing``
checks the rule.

Grant structure
---------------

The checks are arranged so that the queue heads reach the R1 slots through
few gates. The cap and pool arithmetic uses registered inputs only. For every
thread and capped structure ``cap_headroom`` forms ``cap - occ`` once and
keeps it as a thermometer of five bits, bit d being set when d more entries
still fit (no bit is set when the thread is above its cap). The pools are
kept the same way. Every check is then a select of one headroom bit by a
prefix demand of at most four, in place of an ``OCC_W``-bit add and compare
behind the demand.

The second share is checked for every possible first thread f and first
share length m (``joint_run[t][f][m][k]``) from the queue heads and the
pools alone. The one-hot choice of the first thread and the one-hot form of
its length (``first_len``) select among these results at the end.

Each slot has a fixed list of sources: entry s of the first thread, or entry
s-m of the second thread behind a first share of length m from thread f.
For every source the register, offer index, reorder buffer row and
checkpoint are worked out in advance (``place_of``), and each source has a
select bit that is an AND of one-hot and thermometer terms. The slot is an
OR tree over the selected sources, so an invalid slot is zero without a
separate gate.

Queue entries and places are held in one type, an ``r1_slot_t`` with the
checkpoint write bits and the occupancy snapshots added. An entry fills the
fields that come from the micro-op and a place the fields that come from the
pools, and each leaves the other fields zero. One OR-tree function
(``pick``) selects the slot's entry among the queue heads and its place among
the sources, and the two results are ORed into the slot. This form replaced
separate entry and place types with a select function for each, and eqy
proved the two forms of ``gw_acct_share`` equivalent on the small build
(``syn/eqy_rev.sh gw_acct_share 7f12961 small``, 364 s).

Group assembly
--------------

The first share fills slots ``0..n1-1`` and the second slots
``n1..n1+n2-1`` with ``second`` set. Invalid slots are all zero. Each field
follows the slot table of the microarchitecture document, with these rules
for the pre-selected resources:

* The k-th integer destination of the group takes ``i_int_pre[k]``, and the
  k-th FP destination ``i_fp_pre[k]``, counting across both shares. The slot
  carries k in ``offer`` as well as the register in ``preg``. ``offer`` is
  zero in a slot without a destination.
* ``rob`` is ``{row, bank}``. A slot of the first thread takes row 0 of its
  bank. A slot of the second thread takes row 1 when the first thread uses
  the same bank and row 0 otherwise.
* The k-th checkpoint request of the group takes pre-selected checkpoint k.
  ``ckpt`` is zero in a slot without a request.

``o_take[t]`` is ``n1`` for the first thread, ``n2`` for the second and zero
for the others.

Accounting
----------

Each thread has allocation and commit (or release) pointers:

.. list-table::
   :header-rows: 1

   * - Structure
     - Allocation pointer
     - Return pointer
   * - reorder buffer
     - ``seq_alloc`` (``o_seq_next``)
     - ``seq_commit``, one per committed micro-op
   * - integer registers
     - ``int_alloc``
     - ``int_commit``, commits with ``dst_valid`` and not ``dst_fp``
   * - FP registers
     - ``fp_alloc``
     - ``fp_commit``, commits with ``dst_valid`` and ``dst_fp``
   * - load queue
     - ``lq_alloc``
     - ``lq_commit``, committed loads
   * - store queue
     - ``sq_alloc``
     - ``sq_release``, the count of ``i_st_release``

``sq_commit`` also counts committed stores, because a full flush rewinds the
store queue to it. Occupancy is the difference of the two pointers. To keep
the subtraction out of R1 the difference of the next-state pointers is also
registered in ``occ_r``, and an assertion checks that it always equals the
pointer difference. The group's own counts are added last, so the register
input does not wait for the subtraction.

Scheduler occupancy is a counter that adds the accepted ``needs_sched`` slots
and subtracts ``i_sched_release``, ``i_sched_kill`` and ``i_ds_kill``.
``gw_sched`` reports a release or kill in the cycle after it frees the entry,
so the counter and the free scheduler credits hold each freed entry for one
cycle longer than the scheduler does. The error is conservative, because a
thread is never taken above its scheduler cap and dispatch never finds the
scheduler full. ``i_ds_kill`` is counted in the flush cycle. It depends only on
the flush and the registered R2 and DS slots, so it is not on the late path.
Checkpoint occupancy is the number of live checkpoints that name the thread as
owner, registered by ``gw_acct_ckpt``. The free scheduler credits and free
load and store queue entries are the structure size minus the sum of every
thread's occupancy, registered in the same way.

``o_occ[t][r]`` is the registered occupancy in ``res_e`` order.
``o_thread_empty[t]`` is high when every occupancy of the thread is zero,
committed stores not yet released included.

Checkpoint table
----------------

Each of the ``NUM_CHECKPOINTS`` entries holds valid, owner, the branch's
sequence number and fetch tag, and the thread's integer, FP, load queue and
store queue allocation pointers counted through the branch. The restored
``seq_next`` is the branch's sequence number plus one.

A checkpoint is freed at the end of a cycle in which:

* a correct resolution (``i_resolve_valid`` and not ``mispredict``) names it
  and its valid, owner and sequence number match, otherwise the resolution is
  ignored,
* a mispredict flush of its owner names it, or names an older branch of the
  same thread (its sequence number is younger than ``i_flush[t].seq``),
* a full flush of its owner arrives.

Up to four free checkpoints (``MAX_CKPT_PER_CYCLE``, one per rename slot)
are pre-selected in registers, and the k-th checkpoint request of a group
takes entry k. Entries that the group does not use stay selected and move to
the front. The remaining places are filled, in this order, with the lowest,
the highest, the second lowest and the second highest free entry outside the
current set, where free means not live after this cycle's frees. The search
never waits for the group's own counts. At the start of every cycle the
number of valid entries is therefore the number of free checkpoints, up to
four, and a checkpoint freed in cycle c can be taken by a group in c+1.
Entries 0 to 3 are selected after reset.

Every pool of the share check is exact in this sense: a request is refused
only when fewer checkpoints, pre-selected registers, reorder buffer rows or
scheduler, load queue or store queue entries are free at the start of the
cycle than the prefix needs. A thread therefore stalls at a checkpoint only
while every checkpoint that is not free belongs to a branch that has not
resolved or resolves in that very cycle. Using a checkpoint in its resolution cycle
would put ``i_resolve`` in front of the grant, and is not done. The stall
diagnostics of the top-level rate runs (Top-level verification, Stall
diagnostics) show both cases.

Recovery
--------

At the end of a flush cycle the commit pointers advance with the commits of
that cycle as usual. A mispredict of checkpoint k loads the thread's
allocation pointers from checkpoint k. A full flush loads them from the commit
pointers after this cycle's commits (``sq_commit`` for the store queue). No
other thread's state is touched. The scheduler counter is not restored,
because the killed credits arrive on ``i_sched_kill`` and ``i_ds_kill``.

Caps in force
-------------

Caps apply while at least two threads have ``i_park_active`` low. A thread is
held when its reorder buffer head has been a missed load for more than
``miss_delay`` consecutive cycles and ``miss_hold_en`` is set. The held flag
is registered, so it follows ``i_head_missed`` one cycle late. After the last
cycle c in which the condition was true the thread stays held through cycle
``c + max(miss_hold, 1)``. A held thread is checked against ``i_miss_cap``
instead of its own caps. When exactly one unparked thread is not held, that
thread is uncapped. Caps are read in the same cycle in which they are used,
so a cap change seen at ``i_cap`` applies to the group of that cycle.

Stall report
------------

``o_stall[t]`` and ``o_cap_fail[t]`` are combinational outputs of the R1
cycle. A thread can report a stall only while it is eligible. Let ``m`` be the
number of entries it took. If its head entry ``m`` is valid, exactly one cause
is reported:

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - ``STALL_CKPT``
     - ``m = share_max`` and prefix m+1 failed its checkpoint check, or the
       thread is second and prefix m+1 ran out of pre-selected checkpoints
       together with the first share
   * - ``STALL_CAP``
     - ``m = share_max`` and prefix m+1 exceeded one of the six other caps
   * - ``STALL_POOL``
     - ``m = share_max`` and prefix m+1 failed only a pool, or the thread is
       second and the two shares together ran out of a pool
   * - ``STALL_SLOT``
     - any other case, that is the thread was not chosen or the group was full

``o_cap_fail[t]`` is high when the thread is eligible, head entry
``share_max`` is valid and prefix ``share_max + 1`` exceeds one of the thread's
caps (the checkpoint cap only at a checkpoint request). It does not depend on
whether the thread was chosen.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Reset
     - Content
   * - ``seq_alloc_r``, ``seq_commit_r``
     - ``SEQ_W`` per thread
     - 0
     - sequence pointers
   * - ``int_*``, ``fp_*``, ``lq_*``, ``sq_*`` pointers
     - ``OCC_W`` per thread
     - 0
     - allocation, commit and release pointers
   * - ``occ_r``
     - ``OCC_W`` per thread and structure
     - 0
     - registered pointer differences
   * - ``sched_occ_r``
     - ``SCHED_CNT_W`` per thread
     - 0
     - scheduler entries held
   * - ``sched_free_r``, ``lq_free_r``, ``sq_free_r``
     - ``OCC_W``
     - structure size
     - free pools
   * - ``miss_run_r``, ``hold_left_r``
     - ``HOLD_W`` per thread
     - 0
     - cycles of the current miss, hold cycles left
   * - ``held_r``
     - 1 per thread
     - 0
     - thread held at the miss caps
   * - checkpoint ``valid_r``, ``owner_r``
     - per checkpoint
     - 0
     - live checkpoint and owner
   * - checkpoint payload
     - per checkpoint
     - not reset
     - sequence number, fetch tag, four allocation pointers
   * - ``live_r``
     - ``CKPT_CNT_W`` per thread
     - 0
     - live checkpoints owned
   * - ``pre_valid_r``, ``pre_r``
     - four entries
     - valid, entries 0 to 3
     - pre-selected checkpoints

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_within_cap``
     - after an edge at which a capped thread allocated, each of its
       occupancies is within the cap it was checked against (checkpoints only
       when it took one)
   * - ``a_within_size``, ``a_rob_occ``, ``a_store_order``
     - no occupancy exceeds its structure and no return pointer passes its
       allocation pointer
   * - ``a_ptr_occ``, ``a_pool_registers``
     - the registered occupancies and free pools equal the pointer
       differences and sums
   * - ``a_sched_no_underflow``
     - scheduler returns never exceed the credits held
   * - ``a_live_is_owner_count``
     - the live count of each thread equals the owner fields that name it
   * - ``a_pre_free``, ``a_pre_prefix``, ``a_pre_distinct``,
       ``a_pre_when_free``
     - pre-selected checkpoints are free, distinct and a prefix, and their
       number is the number of free checkpoints up to four
   * - ``a_slots_prefix``, ``a_second_follows_first``, ``a_shares_dense``
     - the group is two prefixes, each of one thread with consecutive
       sequence numbers starting at its ``seq_next``
   * - ``a_take_matches_slots``, ``a_take_within_heads``, ``a_group_width``
     - ``o_take`` matches the slots, stays within valid heads of eligible
       threads and names at most two threads
   * - ``a_rob_unique``, ``a_preg_unique``, ``a_rob_rows``, ``a_group_pools``
     - no entry or register is given twice and no pool is overdrawn
   * - ``a_offer_named``
     - the k-th integer (or FP) destination of the group names offer k in
       ``offer``, and that offer holds its ``preg``
   * - ``a_int_pre_prefix``, ``a_rob_pre_prefix``
     - the pre-selected registers and rows of the neighbors form prefixes
   * - ``a_flush_takes_nothing``
     - nothing is allocated to a thread in its flush cycle

Area
----

Cell counts are generic Yosys cells of the unit synthesized alone at full
size, from the repository root::

  yosys -p "read_slang -D SYNTHESIS --ignore-assertions -I rtl/cfg/full \
    FILES --top UNIT; synth -top UNIT; stat"

where ``FILES`` are the files of ``rtl/gw_full.f`` without ``gw_top.sv``. The
run was made once on the RTL before four checkpoints per cycle and once after.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Flops
   * - two pre-selected checkpoints
     - 38,079
     - 1,817
   * - four pre-selected checkpoints
     - 41,220
     - 1,827

The share sizing is most of the unit. It checks every prefix of every
thread's four head entries against seven caps and the pools in parallel,
because the first and second thread are chosen from those results in the same
R1 cycle. The checkpoint table holds an owner, a sequence number, a fetch tag
and four allocation pointers for each of the 16 checkpoints, with a write
port per slot and a read port per thread for restores.
