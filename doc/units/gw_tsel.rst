gw_tsel
=======

``gw_tsel`` holds the rename queue of every thread, presents the first four
entries of each queue to R1, orders the threads for ``gw_acct`` and drives the
fetch-gating hints. It does not size shares. ``gw_acct`` returns the number of
entries it took from each thread on ``i_take`` in the same cycle.

Rename queues
-------------

Each thread has a queue of ``RQ_DEPTH`` (8) entries kept in order, with entry 0
at the head, and a count of valid entries. At the end of a cycle the queue
shifts down by ``i_take[t]`` and the slots that transferred from decode are
written behind the remaining entries. ``o_head_valid[t][k]`` and
``o_head_uop[t][k]`` are entry k of the queue, so R1 sees the heads straight
from flops and the shift mux sits at the end of the cycle, after ``i_take``.

``o_dec_ready[t][s]`` is the register ``ready[t][s]`` gated with ``i_rst_n``.
The register is loaded with "more than s entries free after this cycle's
enqueue and dequeue, and ``i_park[t]`` low". The free count is taken after the
transfers of the same cycle, so the path from ``i_dec_valid`` ends at the
register input and never reaches the port. In reset the register is loaded with
``~i_park[t]`` and the gate holds the port low, so the first cycle after reset
accepts four slots on every thread whose park input was low.

A flush (``i_flush[t].valid``) sets the count to zero at the end of the flush
cycle, which also drops the slots that transfer in that cycle. The ready
register is then loaded from an empty queue.

Thread order
------------

``o_prio_order[p]`` is the thread at priority p, with p = 0 highest. Every
thread appears exactly once, whether or not it is eligible. The order is
computed from flops only:

1. Threads whose starvation age has reached ``starve_limit`` come first, in
   round-robin order among themselves.
2. Threads that have been flushed and have not renamed since come next, so a
   recovering thread reaches R1 as soon as its new path is queued, whatever its
   neighbors hold.
3. The other threads follow by scheduler occupancy, fewest first.
4. Threads with equal occupancy are in round-robin order.

The occupancy comparison is registered, so the order in cycle c uses
``i_sched_occ`` of cycle c-1, itself a register in ``gw_acct``. Round-robin
order starts at the thread after the one served first in the previous group
(the first thread in priority order with a non-zero ``i_take``). In a cycle in
which no thread takes anything the pointer holds.

The starvation age of a thread counts the cycles in which it is eligible and
takes nothing. It is cleared in a cycle in which the thread takes at least one
entry or is flushed, holds while the thread is not eligible, and saturates at
255. A thread is starved in cycle c+1 when its age after cycle c is at least
``starve_limit``. With ``starve_limit`` 0 every thread counts as starved and the
order is plain round robin.

``o_eligible[t]`` is high when the queue holds at least one entry,
``i_flush_pend[t]`` is low and ``i_park_active[t]`` is low.

Fetch gating
------------

``o_fetch_gate[t]`` is the OR of:

* ``i_park_active[t]`` and ``i_flush_pend[t]`` of the same cycle,
* ``i_cap_fail[t]`` of the previous cycle (registered here),
* ``i_head_missed[t]`` of the same cycle when ``gate_miss_en`` is set.

Every term is a flop in its own unit, so the output does not depend on an input
port of the same cycle. The hint is held low while ``i_rst_n`` is low.

Registers
---------

====================  ======================================  ============================  ==========================
Register              Width                                   Reset                         Content
====================  ======================================  ============================  ==========================
``rq_uop_r[t][i]``    ``NUM_THREADS x RQ_DEPTH`` micro-ops    0 for ``i < RENAME_WIDTH``,   queue entries, entry 0 is
                                                              otherwise not reset           the head
``rq_cnt_r[t]``       ``RQ_CNT_W``                            0                             valid entries
``ready_r[t][s]``     ``RENAME_WIDTH``                        ``~i_park[t]``                decode ready before the
                                                                                            reset gate
``age_r[t]``          ``STARVE_W``                            0                             starvation age
``starved_r[t]``      1                                       0                             age at or above
                                                                                            ``starve_limit``
``occ_less_r[a][b]``  ``NUM_THREADS x NUM_THREADS``           0                             thread a had fewer
                                                                                            scheduler entries than b
``rr_ptr_r``          ``THREAD_W``                            0                             first thread in
                                                                                            round-robin order
``cap_fail_r[t]``     1                                       0                             ``i_cap_fail`` of the
                                                                                            previous cycle
====================  ======================================  ============================  ==========================

The four head entries of each queue are reset although their valid count is
zero after reset. R1 reads them in every cycle, and in a netlist started from
unknown state their data would otherwise pass through the mapped R1 grant of
``gw_acct_share`` into the pool counts of ``gw_acct``. The other entries only
reach a head after they are written.

Assertions
----------

======================  ============================================================================
Assertion               Checks
======================  ============================================================================
``a_dec_valid_prefix``  decode valid slots form a prefix (a neighbor contract)
``a_dec_ready_prefix``  ready slots form a prefix
``a_queue_bound``       the count never exceeds ``RQ_DEPTH``
``a_no_overflow``       the transfers of a cycle always fit behind the remaining entries
``a_take_bound``        ``i_take`` is zero for a thread that is not eligible and never exceeds the
                        count
``a_quiet_in_reset``    ready and the fetch gate are low while reset is asserted
``a_parked_not_ready``  ready is low in the cycle after ``i_park`` was high
``a_flush_empties``     the queue is empty after a flush cycle
``a_order_complete``    every thread appears in ``o_prio_order``
======================  ============================================================================
