Scheduler unit verification
===========================

The testbench ``dv/sched/gw_sched_tb.sv`` runs ``gw_sched``, ``gw_busy`` and
``gw_replay`` connected as in ``gw_top`` and plays every unit around them. It is
written from :doc:`interface`, :doc:`design` and :doc:`replay_protocol`, and its
expected values come from the reference model ``dv/sched/gw_sched_ref_pkg.sv``.
The testbench works once per cycle at the falling clock edge. It takes the issue
ports, ``o_spec_clear`` and ``o_spec_cancel``, which come from flops, then
drives the cycle's inputs, and one time step later samples the release and kill
counts and the miss marks. Cycle 0 is the first cycle after reset.

The rename model keeps per-thread maps, free lists and sequence numbers, sends
up to four micro-ops from two threads through R1 (clearing the destination in
``gw_busy``) and DS two cycles later, reuses a freed register two cycles after
it is freed, and takes scheduler credits back from ``o_release``, ``o_kill`` and
the kills in R2 and DS. The execution model makes results readable at issue plus
the latency of :doc:`interface`, runs DIV and FDIV for 3 to 50 cycles on late
bus 1, and drops and cleans micro-ops by ``o_spec_cancel`` and
``o_spec_clear``. The LSU model reports one status per load three cycles after
issue with a set mix of hit, miss and conflict, and fills on late bus 0 after 2
to 200 cycles. Recovery comes as mispredicts at a branch completed in the
previous cycle, full flushes and flushes aimed at threads with micro-ops in
replay, with rename blocked before and in the flush cycle. Commit is in program
order per thread, up to four per cycle, and frees the old register. Random
bursts of ``i_div_busy`` and ``i_fdiv_busy`` are driven. Each micro-op carries
its identifier in ``payload``, and the value model records for every physical
register its last writer and the cycle from which the value is readable.

================  ====================================================================================
Check             Rule
================  ====================================================================================
Operands          every source of a micro-op not cancelled holds its producer's value at issue
Issue bundle      fields of the dispatched micro-op, a legal port, no issue earlier than two cycles
                  after DS
Exactly once      no issue after completion or while an issue is in flight, no reissue of a missed
                  load, no issue of a decode exception, nothing of a flushed thread after the cycle
                  after its flush
Poison            exactly the slot bits of the loads behind its sources that issued four cycles
                  earlier, each cleared or cancelled in the issue cycle
Announcements     ``o_spec_clear`` and ``o_spec_cancel`` equal the bits of the previous cycle's
                  statuses whose issue was neither cancelled nor killed
Miss mark         ``o_miss`` names every live load that misses, in its status cycle
Result bus        no two results of non-cancelled micro-ops on one port in one cycle (DR-08)
DIV and FDIV      none within two cycles of the previous one or two cycles after busy was high (DR-07)
Load order        a load appears only after every older store of its thread appeared earlier and was
                  not cancelled
Release and kill  per thread the sums of ``o_release`` and ``o_kill`` lie between the entries that
                  must and may have left, a killed entry is counted by the cycle after the flush, and
                  after every drain the sum equals the entries written
Progress          every micro-op completes or is killed within 4,000 cycles
Poison liveness   ``a_poison_live`` of ``gw_sched_ready``, ``gw_sched_delay`` and ``gw_busy``, with
                  the free vectors driven from the rename model
Reset             ``o_iss_valid``, ``o_spec_cancel`` and ``o_spec_clear`` zero while ``i_rst_n`` is
                  low, with random inputs
================  ====================================================================================

Each directed case starts from reset with random initial state. S is the select
cycle of the first load.

============================  ==========================================================================================
Case                          Stimulus and expectation
============================  ==========================================================================================
``latency``                   chains of ALU, MUL, FPU, load and DIV micro-ops, each dependent 1, 3, 4, 4 or (after the
                              late bus) 2 cycles after its producer
``dr04_lookup``, ``_hit``     a DIV on a load reaches DS in S+4 when the load misses and issues after the fill, or on a
                              hit appears in S+6 without the bit
``dr04_broadcast``            an ALU micro-op on a missing L2 is cancelled, and its dependent waits for the reissue
``dr07``                      DIVs three cycles apart, none during busy, FPU still issuing on P5
``dr08``, ``dr08_pair``       ALU micro-ops beside a MUL on P2 in every slot of the group (``dr08_pair`` needs 32
                              entries)
``bind_balance``              a burst of waiting ALU micro-ops issues on P0 to P2 within one of the reference's
                              sequential binding, with and without P0 and P1 held
``dr09``                      a load flushed in its select cycle or while waiting, twelve times, and a load of another
                              thread taking the slot five cycles later
``dr11``                      a load without sources conflicts twice and is reselected five cycles after each issue,
                              conflicts on both ports in one cycle
``dr14``                      L2 on L1 selected in S+4 when L1 misses, its ALU dependent waiting for L2's reissue
``spec_clear``                a DIV on a hit load completes once although the next load in its slot misses
``own_bit``                   a missing load carries no poison and is filled, a load on a load carries its producer's
                              bit only
``status_by_slot``            the status of a cancelled issue is ignored while the reissue is in flight
``flush_replay_0`` to ``_2``  dependents of a missed load in replay when the thread is flushed at an older branch, at a
                              branch between, or in full
``full_scheduler``            dependents of a 150-cycle miss fill every entry
``store_load``                a load waits for an older store of its thread, not for another thread's
``reset``, ``reset_outputs``  resets of one and three cycles in traffic with a dispatch in the first cycle after, and no
                              valid issue or mask in any reset cycle
============================  ==========================================================================================

The four ``random`` phases run 10,000 cycles each with a reset about every
2,500 cycles, stressing in turn a default mix, dense dependences with many
misses and conflicts, long misses with frequent flushes, and DIV, FDIV and MUL
under busy. ``+fault=1`` (results readable one cycle late) and ``+fault=2``
(cancels ignored) plant faults in the model and must make the operand check
fail.

Results
-------

``make test-sched-build`` builds both configurations into ``build/vsched`` with
assertions on and random initial state. ``make test-sched`` runs seeds 1 to 4
of the full build and 5 and 6 of the small build. A run takes ``+seed=N``,
``+test=NAME`` (a case, ``directed`` or ``random``), ``+scale=N`` and
``+trace``. ``dr08_pair`` does not run in the small build.

=====  ==========  ============  ============  ==============
Build  Seed        Cases passed  Cycles        Commit
=====  ==========  ============  ============  ==============
full   1           25 of 25      44,496        not recorded
small  5           24 of 24      43,122        not recorded
small  6           24 of 24      43,427        not recorded
=====  ==========  ============  ============  ==============

These runs include ``bind_balance`` and the poison assertions. The whole of
``make test-sched`` passed as a part of the CI run of commit ce16fa1 (``bash
.ci/run``, 19 of 19 parts). The poison assertions are shown to fire on a copy of
the RTL in which ``gw_busy`` keeps cleared bits (seed 5, small build). The
oldest-first order of the pickers is not checked here, and the port binding only
through ``bind_balance``.

The testbench takes these readings of the specification.

* ``i_div_busy`` is registered, so a DIV must not appear two cycles after busy
  was high. One that appears in the cycle right after busy is not flagged.
* A dependent selected in its load's status cycle may lack the load's bit when
  the status is a hit.
* A micro-op selected in its thread's flush cycle may be suppressed instead of
  issued.
