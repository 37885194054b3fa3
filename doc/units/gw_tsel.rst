gw_tsel
=======

``gw_tsel`` holds the rename queue of each thread, presents the first four
entries of each queue to R1, orders the threads for ``gw_acct`` and drives the
fetch-gating hints. Share sizing is done in ``gw_acct``, which returns the
entries it took from each thread on ``i_take`` in the same cycle.

============================================================  =========================================
Port                                                          Use
============================================================  =========================================
``i_dec_valid``, ``i_dec_uop``, ``o_dec_ready``               decode lanes of :doc:`../interface`
``o_head_valid[t][k]``, ``o_head_uop[t][k]``                  queue entry k of thread t, from flops
``o_prio_order[p]``                                           thread at priority p, 0 highest
``o_eligible[t]``                                             thread t may rename
``i_take[t]``                                                 entries taken from thread t in R1
``i_sched_occ``, ``i_cap_fail``, ``i_head_missed``            inputs of the order and of the fetch gate
``i_flush``, ``i_flush_pend``, ``i_park``, ``i_park_active``  recovery and park state
``o_fetch_gate[t]``                                           fetch-gating hint
============================================================  =========================================

Rename queues
-------------

Each queue holds ``RQ_DEPTH`` (8) entries in order, with entry 0 at the head,
and a count of valid entries. At the end of a cycle the queue shifts down by
``i_take[t]`` and the slots transferred from decode are written behind the
remaining entries, so R1 reads the heads straight from flops. A flush sets the
count to zero at the end of the flush cycle, which also drops the slots
transferred in that cycle.

``o_dec_ready[t][s]`` is the register ``ready_r[t][s]`` gated with ``i_rst_n``.
The register is set when more than s entries will be free after this cycle's
enqueue and dequeue and ``i_park[t]`` is low, so the path from ``i_dec_valid``
ends at the register. In reset it takes ``~i_park[t]``, and the first cycle
after reset accepts four slots on each thread whose park input was low.

The head entries are reset, although the count is zero after reset, because in
a netlist started from X their data would otherwise pass through the R1 grant
of ``gw_acct_share`` into the pool counts of ``gw_acct``. The other entries are
not reset.

Thread order
------------

Each thread appears once in ``o_prio_order``, eligible or not, in this order:

1. threads whose starvation age has reached ``starve_limit``, in round-robin
   order,
2. threads flushed since they last renamed, so a recovering thread reaches R1 as
   soon as its new path is queued,
3. the others by scheduler occupancy, fewest first,
4. equal occupancy in round-robin order.

The order is computed from flops. The occupancy comparison is registered, so the
order in cycle c uses ``i_sched_occ`` of cycle c-1. Round robin starts at the
thread after the first thread in priority order with a non-zero ``i_take`` in
the previous group, and the pointer holds in a cycle in which nothing is taken.

The starvation age counts cycles in which the thread is eligible and takes
nothing. It is cleared when the thread takes an entry or is flushed, holds while
the thread is not eligible, and saturates at 255. A thread is starved in cycle
c+1 when its age after cycle c is at least ``starve_limit``, so a limit of 0
gives plain round robin. ``o_eligible[t]`` is high when the queue holds an entry
and ``i_flush_pend[t]`` and ``i_park_active[t]`` are low.

Fetch gating
------------

``o_fetch_gate[t]`` is the OR of ``i_park_active[t]``, ``i_flush_pend[t]``,
``i_cap_fail[t]`` of the previous cycle (registered here) and, when
``gate_miss_en`` is set, ``i_head_missed[t]``. Every term is a flop in its own
unit, and the hint is held low in reset.

Assertions
----------

The unit asserts that decode valid and ready slots form prefixes, that the queue
never overflows, that ``i_take`` stays within the count of an eligible thread,
that ready and the fetch gate are low in reset and ready low after ``i_park``,
that a flush empties the queue and that each thread appears in ``o_prio_order``.
