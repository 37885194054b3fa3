gw_flush
========

``gw_flush`` is the recovery sequencer. An event is registered in the cycle it
arrives, and in the next cycle, the flush cycle, at most one event per thread is
applied. Events of different threads are applied in the same cycle. Every other
unit does its recovery work at the end of the flush cycle, as ``o_flush`` and
``o_restore`` command.

=================================================================  ====================================
Port                                                               Use
=================================================================  ====================================
``i_resolve*``, ``i_trap_req``, ``i_park``                         events
``i_ckpt_*``                                                       checkpoint table of ``gw_acct``
``i_rob_head_*``, ``i_rq_head_*``, ``i_seq_next``                  oldest micro-op of each thread
``i_thread_empty``                                                 the thread holds nothing
``o_flush``, ``o_restore``, ``o_flush_pend``, ``o_park_active``    commands to the units
``o_flush_valid``, ``o_flush_port``, ``o_trap*``, ``o_parked``     engine ports of :doc:`../interface`
=================================================================  ====================================

Flush cycle
-----------

An event of thread t is pending in the flush cycle when a mispredict or a trap
request of t is registered or a park of t is due. ``o_flush_pend[t]`` is set in
that cycle whether or not the event is applied, and it blocks rename and commit
decisions of t. Of the pending events of a thread one is applied:

1. a trap,
2. a park, due in the cycle after ``i_park`` is first seen high, or in the cycle
   after a park lost to a trap while ``i_park`` is still high,
3. a mispredict, if its checkpoint is valid, owned by the thread and holds the
   branch's sequence number. Of two such mispredicts of one thread the older
   wins (``seq_younger``). A mispredict that fails the check is dropped.

The owner and sequence number of the checkpoint, and the order of two
resolutions, are compared in the registration cycle (``match_r``, ``beaten_r``),
and the flush cycle reads only the checkpoint valid bit. This keeps the flush
decision, fanned out to each entry of the window, a few gates deep. The outcome
is that of a check of the whole table in the flush cycle (``a_live_as_table``),
because a checkpoint freed in the registration cycle is invalid in the flush
cycle, and a freed checkpoint reaches the pre-selection one cycle later, so it
cannot be written again in between. Correct resolutions are not registered,
because ``gw_acct`` frees their checkpoints.

==========  ===========================  ============================================================
Event       ``o_flush[t]``               ``o_flush_port[t]``
==========  ===========================  ============================================================
trap        full, ``seq`` of the oldest  TRAP, ``seq`` and ``ftag`` of the trap request, redirect 1,
            uncommitted micro-op         target 0
park        full, ``seq`` of the oldest  PARK, the same ``seq``, ``ftag`` and redirect as below,
            uncommitted micro-op         target 0
mispredict  not full, ``seq`` of the     MISPREDICT, ``seq`` of the branch, ``ftag`` from
            branch, ``ckpt``             ``i_ckpt_ftag[ckpt]``, redirect 1, the resolved target
==========  ===========================  ============================================================

The oldest uncommitted micro-op is ``i_rob_head_seq`` when ``i_rob_head_valid``
is set and ``i_seq_next`` otherwise. Commit decisions of the thread are blocked
in the flush cycle, so the head is the oldest micro-op not committed. A park
takes the fetch tag of the reorder buffer head, or else of the rename queue
head. With neither, the park goes out with redirect 0 and fetch tag 0, so the
front end keeps its own fetch point.

A trap also drives ``o_trap_valid[t]`` and ``o_trap[t]``. A mispredict from
resolution port r drives restore port r, so there are ``RESTORES_PER_CYCLE``
(two) restore ports whatever the checkpoints a group takes. At most one
mispredict per thread is applied, so the two restores of a cycle name different
threads. The port fields are zero while their valid is low, and the fields of
``o_flush`` and ``o_restore`` may then be stale and must be ignored.

Park
----

``o_park_active[t]`` is ``i_park[t]`` registered. After its park flush the
thread is parking until ``i_thread_empty[t]`` is seen, and then parked. Both
states end at the edge at which ``i_park[t]`` is sampled low, so ``o_parked[t]``
falls in the cycle after ``i_park[t]`` falls, and a new rise gives a new park
flush.

A park due in the cycle of a trap flush is held in ``park_defer_r`` and applied
in the next cycle. The thread then holds nothing and its rename queue is empty,
so the park goes out with redirect 0 and the front end stays at the trap
handler.

Events that arrive in reset are not registered. ``o_flush_valid``,
``o_trap_valid`` and ``o_parked`` are gated with ``i_rst_n``, so they are low in
every reset cycle, the first included. The commands to the units are not,
because each unit that reads them is in reset in the same cycle.

Assertions
----------

Besides ``a_live_as_table``, the unit asserts that at most one event is applied
per thread, that ``o_flush_pend`` covers every flush, that a trap flushes in
full, that a restore names a valid checkpoint of its thread and matches its
mispredict flush, that two restores name different threads, and that
``o_parked`` implies ``o_park_active``.
