Top-level verification
======================

The top-level testbench runs ``gw_top`` in Verilator against C++ models of every
neighbor and one transaction-level reference model, all in ``dv/harness`` and
written from :doc:`interface` alone. The wrapper ``dv/tb/gw_tb_top.sv``
flattens the packed ports into plain vectors and brings out the few signals of
``gw_top`` below for the every-cycle checks. No other internal signal is read.

=================================  =====================================  ==========================
Wrapper output                     Signal                                 Use
=================================  =====================================  ==========================
``o_r1_slot``                      ``r1_slot``, the group in R1           allocation, mispredict
                                                                          latency, lost slots
``o_int_free``, ``o_fp_free``      free vectors of ``gw_freelist``        register ownership
``o_int_mapped``, ``o_fp_mapped``  committed-map vectors of ``gw_rat``    register ownership
``o_occ``                          occupancy behind ``OCC_*``             occupancy, isolation
``o_level``                        level behind ``LEVEL``                 caps
``o_stall``                        stall cause behind ``STALL_*``         stall counters, fetch gate
=================================  =====================================  ==========================

The harness holds the port layout (``tb_ports``), the random and log programs
(``tb_program``, ``tb_iss`` with ``rv_decode``), the neighbor and reference
models (``tb_env``), the cycle loop, APB driver and measurements
(``tb_run.cc``), the every-cycle checks (``tb_invariants``), the cap model
(``tb_caps``), the directed tests (``tb_directed``), the stream length
(``tb_length``) and the command line (``tb_main.cc``). ``top_runs.py`` and
``runs.mk`` run the lists of runs.

Every test is a random or program-driven run with a fixed seed. It ends with
PASS once every thread has committed its whole program, all stores are released
and the final register reads agree with the reference. A failed check, an RTL
assertion, a hang or the cycle limit ends it with FAIL.

A cycle runs in a fixed order. The outputs are read first, because every output
except ``o_prdata``, ``o_pslverr`` and ``o_pready`` comes from flops or from
flops gated by ``i_rst_n``. The model is evaluated again after ``i_rst_n``
rises, so the first cycle after reset reads the released outputs. Commits are
checked, then flushes (so that a full flush sees the same cycle's commits), then
issues, then ``o_spec_clear`` and ``o_spec_cancel``. The models then drive the
inputs, the model is evaluated with the clock low so that an APB read can be
sampled, and the rising edge is applied.

Stimulus
--------

Each micro-op presented by decode is a new instance with its own identifier in
the opaque ``payload``, so an issue bundle names its instance without help from
the engine. The fetch tag is a per-thread counter, and a micro-op killed and
fetched again is a new instance. The reference gives every transferred micro-op
its position in the thread's sequence, rewinds it on recovery and expects
``seq`` to be that position modulo 512, from a base learned at the first
sequence number after reset.

A random program is a list of micro-ops whose values the reference computes in
program order. ALU, branch, MUL, DIV, FPU and FDIV results are a 64-bit hash of
the thread, the index, the class and the source values. A load reads 1, 2, 4 or
8 bytes at ``(src0 + imm) mod 256`` in the thread's own 256-byte memory, and a
store writes the low bytes of ``src1``. Every register starts at a value of its
thread and number and every free register at a marker, so a read of a wrong or
unwritten register is seen. A branch requests a checkpoint with probability
0.9. A test can turn a share of the aligned quads of the program into groups of
four (or three) checkpointed branches. A few micro-ops carry a decode or
execution exception, which the reference treats as a trap that does not write
its destination, and the next index is then the handler.

In ISS mode every thread runs the commit log of one test program
(``build/iss/*.log``, written by the flow of ``dv/iss``). Expected source values
and results come from the log's register writes, load values from the LSU
model's memory (the ELF image plus released stores), and addresses from the
log. A trap record becomes a decode exception when ``rv_decode`` raises one with
the same cause, and an execution exception otherwise. The decoder and the log
must agree on every destination, or the test fails at setup.

Decode presents a prefix of up to four micro-ops per thread and keeps them until
they transfer, withholding or shortening groups at random. A checkpointed branch
is marked mispredicted at random. After a mispredicted branch or a micro-op that
will trap, decode presents wrong-path micro-ops (with exceptions and mispredicts
of their own) until the flush. Slots that transfer in a flush cycle are dropped
with the queue. Park requests are raised at random and held until the thread
reports parked and for a random time after.

======================================  =======================================
Flush                                   New path from the next cycle
======================================  =======================================
MISPREDICT of a correct-path branch     the index after the branch
MISPREDICT of a wrong-path branch       more wrong-path micro-ops
TRAP                                    the handler (index after the trap)
PARK with ``redirect`` set              the micro-op named by ``ftag``
PARK with ``redirect`` clear            decode's own fetch point
======================================  =======================================

Neighbor models
---------------

An issued micro-op reads its sources through ``src_tag`` in its issue cycle I.
Completion is reported in I+L-1, the earliest cycle that keeps each port's
completion bus to one report per cycle under the result-bus reservation.

============  ========  ==========================================  ===============
Class         Port      Completion                                  Result readable
============  ========  ==========================================  ===============
ALU, BRANCH   P0 to P2  I on the port                               I+1
MUL           P2        I+2 on the port                             I+3
FPU           P5        I+3 on the port                             I+4
DIV, FDIV     P2, P5    late bus 1 after 6 to 24 cycles             report + 2
LOAD hit      P3, P4    I+3 on the port                             I+4
LOAD miss     P3, P4    late bus 0 after the miss latency           report + 2
STORE         P4        I+3 on the port                             none
============  ========  ==========================================  ===============

A checkpointed branch resolves on resolution port 0 or 1 (its issue port) in
its completion cycle. DIV and FDIV raise their busy input from issue to the
cycle before their late report, and at random (``p_unit_busy``, 0.05) besides.
A micro-op in a unit keeps the poison of its bundle, ``o_spec_clear`` removes
bits and ``o_spec_cancel`` drops every micro-op holding one of its bits,
including one issued in that cycle. A flush drops the killed micro-ops of its
thread, but in the flush cycle a report that falls due for a killed micro-op is
still sent with probability 0.5, because the engine must drop it.

The LSU reports exactly one status per load issue in I+3, drawn at issue (miss,
bank conflict, and a pair conflict of the P4 load when both ports issue). A miss
is filled on late bus 0, one fill per cycle, after ``miss_min`` to ``miss_max``
cycles. A load's value is merged byte by byte from the youngest older issued
store of its thread and the memory. Committed stores are released in order, 1
to 4 at a time, after ``release_delay`` cycles, and only then written to memory.

Checks
------

The reference keeps per thread the live micro-ops in program order, the
speculative and committed maps from architectural register to producing
micro-op, the store queue, and the owner of every physical register and reorder
buffer entry.

==================  ================================================================================================
Check               Rule
==================  ================================================================================================
Issue identity      the payload names a live instance, and thread, class, port, ``seq``, bank ``seq mod 4`` and row
                    agree with it
Killed micro-op     never issued after its flush cycle, never committed
Double issue        none while the micro-op is in a unit or after completion
Source tags         each valid source carries the destination tag of the youngest older producer of its thread or
                    the reset mapping
Source values       for a correct-path micro-op not cancelled in its issue cycle, the value read through the tag
                    equals the reference
Register ownership  a destination is neither mapped nor the destination of another live micro-op when first seen
Reorder buffer      an entry is held by one live micro-op at a time
Poison              every bit names a slot whose load issued one to four cycles earlier, and a load never carries
                    its own bit
Load ordering       a load issues only after every older store of its thread issued in an earlier cycle and lost its
                    poison
DIV and FDIV        no issue two cycles after busy was high, none within two cycles of the unit's previous issue
Result bus          no two issues on one port with the same I+L, at most one completion per port per cycle
Slot announcement   in I+4 the slot bit ``5 l + ((I - 1) mod 5)`` is set in ``o_spec_clear`` for a hit, in
                    ``o_spec_cancel`` for a miss or conflict, in neither for a cancelled or killed load
Commit              correct path, program order, at most two threads per cycle, no exception, fields and
                    ``dst_preg`` as issued, and the value in ``dst_preg`` equal to the reference
MISPREDICT flush    in the cycle after the resolution, for the oldest mispredict of that cycle, with the resolved
                    target
TRAP flush          the oldest uncommitted micro-op, with an exception and its cause, and ``o_trap`` in the same
                    cycle
PARK flush          in the cycle after ``i_park`` is first seen high (one later after a trap), naming the oldest
                    uncommitted micro-op, or with ``redirect`` clear when the thread holds nothing
Decode ready        a prefix, low in the cycle after ``i_park`` was high, all high in the first cycle after reset
Parked              rises only after the park flush with the thread empty, at most 64 cycles after it empties, falls
                    in the cycle after ``i_park`` falls, and has the fetch gate high
Reset               every valid and ready output low in every reset cycle, ``o_parked``, ``o_fetch_gate``,
                    ``o_spec_cancel`` and ``o_spec_clear`` zero from the second, with traffic presented
Register block      reset values of ID, CTRL, RATIO0 and LEVEL, PSLVERR and zero data on an unmapped address, PREADY
                    in every access
Hang                a commit, trap or park flush at least every ``watchdog`` cycles while any thread holds work
==================  ================================================================================================

Every 97 cycles the seven ``OCC_*`` registers and ``COMMITTED`` of one thread
are read and compared with a lower bound (live micro-ops that have issued) and
an upper bound (every live transferred micro-op) over the last five cycles. For
the scheduler the bounds are zero and the live micro-ops not yet completed. At
the end of a drained test every ``OCC_*`` reads zero and ``COMMITTED`` equals
the commits seen on the commit port.

The reference sees every allocation through ``o_r1_slot`` and tracks a micro-op
from its R1 cycle until it commits or is killed. A resource is counted as
allocated at the end of its R1 cycle and as returned at the end of the cycle in
which its commit, flush or store release is seen at the ports. These checks run
in every cycle.

==================  ================================================================================================
Check               Rule
==================  ================================================================================================
R1 group            every valid slot holds the next queued micro-op of its thread with the expected ``seq`` and
                    resources, an entry in bank ``seq mod 4`` that no tracked micro-op holds, and a destination that
                    is free in that cycle
Register ownership  every register is exactly one of free, committed-mapped or the destination of a live micro-op,
                    as both stood at the end of the previous cycle
Occupancy           ``OCC_INT``, ``OCC_FP``, ``OCC_ROB``, ``OCC_LQ`` and ``OCC_SQ`` equal the reference (committed
                    stores counted until released), ``OCC_CKPT`` lies within the checkpoints taken and freed in the
                    previous cycle, and ``OCC_SCHED`` is at least the renamed micro-ops not yet issued
Caps                a thread that renames while capped holds at the start of the cycle no more of each structure
                    than its cap in force less the demand of its share (checkpoints only at a request, the scheduler
                    by ``o_occ``)
Cap level           ``o_level`` equals the cap model's level of the previous cycle
Isolation           in the cycle after a flush of one thread, every other thread not flushed shows the reference's
                    ``OCC_INT``, ``OCC_FP``, ``OCC_ROB``, ``OCC_LQ`` and ``OCC_SQ``, its live destinations neither
                    free nor mapped and its committed maps mapped, and its ``OCC_CKPT`` and ``OCC_SCHED`` within the
                    bounds of its own recent renames and issues
Completion count    a committed micro-op completed exactly once, from exactly one issue that was neither cancelled
                    nor lost to a bank conflict
Stall cause         see below
Fetch gate          see below
==================  ================================================================================================

The source tags and commit streams of the other threads after an event are
compared exactly at every issue and commit, so the isolation check does not
repeat them.

The cap model (``Climber`` and ``CapRegs``) follows :doc:`interface` (Cap
levels, Cap timing) and :doc:`units/gw_capctl`. It takes every APB write, with
its strobes, at the end of its access phase. Its epoch counter starts at zero in
the first cycle after reset, and an epoch ends in the cycle in which the counter
reaches ``EPOCH`` less one. A thread is parked for the climber when its
``i_park`` was high in the previous cycle. The caps in force in cycle c come
from the level and registers of cycle c-1.

A thread stalls in a cycle in which it has queued micro-ops, no recovery event
registered and takes fewer than ``min(4, queued)``. The testbench compares this
with ``o_stall`` in every cycle except while parked and for three cycles after
``i_park`` was high, checks that at most one cause is given, that
``STALL_SLOT`` is given only when the thread took nothing or the group was full
and ``STALL_CKPT`` only at a checkpoint request, and compares the four
``STALL_*`` registers with its counts at the end of every drained test. When the
demand of the share (its R1 micro-ops plus the next one) on top of the holdings
exceeds one of the six caps other than checkpoints, the cause must be
``STALL_CAP`` or ``STALL_CKPT``. When the thread is uncapped, or the demand fits
every cap, it must not be ``STALL_CAP``.

The fetch gate in cycle c must be high when ``i_park`` was high in c-2 and c-1,
and when ``GATE_MISS_EN`` is set and the oldest micro-op was a missed load in
each of cycles c-3 to c. It must be low when in every cycle from c-3 to c+1
``i_park`` was low and the thread had no flush, no mispredicting resolution and
no missed head, it was not parked in c, and it reported no stall in c-2 or c-1.
A missed load counts as missed up to and including the cycle of its fill.

Tests
-----

==================================  ================================================================================
Test                                Stimulus
==================================  ================================================================================
``idle``                            reset, register block checks, no traffic
``smoke``                           four threads of 1,500 micro-ops, 10% mispredicts, 5% misses and conflicts
``single``                          thread 0 alone with 15% mispredicts, traps, park and unpark
``stress``                          four threads, 15% mispredicts, 10% misses and conflicts, pair conflicts, parks,
                                    12 architectural registers
``reset``                           reset in mid-traffic, three reset cycles, every lane presenting in the first
                                    cycle after it
``caps``                            four threads with 100 to 300 cycle misses, the lower occupancy bounds checked
                                    against the caps each cycle
``parks``                           four threads, each parked every 300 cycles on average
``iss``                             four log programs with mispredicts, misses and conflicts
``measure-*``                       the measurements below
``caps-*``, ``isolation-*``         cap controller runs of :doc:`verification_caps`
``corner-*``, ``dr*``, ``r2-*``     directed tests below, with ``branch4-1t``
==================================  ================================================================================

A test name with ``@rand`` runs with ``+verilator+rand+reset+2``, so every flop
starts at a random value before reset. A run given ``--run-cycles`` ends each
program where decode stands at that cycle, then drains and makes its end checks.

==========================  ==========================================================================================
Make target                 Runs
==========================  ==========================================================================================
``test-top-smoke``          ``idle`` 1, ``smoke`` 1 and 2
``test-top-random``         the 22 runs of ``TOP_RANDOM`` in ``runs.mk``, 40,000 or 50,000 cycles each over every kind
                            and 22 seeds, failing below a million cycles, twenty seeds or a kind
``test-top-iss``            ``iss`` 1 and 2, after building the logs
``test-top-small``          the twelve small-build runs below
``test-top-measure``        rate and mispredict measurements on seeds 1 to 3, isolation on seed 1
``test-top-directed``       the directed tests on seed 1
``test-top-caps``           the cap runs of :doc:`verification_caps` on seed 1
``measure-rate-saturated``  ``measure-1t-35`` and ``measure-1t-20`` on seeds 1 to 3, outside CI
``soak``                    100 runs of a million cycles, seeds 1001 to 1100, outside CI
``top-speed``               ``stress`` 3, ``smoke`` 3 and ``parks`` 10 for 20,000 cycles one at a time, printing
                            cycles per second
==========================  ==========================================================================================

``top_runs.py`` starts the runs ``TOP_JOBS`` at a time (8). Each run prints one
line with PASS, FAIL or MISSED, the test, the seed, the cycles and the run time,
and for a failure the log and its first error. A run without its ``summary``
line counts as failed. A target ends with the counts of passed and failed runs
and their cycles and seeds, and fails if any run failed or missed. A run listed
in ``dv/harness/known_failing.txt`` is reported as known failing and must have
its line in :doc:`known_issues`. The binary is ``build/top/obj/Vgw_tb_top`` and
the logs are in ``build/top/logs``. The binary takes ``--test=NAME``,
``--seed=N``, ``--cycles=N`` (cycle limit), ``--length=N`` (micro-ops per
thread), ``--run-cycles=N``, ``--max-errors=N`` (1), ``--verbose``,
``--threads=MASK``, ``--weights=A,B,...`` (class weights in ``uop_class_e``
order), ``--branch-groups=P``, ``--max-group=N``, ``--withhold=P``,
``--unit-busy=P``, ``--iss-dir=DIR`` (``build/iss``) and ``--skip-check=NAME``,
which turns one every-cycle check off.

``make soak`` runs ten kinds (``SOAK_KINDS``) in turn on seeds 1001 to 1100, so
every kind runs on ten seeds, and ``smoke``, ``stress``, ``parks`` and ``caps``
also with random initial state. ``SOAK_JOBS`` (4) runs go at a time under
``nice``. It fails on a run not in the known-failing list and when the runs fall
short of ``SOAK_RUNS`` times ``SOAK_CYCLES`` cycles, of ``SOAK_RUNS`` seeds or of
a kind. ``build/top/soak/summary.txt`` gives the commit (with ``-dirty`` when
tracked files differed, which does not count), runs, cycles, failures, seconds,
each failed run and any shortfall. The soak is run once on the final RTL of
every change that lands RTL.

The same harness runs on the small build. Every size and width comes from the
build's ``rtl/cfg/<build>/gw_cfg.svh``, turned into ``gw_cfg.h`` by
``rules.mk``. Random programs use architectural registers 0 to 7. ``iss`` needs
32 registers per file and the measurements need four threads, so neither runs
on it. No check is turned off.

================================================  ==========================================
Runs (``make test-top-small``)                    Content
================================================  ==========================================
``idle`` 1, ``smoke`` 1 and 2                     reset checks, short runs of both threads
``single`` 1, ``stress`` 1, ``stress@rand`` 12    one thread with parks, both with misses,
                                                  conflicts and parks, random initial state
``park`` 1 and 2                                  a park every 250 cycles on average
``reset`` 1, ``caps`` 1                           reset in traffic, occupancy against caps
``caps-low`` 1 and 2                              fixed level 8 with ``EPOCH`` 0, so both
                                                  threads run against caps below the sizes
================================================  ==========================================

Directed tests
--------------

A directed test writes its own program for each thread and steers the neighbor
models through hooks (which branch mispredicts, which load misses or conflicts,
when a held fill or DIV result is released, when decode presents, when
``i_park`` rises and which registers are written). The reference and every check
of the random tests run unchanged. Each test adds the checks of its own rule and
fails if its case was never reached. Where a case needs events of several
threads in one cycle, the test repeats it in rounds and sweeps the release times
of held results over a few cycles, so it does not depend on the pipeline depth.
Every directed test clears ``MISS_HOLD_EN``, and checks in every cycle that a
micro-op is in R1 at most once and never in its transfer cycle, that no two
unresolved branches carry the same ``ckpt``, and that a waiting checkpoint
request renames in the cycle after a checkpoint is freed while all 16 were held.

=======================  ==============================================================================================
Test                     Case and checks
=======================  ==============================================================================================
``corner-meet``          Corner case 1. Thread A mispredicts on a held DIV behind a missed load, thread B traps on an
                         FDIV, C and D run streams, with the releases swept over 40 rounds. In a cycle with A's flush,
                         a commit of A and B's trap, the flush names the branch and target, A restarts after it, B's
                         trap names the FDIV and B has committed exactly what precedes it. No other thread loses a slot
                         (rule of ``mispredict_lost_slots``) in the flush cycles of A or B and the next.
``corner-ckpt-full``     Corner case 2. Every checkpoint is held (16 by one thread, then 4 by each of four) at level
                         128. A thread with a branch at its queue head renames nothing, ``OCC_CKPT`` reads 16 and 4,
                         and rename resumes after a correct resolution, a restore and a full flush.
``corner-cap-lower``     Corner case 3. In 24 rounds ``FIXED_LEVEL`` of the thread is lowered from 40 to 24 at a swept
                         cycle while it renames four checkpointed branches behind a held load. The level reaches
                         ``o_level`` exactly three cycles after the write, the thread is never flushed, every later
                         group fits the caps of level 24 (checkpoint cap 3), and the thread renames within 20 cycles of
                         dropping below them. Landings in an R1 cycle of the thread, below its holdings, and both are
                         required. ``corner-cap-lower-t1`` to ``-t3`` run it on threads 1 to 3.
``corner-replay-flush``  Corner case 4. Dependents of two missed loads wait in replay when their thread is flushed
                         (mispredict or park) while another thread replays. Waiting dependents are killed, the other
                         thread's replays commit, and 300 later loads use every shadow slot and carry every slot bit.
``corner-park-release``  Corner case 5. Thread 0 fills its share behind a held missed load and is parked. It restarts
                         at the load, other threads commit everything they held, thread 0 reads zero in every
                         ``OCC_*``, and later alone reads ``OCC_INT`` 131 and ``OCC_FP`` 64, the whole free lists.
``dr01-late-restore``    DR-01. A restore of thread A falls in cycles in which its older micro-ops commit and another
                         thread takes a freed entry.
``dr05-trap-park``       DR-05. A trap flush falls in the cycle after ``i_park`` rose, and the park flush follows with
                         ``redirect`` clear, as do parks of idle threads. ``dr05-trap-park-t1`` to ``-t3`` run it on
                         threads 1 to 3.
``dr13-park-commit``     DR-13. A park flush in a cycle with commits of the thread names the micro-op after the last
                         one committed.
``r2-2-park-queue``      R2-2. A park while the thread holds micro-ops only in its rename queue carries ``redirect``
                         and the fetch tag of a micro-op that never reached R1, and no micro-op of the thread enters R1
                         after ``i_park`` was high.
``r2-4-div-bound``       R2-4. Each DIV and FDIV beside MUL and FPU streams reports at most 80 cycles after its R1
                         cycle, and P2 and P5 issue in at least 95% of the cycles.
``branch4-1t``           4,000 checkpointed branches of one thread in aligned groups of four, half with a mispredict on
                         a random slot, at least 20 mispredicts per slot.
``caps-thread-bounds``   Per-thread levels moved onto HIGH and LOW, see :doc:`verification_caps`.
=======================  ==============================================================================================

Measurements
------------

Each measurement prints ``MEASURE name=NAME value=V target=T unit=U result=R``
with R ``met``, ``missed``, or ``incomplete`` when the run failed before its
window closed. A missed target makes an otherwise clean run exit with status 3
and MISSED. ``test-top-measure-known`` fails on any error, on an incomplete
measurement and on a miss not listed in ``dv/harness/known_missed.txt``. The
rate tests clear the ``STALL_*`` counters at the start of the window and print
them at its end.

=============================  ==========================================================  =============
Name                           Setting                                                     Target
=============================  ==========================================================  =============
``rename_1t``                  thread 0 alone, threads 1 to 3 parked from reset, no        at least 4.0
                               mispredicts, misses or backpressure, 33% ALU, 16% branch,
                               2% MUL, 28% loads, 4% stores, 17% FPU, 1% branch quads,
                               transfers per cycle over cycles 2,000 to 102,000, failing
                               without a group of three or of four checkpoints
``rename_1t_lost_with_room``   the same run, slots lost in window cycles in which a full   0
                               group waited and every structure had room for it in the
                               reference model's occupancy
``rename_1t_free``             48% ALU, 10% branch, 2% MUL, 24% loads, 1% stores, 12%      at least 4.0
                               FPU (``measure-1t-free``), failing in any cycle in which a
                               structure of the reference model has no room for the next
                               group
``rename_1t_35``               30% ALU, 35% branch, 3% MUL, 18% loads, 8% stores, 6% FPU,  at least 4.0
                               no branch quads (``measure-1t-35``)
``rename_1t_20``               as ``rename_1t_35`` with 45% ALU and 20% branch             at least 4.0
                               (``measure-1t-20``)
``rename_4t``                  four threads, 55% ALU, 10% branch, 18% loads, 8% stores,    at least 3.6
                               3% MUL, 6% FPU, cycles 2,000 to 102,000
``mispredict_to_r1``           the ``rename_4t`` mix with 20% of the checkpointed          at most 4
                               branches mispredicted, from the cycle of the mispredicting
                               ``i_resolve`` to the first cycle in which ``r1_slot``
                               holds a new-path micro-op of that thread, largest and mean
``mispredict_lost_slots``      the same run and ``measure-mispredict-2t`` (threads 0 and   0
                               1 only), other threads' lost slots in every cycle of the
                               window
``isolation``                  threads 1 to 3 on the ``rename_4t`` mix, thread 0 on a      at least 0.85
                               chain of loads each missing for 300 cycles, each thread's
                               commits over cycles 6,000 to 10,000 against cycles 1,000
                               to 5,000 with thread 0 parked, smallest ratio
=============================  ==========================================================  =============

The mix of ``rename_1t`` is chosen from the port table of :doc:`interface`
before it is run, so that at four micro-ops per cycle each group of ports
carries about two thirds of its issue rate (P0 to P2 69%, P0 and P1 branches
33%, P3 and P4 64%, P5 67%) and no pool comes near its size.

A thread u other than the recovering one loses a slot in a window cycle when all
of these hold:

* u has queued micro-ops and takes fewer than ``min(4, queued)``, while the
  group has fewer than four valid slots,
* u has no recovery event registered and has had ``i_park`` low for two cycles,
* u took a slot, or fewer than two threads are in the group,
* the next micro-op of u fits with room to spare. u cannot be at the miss caps,
  its holdings plus its share fit every cap, each bank of each register file it
  writes has two free registers, the group takes at most three registers of that
  file and one other checkpoint, its bank is used at most once by the group, and
  the shared structures keep eight reorder buffer entries, two scheduler entries
  and one load or store queue entry beyond the group.

The margins stand in for the pre-selected registers, rows and checkpoints, which
are not seen at the ports. Checkpoints are counted as held at the start of the
cycle. The ``MEASURE`` line gives the window cycles with a free slot as
``open_cycles``. The rate runs also print ``rate`` lines with the window's
groups by size and by checkpoints taken, checkpoint lifetimes split into the
pipeline, operand and port waits, every ``STALL_POOL`` and ``STALL_CKPT`` cycle
with the state behind it, the issues per port and cycle, and the mean and peak
occupancies.

Results
-------

=============================  =========  ================================================  =======  ============
Name                           Seeds      Value                                             Result   Commit
=============================  =========  ================================================  =======  ============
``rename_1t``                  1 to 3     3.999 on each seed (105, 97 and 110 slots short   missed   b1faceb
                                          of 400,000), lost to a full scheduler (100, 89
                                          and 107) or all 16 checkpoints held (5, 8 and 3)
``rename_1t_lost_with_room``   1 to 3     0 on each seed                                    met      b1faceb
``rename_1t_free``             1 to 3     4.000 on each seed                                met      b1faceb
``rename_1t_35``               1 to 3     3.970, 3.972, 3.967, every stall ``STALL_CKPT``   missed   not recorded
``rename_1t_20``               1 to 3     3.998 on each seed, 45 to 75 ``STALL_CKPT`` and   missed   not recorded
                                          24 to 54 ``STALL_POOL`` cycles
``rename_4t``                  1 to 3     4.000 on every seed                               met      b1faceb
``mispredict_to_r1``           1 to 3,    at most 4, mean 3.00 to 3.01                      met      b1faceb
                               four and
                               two
                               threads
``mispredict_lost_slots``      1 to 3,    0                                                 met      b1faceb
                               four and
                               two
                               threads
``isolation``                  1          0.993                                             met      b1faceb
=============================  =========  ================================================  =======  ============

The rows of commit b1faceb are from ``make test-top-measure`` with the harness
of commit 0616bce, the saturated rates from ``make measure-rate-saturated``.
``rename_1t`` misses as a whole-run figure only, and ``rename_1t_free``, whose
structures never fill, renames four per cycle (see :doc:`known_issues`). In
``rename_1t_35`` P0 and P1 issue 0.96 and 0.94 per cycle and the thread holds
8.9 checkpoints on average.

=======================  ================================================  ======================  ================
Run                      Result                                            Make target             Commit
=======================  ================================================  ======================  ================
Random runs              22 of 22 pass, 1,055,584 cycles over 22 seeds     ``test-top-random``     8a5dd54
Directed tests           17 of 17 pass                                     ``test-top-directed``   ce16fa1
Small-build runs         12 of 12 pass                                     ``test-top-small``      not recorded
Soak                     100 runs, 100,029,399 cycles, 0 failures (seeds   ``soak``                8a5dd54, 665b9e4
                         1020 to 1035 and 1051 to 1086 on 665b9e4, the
                         same RTL)
Soak on the present RTL  seeds 1001 to 1008 pass (8,002,419 cycles), the   ``soak``                1624bea
                         others not run
=======================  ================================================  ======================  ================

The soak of commits 8a5dd54 and 665b9e4 ran without the cap model in every run,
the isolation check and the bound assertions of ``dv/sva``.

========================================  ======================================================================
Directed case                             Reached on seed 1
========================================  ======================================================================
``corner-meet``                           the three events met in 3 cycles over 40 rounds
``corner-ckpt-full``                      resumed after 4 resolutions, 1 restore and 1 full flush
``corner-cap-lower``, ``-t1`` to ``-t3``  of 24 landings, 8 (9 on thread 2) in an R1 cycle, 21 below the
                                          holdings, 6 (7) both (commit 9ed91b0)
``corner-replay-flush``                   15 waiting dependents killed by 6 flushes, 19 replays of B in flight
                                          at them
``dr05-trap-park-t1`` to ``-t3``          3 trap and park meetings and 3 idle parks each
``caps-thread-bounds``                    every thread on each bound twice in 4,227 cycles
========================================  ======================================================================

Each requirement below is also shown to fail on a copy of the harness, outside
the repository, with its expectation broken, on the run given.

========================================  ======================================  ======================================
Requirement                               Check or test                           Broken expectation and result
========================================  ======================================  ======================================
Every register free, mapped or in flight  register ownership every cycle, and     every live destination counted twice,
                                          the bounded proof of ``make formal``    ``smoke`` 1 fails in cycle 2
No thread exceeds its cap                 caps and cap level every cycle,         caps at three quarters, ``caps`` 1
                                          ``caps-trace``, ``caps-hold``,          fails, and a miss hold one cycle off,
                                          ``caps-uncapped``, ``caps-low``         small ``stress`` 1 fails
An event on one thread changes no other   isolation after every flush, source     ``OCC_ROB`` one higher after another
                                          tags, order and values at every issue   thread's flush, ``stress`` 1 fails in
                                          and commit                              cycle 16
Every issued micro-op completes once      completion count every cycle            cancelled issues not counted,
                                                                                  ``stress`` 1 fails
Every poison bit names a live slot        ``a_poison_live`` and                   not tried
                                          ``a_lookup_poison_live`` in every run,
                                          slot announcement checks
Corner cases 1 to 5                       ``corner-meet``, ``corner-ckpt-full``,  a wrong restart, cause, slot,
                                          ``corner-cap-lower``,                   ``OCC_CKPT`` or shadow slot each
                                          ``corner-replay-flush``,                fails, cases 3 and 5 not tried
                                          ``corner-park-release``
Stall counters and split                  stall cause every cycle, ``STALL_*``    a stall two short makes ``smoke`` 1
                                          reads                                   fail, a swapped split ``caps`` 1
Fetch gate                                every cycle of every run                a failed cap check ignored, ``stress``
                                                                                  1 fails
Cap levels and miss hold                  ``caps-trace``,                         STEP one larger, ``caps-trace`` 1
                                          ``caps-thread-bounds``, ``caps-hold``   fails in epoch 2
Four renames per cycle, no lost slots     ``measure-1t``,                         full groups counted as lost,
                                          ``measure-mispredict``,                 ``measure-mispredict`` 1 gives 983
                                          ``measure-mispredict-2t``
========================================  ======================================  ======================================

Readings of the specification
-----------------------------

The testbench takes these readings where :doc:`interface` leaves room.

* ``o_parked``, ``o_fetch_gate``, ``o_spec_cancel`` and ``o_spec_clear`` are
  checked from the second reset cycle, because they come from flops that are
  not gated by ``i_rst_n``.
* The shadow-slot phase counts the first cycle after reset as cycle 0.
* A status for a load that survives a flush of its thread in its status cycle
  is not checked for an announcement.
* A thread reports parked within 64 cycles of holding nothing.
* After reset in the small build thread t maps x1 to x7 to integer registers
  ``1+7t`` to ``7+7t`` and f0 to f7 to FP registers ``8t`` to ``8t+7``.
* Two issues on one port may share a result cycle when the earlier one is killed
  or cancelled by the cycle of the later issue.
* A missed load is still the missed head in the cycle of its fill and stops
  gating fetch from the next cycle.
* A thread that takes no slot still has a share that stops at its queue head, so
  a cap that this micro-op would exceed is the cause of that cycle.
* The miss hold follows :doc:`units/gw_acct`. The held flag is registered and
  the caps in force follow the level and registers of the previous cycle.
* A ``MODE`` write with ``EPOCH`` 0 restarts the controller at the end of the
  first cycle in which the register holds the new mode.
* The scheduler count compared with its cap is the ``OCC_SCHED`` of the same
  cycle, and the checkpoint count the reference count at the start of the cycle.

The testbench does not check a thread stopped below its cap except through the
stall split, ``STALL_POOL`` against the pools themselves and the split in cycles
that the caps do not decide, the upper side of the scheduler and checkpoint
caps, the level algorithms outside the cap runs, APB writes other than those of
the cap runs and the ``caps`` test, ``i_pstrb`` and writes to counters (covered
by :doc:`verification_caps`), the announcement for a load whose thread is
flushed in its status cycle and which survives the flush, and the ``ckpt`` field
of an issue bundle.
