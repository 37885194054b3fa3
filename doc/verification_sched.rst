Scheduler unit verification
===========================

The testbench ``dv/sched/gw_sched_tb.sv`` runs ``gw_sched``, ``gw_busy`` and
``gw_replay`` connected as in ``gw_top`` and plays each unit around them. It is
written from :doc:`interface`, :doc:`design` and :doc:`replay_protocol`, and its
expected values come from the reference model ``dv/sched/gw_sched_ref_pkg.sv``.
At each falling edge it takes the issue ports, ``o_spec_clear`` and
``o_spec_cancel``, drives the cycle's inputs, and one time step later samples
the release and kill counts and the miss marks. Cycle 0 is the first cycle
after reset.

The rename model keeps per-thread maps, free lists and sequence numbers, sends
up to four micro-ops from two threads through R1 and DS, reuses a register two
cycles after it is freed, and takes scheduler credits back from ``o_release``,
``o_kill`` and the kills in R2 and DS. The execution model makes results
readable at I+L (:doc:`interface`), runs DIV and FDIV for 3 to 50 cycles on late
bus 1 and obeys ``o_spec_cancel`` and ``o_spec_clear``. The LSU model reports
one status per load in I+3, from a set mix of hit, miss and conflict, and fills
after 2 to 200 cycles. Recovery comes as mispredicts at a branch completed in
the previous cycle, full flushes and flushes aimed at threads with micro-ops in
replay, with rename blocked before and in the flush cycle. Commit is in program
order, up to four per cycle. ``i_div_busy`` and ``i_fdiv_busy`` are driven in
random bursts. Each micro-op carries its identifier in ``payload``, and the
value model records the last writer of every register and the cycle from which
its value is readable.

In each cycle the testbench checks that each source of a micro-op that is not
cancelled holds its producer's value at issue, that the issue bundle matches the
dispatched micro-op on a legal port no earlier than two cycles after DS, and
that nothing issues twice, after completion, as a reissue of a missed load, with
a decode exception or for a flushed thread after the cycle after its flush. The
poison must be exactly the slot bits of the loads behind the sources that issued
four cycles earlier, each of them cleared or cancelled in the issue cycle, and
``o_spec_clear`` and ``o_spec_cancel`` must carry the bits of the previous
cycle's statuses whose issue was neither cancelled nor killed. ``o_miss`` must
name every live load that misses. It also checks the result bus (DR-08), the DIV
and FDIV spacing and busy (DR-07), that a load appears only after every older
store of its thread appeared uncancelled in an earlier cycle, that the release
and kill counts of each thread lie between the entries that must and may have
left, count a killed entry by the cycle after its flush and match the entries
written after every drain, that each micro-op completes or is killed within
4,000 cycles, that the issue valids and masks are zero in reset under random
inputs, and the ``a_poison_live`` assertions with the free vectors of the rename
model.

Each directed case starts from reset with random initial state. The cases
``dr04_lookup``, ``dr04_broadcast``, ``dr09``, ``dr11``, ``dr14``,
``spec_clear``, ``own_bit`` and ``status_by_slot`` are the model counterexamples
of :doc:`replay_protocol` (Counterexamples as directed tests), and
``dr04_lookup_hit`` is the hit variant of the first, in which the DIV appears in
S+6 without the bit. The others are below.

============================  ========================================================================================
Case                          Stimulus and expectation
============================  ========================================================================================
``latency``                   chains of ALU, MUL, FPU, load and DIV micro-ops, each dependent 1, 3, 4, 4 or (after the
                              late bus) 2 cycles after its producer
``dr07``                      DIVs three cycles apart, none during busy, FPU still issuing on P5
``dr08``, ``dr08_pair``       ALU micro-ops beside a MUL on P2 in each slot of the group (``dr08_pair`` needs 32
                              entries)
``bind_balance``              a burst of waiting ALU micro-ops issues on P0 to P2 within one of the reference's
                              sequential binding, with and without P0 and P1 held
``flush_replay_0`` to ``_2``  dependents of a missed load in replay when the thread is flushed at an older branch, at
                              a branch between, or in full
``full_scheduler``            dependents of a 150-cycle miss fill each entry
``store_load``                a load waits for an older store of its thread, not for another thread's
``reset``, ``reset_outputs``  resets of one and three cycles in traffic with a dispatch in the first cycle after, and
                              no valid issue or mask in any reset cycle
============================  ========================================================================================

The four ``random`` phases run 10,000 cycles each with a reset about every 2,500
cycles, stressing in turn a default mix, dense dependences with many misses and
conflicts, long misses with frequent flushes, and DIV, FDIV and MUL under busy.
``+fault=1`` (results readable one cycle late) and ``+fault=2`` (cancels
ignored) plant faults in the model and must make the operand check fail.

The testbench takes these readings of the specification.

* ``i_div_busy`` is registered, so a DIV must not appear two cycles after busy
  was high. One that appears in the cycle right after busy is not flagged.
* A dependent selected in its load's status cycle may lack the load's bit when
  the status is a hit.
* A micro-op selected in its thread's flush cycle may be suppressed instead of
  issued.

The oldest-first order of the pickers is not checked, and the port binding only
through ``bind_balance``.

Results
-------

``make test-sched-build`` builds both configurations into ``build/vsched`` with
assertions on and random initial state. ``make test-sched`` runs seeds 1 to 4 of
the full build and 5 and 6 of the small build. A run takes ``+seed=N``,
``+test=NAME`` (a case, ``directed`` or ``random``), ``+scale=N`` and
``+trace``. ``dr08_pair`` does not run in the small build.

=====  ====  ============  ======  ===================  ============
Build  Seed  Cases passed  Cycles  Make target          Commit
=====  ====  ============  ======  ===================  ============
full   1     25 of 25      44,496  ``make test-sched``  not recorded
small  5     24 of 24      43,122  ``make test-sched``  not recorded
small  6     24 of 24      43,427  ``make test-sched``  not recorded
=====  ====  ============  ======  ===================  ============

These runs include ``bind_balance`` and the poison assertions. The whole of
``make test-sched`` passed in the CI run of commit ce16fa1 (``bash .ci/run``, 19
of 19 parts). The poison assertions fire on a copy of the RTL in which
``gw_busy`` keeps cleared bits (seed 5, small build).
