Top-level verification
======================

The top-level testbench runs ``gw_top`` in Verilator against C++ models of every
neighbor and one transaction-level reference model, all in ``dv/harness`` and
written from :doc:`interface` alone. The wrapper ``dv/tb/gw_tb_top.sv`` flattens
the packed ports and brings out the signals below. No other internal signal is
read.

===================================  ==========================================  ====================================
Wrapper output                       Signal                                      Use
===================================  ==========================================  ====================================
``o_r1_slot``                        ``r1_slot``, the group in R1                allocation, mispredict latency, lost
                                                                                 slots
``o_int_free``, ``o_fp_free``        free vectors of ``gw_freelist``             register ownership
``o_int_mapped``, ``o_fp_mapped``    committed-map vectors of ``gw_rat``         register ownership
``o_occ``, ``o_level``, ``o_stall``  the values behind ``OCC_*``, ``LEVEL`` and  occupancy, caps, stall causes
                                     ``STALL_*``
===================================  ==========================================  ====================================

A test is a random or program-driven run with a fixed seed. It passes once each
thread has committed its whole program, all stores are released and the final
register reads agree with the reference. It fails on a failed check, an RTL
assertion, a hang or the cycle limit. In each cycle the outputs, which come from
flops, are read first and checked in this order: commits, flushes (so a full
flush sees the commits of its cycle), issues, then the clear and cancel masks.
The models then drive the inputs, the model is evaluated with the clock low so
that an APB read can be sampled, and the edge is applied.

Stimulus
--------

Each micro-op presented by decode is a new instance with its own identifier in
``payload``, so an issue bundle names its instance without help from the engine.
The reference numbers every transferred micro-op in its thread's sequence,
rewinds the numbers on recovery and expects ``seq`` to be the number modulo 512
from a base learned at the first sequence number after reset.

In a random program the reference computes every value in program order. A
result is a 64-bit hash of the thread, the index, the class and the source
values. A load reads 1 to 8 bytes at ``(src0 + imm) mod 256`` of the thread's
own memory, and a store writes the low bytes of ``src1``. Each register starts
at a value of its own and every free register at a marker, so a read of a wrong
or unwritten register is seen. A branch requests a checkpoint with probability
0.9, and a test can turn aligned quads into groups of four (or three)
checkpointed branches. A few micro-ops carry a decode or execution exception,
which traps without writing the destination, and the next index is the
handler. In ISS mode each thread runs the commit log of one test program
(``build/iss/*.log``, from ``dv/iss``), with values from the log and the memory
of the LSU model. A trap record becomes a decode exception when ``rv_decode``
raises one with the same cause, and an execution exception otherwise.

Decode presents a prefix of up to four micro-ops per thread and holds it until
it transfers, withholding or shortening groups at random. Checkpointed branches
are marked mispredicted at random. After a mispredicted branch or a micro-op
that will trap, decode presents wrong-path micro-ops, with exceptions and
mispredicts of their own, until the flush. After a park flush with ``redirect``
clear it continues from its own fetch point. Park requests are raised at random
and held until the thread reports parked and for a random time after.

Neighbor models
---------------

An issued micro-op reads its sources through ``src_tag`` in its issue cycle I.
A fixed-latency micro-op completes on its port in I+L-1, the earliest cycle
that keeps each completion bus to one report per cycle, and its result is
readable from I+L as :doc:`interface` (Issue and execution) requires. DIV and
FDIV report on late bus 1 after 6 to 24 cycles and hold their busy input from
issue to the cycle before the report, raising it at random besides
(``p_unit_busy``, 0.05). A checkpointed branch resolves on the resolution port
of its issue port in its completion cycle. A directed test can set the DIV and
FDIV latency, and can hold back the completion report of an ALU, MUL or FPU
micro-op by a number of cycles. Its result is still readable from I+L, and the
report goes out in the first cycle from then on in which no other report uses
the port's completion bus.

The units obey the clear and cancel masks. A report that falls due in the flush
cycle for a killed micro-op is still sent with probability 0.5, because the
engine must drop it. The LSU reports one status per load issue in I+3 (miss,
bank conflict, and a pair conflict of the P4 load when both ports issue), fills
a miss on late bus 0 after ``miss_min`` to ``miss_max`` cycles, merges a load's
value from the youngest older issued store of its thread and the memory, and
releases committed stores in order, 1 to 4 at a time, after ``release_delay``
cycles.

Checks
------

The reference keeps, per thread, the live micro-ops in program order, the
speculative and committed maps from architectural register to producing micro-op
and the store queue, and the owner of every physical register and reorder buffer
entry. These checks run at the ports.

==================  ==================================================================================================
Check               Rule
==================  ==================================================================================================
Issue identity      the payload names a live instance, and thread, class, port, ``seq``, bank ``seq mod 4`` and row
                    agree with it
Killed micro-op     never issued after its flush cycle, never committed
Double issue        none while the micro-op is in a unit or after completion
Source tags         each valid source carries the destination tag of the youngest older producer of its thread or the
                    reset mapping
Source values       for a correct-path micro-op not cancelled in its issue cycle, the value read through the tag
                    equals the reference
Register ownership  a destination is neither mapped nor the destination of another live micro-op when first seen
Reorder buffer      an entry is held by one live micro-op at a time
Poison              each bit names a slot whose load issued one to four cycles earlier, and a load never carries its
                    own bit
Load ordering       a load issues only after every older store of its thread issued in an earlier cycle and lost its
                    poison
DIV, FDIV, buses    the busy and spacing rules of DIV and FDIV and the result-bus rule of :doc:`interface` (Issue and
                    execution), and at most one completion per port per cycle
Slot announcement   in I+4 the slot bit is set in ``o_spec_clear`` for a hit, in ``o_spec_cancel`` for a miss or
                    conflict, in neither for a cancelled or killed load
Commit              correct path, program order, at most two threads per cycle, no exception, fields and ``dst_preg``
                    as issued, and the value in ``dst_preg`` equal to the reference
Flushes             cycle, kind and fields as :doc:`interface` (Recovery) gives, with the oldest mispredict of a cycle
                    winning, ``o_trap`` and its cause beside a TRAP flush, and a PARK flush that lost to a trap one
                    cycle later
Decode ready        a prefix, low in the cycle after ``i_park`` was high, all high in the first cycle after reset
Parked              rises only after the park flush with the thread empty, falls in the cycle after ``i_park`` falls,
                    and has the fetch gate high
Reset               every valid and ready output low in each reset cycle, ``o_parked``, ``o_fetch_gate``,
                    ``o_spec_cancel`` and ``o_spec_clear`` zero, with traffic presented
Register block      reset values of ID, CTRL, RATIO0 and LEVEL, PSLVERR and zero data on an unmapped address, PREADY
                    in every access
Hang                a commit, trap or park flush at least every ``watchdog`` cycles while any thread holds work
Counters            every 97 cycles the ``OCC_*`` and ``COMMITTED`` of one thread lie between the issued and the
                    transferred live micro-ops of the last five cycles (for the scheduler, zero and the live micro-ops
                    not completed), and at the end of a drained test ``OCC_*`` read zero and ``COMMITTED`` and
                    ``STALL_*`` equal the testbench's counts
==================  ==================================================================================================

The reference also follows each micro-op from its R1 cycle on ``o_r1_slot``
until it commits or is killed. A resource is allocated at the end of its R1
cycle and returned at the end of the cycle of its commit, flush or store
release. These checks run in every cycle.

==================  ==================================================================================================
Check               Rule
==================  ==================================================================================================
R1 group            every valid slot holds the next queued micro-op of its thread with the expected ``seq`` and
                    resources, an entry in bank ``seq mod 4`` that no tracked micro-op holds, and a free destination
Register ownership  each register is exactly one of free, committed-mapped or the destination of a live micro-op, as
                    both stood at the end of the previous cycle
Occupancy           ``OCC_INT``, ``OCC_FP``, ``OCC_ROB``, ``OCC_LQ`` and ``OCC_SQ`` equal the reference, ``OCC_CKPT``
                    lies within the checkpoints taken and freed in the previous cycle, and ``OCC_SCHED`` is at least
                    the renamed micro-ops not yet issued
Caps                a thread that renames while capped holds no more of each structure than its cap in force less its
                    share's demand (checkpoints only at a request)
Cap level           ``o_level`` equals the cap model's level of the previous cycle
Isolation           in the cycle after a flush of one thread, every other thread shows the reference's occupancies
                    (``OCC_CKPT`` and ``OCC_SCHED`` within bounds), and its live destinations are neither free nor
                    mapped and its committed maps mapped
Completion count    a committed micro-op completed exactly once, from one issue neither cancelled nor lost to a bank
                    conflict
Stall cause         a thread with queued micro-ops, no recovery event and fewer taken than ``min(4, queued)`` reports
                    one cause, ``STALL_SLOT`` only when it took nothing or the group was full, ``STALL_CKPT`` only at
                    a request, ``STALL_CAP`` or ``STALL_CKPT`` when its demand exceeds one of the six other caps, and
                    never ``STALL_CAP`` when uncapped or within every cap (not checked while parked and for three
                    cycles after ``i_park``)
Fetch gate          high in c when ``i_park`` was high in c-2 and c-1, or ``GATE_MISS_EN`` is set and the head was a
                    missed load in c-3 to c, and low when from c-3 to c+1 the thread had no park, flush, mispredict or
                    missed head, was not parked in c and reported no stall in c-2 or c-1
==================  ==================================================================================================

The cap model (``Climber`` and ``CapRegs``) follows :doc:`interface` (Cap
levels, Cap timing) and :doc:`units/gw_capctl`, with its epoch counter at zero
in the first cycle after reset.

Tests
-----

The test kinds are ``idle`` (reset and register block checks, no traffic),
``smoke`` (four threads of 1,500 micro-ops, 10% mispredicts, 5% misses and
conflicts), ``single`` (thread 0 alone with 15% mispredicts, traps, park and
unpark), ``stress`` (four threads, 15% mispredicts, 10% misses and conflicts,
pair conflicts, parks, 12 architectural registers), ``reset`` (reset in
mid-traffic for three cycles, each lane presenting in the first cycle after it),
``caps`` (four threads with 100 to 300 cycle misses), ``parks`` (each thread
parked every 300 cycles on average) and ``iss`` (four log programs with
mispredicts, misses and conflicts). The ``caps-*`` and ``isolation-*`` runs are
described in :doc:`verification_caps`.

The run lists in ``dv/harness/runs.mk`` give test, seed and cycles, and
``top_runs.py`` starts them ``TOP_JOBS`` (8) at a time on
``build/top/obj/Vgw_tb_top`` with logs in ``build/top/logs``. A test name with
``@rand`` runs with ``+verilator+rand+reset+2``. With ``--run-cycles`` each
program ends where decode stands at that cycle, then the run drains and makes
its end checks, and ``--skip-check=NAME`` turns one every-cycle check off. A run
without its ``summary`` line counts as failed. A target fails if any run failed
or missed, except a run listed in ``dv/harness/known_failing.txt``, which must
have its line in :doc:`known_issues`.

==========================  ==========================================================================================
Make target                 Runs
==========================  ==========================================================================================
``test-top-smoke``          ``idle`` 1, ``smoke`` 1 and 2
``test-top-random``         22 runs of 40,000 or 50,000 cycles over every kind and 22 seeds, failing below a million
                            cycles, twenty seeds or a kind
``test-top-iss``            ``iss`` 1 and 2, after building the logs
``test-top-small``          the small build: ``idle`` 1, ``smoke`` 1 and 2, ``single`` 1, ``stress`` 1,
                            ``stress@rand`` 12, ``park`` 1 and 2 (a park every 250 cycles), ``reset`` 1, ``caps`` 1,
                            ``caps-low`` 1 and 2 (fixed level 8 with ``EPOCH`` 0, so both threads run against
                            caps), and the directed ``head-div-wait`` 1 and ``head-late-report`` 1
``test-top-measure``        rate and mispredict measurements on seeds 1 to 3, isolation on seed 1
``test-top-directed``       the directed tests on seed 1
``test-top-caps``           the cap runs of :doc:`verification_caps` on seed 1
``measure-rate-saturated``  ``measure-1t-35`` and ``measure-1t-20`` on seeds 1 to 3, outside CI
``soak``                    100 runs of a million cycles over ten kinds, seeds 1001 to 1100, outside CI, failing short
                            of the runs, cycles, seeds or kinds
``top-speed``               ``stress`` 3, ``smoke`` 3 and ``parks`` 10 for 20,000 cycles one at a time, printing
                            cycles per second
==========================  ==========================================================================================

The small build runs every check, with random programs on architectural
registers 0 to 7, while ``iss`` and the measurements need 32 registers and four
threads. ``build/top/soak/summary.txt`` gives the commit (a ``-dirty`` commit
does not count), runs, cycles, failures and any shortfall. The soak is run on the
final RTL of every change that lands RTL.

Directed tests
--------------

A directed test writes its own program per thread and steers the neighbor
models through hooks. The reference and every check run unchanged, and each
test adds the checks of its own rule and fails if its case was never reached. A
case that needs events of several threads in one cycle is repeated in rounds
with swept release times of held results, so it does not depend on the pipeline
depth. Every directed test clears ``MISS_HOLD_EN`` and checks in each cycle that
a micro-op is in R1 at most once and never in its transfer cycle, that no two
unresolved branches carry the same ``ckpt``, and that a waiting checkpoint
request renames in the cycle after a checkpoint is freed while all 16 were held.

=======================  =============================================================================================
Test                     Case and checks
=======================  =============================================================================================
``corner-meet``          Corner case 1. Thread A mispredicts on a held DIV behind a missed load, B traps on an FDIV, C
                         and D run streams, over 40 rounds. In a cycle with A's flush, a commit of A and B's trap, the
                         flush names the branch and target, B's trap names the FDIV after B committed exactly what
                         precedes it, and no other thread loses a slot in those flush cycles and the next.
``corner-ckpt-full``     Corner case 2. All 16 checkpoints are held (by one thread, then 4 by each) at level 128. A
                         thread with a branch at its head renames nothing, ``OCC_CKPT`` reads 16 and 4, and rename
                         resumes after a correct resolution, a restore and a full flush.
``corner-cap-lower``     Corner case 3. In 24 rounds the thread's ``FIXED_LEVEL`` is lowered from 40 to 24 at a swept
                         cycle while it renames four checkpointed branches behind a held load. ``o_level`` follows
                         three cycles after the write, the thread is never flushed, later groups fit level 24
                         (checkpoint cap 3), and it renames within 20 cycles of dropping below. Landings in an R1
                         cycle, below the holdings and both are required. ``-t1`` to ``-t3`` run it on threads 1 to 3.
``corner-replay-flush``  Corner case 4. Dependents of two missed loads wait in replay when their thread is flushed
                         (mispredict or park) while another thread replays. The waiting dependents are killed, the
                         other thread's replays commit, and 300 later loads use every shadow slot and slot bit.
``corner-park-release``  Corner case 5. Thread 0 fills its share behind a held missed load and is parked. It restarts
                         at the load, every ``OCC_*`` of it reads zero, and alone later it reads ``OCC_INT`` 131 and
                         ``OCC_FP`` 64, the whole free lists.
``dr01-late-restore``    A restore of thread A falls in cycles in which its older micro-ops commit and another thread
                         takes a freed entry.
``dr05-trap-park``       A trap flush falls in the cycle after ``i_park`` rose and the park flush follows with
                         ``redirect`` clear, as do parks of idle threads. ``-t1`` to ``-t3`` run it on threads 1 to 3.
``dr13-park-commit``     A park flush in a cycle with commits of the thread names the micro-op after the last one
                         committed.
``r2-2-park-queue``      A park while the thread holds micro-ops only in its rename queue carries ``redirect`` and the
                         fetch tag of a micro-op that never reached R1, and nothing of the thread enters R1 after
                         ``i_park`` was high.
``r2-4-div-bound``       Each DIV and FDIV beside MUL and FPU streams reports at most 80 cycles after its R1 cycle,
                         and P2 and P5 issue in at least 95% of the cycles.
``branch4-1t``           4,000 checkpointed branches of one thread in aligned groups of four, half with a mispredict
                         on a random slot, at least 20 per slot.
``head-div-wait``        A lone DIV of thread 0 enters 30 cycles after reset behind 18 DIVs of each other thread, and
                         the divider holds each DIV 40 cycles. It waits at the head for longer than ``HEAD_BOUND`` of
                         ``a_head_progress`` while DIVs of other threads issue, and commits. Every DIV reports on late
                         bus 1 exactly 40 cycles after its issue.
``head-late-report``     The only micro-op of thread 1, an ALU micro-op, issues at once and its completion report is
                         held back ``HEAD_BOUND`` plus 600 cycles. Thread 0 runs loads that miss with 30-cycle fills,
                         each followed by 30 ALU micro-ops. The micro-op of thread 1 issues once and commits after
                         its report, which comes more than ``HEAD_BOUND`` cycles after the first ``o_spec_cancel``.
=======================  =============================================================================================

Measurements
------------

Each measurement prints ``MEASURE name=NAME value=V target=T unit=U result=R``,
where R is ``met``, ``missed`` or, when the run failed before its window closed,
``incomplete``. A miss makes an otherwise clean run exit with status 3.
``test-top-measure-known`` fails on any error, an incomplete measurement or a
miss not listed in ``dv/harness/known_missed.txt``. Windows are cycles 2,000 to
102,000 unless given.

============================  =========================================================================  =============
Name                          Setting                                                                    Target
============================  =========================================================================  =============
``rename_1t``                 thread 0 alone, no mispredicts, misses or backpressure, 33% ALU, 16%       at least 4.0
                              branch, 2% MUL, 28% loads, 4% stores, 17% FPU, 1% branch quads, failing
                              without a group of three or four checkpoints
``rename_1t_lost_with_room``  the same run, slots lost in window cycles in which a full group waited     0
                              and each structure had room for it in the reference
``rename_1t_free``            48% ALU, 10% branch, 2% MUL, 24% loads, 1% stores, 12% FPU, failing in     at least 4.0
                              any cycle in which a structure of the reference has no room for the next
                              group
``rename_1t_35``              30% ALU, 35% branch, 3% MUL, 18% loads, 8% stores, 6% FPU, no branch       at least 4.0
                              quads
``rename_1t_20``              as ``rename_1t_35`` with 45% ALU and 20% branch                            at least 4.0
``rename_4t``                 four threads, 55% ALU, 10% branch, 18% loads, 8% stores, 3% MUL, 6% FPU    at least 3.6
``mispredict_to_r1``          the ``rename_4t`` mix with 20% of the checkpointed branches mispredicted,  at most 4
                              from the mispredicting ``i_resolve`` to the first new-path micro-op of
                              the thread in ``r1_slot``, largest and mean
``mispredict_lost_slots``     the same run and ``measure-mispredict-2t`` (two threads), slots lost by    0
                              other threads
``isolation``                 threads 1 to 3 on the ``rename_4t`` mix, thread 0 on a chain of loads      at least 0.85
                              each missing for 300 cycles, commits over cycles 6,000 to 10,000 against
                              cycles 1,000 to 5,000 with thread 0 parked, smallest ratio
============================  =========================================================================  =============

At four per cycle the mix of ``rename_1t`` loads each group of ports to about
two thirds of its issue rate (P0 to P2 69%, P0 and P1 branches 33%, P3 and P4
64%, P5 67%), and no pool comes near its size.

A thread u other than the recovering one loses a slot in a window cycle when it
has queued micro-ops and takes fewer than ``min(4, queued)`` from a group of
fewer than four slots, has no recovery event, has had ``i_park`` low for two
cycles, took a slot or shares the group with at most one thread, and has room
for its next micro-op. Room means that u is below the miss caps and fits every
cap with its share, each bank of each file it writes has two free registers, the
group takes at most three registers of that file, one other checkpoint and the
bank of u once, and eight reorder buffer entries, two scheduler entries and one
load or store queue entry stay free beyond the group. The margins stand in for
the pre-selected registers, rows and checkpoints, which are not seen at the
ports. The ``MEASURE`` line gives the window cycles with a free slot as
``open_cycles``, and the rate tests print the ``STALL_*`` counters of the window.

Results
-------

The rows of b2770e9 ran on the coverage model of CI, and the ``rename_1t`` rows
gave the same figures on b2770e9. The ``isolation`` window falls on the first
trial epochs after reset (:doc:`known_issues`).

============================  ==========================================  ======  ==========================  ============
Name                          Value                                       Result  Make target                 Commit
============================  ==========================================  ======  ==========================  ============
``rename_1t``                 3.999 on each of seeds 1 to 3 (105, 97 and  missed  ``test-top-measure``        b1faceb
                              110 slots short of 400,000), lost to a
                              full scheduler (100, 89 and 107) or all 16
                              checkpoints held (5, 8 and 3)
``rename_1t_lost_with_room``  0 on each of seeds 1 to 3                   met     ``test-top-measure``        b1faceb
``rename_1t_free``            4.000 on each of seeds 1 to 3               met     ``test-top-measure``        b1faceb
``rename_1t_35``              3.970, 3.972, 3.967 on seeds 1 to 3, every  missed  ``measure-rate-saturated``  not recorded
                              stall ``STALL_CKPT``, P0 and P1 issuing
                              0.96 and 0.94 per cycle, 8.9 checkpoints
                              held on average
``rename_1t_20``              3.998 on each of seeds 1 to 3, 45 to 75     missed  ``measure-rate-saturated``  not recorded
                              ``STALL_CKPT`` and 24 to 54 ``STALL_POOL``
                              cycles
``rename_4t``                 3.881 worst of seeds 1 to 3, seed 2         met     ``test-top-measure``        b2770e9
``mispredict_to_r1``          at most 4, mean 3.00 to 3.01, seeds 1 to 3  met     ``test-top-measure``        b2770e9
                              with four and two threads
``mispredict_lost_slots``     0, seeds 1 to 3 with four and two threads   met     ``test-top-measure``        b2770e9
``isolation``                 0.805, seed 1                               missed  ``test-top-measure``        b2770e9
============================  ==========================================  ======  ==========================  ============

=======================  ====================================================  =====================  ================
Run                      Result                                                Make target            Commit
=======================  ====================================================  =====================  ================
Random runs              22 of 22 pass, 1,056,360 cycles over 22 seeds         ``test-top-random``    5d5a757
Directed tests           19 of 19 pass                                         ``test-top-directed``  5d5a757
Small-build runs         14 of 14 pass, 93,556 cycles                          ``test-top-small``     5d5a757
Soak                     100 runs, 100,030,789 cycles, 0 failures, 5,986 s on  ``soak``               3ac65c9
                         five jobs
=======================  ====================================================  =====================  ================

The soak ran with every check of the harness, the cap model and the bound
assertions of ``dv/sva``. On seed 1 ``corner-meet`` met the three events in 3 cycles over 40 rounds,
``corner-ckpt-full`` resumed after 4 resolutions, 1 restore and 1 full flush,
``corner-cap-lower`` had of 24 landings 8 (9 on thread 2) in an R1 cycle, 21
below the holdings and 6 (7) both (commit 9ed91b0), ``corner-replay-flush``
killed 15 waiting dependents in 6 flushes with 19 replays in flight,
``dr05-trap-park-t1`` to ``-t3`` met 3 trap and park pairs and 3 idle parks
each, and ``caps-thread-bounds`` put each thread on each bound twice in 4,227
cycles. In ``head-div-wait`` the DIV of thread 0 issued 2,242 cycles after its
R1 cycle behind 53 DIVs (335 cycles behind 7 in the small build), and in
``head-late-report`` the report came 2,652 cycles after the issue, with
``o_spec_cancel`` set in 114 cycles (commit 5d5a757).

Each check below was shown to fail on a copy of the harness, outside the
repository, with its expectation broken.

===========================  =======================================================================================
Check                        Broken expectation and result
===========================  =======================================================================================
register ownership           every live destination counted twice, ``smoke`` 1 fails in cycle 2
caps and cap level           caps at three quarters, ``caps`` 1 fails, a miss hold one cycle off, small ``stress`` 1
                             fails
isolation                    ``OCC_ROB`` one higher after another thread's flush, ``stress`` 1 fails in cycle 16
completion count             cancelled issues not counted, ``stress`` 1 fails
``corner-*``                 a wrong restart, cause, slot, ``OCC_CKPT`` or shadow slot each fails, cases 3 and 5 not
                             tried
stall cause and ``STALL_*``  a stall two short fails ``smoke`` 1, a swapped split ``caps`` 1
fetch gate                   a failed cap check ignored, ``stress`` 1 fails
``caps-trace``               STEP one larger, ``caps-trace`` 1 fails in epoch 2
lost slots                   full groups counted as lost, ``measure-mispredict`` 1 gives 983
poison liveness              not tried
===========================  =======================================================================================

Readings of the specification
-----------------------------

The testbench takes these readings where :doc:`interface` leaves room.

* ``o_parked``, ``o_fetch_gate``, ``o_spec_cancel`` and ``o_spec_clear`` are
  checked from the second reset cycle, because they come from flops that are not
  gated by ``i_rst_n``.
* A thread reports parked within 64 cycles of holding nothing.
* After reset in the small build thread t maps x1 to x7 to integer registers
  ``1+7t`` to ``7+7t`` and f0 to f7 to FP registers ``8t`` to ``8t+7``.
* A thread that takes no slot has a share that stops at its queue head, so a cap
  that this micro-op would exceed is the cause of that cycle.
* The miss hold follows :doc:`units/gw_acct` (Caps in force), and the caps in
  force in cycle c follow the level and registers of cycle c-1. A thread is
  parked for the climber when its ``i_park`` was high in the previous cycle.
* The scheduler count compared with its cap is the ``OCC_SCHED`` of the same
  cycle, and the checkpoint count the reference count at the start of the cycle.

The testbench does not check a thread stopped below its cap except through the
stall split, ``STALL_POOL`` against the pools, the upper side of the scheduler
and checkpoint caps, the level algorithms outside the cap runs, APB writes other
than those of the cap runs and the ``caps`` test, ``i_pstrb`` and writes to
counters (covered by :doc:`verification_caps`), the announcement for a load that
survives a flush of its thread in its status cycle, and the ``ckpt`` field of an
issue bundle.
