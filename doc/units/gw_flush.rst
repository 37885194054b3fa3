gw_flush
========

``gw_flush`` is the recovery sequencer. It registers every recovery event in the
cycle it arrives, and in the next cycle, the flush cycle, it applies at most one
event per thread. Events of different threads are applied in the same cycle.
The other units do all work on the engine's state at the end of the flush
cycle, as ``o_flush`` and ``o_restore`` command.

===========================  ===============  ==========================================================
Register                     Per              Content
===========================  ===============  ==========================================================
``mispredict_r``             resolution port  a mispredicted resolution, with thread, sequence number,
                                              checkpoint and target (valid reset to 0)
``match_r``                  resolution port  the checkpoint named by the resolution was owned by its
                                              thread and held its sequence number in the registration
                                              cycle (reset to 0)
``beaten_r``                 pair of          the other resolution of the pair is of the same thread and
                             resolution       older, or of the same sequence number on a lower port
                             ports            (reset to 0)
``trap_r``                   thread           ``i_trap_req`` of the previous cycle (reset to 0)
``park_r``, ``park_seen_r``  thread           ``i_park`` delayed by one and by two cycles (reset to 0)
``park_defer_r``             thread           a park flush that lost to a trap and is applied in the
                                              next cycle (reset to 0)
``parking_r``, ``parked_r``  thread           the thread has been flushed for a park and is draining, or
                                              has drained (reset to 0)
===========================  ===============  ==========================================================

Correct resolutions are not registered, because ``gw_acct`` frees their
checkpoints.

Flush cycle
-----------

An event of thread t is pending in the flush cycle when a mispredict or a trap
request of t is registered, or a park of t is due. ``o_flush_pend[t]`` is set in
that cycle whether or not the event is then applied, and it blocks rename and
commit decisions of t. Of the pending events of a thread one is applied in this
order:

1. A trap.
2. A park. It is due in the cycle after ``i_park`` is first seen high
   (``park_r`` set and ``park_seen_r`` clear), or in the cycle after a park lost
   to a trap while ``i_park`` is still high.
3. A mispredict. It is live only if its checkpoint is valid, owned by the
   thread and holds the branch's sequence number, and is dropped otherwise. Of
   two live mispredicts of one thread the older wins, by ``seq_younger``.

The owner and sequence number of the checkpoint, and the order of the two
resolutions, are compared in the registration cycle and kept in ``match_r`` and
``beaten_r``. The flush cycle reads only the valid bit of the checkpoint, so the
flush decision, which fans out to every entry of the window, is a few gates
deep. A checkpoint freed in the registration cycle is invalid in the flush cycle
and drops the event. Its owner and sequence number cannot change in between,
because a checkpoint is written again only after a free, and a free reaches the
checkpoint pre-selection one cycle later. The outcome is therefore the same as
a check of the whole table in the flush cycle (``a_live_as_table``).

.. table:: Outputs in the flush cycle

   ==========  ===========================  ==========================================================
   Event       ``o_flush[t]``               ``o_flush_port[t]``
   ==========  ===========================  ==========================================================
   trap        full, ``seq`` of the oldest  TRAP, ``seq`` and ``ftag`` of the trap request, redirect
               uncommitted micro-op         1, target 0
   park        full, ``seq`` of the oldest  PARK, the same ``seq``, redirect and ``ftag`` as below,
               uncommitted micro-op         target 0
   mispredict  not full, ``seq`` of the     MISPREDICT, ``seq`` of the branch, ``ftag`` from
               branch, ``ckpt``             ``i_ckpt_ftag[ckpt]``, redirect 1, the resolved target
   ==========  ===========================  ==========================================================

The oldest uncommitted micro-op is ``i_rob_head_seq`` when ``i_rob_head_valid``
is set, and ``i_seq_next`` otherwise. Commit decisions of the thread are blocked
in the flush cycle, so the reorder buffer head is also the oldest micro-op not
committed. A park takes the fetch tag of the reorder buffer head if there is
one, else that of the rename queue head if there is one. With neither the flush
goes out with redirect 0 and fetch tag 0, so the front end keeps its own fetch
point.

A trap also drives ``o_trap_valid[t]`` and ``o_trap[t]`` in the flush cycle.
Each applied mispredict drives one ``o_restore`` port with its thread and
checkpoint. Resolution port r always uses restore port r, so there are
``RESTORES_PER_CYCLE`` (two) restore ports, independent of the four checkpoints
a group can take. At most one mispredict per thread is applied, so the two
restores never name the same thread. Fields of an output whose valid is low are
zero or stale and must be ignored.

Park
----

``o_park_active[t]`` is ``park_r[t]``. While it is set the thread is out of
thread selection. After its park flush the thread is parking until
``i_thread_empty[t]`` is seen, and then parked. Both states end at the edge at
which ``i_park[t]`` is sampled low, so ``o_parked[t]`` falls in the cycle after
``i_park[t]`` falls. A new rise of ``i_park`` gives a new park flush.

A park due in the cycle of a trap flush is held in ``park_defer_r`` and applied
in the next cycle. By then the thread holds no uncommitted micro-op and its
rename queue is empty, so the park goes out with redirect 0 and the front end
stays at the trap handler.

Events that arrive while reset is asserted are not registered. Every valid
output (``o_flush[t].valid``, ``o_restore[r].valid``, ``o_flush_pend``,
``o_flush_valid``, ``o_trap_valid``) and ``o_parked`` are gated with
``i_rst_n``, so they are low in every cycle of reset, including the first.

Assertions
----------

============================  ======================================================================
Name                          Property
============================  ======================================================================
``a_one_event``               At most one of trap, park and mispredict is applied per thread.
``a_pend_covers_flush``       ``o_flush_pend[t]`` is set in every cycle in which ``o_flush[t]`` is
                              valid.
``a_trap_is_full``            A trap output comes with a full flush of its thread.
``a_live_as_table``           A mispredict is live exactly when its checkpoint, as it stands in the
                              flush cycle, is valid, owned by its thread and holds its sequence
                              number.
``a_restore_live``            A restore names a valid checkpoint owned by its thread.
``a_restore_flushes``         A restore matches the mispredict flush of its thread.
``a_restore_threads_differ``  Two restores in one cycle name different threads.
``a_parked_while_requested``  ``o_parked[t]`` implies ``o_park_active[t]``.
============================  ======================================================================
