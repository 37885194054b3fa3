Scheduler unit verification
===========================

The unit testbench runs ``gw_sched``, ``gw_busy`` and ``gw_replay`` connected
as in ``gw_top`` and plays every unit around them: the rename stages, the
execution units, the LSU and the recovery sequencer. It was written from
:doc:`interface`, :doc:`design` and :doc:`replay_protocol`, without the RTL
of the three units. Expected values come from the reference model in
``dv/sched/gw_sched_ref_pkg.sv``. The testbench top is
``dv/sched/gw_sched_tb.sv``.

Structure
---------

The testbench works once per cycle, at the falling clock edge. It first takes
the issue ports, ``o_spec_clear`` and ``o_spec_cancel`` of the cycle, which
come from flops. The neighbor models then drive the cycle's inputs, and one
time step later the release and kill counts and the miss marks are sampled,
because they can depend on the same cycle's inputs. Cycle 0 is the first
cycle after reset, and shadow slots are numbered from it.

.. list-table::
   :header-rows: 1

   * - Model
     - Behavior
   * - Rename
     - Per-thread map tables, free lists and sequence numbers. Up to four
       micro-ops from at most two threads enter R1 per cycle, which clears the
       destination in ``gw_busy`` through ``i_r1``, and reach DS two cycles
       later. A register is allocated only when free, and a freed register
       can be allocated again two cycles after it is freed. Scheduler credits
       are taken in R1 and returned by ``o_release``, ``o_kill`` and the
       kill of micro-ops still in R2 or DS.
   * - Execution units
     - Results are readable from the cycle of the issue plus the latency of
       :doc:`interface`. DIV and FDIV take 3 to 50 cycles and complete on late
       bus 1. A micro-op whose poison meets ``o_spec_cancel`` is dropped, and
       bits in ``o_spec_clear`` are removed.
   * - LSU
     - One status per load on P3 or P4, three cycles after the issue, with a
       programmable mix of hit, miss and conflict. A miss is filled on late bus
       0 after 2 to 200 cycles, one fill per cycle.
   * - Recovery
     - Mispredicts at a branch that completed in the previous cycle, full
       flushes, and flushes aimed at threads whose micro-ops wait in replay.
       Rename of the thread is blocked in the cycle before the flush and in the
       flush cycle.
   * - Commit
     - In program order per thread, up to four per cycle. The old register of
       the destination is freed at commit.
   * - Unit busy
     - Random bursts of ``i_div_busy`` and ``i_fdiv_busy``.

Each micro-op carries its own identifier in ``payload``, so every issue names
its micro-op without help from the engine. The value model records, for every
physical register, which micro-op wrote it last and from which cycle the value
is readable.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Operands
     - At its issue cycle every source of a micro-op that is not cancelled
       holds the value of its producer.
   * - Issue bundle
     - Thread, sequence number, reorder buffer entry, class, sources,
       destination and checkpoint match the dispatched micro-op. The port is
       legal for the class. No issue earlier than two cycles after DS.
   * - Exactly once
     - No issue after the micro-op completed or while an issue of it is still
       in flight, a missed load is never issued again, no decode-exception
       micro-op is issued, and no micro-op of a flushed thread appears later
       than the cycle after the flush.
   * - Poison
     - A bundle carries exactly the slot bits of the loads that produce its
       sources and appeared four cycles earlier. A bit that is cancelled in the
       issue cycle must be present. Every bit must be cleared or cancelled in
       the issue cycle.
   * - Announcements
     - ``o_spec_clear`` and ``o_spec_cancel`` equal the slot bits of the
       statuses of the previous cycle whose issue was neither cancelled nor
       killed.
   * - Miss mark
     - ``o_miss`` names every live load that misses, in its status cycle.
   * - Result bus
     - No two results of non-cancelled micro-ops return on one port in one
       cycle (DR-08).
   * - DIV and FDIV
     - No DIV on P2 within two cycles of the previous one, nor two cycles after
       ``i_div_busy`` was high (DR-07). Likewise FDIV on P5.
   * - Load order
     - A load appears only after every older store of its thread has appeared
       in an earlier cycle and was not cancelled.
   * - Release and kill
     - Per thread, the running sum of ``o_release`` and ``o_kill`` stays between
       the entries that must have left the scheduler and those that may have.
       An entry may leave from its last select (non-load) or its status (load),
       and must have left two cycles later. A killed entry must be counted by
       the cycle after the flush. ``o_kill`` is zero outside flushes. After
       every drain the sum equals the entries written.
   * - Progress
     - Every dispatched micro-op completes or is killed within 4,000 cycles.
   * - Poison
     - The RTL assertions ``a_poison_live`` of ``gw_sched_ready``,
       ``gw_sched_delay`` and ``gw_busy`` check in every cycle that every
       poison bit of a valid entry, a valid delay-line stage, a register that
       is not free and a dispatch lookup names a slot held by a live load.
       The testbench drives the free vectors of ``gw_busy`` from its rename
       model, as they stand at the start of the cycle.
   * - Reset
     - While ``i_rst_n`` is low, ``o_iss_valid``, ``o_spec_cancel`` and
       ``o_spec_clear`` are zero. The inputs carry random values in reset.

Directed cases
--------------

Each directed case starts from reset with random initial state, and is aligned
on the issue cycles that it observes. S is the select cycle of the first load,
one cycle before it appears on its port.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and expectation
   * - ``latency``
     - Chains of ALU, MUL, FPU, load and DIV micro-ops. Each dependent appears
       exactly 1, 3, 4, 4 or (after the late bus) 2 cycles after its producer.
   * - ``dr04_lookup``
     - A DIV on a load reaches DS in S+4, when the load misses. It is issued
       two cycles after the fill. With a hit (``dr04_lookup_hit``) it appears
       in S+6 without the bit.
   * - ``dr04_broadcast``
     - L2 on L1 misses. An ALU micro-op on L2 dispatched in S2+3 is cancelled,
       and its dependent dispatched in S2+4 waits for its reissue.
   * - ``dr07``
     - Six DIVs appear three cycles apart. During six cycles of busy no DIV or
       FDIV appears, and FPU micro-ops still issue on P5.
   * - ``dr08``, ``dr08_pair``
     - ALU and MUL micro-ops of four threads load P2. Branches waiting on a DIV
       bind ALU micro-ops to P2 next to a MUL, with the ALU dispatched or
       woken in the cycle after the MUL's select and placed in each slot of the
       group. ``dr08_pair`` needs 32 scheduler entries and is skipped in the
       small build.
   * - ``bind_balance``
     - Groups of ALU micro-ops of every thread wait on loads that miss, so
       every entry stays waiting while the burst is bound. The reference
       binds the same micro-ops one after another in dispatch order, each to
       the legal port with the fewest waiting entries. The number of burst
       micro-ops that issue on each of P0 to P2 must be within one of the
       reference's, and once woken the burst must issue within the deepest
       port's count plus the spread of the fills plus two cycles. It runs
       first with empty ports, then (32 entries or more) with P0 and P1 held
       by waiting branches, where the reference sends the first ALU
       micro-ops to P2.
   * - ``dr09``
     - A load of thread 1 is flushed in its select cycle or while it waits for
       its status, twelve times. A load of thread 0 selected five cycles after
       it takes the same slot on time.
   * - ``dr11``
     - A load without sources conflicts twice and is selected again five cycles
       after each issue. Two loads conflict on both ports in one cycle.
   * - ``dr14``
     - L2 on L1 is selected in S+4 when L1 misses. An ALU micro-op on L2
       dispatched in S+7 waits for the reissue of L2.
   * - ``spec_clear``
     - A DIV is issued on a load that hits, and a load on the same result
       takes the slot in S+5 and misses. The DIV completes once.
   * - ``own_bit``
     - A load that misses carries no poison and is filled. A load on a load
       carries the bit of its producer only.
   * - ``status_by_slot``
     - L2's cancelled issue reports a miss four cycles after its slot was
       taken, while its reissue is in flight. Only the reissue's status counts.
   * - ``flush_replay_0`` to ``_2``
     - Dependents of a missed load wait in replay when the thread is flushed
       at an older branch, at a branch between the load and its dependents,
       or in full. Another thread runs alongside.
   * - ``full_scheduler``
     - Dependents of a 150-cycle miss fill every scheduler entry.
   * - ``store_load``
     - A load waits for an older store of its thread, also when the store was
       issued on a load's speculative wakeup. Another thread's load does not
       wait.
   * - ``reset``
     - Reset of one and of three cycles in random traffic, with a dispatch in
       the first cycle after each.
   * - ``reset_outputs``
     - Four more resets in traffic. Fails if any reset of the run, in any
       case, saw a valid issue or a slot mask while ``i_rst_n`` was low.

The four ``random`` phases run 10,000 cycles each, with a reset every 2,500
cycles or so and a dispatch in the first cycle after it. They stress in turn a
default mix, dense dependences with many misses and conflicts, long misses
with frequent flushes, and DIV, FDIV and MUL under busy.

Running
-------

``make test-sched-build`` builds the full and the small configuration into
``build/vsched`` with assertions on and random initial state.
``make test-sched`` runs seeds 1 to 4 of the full build and 5 and 6 of the
small build. A single run takes ``+seed=N``, ``+test=NAME`` (a case, ``directed``
or ``random``), ``+scale=N`` to lengthen the random phases and ``+trace`` to
print every issue, status, dispatch and flush. ``+fault=1`` (results readable
one cycle late) and ``+fault=2`` (cancels ignored by the execution model)
plant faults in the model and must make the operand check fail.

Readings of the specification
-----------------------------

Where the documents leave room, the testbench takes these readings:

* ``i_div_busy`` is registered, so a DIV must not appear two cycles after
  busy was high. A DIV that appears in the cycle right after busy is counted
  but not flagged.
* A bundle of a dependent selected in its load's status cycle may lack the
  load's bit when the status is a hit, because the clear acts on every value
  written at that edge.
* A micro-op selected in its thread's flush cycle may be suppressed instead of
  issued.

Results
-------

The table below is the last complete run of ``make test-sched``, made before
the port binding was taken off the dispatch cycle and before ``bind_balance``
and the poison assertions existed. Every case then in the list ran on seeds 1
to 4 of the full build and 5 and 6 of the small build, with assertions on and
random initial state, and no check failed. ``dr08_pair`` is not run in the
small build.

After those changes seed 1 of the full build passed all 25 cases (44,496
cycles) and seeds 5 and 6 of the small build all 24 (43,122 and 43,427
cycles), ``bind_balance`` included, with the poison assertions on. Seeds 2 to
4 of the full build have not run since.

The poison assertions were shown to fire on a copy of the RTL in which the
integer registers of ``gw_busy`` keep their cleared bits (the clear mask left
out of one line of the table update). ``a_poison_live`` of ``gw_busy`` failed
on seed 5 of the small build at simulation time 515, and the run stopped.

.. list-table::
   :header-rows: 1

   * - Build
     - Seed
     - Cases passed
     - Cases failed
     - Cycles
   * - full
     - 1
     - 24
     - 0
     - 43,952
   * - full
     - 2
     - 24
     - 0
     - 43,937
   * - full
     - 3
     - 24
     - 0
     - 44,016
   * - full
     - 4
     - 24
     - 0
     - 44,050
   * - small
     - 5
     - 23
     - 0
     - 43,082
   * - small
     - 6
     - 23
     - 0
     - 42,930

The random phases of full seed 1 reached these points, among others: 7,288
cycles with every scheduler credit taken, 1,337 micro-ops killed while
waiting in replay, 1,356 missed loads killed before their fill, 8,507 cycles
with loads on both load ports, 3,211 conflicts, 5,584 misses, 3,427 ALU
issues on P2 next to 9,301 MUL issues, 4,815 cancelled issues and 42 resets.
Every poisoned bundle seen was cancelled. The engine removes a bit that hits
in the select cycle before the bundle leaves, so ``o_spec_clear`` never met a
bundle that still held its bit.

Not covered here: the oldest-first order of the pickers, RTL line coverage and
formal proofs. The port binding is checked only by ``bind_balance``, through
the issue ports of micro-ops that wait together.
