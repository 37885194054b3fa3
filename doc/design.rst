Glowworm-SMT microarchitecture
==============================

Glowworm-SMT renames up to four micro-ops per cycle from any two of four
threads, writes them into a shared reorder buffer and a unified scheduler,
issues them to six ports, replays the dependents of loads that miss or lose a
bank conflict, commits up to four per cycle and recovers each thread on its own.
This document describes the units and the signals between them. The behaviour
at the ports is specified in :doc:`interface`.

Every size is a parameter of ``gw_pkg``. The package reads a configuration
header (``rtl/cfg/full/gw_cfg.svh`` or ``rtl/cfg/small/gw_cfg.svh``), which is
chosen by the file list (``rtl/gw_full.f`` or ``rtl/gw_small.f``).

.. table:: Build sizes

   ===============================  ==========  ===========
   Parameter                        Full build  Small build
   ===============================  ==========  ===========
   ``NUM_THREADS``                  4           2
   ``ARCH_REGS`` (per file)         32          8
   ``INT_PREGS`` / ``FP_PREGS``     256 / 192   24 / 24
   ``ROB_ENTRIES`` (4 banks)        192         16
   ``SCHED_ENTRIES``                64          8
   ``NUM_CHECKPOINTS``              16          4
   ``LQ_ENTRIES`` / ``SQ_ENTRIES``  64 / 48     8 / 8
   ``SEQ_W``                        9           6
   ===============================  ==========  ===========

Pipeline
--------

======  ==========================  ===============================================================
Stage   Units                       Work
======  ==========================  ===============================================================
queue   gw_tsel                     Decode writes each thread's rename queue of 8 entries. Ready is
                                    a register computed from the free count and the park input.
R1      gw_tsel, gw_acct,           Thread order from flops, share sizing against caps and pools,
        gw_freelist, gw_rob         group assembly, resource allocation at the end of the cycle.
R2      gw_rat                      Map read results with bypass, map writes, checkpoint snapshots.
DS      gw_rat (stage register),    Reorder buffer entry completion of the write, scheduler entry
        gw_rob, gw_sched, gw_busy   write, ready lookup.
select  gw_sched                    One picker per port, issue register, wakeup broadcast.
======  ==========================  ===============================================================

A micro-op in R1 in cycle c is in R2 in c+1, in DS in c+2 and can be selected
in c+3. It appears on its issue port in the cycle after it is selected.

Rename group (R1)
-----------------

``gw_tsel`` presents, from flops, the first four queue entries of each thread
(``head_valid``, ``head_uop``), a priority order of the threads
(``prio_order``, highest first) and an ``eligible`` bit per thread. A thread is
eligible when it has a valid head entry, no recovery event is registered for it
(``flush_pend``) and it is not parking or parked (``park_active``). The order
puts the thread that has waited ``STARVE_LIMIT`` cycles with valid micro-ops
first, then the others by scheduler occupancy (fewest first), with ties broken
round-robin.

``gw_acct`` sizes the shares. For each thread it computes ``share_max``, the
longest prefix of its head entries that fits every one of its caps and every
free pool on its own, and that ends before the first checkpoint request that
cannot get a checkpoint. The first eligible thread in priority order with a
non-zero ``share_max`` takes ``n1 = share_max`` slots. The next such thread
takes the longest ``n2 <= min(share_max, 4 - n1)`` for which the two shares
together fit every free pool. ``gw_acct`` drives ``take`` (entries dequeued
per thread) and the group ``r1_slot[0..3]``, with the first thread's share in
slots ``0..n1-1`` and the second thread's in ``n1..n1+n2-1`` (``second`` set).

Each valid ``r1_slot`` carries the decoded fields and the resources allocated
to it:

.. list-table::
   :header-rows: 1

   * - Field
     - Source
   * - ``seq``
     - ``seq_next`` of the thread plus the position within its share
   * - ``int_dst``, ``fp_dst``
     - destination valid, no decode exception, and for integer not ``x0``
   * - ``is_load``, ``is_store``, ``needs_sched``, ``takes_ckpt``
     - class and checkpoint request, all cleared by a decode exception
       (``needs_sched`` is set for every micro-op without one)
   * - ``preg``, ``offer``
     - the k-th integer (or FP) destination of the group takes pre-selected
       register k of ``gw_freelist``, and ``offer`` is k
   * - ``rob``
     - bank ``seq mod 4``, row from ``gw_rob``'s pre-selected row 0 of that
       bank, or row 1 when the first thread of the group already uses the bank
   * - ``ckpt``
     - the k-th checkpoint request of the group takes pre-selected checkpoint k
       of ``gw_acct``

The grant is built from registered state only, so the path from the queue
heads to the slots stays short (see :doc:`units/gw_acct`).

Every resource is allocated at the end of R1 by the unit that owns it:
``gw_freelist`` removes the registers from its free vectors and adds them to
the thread's in-flight mask and to the allocation mask of every live
checkpoint of the thread, including a checkpoint taken by an earlier slot of
the same group. ``gw_rob`` claims the entries and writes owner, sequence number
and fetch tag. ``gw_acct`` advances the allocation pointers, adds the scheduler
credits and writes the new checkpoints' owner, sequence number, fetch tag and
allocation pointers. ``gw_busy`` clears the ready bit and poison of every
allocated destination.

A micro-op with a decode exception takes a reorder buffer entry and a sequence
number but no register, queue slot, scheduler credit or checkpoint. It is
written complete with its exception in DS.

The free pools compared in R1 are the number of valid pre-selected integer
and FP registers (at most four each), the valid pre-selected rows of each
reorder buffer bank (at most two per bank), the free scheduler credits, the
free load and store queue entries, and the free pre-selected checkpoints (at
most four, one per slot, so a group of four branches renames in one cycle
while four checkpoints are free). Caps apply only while two or more threads
are unparked.

Rename stages R2 and DS
-----------------------

``gw_rat`` reads the speculative maps in R1 for every source and for the old
destination, with a bypass from the group in R2 of the same thread, because
R2's map writes land at the end of the cycle in which R1 reads. In R2 it
applies the intra-group bypass (an older slot of the same thread that writes
the same architectural register), writes the maps with the youngest slot
winning, and writes the checkpoint snapshot of every ``takes_ckpt`` slot: the
thread's maps with the writes of every slot of that thread up to and including
the branch. The DS stage register ``ds_slot`` is driven by ``gw_rat``.

Dispatch (DS)
-------------

In DS ``gw_rob`` writes the destination fields, old register, load and store
flags and, for a decode exception, the completed state with the cause.
``gw_busy`` looks up every source with a bypass from the tag buses of the same
cycle and with the cycle's hit clears and cancels applied. ``gw_sched`` writes
every ``needs_sched`` slot into a free entry with the lookup result, binding it
to the legal port with the fewest waiting entries.

A ``ds_slot`` whose thread is being flushed in the same cycle is not written
anywhere. ``gw_rat`` drops the killed slots of R2 and DS and reports the
scheduler credits they held on ``ds_kill``.

Commit
------

``gw_rob`` commits in two stages. The decide stage, from flops, picks up to two
threads round-robin among those with a completed head, takes the longest
completed prefix of up to four micro-ops from the first and the rest from the
second, advances the heads and frees the entries at the end of the cycle. It
never takes a thread with ``flush_pend`` set. A head that completed with an
exception is not committed: it raises ``trap_req`` for its thread instead. The
apply stage register ``commit[0..3]`` drives, in the next cycle, the committed
map writes in ``gw_rat``, the register release in ``gw_freelist`` (old register
freed, new register out of the in-flight mask), the commit pointers in
``gw_acct``, the committed-micro-op counts in ``gw_capctl`` and ``gw_csr``, and
the commit port.

``gw_rob`` also reports per thread the oldest micro-op not yet decided
(``rob_head_valid``, ``rob_head_seq``, ``rob_head_ftag``) and whether that
head is a load that has missed and not completed (``head_missed``).

Recovery
--------

``gw_flush`` registers every event: the two branch resolutions, the trap
requests and the park inputs. In the next cycle, the flush cycle, it applies at
most one event per thread, with a trap ahead of a park, a park ahead of a
mispredict and the older of two mispredicts first. ``flush_pend`` is set for a
thread in every cycle in which an event of that thread is registered, whether
or not the event is then applied. It blocks rename and commit decisions of the
thread in that cycle.

A mispredict is applied only if its checkpoint is still live, owned by the
thread and taken for the same sequence number. Otherwise it is dropped. An
applied event drives ``flush[t]`` (``valid``, ``full``, boundary ``seq``,
``ckpt``). At most two mispredicts are applied per cycle, and each also drives
one ``restore`` port with its thread and checkpoint.

.. table:: Work done at the end of the flush cycle

   ===========  =========================================  ===========================================
   Unit         Mispredict of checkpoint k (thread t)      Full flush of thread t (trap or park)
   ===========  =========================================  ===========================================
   gw_tsel      empty the rename queue                     empty the rename queue
   gw_rat       speculative maps from snapshot k, kill R2  speculative maps from the committed maps
                and DS of t                                after this cycle's commit writes, kill R2
                                                           and DS of t
   gw_freelist  free mask k, clear mask k from the         free the in-flight mask of t after this
                in-flight mask of t and from every other   cycle's commit, clear it
                allocation mask
   gw_acct      allocation pointers from checkpoint k,     allocation pointers from the commit
                free k and every younger checkpoint of t   pointers after this cycle's commit, free
                                                           every checkpoint of t
   gw_rob       free t's entries younger than the branch,  free every uncommitted entry of t,
                tails from checkpoint k, recompute chain   recompute chain emptiness
                emptiness
   gw_sched     kill t's entries younger than the branch   kill every entry of t
   gw_replay    forget shadow slots of killed loads        forget shadow slots of t's loads
   ===========  =========================================  ===========================================

Every micro-op of t in R2 and DS is younger than any branch that can resolve,
so a mispredict kills them all. A correct resolution frees its checkpoint at
the end of the cycle in which it arrives.

Park is handled by ``gw_flush``. While ``i_park`` is high the thread is out of
thread selection and its decode ready is low from the next cycle on. The first
cycle after the registered request rises is the park's flush cycle. Its restart
point is the oldest micro-op of the thread not committed: the reorder buffer
head if there is one, otherwise the head of the rename queue. With neither, the
flush goes out with the redirect flag clear. The thread reports parked when
``thread_empty`` (every occupancy of the thread is zero) is set.

Load speculation and replay
---------------------------

``gw_sched`` reports each selected load (``load_sel``) with its entry. The
shadow slot of a load selected on load port p in cycle S is ``5 p + (S mod
5)``, held until S+4. ``gw_replay`` keeps the table of live slots and applies
the LSU status in S+4. A hit drives the slot bit on ``clear_mask`` and
releases the load's entry. A miss drives it on ``cancel_mask``, releases the entry and
marks the reorder buffer entry missed (``miss_mark``). A conflict drives it on
``cancel_mask`` and returns the load to waiting (``load_retry``). A status for
a slot whose load was cancelled or killed drives nothing. ``clear_mask`` and
``cancel_mask`` are applied in the same cycle by ``gw_sched`` and ``gw_busy``
to every entry, register, delay-line stage, broadcast and lookup, and are
announced to the execution units one cycle later on ``o_spec_clear`` and
``o_spec_cancel``. The protocol is specified in :doc:`replay_protocol`.

Accounting and caps
-------------------

``gw_acct`` keeps per thread the allocation and commit (or release) pointers of
integer registers, FP registers, sequence numbers, load queue and store queue
entries. Occupancy is their difference. Scheduler occupancy is a counter that
adds accepted credits and subtracts ``sched_release``, ``sched_kill`` and
``ds_kill``. ``gw_sched`` counts its released and killed entries in the cycle
after it frees them, which keeps the population counts and the occupancy sums
off the flush and replay path, so a freed entry stays in the thread's
scheduler occupancy and out of the free credits for one more cycle.
Checkpoint occupancy is the number of live checkpoints the thread
owns.

``gw_capctl`` produces each thread's level and the caps
``cap[t][r] = max(1, min(level[t] * ratio[r] / 8, size[r]))`` in a register,
plus the caps at ``MISS_LEVEL``. In per-thread mode the levels move by trials
of one thread or of every unparked thread, each judged against the reference
epoch just before it on the commits counted from SETTLE cycles into the epoch,
and refused when any unparked thread falls below its guard floor. After reset
and every mode change the trials start joint (:doc:`units/gw_capctl`).
``gw_acct`` holds a thread at the miss caps once its
reorder buffer head has been a missed load for more than ``MISS_DELAY``
cycles, and for ``MISS_HOLD`` cycles after the head moves on. When every
unparked thread but one is held, that one runs uncapped.

.. table:: Structures under a cap (``res_e``)

   =====  =================  =================================================
   Index  Structure          Size compared with the cap
   =====  =================  =================================================
   0      integer registers  ``INT_PREGS - 1 - NUM_THREADS * (ARCH_REGS - 1)``
   1      FP registers       ``FP_PREGS - NUM_THREADS * ARCH_REGS``
   2      reorder buffer     ``ROB_ENTRIES``
   3      scheduler          ``SCHED_ENTRIES``
   4      load queue         ``LQ_ENTRIES``
   5      store queue        ``SQ_ENTRIES``
   6      checkpoints        ``NUM_CHECKPOINTS``
   =====  =================  =================================================

Unit signals
------------

The signals between units are the ports of ``gw_top``'s instances. Their types
are in ``gw_pkg``: ``r1_slot_t``, ``ds_slot_t``, ``commit_t``,
``flush_ctl_t``, ``restore_t``, ``trap_req_t``, ``miss_mark_t`` and
``csr_cfg_t``.

.. toctree::
   :maxdepth: 1
   :glob:

   interface
   replay_protocol
   design_review
   units/*
   verification*
   implementation
   known_issues
