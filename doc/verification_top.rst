Top-level verification
======================

The top-level testbench runs ``gw_top`` in Verilator against C++ models of
every neighbor and one transaction-level reference model. The SystemVerilog
wrapper ``dv/tb/gw_tb_top.sv`` flattens the packed ports of ``gw_top`` into
plain vectors and brings out a few signals of ``gw_top`` for the every-cycle
checks, listed below. No other internal signal is read. The models and checks
are in ``dv/harness`` and were written from :doc:`interface` alone.

.. list-table:: Signals of ``gw_top`` read by the testbench
   :header-rows: 1

   * - Wrapper output
     - Signal
     - Use
   * - ``o_r1_slot``
     - ``r1_slot``, the rename group in R1
     - allocation seen by the reference, mispredict latency, lost slots
   * - ``o_int_free``, ``o_fp_free``
     - free vectors of ``gw_freelist``
     - register ownership
   * - ``o_int_mapped``, ``o_fp_mapped``
     - committed-map vectors of ``gw_rat``
     - register ownership
   * - ``o_occ``
     - occupancy behind the ``OCC_*`` registers
     - occupancy and isolation
   * - ``o_level``
     - level behind the ``LEVEL`` registers
     - caps
   * - ``o_stall``
     - stall cause of the R1 cycle, behind the ``STALL_*`` counters
     - stall counters and split, fetch gate

Every test is a random or program-driven run with a fixed seed. It ends with
PASS once every thread has committed its whole program, all stores are
released and the final register reads agree with the reference. Any failed
check, an RTL assertion, a hang or the cycle limit ends it with FAIL.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Role
   * - Wrapper
     - ``dv/tb/gw_tb_top.sv``
     - ``gw_top`` with flat ports and ``o_r1_slot``
   * - Port packing
     - ``tb_ports.h``, ``tb_ports.cc``
     - field layout of every port struct, most significant field first
   * - Random programs
     - ``tb_program.h``, ``tb_program.cc``
     - per-thread programs with a defined semantics and their expected values
   * - Log programs
     - ``tb_iss.h``, ``tb_iss.cc``
     - per-thread programs from commit logs, decoded by ``rv_decode``
   * - Models and reference
     - ``tb_env.h``, ``tb_env.cc``
     - decode, execution, LSU and branch models, register file, reference model
   * - Cycle loop and register block
     - ``tb_run.cc``
     - reset, cycle order, APB driver, occupancy bounds, watchdog,
       measurements
   * - Every-cycle checks
     - ``tb_invariants.h``, ``tb_invariants.cc``
     - register ownership, occupancy, caps, isolation, completion count,
       stall causes and their cap or pool split, fetch gate, lost slots
   * - Stream length
     - ``tb_length.h``, ``tb_length.cc``
     - ends the programs after ``--run-cycles``
   * - Tests
     - ``tb_main.cc``
     - test settings and command line
   * - Runner
     - ``top_runs.py``, ``runs.mk``
     - parallel runs, cycle totals, run lists, soak

A cycle is run in a fixed order. The outputs of the cycle are read first,
because every output except ``o_prdata``, ``o_pslverr`` and ``o_pready`` comes
from flops, or from flops through the ``i_rst_n`` gating of the valid and
ready outputs. The model is evaluated again after ``i_rst_n`` is raised, so
the first cycle after reset reads the released outputs. Commits are checked,
then flushes (so that a full flush sees the same cycle's commits), then
issues, then ``o_spec_clear`` and ``o_spec_cancel``. The models then drive
the inputs of the cycle, the model is evaluated with the clock low so that an
APB read can be sampled, and the rising edge is applied. Decode transfers are
taken at the edge from the ready and valid values of the cycle.

Micro-op identity
-----------------

Each micro-op presented by the decode model is a new instance with its own
identifier, carried in the opaque ``payload`` field, so an issue bundle names
its instance without any help from the engine. The fetch tag is a per-thread
counter, which is unique within a thread's window and names the micro-op on
the commit, flush and trap ports. A micro-op that is killed and fetched again
is a new instance with a new identifier and fetch tag.

The reference assigns every transferred micro-op its position in the thread's
sequence, rewinds it on recovery, and expects ``seq`` to be that position
modulo 512. The base is learned from the first sequence number seen after
reset, because the specification does not give the value after reset.

Random programs
---------------

A random program is a list of micro-ops whose values the reference computes
in program order when the program is generated. Every register starts at a
value derived from its thread and number, and every free physical register
starts at a marker value, so a read of a wrong or unwritten register is seen.

.. list-table:: Semantics
   :header-rows: 1

   * - Class
     - Result
   * - ALU, BRANCH, MUL, DIV, FPU, FDIV
     - a 64-bit hash of the thread, the program index, the class and the valid
       source values
   * - LOAD
     - 1, 2, 4 or 8 bytes, zero-extended, at ``(src0 + imm) mod 256`` aligned
       to the size, in the thread's own 256-byte memory
   * - STORE
     - writes the low bytes of ``src1`` at the same kind of address

Classes follow test weights. A BRANCH requests a checkpoint with probability
0.9 and writes a link register with probability 0.2. A test can also turn a
share of the program quads (the four micro-ops from an index that is a
multiple of four) into branch quads, which hold four checkpoint-requesting
branches, or three and one micro-op of another class in a random place, with
equal chance. A lone thread that renames four micro-ops in every cycle keeps
its quads aligned with its R1 groups. A small share of the micro-ops carry a
decode exception or raise an execution exception, which the reference treats
as a trap that does not write its destination. The next program index is then
the first micro-op of the trap handler.

Log programs
------------

In ISS mode every thread runs the commit log of one test program
(``build/iss/*.log``, written by the ISS flow of ``dv/iss``). Each record is
decoded by ``rv_decode``. Expected source values are the values the log has
written to those registers so far, and the expected result is the log's
register write. Register results are produced by the execution models from
the log, because the harness has no instruction semantics. Load values come
from the LSU model's memory, which starts as the ELF image and takes the data
of released stores as read through the store's source tag. The address of a
load or store is taken from the log. A log trap record becomes a decode
exception when ``rv_decode`` raises one with the same cause, and an execution
exception otherwise. The decoder and the log must agree on every destination,
or the test fails at setup.

The commit log parser gives every trap record privilege 0. A trap record is
therefore decoded with the privilege of the last retired instruction before
it, to avoid decode exceptions that the program never raised.

Decode model
------------

Each thread presents a prefix of up to four micro-ops and keeps them until
they transfer. A thread withholds all valid slots or presents a shorter
prefix at random (``p_withhold``, ``p_short_group``). A branch with a
checkpoint request is marked mispredicted at random. After a mispredicted
branch, and after a micro-op that will trap, the model presents wrong-path
micro-ops (random classes and registers, with exceptions and further
mispredicts of their own) until the flush arrives. Slots that transfer in a
flush cycle are dropped with the queue, and from the next cycle the model
presents the new path.

.. list-table:: Restart after a flush
   :header-rows: 1

   * - Flush
     - New path
   * - MISPREDICT of a correct-path branch
     - the program index after the branch
   * - MISPREDICT of a wrong-path branch
     - more wrong-path micro-ops
   * - TRAP
     - the index after the trapping micro-op (the handler)
   * - PARK with ``redirect`` set
     - the index of the micro-op named by ``ftag``
   * - PARK with ``redirect`` clear
     - the decode model's own fetch point

Park requests are raised at random intervals and held until the thread
reports parked and for a random time after. In the rate measurements
threads 1 to 3 are parked from reset.

Execution models
----------------

An issued micro-op reads its sources from the register file model through
``src_tag`` in its issue cycle I. A result is written so that it becomes
readable at I+L, or two cycles after a late-bus report. Completion is
reported in cycle I+L-1, which is the earliest cycle that keeps each port's
completion bus to one report per cycle under the engine's result-bus
reservation.

.. list-table::
   :header-rows: 1

   * - Class
     - Port
     - Completion
     - Result readable
   * - ALU, BRANCH
     - P0 to P2
     - I on the port
     - I+1
   * - MUL
     - P2
     - I+2 on the port
     - I+3
   * - FPU
     - P5
     - I+3 on the port
     - I+4
   * - DIV, FDIV
     - P2, P5
     - late bus 1 after 6 to 24 cycles, one unit each
     - report + 2
   * - LOAD hit
     - P3, P4
     - I+3 on the port
     - I+4
   * - LOAD miss
     - P3, P4
     - late bus 0 after the miss latency
     - report + 2
   * - STORE
     - P4
     - I+3 on the port
     - none

A branch with a checkpoint resolves on resolution port 0 or 1 (its issue port)
in its completion cycle, with the ``ckpt`` of its issue bundle. The DIV and
FDIV units raise their busy input from their issue cycle to the cycle before
their late report, and at random (``p_unit_busy``, 0.05) otherwise. When both
finish together, late bus 1 takes the one that finished first.

Every micro-op in a unit keeps the poison bits of its issue bundle.
``o_spec_clear`` removes bits and ``o_spec_cancel`` drops every micro-op that
holds one of its bits, including micro-ops issued in the same cycle. A flush
drops the killed micro-ops of its thread. In the flush cycle itself a report
that falls due for a killed micro-op is sent anyway with probability
``p_stale_report`` (0.5), because the engine must drop it.

LSU model
---------

Every load issue gets exactly one status in I+3, whatever happened to the
load. The status is drawn at issue: miss with ``p_miss``, bank conflict with
``p_conflict``, and a conflict of the P4 load with ``p_pair_conflict`` when
both load ports issue in one cycle. A hit completes on its port in I+3. A
miss is filled on late bus 0, one fill per cycle, after ``miss_min`` to
``miss_max`` cycles (300 in the isolation setting). A conflict has no other
effect.

A load's value is merged byte by byte from the youngest older issued store of
its thread and from the memory. Committed stores are released in commit
order, 1 to 4 at a time, no earlier than ``release_delay`` cycles after their
commit, and only then written to memory.

Reference model and checks
--------------------------

The reference keeps, per thread, the live micro-ops in program order, the
speculative and committed maps from architectural register to producing
micro-op, the store queue, and the owner of every physical register and
reorder buffer entry.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Issue identity
     - the payload names a live instance, and thread, class, port, ``seq``,
       bank ``seq mod 4`` and row below 48 agree with it
   * - Killed micro-op
     - never issued after its flush cycle, and never committed
   * - Double issue
     - no issue while the micro-op is still in a unit, none after completion
   * - Source tags
     - each valid source carries the destination tag of the youngest older
       producer of its thread, or the reset mapping
   * - Source values
     - for correct-path micro-ops that are not cancelled in their issue cycle,
       the value read through the tag in the issue cycle equals the reference
       value
   * - Register ownership
     - a destination register is neither mapped nor the destination of
       another live micro-op when it is first seen
   * - Reorder buffer ownership
     - an entry is held by one live micro-op at a time
   * - Poison
     - every poison bit names a shadow slot whose load issued one to four
       cycles earlier, and a load never carries its own slot bit
   * - Load ordering
     - a load issues only after every older store of its thread issued in an
       earlier cycle and lost its poison
   * - DIV and FDIV
     - no issue two cycles after busy was high, and none in the two cycles
       after the previous issue of the unit
   * - Result bus
     - no two issues on one port with the same I+L (ALU and BRANCH 1, MUL 3,
       FPU, LOAD and STORE 4), with or without a destination, and at most
       one completion per port per cycle
   * - Slot announcement
     - in I+4 the load's slot bit is set in ``o_spec_clear`` for a hit, in
       ``o_spec_cancel`` for a miss or conflict, and in neither for a
       cancelled or killed load, with slot ``5 l + ((I - 1) mod 5)``
   * - Commit
     - correct path, program order, at most two threads per cycle, completed
       without exception, destination fields and ``dst_preg`` as issued, load
       and store flags, and the value in ``dst_preg`` equal to the reference
       result
   * - MISPREDICT flush
     - in the cycle after the resolution, for the oldest mispredict of that
       cycle, with the resolved target
   * - TRAP flush
     - the oldest uncommitted micro-op, with an exception and its cause, and
       ``o_trap`` in the same cycle
   * - PARK flush
     - in the cycle after ``i_park`` is first seen high, one cycle later after
       a trap, naming the oldest uncommitted micro-op or carrying
       ``redirect`` clear when the thread holds nothing
   * - Decode ready
     - a prefix, low in the cycle after ``i_park`` was high, and all high in
       the first cycle after every reset
   * - Parked
     - rises only after the park flush with the thread empty, falls in the
       cycle after ``i_park`` falls, is high at most 64 cycles after the
       thread empties, and has its fetch gate high
   * - Reset
     - every valid and ready output is low in every reset cycle, and
       ``o_parked``, ``o_fetch_gate``, ``o_spec_cancel`` and ``o_spec_clear``
       are zero from the second reset cycle, while decode and APB traffic is
       presented
   * - Register block
     - reset values of ID, CTRL, RATIO0 and LEVEL, PSLVERR and zero data on an
       unmapped address, PREADY in every access phase
   * - Hang
     - a commit, trap or park flush at least every ``watchdog`` cycles while
       any thread holds work, and a cycle limit per test

Occupancy
~~~~~~~~~

The reference cannot see allocation, which happens in R1, so it keeps a lower
and an upper bound for every occupancy register. The lower bound counts the
thread's live micro-ops that have issued at least once, and the upper bound
counts every live micro-op that has transferred. For the scheduler the lower
bound is zero and the upper bound counts live micro-ops not yet completed.
Every 97 cycles the seven ``OCC_*`` registers and ``COMMITTED`` of one thread
are read and compared with the bounds of the last five cycles, which covers
the register's lag. When a test ends with the engine drained, every
``OCC_*`` must read zero and ``COMMITTED`` must equal the commits seen on the
commit port.

In the ``caps`` test the MISS_HOLD_EN bit is cleared right after reset and
every level stays at LEVEL_INIT because no epoch ends. The lower bound of
every structure except the scheduler is then checked in every cycle against
``min(level * ratio / 8, size)``.

Every-cycle invariants
~~~~~~~~~~~~~~~~~~~~~~

The reference sees every allocation through ``o_r1_slot``: the micro-op (by
thread and fetch tag), its sequence number, reorder buffer entry and
destination register, and the structures it takes. A micro-op is tracked from
its R1 cycle until it commits or is killed. The checks below run in every
cycle of every top-level test. A register, entry or checkpoint is counted as
allocated at the end of its R1 cycle and as returned at the end of the cycle
in which its commit, flush or store release is seen at the ports, which is
when ``gw_acct`` and ``gw_freelist`` apply them.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
     - How it is computed
   * - R1 group
     - every valid slot holds the next queued micro-op of its thread with the
       expected sequence number and the structures its class needs, a reorder
       buffer entry in bank ``seq mod 4`` that no tracked micro-op holds, and
       a destination register that is free in that cycle
     - decode transfers, ``o_r1_slot``, ``o_int_free`` and ``o_fp_free``
   * - Register ownership
     - every register of both files is exactly one of free, committed-mapped
       or the destination of a live micro-op
     - ``o_*_free`` and ``o_*_mapped`` against the destinations of the tracked
       micro-ops, as both stood at the end of the previous cycle
   * - Occupancy
     - ``OCC_INT``, ``OCC_FP``, ``OCC_ROB``, ``OCC_LQ`` and ``OCC_SQ`` of
       every thread equal the reference, ``OCC_CKPT`` lies between the
       reference less the checkpoints taken in the previous cycle and the
       reference plus those freed in it, and ``OCC_SCHED`` is at least the
       number of renamed micro-ops not yet issued
     - ``o_occ`` against the tracked micro-ops, with committed stores counted
       until released. A checkpoint is freed by a correct resolution, by the
       restore of its own or an older branch, or by a full flush.
   * - Caps
     - a thread that renames in a cycle while capped holds, at the start of
       the cycle, no more of each structure than its cap in force less the
       demand of its share. The checkpoint cap is checked only when the share
       requests a checkpoint.
     - the caps in force come from the cap model described below. The
       holdings are the reference counts of the occupancy check, except the
       scheduler, whose count is taken from ``o_occ`` because its release
       cycle is not seen at the ports.
   * - Cap level
     - ``o_level`` of every thread equals the cap model's level of the
       previous cycle
     - in every cycle from the first cycle after reset
   * - Isolation
     - in the cycle after a flush of one thread (mispredict, trap or park),
       every other thread not flushed in the same cycle shows the engine
       state that the reference predicts for it
     - ``OCC_INT``, ``OCC_FP``, ``OCC_ROB``, ``OCC_LQ`` and ``OCC_SQ`` equal
       the reference. Every live destination of the thread is neither free
       nor mapped, and every register of its committed maps is mapped and
       not free. For a thread with no flush of its own in the four cycles
       before, ``OCC_CKPT`` is unchanged and equals the reference when the
       thread took and freed no checkpoint in the three cycles up to the
       flush, and ``OCC_SCHED`` grew by no more than the thread's own
       scheduler entries renamed in the flush cycle and the one before and
       fell by no more than its micro-ops last issued in the eight cycles up
       to the flush, those committed in its last four cycles included.
   * - Completion count
     - a committed micro-op has completed exactly once and has exactly one
       issue that was neither cancelled nor lost to a bank conflict
     - per reorder buffer entry and sequence number, issues on the issue
       ports, issues dropped by ``o_spec_cancel`` or a conflict status, and
       reports on the completion ports and late buses. A second completion
       fails at once. Reports for a micro-op killed in the same cycle are not
       counted, because the engine drops them.

The source tags of the other threads after an event are compared at every
issue by the issue check, and their commit streams at every commit by the
commit check, both exactly and in every cycle, so the isolation check does
not repeat them.

Cap model
~~~~~~~~~

Every top-level run keeps the climber and register model of the cap monitor
(``Climber`` and ``CapRegs`` in ``dv/harness/tb_caps.h``). The register model
takes every APB write of the run, with its byte strobes, at the end of its
access phase. The epoch counter starts at zero in the first cycle after
reset, an epoch ends in the cycle in which the counter reaches ``EPOCH`` less
one, and its count is the number of micro-ops on the commit port in its
cycles. With ``EPOCH`` 0 the counter stays at zero and a ``MODE`` write
restarts the climber at the end of the first cycle in which the register
holds it. A thread is parked for the climber when its ``i_park`` was high in
the previous cycle.

The miss hold is computed from the ports. The head of a thread in a cycle is
its oldest micro-op not reported on the commit port up to and including that
cycle, and the head is a missed load when its miss status was reported in an
earlier cycle and its fill was not. The condition holds in a cycle when the
head has been a missed load in more than ``MISS_DELAY`` consecutive cycles up
to that one. A thread is held in cycle c when ``MISS_HOLD_EN`` is set and the
condition last held in a cycle c' with c' < c <= c' + max(``MISS_HOLD``, 1).

The caps in force in cycle c are ``min(level * ratio / 8, size)`` from the
model's level and the registers of cycle c-1, or the same with
``MISS_LEVEL`` for a held thread. A thread is capped when two or more
threads had ``i_park`` low in the previous cycle, unless every other such
thread is held and it is not. There is no margin around an epoch end, a
register write or the edges of a miss hold.

Stall counters and fetch gate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A thread stalls in a cycle in which it has micro-ops in its rename queue, has
no recovery event registered (a flush in that cycle, or a mispredicting
resolution in the previous one) and takes fewer than ``min(4, queued)`` in
R1. The testbench compares this with ``o_stall`` in every cycle, except while
the thread is parked and for three cycles after ``i_park`` was high. It also
checks that at most one cause is given, that ``STALL_SLOT`` is given only when
the thread took nothing or the group was full, and that ``STALL_CKPT`` is
given only when the next queued micro-op requests a checkpoint. The causes are counted
from the last write of each counter, and at the end of every drained test the
four ``STALL_*`` registers of every thread must read these counts.

The split between ``STALL_CAP`` and ``STALL_POOL`` is checked from the caps
alone, because the pools that R1 compares (the pre-selected registers, rows
and checkpoints) are not seen at the ports. The demand of the share is the
thread's micro-ops in R1 plus the next queued one, the micro-op at which the
share ended. The caps, the held state and whether the thread is capped come
from the cap model, and the holdings are those of the caps check. When the
demand on top of the holdings exceeds one of the integer, FP, reorder buffer,
scheduler, load queue or store queue caps, the cause must be ``STALL_CAP`` or
``STALL_CKPT``, which comes first in the order. When the thread is not
capped, or the demand fits all six caps and the checkpoint cap, the cause
must not be ``STALL_CAP``. A share that ended at a checkpoint request past
the checkpoint cap alone is not checked, because either cause can be given
for it. The ``invariants`` line counts the decided cycles (``split_cap`` and
``split_fit``).

The fetch gate of a thread in cycle c must be high when ``i_park`` was high
in cycles c-2 and c-1, and when ``GATE_MISS_EN`` is set and its oldest
micro-op was a missed load in each of cycles c-3 to c. It must be low when,
in every cycle from c-3 to c+1, ``i_park`` was low and the thread had no
flush, no mispredicting resolution and no missed load at its head, it was not
parked in c, and it reported no stall in c-2 or c-1, which covers a failed
cap check. The oldest micro-op is taken after the commits reported in the
cycle. A missed load counts as missed up to and including the cycle of its
fill, because the fill is an input of that cycle and the gate is driven from
flops.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``idle``
     - reset, register block checks, no traffic
   * - ``smoke``
     - four threads of 1,500 micro-ops, 10% mispredicts, 5% misses and
       conflicts, rare exceptions
   * - ``single``
     - thread 0 alone (threads 1 to 3 idle but unparked) with 15%
       mispredicts, traps, park and unpark
   * - ``stress``
     - four threads with 15% mispredicts, 10% misses and conflicts, 50% pair
       conflicts, parks, and 12 architectural registers for dense
       dependences
   * - ``reset``
     - reset in mid-traffic at cycle 1,500 plus a seed-dependent offset,
       three reset cycles, all lanes presenting in the first cycle after
       reset, then a full run
   * - ``caps``
     - four threads with 100 to 300 cycle misses and the per-cycle cap check
   * - ``parks``
     - four threads with 10% mispredicts, each parked every 300 cycles on
       average for 5 to 120 cycles after it reports parked
   * - ``iss``
     - four log programs with mispredicts, misses and conflicts
   * - ``measure-1t``, ``measure-4t``, ``measure-mispredict``,
       ``measure-mispredict-2t``, ``measure-isolation``
     - the measurements below
   * - ``caps-trace``, ``caps-hold``, ``caps-uncapped``, ``caps-mix``,
       ``isolation-alu``, ``isolation-l2``, ``isolation-fp``,
       ``isolation-two``
     - cap controller runs, described in :doc:`verification_caps`
   * - ``caps-thread-bounds``
     - per-thread mode with short epochs, described with the directed tests
       below

A test name with ``@rand`` runs with ``+verilator+rand+reset+2`` and a seed,
so every flop starts at a random value before reset. A random run given a
length in cycles (``--run-cycles``) ends each thread's program where its
decode model stands at that cycle, drains and then makes its end-of-test
checks, so it runs a few hundred cycles past the length. The cycles actually
run are printed on the ``summary`` line and totalled by the runner.

.. list-table:: Make targets (``make -f dv/harness/rules.mk`` from the repository root)
   :header-rows: 1

   * - Target
     - Runs
     - Run time
   * - ``test-top-smoke``
     - ``idle`` 1, ``smoke`` 1 and 2
     - 2 s
   * - ``test-top-random``
     - the 22 runs of ``TOP_RANDOM`` in ``runs.mk``, each with its seed and
       length (40,000 or 50,000 cycles), over every kind and 22 seeds
     - see below
   * - ``soak`` (outside CI)
     - 100 runs of a million cycles, seeds 1001 to 1100, over every kind
     - see below
   * - ``top-speed`` (outside CI)
     - ``stress`` 3, ``smoke`` 3 and ``parks`` 10 for 20,000 cycles each,
       one at a time
     - 45 s
   * - ``test-top-iss``
     - ``iss`` 1 and 2, after building the logs
     - 12 s
   * - ``test-top-measure``
     - the rate and mispredict measurements on seeds 1 to 3 (the mispredict
       measurements with four and with two threads), isolation on seed 1
     - see below
   * - ``measure-rate-saturated`` (outside CI)
     - ``measure-1t-35`` and ``measure-1t-20`` on seeds 1 to 3, logs in
       ``build/top/rate-logs``
     - 2 to 6 min per run on the shared machine
   * - ``test-top-directed``
     - the eleven directed tests and the runs of ``corner-cap-lower`` and
       ``dr05-trap-park`` on threads 1 to 3, on seed 1, with the known
       failing list
     - 45 s of wall time on the coverage build at two jobs
   * - ``test-top-caps`` (``dv/caps/measure.mk``)
     - ``caps-trace``, ``caps-hold``, ``caps-uncapped`` and
       ``caps-thread-bounds`` on seed 1, and the four isolation runs on seed 1
     - 8 min on a loaded machine (11 runs of 30,000 to 60,000 cycles)

Run times are for the simulation alone. The Verilator build of the binary
(``make top-build``) takes 8 minutes with two jobs on a quiet machine and took
22 minutes from an empty cache at a load of 20 on eight cores, of which the
Verilator step took one minute. A change to the harness sources alone
recompiles them in about 10 seconds. Note that the Verilator step depends on
``rules.mk`` itself, so an edit of that file runs the full build again. The
run lists are kept in ``runs.mk`` to avoid that.

The runs of a target are started by ``top_runs.py``, ``TOP_JOBS`` at a time
(8 by default, ``SOAK_JOBS`` 4 for the soak). Each run prints one line with
PASS, FAIL or MISSED, the test, the seed, the cycles it ran and its run time,
followed by the fields of its MEASURE lines and, for a failure, the log and
its first error. A run without its ``summary`` line counts as failed. A target
ends with the counts of passed and failed runs and the cycles and seeds they
total, and exits non-zero if any run failed or missed its target.
``test-top-random`` also fails when its runs total fewer than a million
cycles or twenty seeds or leave out a kind, and ``test-top-measure`` prints
the worst value of each measurement over its seeds. A run listed in
``dv/harness/known_failing.txt`` is reported as known failing and does not
fail the target. Each such run must have its line in :doc:`known_issues`.

``test-top-random`` passed its 22 runs with 1,056,051 cycles
in all, at three runs at a time on the shared machine, with the fetch gate
check failing on any error and the stall split check on. The runs decided
the split in about 2.0 million cycles and judged the gate low in about
740,000. With the cap level check added, the same 22 runs passed again and the
check compared every level in every cycle of each run, because none of them
writes a level setting or reaches the first epoch end. On commit 8a5dd54,
after the scheduler release and R1 grant changes, the 22 runs passed with
1,055,584 cycles at four runs at a time, in 110 s of wall time. The directed tests,
``make test-top-smoke``, ``make test-top-caps`` and seed 1 of both mispredict
measurements passed on that build as well. Each run took 28 to 125 s at about
500 to 1,000 cycles per second,
so the whole list takes about 5 minutes at eight runs at a time on an idle
machine of that speed. The binary is
``build/top/obj/Vgw_tb_top``, and logs of the make targets are kept in
``build/top/logs``. A test stops at its first error unless
``--max-errors`` says otherwise. The options below change a test's settings,
which is useful to reach past a known failure while it is being fixed. The
make targets use only ``--run-cycles``.

With the cap model, the exact caps and level checks and the isolation check
of commit ef9f28a, ``make test-top-smoke``, ``test-top-directed``,
``test-top-caps``, ``test-top-random`` and ``test-top-small`` passed at two
runs at a time, and ``test-top-measure-known`` passed with the known miss of
``rename_1t`` (3.999 on seeds 1 to 3). Over the smoke, directed and random runs of the full build
(1,078,017 cycles) the caps check judged 808,107 groups, 35,400 of them at
the miss caps, and passed 29,095 uncapped groups, the level check compared
4,312,068 levels and the isolation check compared 119,589 threads after
another thread's flush. None of these runs reaches an epoch end. The
``caps-trace``, ``caps-hold`` and ``caps-uncapped`` runs pass 40, 78 and 58
epoch ends with every level and cap compared in every cycle, and the four
isolation runs of ``test-top-caps`` check 95 or 96 groups of thread 0 at
the miss caps over its 105 misses of 300 cycles. The small build runs judged 26,257 groups (2,854 held) and
compared 1,019 threads after a flush.

.. list-table:: Options
   :header-rows: 1

   * - Option
     - Effect
   * - ``--test=NAME``, ``--seed=N``
     - test and seed
   * - ``--cycles=N``, ``--length=N``
     - cycle limit, micro-ops per thread
   * - ``--run-cycles=N``
     - random stream of N cycles, then drain (cycle limit N + 20,000)
   * - ``--max-errors=N``
     - errors before the run stops
   * - ``--verbose``
     - prints every transfer, issue, completion, commit, flush and busy cycle
   * - ``--threads=MASK``
     - threads that run programs
   * - ``--weights=A,B,...``
     - class weights in ``uop_class_e`` order
   * - ``--branch-groups=P``
     - share of the program quads that are branch quads
   * - ``--max-group=N``, ``--withhold=P``
     - largest decode group, probability of a cycle with no valid slot
   * - ``--unit-busy=P``
     - probability of a random busy cycle of the DIV and FDIV units
   * - ``--iss-dir=DIR``
     - folder of the commit logs and ELF files (``build/iss``)

Soak
----

``make soak`` runs 100 random runs of a million cycles each on seeds 1001 to
1100. The runs take the ten kinds of ``SOAK_KINDS`` in turn, so every kind
runs on ten seeds, and ``smoke``, ``stress``, ``parks`` and ``caps`` run with
a random initial state as well as without. ``SOAK_JOBS`` runs (4 by default)
go at a time under ``nice``. The target fails when a run fails that is not
listed in ``dv/harness/known_failing.txt``, and when the runs total fewer than
``SOAK_RUNS`` times ``SOAK_CYCLES`` cycles or ``SOAK_RUNS`` seeds or leave out
a kind. A soak shortened below ten runs therefore fails on the kinds it
leaves out. The soak is not part of CI and must be run once on the final RTL
of every change that lands RTL.

Each run keeps its log in ``build/top/soak``, and the target writes its
result to ``build/top/soak/summary.txt``.

.. list-table:: Soak summary
   :header-rows: 1

   * - Line
     - Content
   * - ``commit``
     - short hash of the commit the soak ran on, with ``-dirty`` when tracked
       files differed from it
   * - ``runs``
     - runs started
   * - ``cycles``
     - cycles run in all
   * - ``failures``
     - failed runs, including known failing ones
   * - ``seconds``
     - wall time of the soak
   * - ``failed``
     - one line per failed run with its log and first error
   * - ``problem``
     - a total or a kind that the soak fell short of

The commit, runs, cycles and failures go in the soak row of the results table
in ``README.md``. A soak on a commit marked ``-dirty`` does not count. Every
failed run is either fixed before the landing or listed in
``known_failing.txt`` and :doc:`known_issues`.

The soak has run at its full length on the present RTL, in two parts on two
commits whose RTL, harness and run lists are the same (``git diff 8a5dd54
665b9e4`` changes no file under ``rtl/``, ``dv/`` or ``formal/`` and not the
``Makefile``). On commit 8a5dd54, 48 of the 100 seeds finished before the runs
were stopped. The other 52 seeds ran on commit 665b9e4 through
``dv/harness/top_runs.py`` with the run specifications of ``make soak``, four
at a time. Their runner was stopped once after 34 runs by a signal from
outside, and the 18 seeds left ran in a second call. No run failed. The
every-cycle checks added later (the cap model in every run, the isolation
check at the ports and the bound assertions of ``dv/sva``) were not part of
these runs.

.. list-table:: Soak results
   :header-rows: 1

   * - Commit
     - Seeds
     - Runs
     - Cycles
     - Failures
     - Wall time
   * - 8a5dd54
     - 1001 to 1019, 1036 to 1050, 1087 to 1100
     - 48
     - 48,013,878
     - 0
     - 80 minutes at two to seven jobs
   * - 665b9e4
     - 1020 to 1035, 1051 to 1086
     - 52
     - 52,015,521
     - 0
     - 97 minutes at four jobs
   * - both
     - 1001 to 1100
     - 100
     - 100,029,399
     - 0
     -

A run of a million cycles took 263 to 917 s on commit 665b9e4, depending on
the load of the machine.

``make top-speed`` measures the simulation speed on three 20,000-cycle runs,
one at a time, and prints the cycles per second of run time. It measured
1,351 cycles per second with the machine at a load of 7 on eight cores and
1,220 at a load of 16, and the same three runs, timed by hand at another
moment, took 1,465 cycles per CPU second. A
soak run of a million cycles thus takes 11 to 14 minutes of one core, and the
soak 19 to 23 core hours. The wall time follows, because every run takes one
core.

The reorder buffer entries and the checkpoint snapshots were then moved into
arrays written per port, and the map tables are written by index (commit
9a435c3). The logic is meant to be unchanged. On the small build, eqy proved
``gw_rat`` of commit fff933a equivalent to the previous RTL (1,544
partitions in 14 minutes). For ``gw_rob`` it did not finish within its 20
minutes, with 125 of 872 partitions proved and none failed, because each
entry control bit takes about nine minutes of SAT. The binary of 9a435c3 and
the one of the previous RTL were measured in turn, because the load of the shared
machine moves the speed of one binary far more than the change does. The
previous binary ran at 258 cycles per second at a load of 15 and at 1,301 at
a load of 10. The table gives cycles per second of run time, which the
harness counts in whole seconds.

.. list-table:: ``make top-speed`` before and after commit 9a435c3
   :header-rows: 1

   * - Binary
     - Load
     - ``stress`` 3
     - ``smoke`` 3
     - ``parks`` 10
     - All three
   * - 9a435c3
     - 12
     - 1,009
     - 1,063
     - 1,554
     - 1,147
   * - previous RTL
     - 12
     - 961
     - 842
     - 1,188
     - 983
   * - 9a435c3
     - 11
     - 1,681
     - 1,443
     - 1,443
     - 1,523
   * - previous RTL
     - 10
     - 961
     - 1,554
     - 1,554
     - 1,301

The same nine runs per binary, timed by hand with ``/usr/bin/time`` in
alternating pairs at a load of 6 to 11, ran at 1,930 to 2,748 cycles per CPU
second per set of three on 9a435c3 and at 1,498 to 1,716 before, about a third faster. A
single earlier pair of ``stress`` 3 alone, at a load of 9, gave 1,875 against
1,951. The full-build binary shrank from 6.0 MB to 4.2 MB. The next commit
(fff933a) writes the rename maps through a decode per slot and register
again, because the writes by index cost synthesis about 13% more cells on the
small build. At a load of 3 to 5, ``make top-speed`` measured 1,564 cycles
per second on fff933a (1,681, 1,683 and 1,347 for the three runs) and 1,091
on the previous RTL right after (917, 1,122 and 1,263). Its binary is 5.3 MB.

.. list-table:: Soak wall time at the speed of ``make top-speed`` (1,351 cycles per second)
   :header-rows: 1

   * - ``SOAK_JOBS``
     - Rounds of runs
     - Wall time
   * - 4
     - 25
     - 5.1 hours
   * - 6
     - 17
     - 3.5 hours

The estimate assumes a free core for every job. On a shared machine the wall
time grows with its load, and at a load of 22 the runs got a third of a core
each. The speed was measured on 20,000-cycle runs only, and a million-cycle
run may be slower if the harness state grows with the run. A short
``make soak SOAK_RUNS=10 SOAK_CYCLES=10000`` covers every kind and passed
in 33 s. With ``SOAK_RUNS=4`` it fails on the missing kinds, as
it must.

About 85% of the run time is spent in the Verilated model and the rest in the
harness. The model is compiled with ``TOP_OPT`` (``-O2`` for the evaluation
code, ``-O1`` for the construction code that runs once). Before, an ``-O2``
in the Verilator ``-CFLAGS`` overrode ``OPT_SLOW``. In ``make top-build``
the larger of the two evaluation units alone took 20 of the 22 minutes, and
the construction code compiled beside it, so its lower level is not expected
to shorten the build. The build was not timed again. These settings were
also tried on the same Verilated sources, each against the
``-O2`` binary of the same build on ``stress`` seed 3 (10,000 cycles on the
full build, 100,000 on the small build). The two binaries were run in turn,
because the load of the shared machine moved the speed of a single binary by
up to a third. Every run gave the same summary line as the ``-O2`` binary.

.. list-table:: Build settings tried
   :header-rows: 1

   * - Setting
     - Build
     - Speed against ``-O2``
     - Adopted
   * - ``OPT_FAST=-O3``
     - full
     - no difference within the noise (median 1,176 against 1,175 cycles per
       CPU second over three pairs, 1,280 against 990 over two), compile
       1,390 s against 1,244 s
     - no
   * - gcc profile feedback (``-fprofile-generate``, seven 5,000-cycle
       training runs of other seeds, ``-fprofile-use
       -fprofile-partial-training``)
     - small
     - 20% to 23% faster in each of three pairs of 100,000-cycle runs
     - no, not yet tried on the full build
   * - Verilator ``--threads 2``
     - small
     - 6,107 against 15,062 cycles per CPU second (medians of three pairs),
       and no faster in wall time on the shared machine
     - no
   * - ``--x-assign fast --x-initial fast``
     - small
     - no difference within the noise (medians 17,240 against 16,833 cycles
       per CPU second over three pairs)
     - no

The X settings could only serve a separate build for the runs without
``@rand``. Not tried for lack of machine time: Verilator's ``-O3`` and other
``--output-split`` settings, and every small-build setting on the full build.

Small build
-----------

The same harness and reference model run on the small build (two threads,
eight architectural and 24 physical registers per file, 16 reorder buffer
entries, 8 scheduler entries, four checkpoints), which is the build of the
formal proof and of the layout. Every size and field width of the harness
comes from the build's ``rtl/cfg/<build>/gw_cfg.svh``, which ``rules.mk``
turns into a C header (``gw_cfg.h`` in the build folder) with ``sed``. The
harness checks at compile time that the widths of the wide ports agree with
the Verilated model. No check is turned off for the small build.

Random programs use architectural registers 0 to 7 in both files. The
``iss`` test needs 32 registers per file and stops at setup on the small
build. The measurements are defined for four threads and are not run on it.

.. list-table:: Small-build runs (``make test-top-small``)
   :header-rows: 1

   * - Runs
     - Content
   * - ``idle`` 1, ``smoke`` 1 and 2
     - reset checks and short runs of both threads
   * - ``single`` 1, ``stress`` 1, ``stress@rand`` 12
     - one thread with parks, both threads with misses, conflicts and parks,
       random initial state
   * - ``park`` 1 and 2
     - both threads, a park request every 250 cycles on average, held for 20
       to 120 cycles, with misses
   * - ``reset`` 1, ``caps`` 1
     - reset in mid-traffic, occupancy held against the caps
   * - ``caps-low`` 1 and 2
     - fixed mode at level 8 from reset with EPOCH 0, so that both threads
       run against caps below the structure sizes, checked every cycle by
       the caps invariant

The binary is ``build/top-small/obj/Vgw_tb_top`` and its logs are in
``build/top-small/logs``. A small-build run takes about a second.

``make gate-top`` runs the same twelve runs on the synthesized netlist of the
small build, with the register ownership check and the mapped half of the
isolation check's register test turned off, because synthesis ties off the
committed-ownership vectors of gw_rat (see :doc:`implementation`).

Directed tests
--------------

A directed test writes its own program for each thread and steers the
neighbor models through hooks of the harness (``tb_directed.h``,
``tb_directed.cc``). It chooses which branch mispredicts, which load misses or
conflicts, when a held fill or a held DIV or FDIV result is released, when
decode presents a thread's next micro-ops, when ``i_park`` rises and which
registers are written over APB. The reference model and every check of the
random tests run unchanged. Each test adds the checks of its own rule and ends
with FAIL if the case it aims at was never reached, so a test that drifts away
from its case does not pass silently.

A mark on a program index (mispredict, miss, conflict, held result) can be
limited to the first correct-path instance of the index. It is spent by the
first instance that transfers into the rename queue, not by an instance that
decode had made and lost to a flush before its transfer. After a
mispredicted branch or a micro-op that will trap, a test can replace the
decode model's random wrong path with a list of its own micro-ops, with marks
of their own, after which decode presents nothing more on that thread until
the flush. This puts held loads and branches on a path that the flush must
kill. With ``--verbose`` every cycle also prints, per thread, the slots taken
in R1 and the micro-ops queued.

Where a case needs events of several threads in one cycle, the test repeats it
in rounds and sweeps the release times of the held results over a few cycles,
and it counts the rounds in which the events met. The sweep does not depend on
the engine's pipeline depth, which makes the tests hold when the depth
changes.

Every directed test clears MISS_HOLD_EN after reset, because the held
missed loads of several tests would otherwise bring in the miss caps, which
no directed test is about. It also runs these checks in every cycle:

* A micro-op appears in the R1 group (``r1_slot``) at most once, and never in
  its transfer cycle.
* No two live branches that have not resolved carry the same ``ckpt`` in their
  issue bundles, and every ``ckpt`` is below 16.
* When all 16 checkpoints are held at the end of a cycle and one is freed at
  that edge by a correct resolution, a restore or a full flush, and another
  thread has waited with a checkpoint request at its queue head since the
  previous cycle, the R1 group of the next cycle takes a checkpoint.

.. list-table::
   :header-rows: 1
   :widths: 18 27 55

   * - Test
     - Case
     - Stimulus and checks
   * - ``corner-meet``
     - requirement corner case 1, the meeting of a mispredict, commits and a
       trap in :doc:`interface`
     - Thread A runs a missed load, a held DIV and a mispredicted branch on
       the DIV result. Thread B runs two ALU micro-ops and an FDIV that
       raises an exception. C and D run a stream of ALU, MUL, load, store and
       FPU micro-ops. The load's fill and the FDIV result are released 0 to 3
       and 0 to 4 cycles after the DIV result, over 40 rounds. In a cycle with
       A's MISPREDICT flush, a commit of A and B's trap, the flush names the
       branch with its target, A restarts at the index after the branch, B's
       trap names the FDIV with its cause and B has committed exactly the
       micro-ops before it. In the cycle of every flush of A or B and the
       next one, no thread that is not flushed in that cycle and has no
       mispredict resolved in the previous one loses a slot, by the rule of
       the ``mispredict_lost_slots`` measurement below: a thread with queued
       micro-ops that takes fewer than ``min(4, queued)`` while the group has
       a free slot, took a slot or shares the group with fewer than two
       threads, and whose next micro-op fits its caps and every pool with the
       margins given there. The caps are those of the thread's level while
       two or more threads are unparked, with the holdings of the cycle's
       commits still counted.
   * - ``corner-ckpt-full``
     - requirement corner case 2
     - Thread 0 renames a held missed load and 20 branches that wait on it
       while threads 1 to 3 run streams without branches, then each thread
       holds a load and four checkpoints. Thread 2 holds its first branch,
       which mispredicts, and three branches on its wrong path, and thread 3
       holds four branches on the wrong path of its load, which traps. Both
       wrong paths wait on a held missed load of their own, so that no
       checkpoint is freed before the restore or the trap. All caps are
       lifted (fixed mode, level 128). With every checkpoint held, a thread
       with a branch at its queue head renames nothing, and the threads
       without one together rename as many micro-ops as their two largest
       shares offer.
       ``OCC_CKPT`` reads 16 for the one thread and 4 for each of the four.
       The held loads are then released one at a time, so that the
       checkpoints are freed by correct resolutions, by a restore (a
       mispredicted branch of thread 2) and by a full flush (a trap of
       thread 3). The per-cycle resume check must fire for each of the three.
   * - ``corner-cap-lower``
     - requirement corner case 3, a cap lowered while a share is checked
     - Threads 1 and 2 run streams and thread 3 is idle and unparked, so
       caps apply. In fixed mode, in each of 24 rounds, thread 0 renames a
       held missed load, four checkpointed branches on the load's result
       and 48 ALU micro-ops at level 40. FIXED_LEVEL[0] is written to 24
       between 0 and 37 cycles after the round's first micro-op is
       presented, with a different delay in every round. Until the cap
       lands the thread is offered one micro-op a cycle, which keeps it
       first in the thread order and within the lowered scheduler cap.
       From the landing on its rename queue is kept full, and the load is
       released 40 cycles after it. The level must reach ``o_level``, and with it the
       caps at ``gw_acct``, exactly three cycles after the write (setup
       phase, access phase, FIXED_LEVEL register, cap register). The thread
       must never be flushed. From the landing cycle on, every group of the
       thread must fit its integer, reorder buffer and load queue caps at
       level 24 on top of what it holds, a group with a checkpoint request
       must fit the checkpoint cap of 3, and once it holds less than those
       caps with micro-ops queued it must rename within 20 cycles
       (``STARVE_LIMIT`` plus the pipeline). The test needs a landing with a
       group of the thread in R1, a landing below its holdings, and a
       landing with both in one cycle. While caps apply, a thread above any
       other cap takes nothing, so only the checkpoint cap, which stops
       only a checkpoint request, can lie below the holdings of a thread in
       R1. The four unresolved branches hold one checkpoint more than the
       lowered cap for that reason. ``corner-cap-lower-t1`` to ``-t3`` run the same
       case on thread 1, 2 or 3, with the next two threads (modulo four)
       running streams and the third one idle.
   * - ``corner-replay-flush``
     - requirement corner case 4
     - Thread A runs two loads that miss with held fills and three
       dependents, on the wrong path of a mispredicted branch on a held DIV
       (three rounds) or on the correct path (three rounds, parked). Thread B
       runs loads that miss for 10 to 40 cycles or conflict once, each with
       a dependent. When both threads have cancelled micro-ops waiting to be
       issued again, the DIV result is released or A is parked. The flush
       must kill waiting dependents of A, and every replay of B in flight at
       the flush must commit. A then runs 300 loads, every second one
       conflicting on its first issue, each with a dependent. Its loads must
       issue in every one of the ten shadow slots, so no slot is left held,
       and the issue bundles of its micro-ops must carry every one of the ten
       slot bits. A bit can be missing from a bundle only when its load hit
       in the select cycle, so the conflicts make the bits visible. The slot
       announcement and poison checks of every cycle cover the loads of the
       killed rounds.
   * - ``corner-park-release``
     - requirement corner case 5
     - Thread 0 fills its reorder buffer share at level 40 behind a held
       missed load: dependents waiting in the scheduler, five branches on
       checkpoints, loads, stores, FPU micro-ops and ALU micro-ops without a
       destination. Threads 1 to 3 run streams. Thread 0 is then parked. The
       flush must restart it at the held load, no other thread may be
       flushed, every micro-op the other threads held at the flush must
       commit, and their seven ``OCC_*`` registers must stay within the
       reference bounds. Once it is parked, thread 0 reads zero in all seven
       ``OCC_*`` registers. With threads 1 to 3 parked, thread 0 then renames
       a held missed load and 140 integer destinations, and later 70 FP
       destinations, and ``OCC_INT`` must read exactly 131 and ``OCC_FP``
       exactly 64, the whole free lists of the full build.
   * - ``dr01-late-restore``
     - DR-01
     - Thread A runs a held missed load, a held DIV, eight ALU micro-ops on
       the DIV result and a mispredicted branch on the load. Threads 1 and 2
       run streams. The DIV result is released 4 cycles before to 3 cycles
       after the fill, over 16 rounds, so that A's restore falls in cycles in
       which its older micro-ops commit. The test needs such a cycle and a
       reorder buffer entry freed by those commits that another thread is
       then issued with. The ROB chain assertions of gw_rob run in the
       Verilator build.
   * - ``dr05-trap-park``
     - DR-05
     - Thread 0 runs a held DIV that raises an exception, and ``i_park`` rises
       0 to 4 cycles after the cycle in which the result is released. When
       the TRAP flush falls in the cycle after ``i_park`` rose, the PARK flush
       must follow in the next cycle with ``redirect`` clear, and the first
       commit after the unpark is the handler. Thread 3 holds nothing and is
       parked twice, and thread 0 is parked between rounds while it holds
       nothing. Each such flush must carry ``redirect`` clear.
       ``dr05-trap-park-t1`` to ``-t3`` run the rounds on thread 1, 2 or 3,
       with the next two threads (modulo four) running streams and the third
       one idle and parked twice.
   * - ``dr13-park-commit``
     - DR-13
     - Thread 0 runs a held missed load and 12 ALU micro-ops that complete
       behind it. The fill is released and ``i_park`` rises 2 to 7 cycles
       later. A PARK flush in a cycle with commits of the thread must name
       the micro-op after the last one committed.
   * - ``r2-2-park-queue``
     - R2-2
     - Thread 0 traps on a held DIV, and ``i_park`` rises 2 to 5 cycles after
       the release, while the handler is in the rename queue and the reorder
       buffer is empty. In every third round ``i_park`` rises in the cycle in
       which decode presents the round's first group. A PARK flush while the
       thread has nothing in the reorder buffer must carry ``redirect`` and
       the fetch tag of a micro-op that never reached R1. The test needs such
       a flush and one that names a micro-op transferred in the cycle in
       which ``i_park`` rose. No micro-op of thread 0 may be in R1 in a cycle
       after one in which ``i_park[0]`` was high.
   * - ``r2-4-div-bound``
     - R2-4
     - Threads 1 to 3 run streams of MUL and FPU micro-ops. From cycle 300
       thread 0 presents a DIV and an FDIV every 150 cycles, with unit
       latencies of 12 and 14 cycles. Each must report on late bus 1 at most
       80 cycles after its R1 cycle: four cycles to the first select, at
       most 63 older scheduler entries that P2 or P5 picks first (the
       pickers are oldest first and the scheduler holds 64 entries), the
       unit latency of at most 12 cycles for the DIV, and one cycle of late
       bus arbitration between the two units. P2 and P5 must issue in at
       least 95% of the cycles from cycle 300 until the last FDIV completes.
   * - ``branch4-1t``
     - the directed test of four branches per group for a lone thread
     - Thread 0 alone, threads 1 to 3 parked from reset. The program is 4,000
       branches with checkpoints in aligned groups of four, and half of the
       groups have one mispredicted branch on a random slot. Wrong-path
       micro-ops are branches too. Decode ends a group after a restart at the
       next group boundary. Every slot must see at least 20 mispredicts. The
       number of R1 groups that take four checkpoints is printed.
   * - ``caps-thread-bounds``
     - per-thread levels onto both bounds at an epoch end
     - Four threads run streams in per-thread mode. LEVEL_LOW and LEVEL_HIGH
       are written to 32 and 48, one STEP of 8 either side of LEVEL_INIT
       (40), with GRACE 0, EPOCH 256 and a THRESHOLD of 2^20, which no
       epoch's count (at most 1,024) can exceed. Every trial is therefore
       refused and turns its candidate, so each thread is tried at HIGH and
       later at LOW, with or without a joint trial in the rotation. The
       programs end after 16 epochs. The level check compares ``o_level``
       with the cap model in every cycle, and the test needs every thread to
       move onto HIGH and onto LOW. It runs in ``make test-top-caps``.
       On seed 1 it passed with every thread moved onto each bound twice in
       4,227 cycles.

.. list-table:: Corner cases and review rows (``make test-top-directed``, seed 1)
   :header-rows: 1

   * - Case
     - Test
     - State
   * - Requirement corner case 1, a mispredict with an older commit of the
       thread and a trap on another
     - ``corner-meet``
     - passes, the three events met in 3 cycles over 40 rounds
   * - Requirement corner case 2, all 16 checkpoints held
     - ``corner-ckpt-full``
     - passes, rename resumed after a resolution (4 times), a restore (1)
       and a full flush (1)
   * - Requirement corner case 3, a cap lowered mid-group
     - ``corner-cap-lower``, ``corner-cap-lower-t1`` to ``-t3``
     - passes on every thread. Of the 24 landings, 8 (9 on thread 2) fall
       in a cycle with a group of the thread in R1, 21 fall below the
       holdings, and 6 (7 on thread 2) are both, each of them above the
       checkpoint cap (commit 9ed91b0)
   * - Requirement corner case 4, a flush while load dependents wait in
       replay
     - ``corner-replay-flush``
     - passes, 15 waiting dependents killed by 6 flushes, 19 replays of B
       in flight at them
   * - Requirement corner case 5, a parked thread releasing everything
     - ``corner-park-release``
     - passes
   * - DR-01
     - ``dr01-late-restore``
     - passes
   * - DR-05
     - ``dr05-trap-park``, ``dr05-trap-park-t1`` to ``-t3``
     - passes on every thread, with 3 trap and park meetings and 3 idle
       parks on each of threads 1 to 3
   * - DR-13
     - ``dr13-park-commit``
     - passes
   * - R2-2
     - ``r2-2-park-queue``
     - passes
   * - R2-4
     - ``r2-4-div-bound``
     - passes

The directed tests run on seed 1 in ``make test-top-directed``. A directed test
that fails while its case is open with a designer is listed by name in
``dv/harness/known_failing.txt``, and the target then prints it as a known
issue instead of failing. Any other failing run fails the target.

Measurements
------------

Each measurement prints one line of the form
``MEASURE name=NAME value=V target=T unit=U result=R`` (the mispredict
line adds the mean, the count and how many were within the target), where R
is ``met``, ``missed``, or ``incomplete`` when the run failed before its window
closed. A missed target makes an otherwise clean run exit with status 3 and the word
MISSED. ``test-top-measure-known`` fails only on errors and on missed targets, so
a mispredict run in which no mispredict was followed to R1, or no mispredict
window opened, reports an error besides its ``incomplete`` result. The rate tests also clear the ``STALL_*`` counters of every active
thread at the start of the window and print them at its end, so a missed rate
can be traced to checkpoints, caps, free pools or slots.

.. list-table::
   :header-rows: 1

   * - Name
     - Setting
     - Target
   * - ``rename_1t``
     - thread 0 alone, threads 1 to 3 parked from reset, no mispredicts,
       misses or backpressure, 33% ALU, 16% branch, 2% MUL, 28% loads, 4%
       stores, 17% FPU, and 1% of the program quads turned into branch
       quads. Transfers per cycle over cycles 2,000 to 102,000. The run fails
       when the window renames no group of three or no group of four
       checkpoints.
     - at least 4.0
   * - ``rename_1t_35``
     - as ``rename_1t`` with 30% ALU, 35% branch, 3% MUL, 18% loads, 8%
       stores, 6% FPU and no branch quads (``measure-1t-35``, run by ``make
       measure-rate-saturated`` outside CI)
     - at least 4.0
   * - ``rename_1t_20``
     - as ``rename_1t_35`` with 45% ALU and 20% branch (``measure-1t-20``,
       run by ``make measure-rate-saturated`` outside CI)
     - at least 4.0
   * - ``rename_4t``
     - four threads, 55% ALU, 10% branch, 18% loads, 8% stores, 3% MUL,
       6% FPU, over cycles 2,000 to 102,000
     - at least 3.6
   * - ``mispredict_to_r1``
     - four threads on the ``rename_4t`` mix with 20% of the checkpointed
       branches mispredicted. From the cycle of the mispredicting
       ``i_resolve`` to the first cycle in which ``r1_slot`` holds a valid
       micro-op of that thread transferred after the flush. The largest value
       is reported, with the mean.
     - at most 4 cycles
   * - ``mispredict_lost_slots``
     - the ``mispredict_to_r1`` run, and ``measure-mispredict-2t``, the same
       mix with threads 0 and 1 only. In every cycle from a mispredicting
       ``i_resolve`` to the first new-path micro-op of that thread in R1,
       each other thread that lost a slot is counted (see below).
     - 0
   * - ``isolation``
     - threads 1 to 3 on the ``rename_4t`` mix. Thread 0 runs a chain of
       loads, each taking its address from the previous one and missing for
       300 cycles. Thread 0 is parked until cycle 5,000. The commits of each
       other thread over cycles 1,000 to 5,000 are compared with its commits
       over cycles 6,000 to 10,000, and the smallest ratio is reported.
     - at least 0.85

.. list-table:: Results (``make -f dv/harness/rules.mk test-top-measure``)
   :header-rows: 1

   * - Name
     - Seeds run
     - Value
     - Target
     - Result
   * - ``rename_1t``
     - 1 to 3
     - 3.999 on each seed (105, 97 and 110 slots short of 400,000), each
       stall a full scheduler (``STALL_POOL``) or all 16 checkpoints held
       (``STALL_CKPT``)
     - 4.0
     - missed
   * - ``rename_1t_35`` (``make measure-rate-saturated``)
     - 1 to 3
     - 3.970 (seed 1), 3.972 (seed 2), 3.967 (seed 3), each stall a
       ``STALL_CKPT`` cycle
     - 4.0
     - missed
   * - ``rename_1t_20`` (``make measure-rate-saturated``)
     - 1 to 3
     - 3.998 on each seed, 45 to 75 ``STALL_CKPT`` and 24 to 54
       ``STALL_POOL`` cycles (full scheduler)
     - 4.0
     - missed
   * - ``rename_4t``
     - 1 to 3
     - 4.000 micro-ops per cycle on every seed
     - 3.6
     - met
   * - ``mispredict_to_r1``
     - 1 to 3, four and two threads
     - 4 cycles at most, 3.00 to 3.01 on average, 967 of 967 within 4
     - 4
     - met
   * - ``mispredict_lost_slots``
     - 1 to 3, four and two threads
     - 0 slots over 2,798 window cycles, 42 of them with a free slot in the
       group
     - 0
     - met
   * - ``isolation``
     - 1
     - 0.994
     - 0.85
     - met

The rate and mispredict measurements run on seeds 1 to 3, and the worst value
of each is the result. Every rate window is 100,000 cycles long and starts
after 2,000 cycles of warm-up. Each run also prints how many four-entry queue
heads held 0 to 4 checkpoint requests and how many R1 groups took 0 to 4
checkpoints.

A thread u other than the recovering one loses a slot in a cycle of the
mispredict window when all of these hold:

* u has micro-ops in its rename queue and takes fewer than ``min(4,
  queued)`` of them, while the group has fewer than four valid slots,
* u has no recovery event registered and has had ``i_park`` low for two
  cycles,
* u took at least one slot, or fewer than two threads are in the group,
* the next queued micro-op of u fits with room to spare: u is not possibly
  held at the miss caps, its holdings plus its share fit every cap (the
  scheduler by its upper bound), each bank of each register file it writes
  has two free registers, the group takes at most three registers of that
  file and at most one other checkpoint, its reorder buffer bank is used at
  most once by the group, and every shared structure keeps a margin of
  eight reorder buffer entries, two scheduler entries and one entry of the
  load or store queue beyond the group.

The margins stand in for the pre-selected registers, rows and checkpoints,
which are not seen at the ports, so a slot lost at the very edge of a pool or
cap is not counted. Checkpoints are counted as held at the start of the cycle,
because a checkpoint freed by a resolution can be taken only in the next
cycle.

A slot can be lost only in a cycle in which the group has a free slot, and
the ``MEASURE`` line gives the number of such window cycles as
``open_cycles``. With four threads on the ``rename_4t`` mix the group is
nearly always full (0, 0 and 3 of 615, 598 and 664 window cycles on seeds 1
to 3), so the four-thread runs can hardly fail this target. The two-thread
runs leave 12 to 14 window cycles per seed with a free slot.

One-thread mix
~~~~~~~~~~~~~~

A lone thread that renames four micro-ops per cycle also issues four per
cycle on the six ports, so the ports are two thirds busy on average whatever
the mix. The mix of ``rename_1t`` was chosen from the port table of
:doc:`interface` before it was run, so that each group of ports carries about
two thirds of its issue rate and no pool comes near its size. The branch
quads raise the branch share from 16% to 16.7%.

.. list-table:: Demand of ``rename_1t`` at four micro-ops per cycle
   :header-rows: 1

   * - Ports
     - Classes
     - Share of the micro-ops
     - Micro-ops per cycle
     - Share of the ports' issue rate
   * - P0, P1, P2
     - ALU, BRANCH, MUL
     - 51.4%
     - 2.06
     - 69%
   * - P0, P1
     - BRANCH
     - 16.7%
     - 0.67
     - 33%
   * - P3, P4
     - LOAD, STORE
     - 31.8%
     - 1.27
     - 64%
   * - P4
     - STORE
     - 4.0%
     - 0.16
     - 16%
   * - P5
     - FPU
     - 16.8%
     - 0.67
     - 67%

The pools follow from the same rate. 15.1% of the micro-ops request a
checkpoint, 0.61 per cycle, and each is held for at least the four cycles
from R1 to its issue port, so about 3 to 4 of the 16 checkpoints are held on
average. A micro-op holds its scheduler entry from R1 to its select, at
least four cycles, and a load four more to its status, so by Little's law at
least 20.4 of the 64 entries are held on average. The store share is low
because a load is issued only after every older store of its thread, so a
store that waits on a long operand holds back every younger load and the
micro-ops that depend on them, all of them in the scheduler.

Stall diagnostics
~~~~~~~~~~~~~~~~~

The rate runs print ``rate`` lines that account for every cycle of the window
in which the thread took fewer than four micro-ops. A checkpoint taken in R1 of
cycle c and freed at the end of cycle f is out of the pool for f - c cycles,
its lifetime. The lifetime is split into the four cycles from R1 to the issue
port (R1, R2, DS, select), the wait for operands and the wait for a port. An
operand is ready on the port in cycle I + L of its producer, with I the
producer's issue cycle on the port and L 1 for ALU and branch, 3 for MUL and 4
for loads and FPU micro-ops.

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - ``rate window``
     - cycles of the window and R1 groups by size
   * - ``rate checkpoints``
     - checkpoints taken per cycle, mean lifetime, their product, the mean
       number held per cycle (read from ``OCC_CKPT``, so it checks the
       product), and the mean operand and port waits
   * - ``rate checkpoint life histogram``, ``rate checkpoints held per cycle``
     - the two distributions
   * - ``rate ckpt stalls``
     - ``STALL_CKPT`` cycles, and over them the held checkpoints by the state
       of their branch: between R1 and the issue port, waiting on operands,
       ready but not on a port, resolving in that cycle. Also the stalls in
       which the share would have fitted had the resolutions of that cycle
       been free already.
   * - ``rate pool stall cycle``
     - one line per ``STALL_POOL`` cycle with the free integer and FP
       registers, the reorder buffer, scheduler, load and store queue counts,
       the scheduler holders (renamed and not yet written, waiting, ready,
       loads before their status, ready loads held behind an older store
       that has not issued, stores waiting on operands) and the micro-ops
       that were not taken
   * - ``rate groups by checkpoints taken``
     - R1 groups of the window by the checkpoints they take, 0 to 4. A run
       with branch quads fails when it has no group of three or no group of
       four.
   * - ``rate classes renamed``, ``rate issues per port and cycle``
     - the mix as renamed, and the issues of each port per window cycle
   * - ``rate occupancy mean/peak``
     - the sum of ``OCC_*`` over the threads, mean and largest, per pool
   * - ``rate cycles ready and not on a port``
     - micro-op cycles in which a micro-op was ready and not issued, and of
       them the cycles in which a port of its class issued nothing

With ``--verbose`` every ``STALL_CKPT`` cycle is also printed.

In ``rename_1t`` (``make test-top-measure``) the ports issue 0.77 (P0), 0.70
(P1), 0.58 (P2), 0.63 (P3), 0.64 (P4) and 0.67 (P5) micro-ops per cycle on
every seed, which matches the demand above, and the pools hold on average
(seed 1) 70.9 integer and 24.3 FP registers, 118.0 reorder buffer, 27.5
scheduler, 32.7 load queue and 4.8 store queue entries and 3.6 checkpoints.
Its R1 groups take three and four checkpoints in one cycle 1,496 to 1,576 and
184 to 246 times per seed. Fewer groups of four are seen than branch quads
were written, because each lost slot shifts the quads against the R1 groups.
105, 97 and 110 slots are lost on seeds 1 to 3, in bursts of a few cycles.
Every ``STALL_POOL`` cycle (58, 41 and 60) is a full scheduler, counted at 61
to 64 entries before the group, while no register, reorder buffer or queue
pool is short. In 125 of the 159 such cycles the scheduler holds ready loads
behind an older store that waits on its operands, and the rest of its entries
wait on operand chains. The ``STALL_CKPT`` cycles (3, 5 and 1) fall in the
same bursts, with all 16 checkpoints held by branches that mostly wait on
operands. The mix therefore leaves every port and pool free on average, but
its dependence chains and the load-after-store rule fill the scheduler in rare
bursts. Because the scheduler's releases reach its count one cycle after the
entry is freed, the mean count is about four entries higher than with the
count in the same cycle, and the same runs lost 69, 41 and 82 slots before
that change (commit a8f7220).

``rename_1t_35`` (``make measure-rate-saturated``) is the earlier mix of
``rename_1t``, and it saturates P0 and P1 (0.96 and 0.94 micro-ops per cycle)
and the checkpoints. About 10% of its four-entry queue heads hold three or
four checkpoint requests, and its R1 groups take three and four checkpoints
8,045 and 840 times (seed 1). The window counts 1,541 ``STALL_CKPT`` cycles
and no ``STALL_POOL`` cycle (seed 1). The thread takes 1.25 checkpoints per
cycle, each out of the pool for 7.10 cycles on average (four to the issue
port, 1.27 on operands, 1.83 for a port), so 8.87 are held per cycle on
average, the same figure as the mean of ``OCC_CKPT``, and 13 or more in 10,918
cycles. In the stall cycles the free checkpoints are fewer than the group's
requests, every held checkpoint belongs to a branch that has not resolved (on
average 5.0 before the issue port, 3.5 on operands, 4.7 ready, 1.5 resolving
in the stall cycle), and no other pool is short. 1,272 of the stalls would
have fitted had the resolutions of their own cycle been free already, which
the interface rule (a checkpoint freed in cycle c is taken in c+1) does not
allow.

``rename_1t_20`` (``make measure-rate-saturated``) moves 15 of the 35 points
of branches to ALU, which saturates P0 to P2 instead (0.95, 0.93 and 0.83
micro-ops per cycle). Its ``STALL_POOL`` cycles are a full scheduler, with
51.4 of the 64 counted entries waiting in the scheduler (41 of them on
operands), 6.2 in R2 or DS and 4.3 loads before their status, and its
``STALL_CKPT`` cycles come from the longest checkpoint lifetimes (up to 34
cycles). In ``rename_4t`` the stalls are nearly all ``STALL_SLOT``, because
four threads share four slots.

Readings of the specification
-----------------------------

The testbench takes these readings where :doc:`interface` leaves room.

* ``o_parked``, ``o_fetch_gate``, ``o_spec_cancel`` and ``o_spec_clear`` are
  checked from the second cycle of reset, because they come from flops and
  are not gated by ``i_rst_n``.
* The shadow-slot phase counts the first cycle after reset as cycle 0.
* A load status in a cycle in which its thread is flushed, for a load that
  survives the flush, is not checked for an announcement.
* A thread reports parked within 64 cycles of holding nothing.
* After reset in the small build, thread t maps integer registers x1 to x7 to
  physical registers ``1+7t`` to ``7+7t`` and FP registers f0 to f7 to
  ``8t`` to ``8t+7``, which is the rule of :doc:`interface` with eight
  architectural registers in place of 32.
* Two issues on one port may share a result cycle when the earlier one is
  killed or cancelled by the cycle of the later issue, because the units drop
  it and it never uses the completion bus.
* A load that missed is still the missed head of its thread in the cycle of
  its fill, because the fill is an input of that cycle and the fetch gate is
  driven from flops. It stops gating fetch from the next cycle, not at its
  commit.
* A thread that takes no slot in a cycle still has a share that stops at the
  micro-op at its queue head, so a cap that this micro-op would exceed is the
  cause of that cycle, ahead of a free pool or the slots.
* The miss hold of :doc:`interface` follows ``gw_acct`` in
  :doc:`units/gw_acct`. The head and its miss are those of the fetch-gate
  rule, the held flag is registered, and the caps in force follow the level
  and registers of the previous cycle as :doc:`units/gw_capctl` describes.
* A ``MODE`` write with ``EPOCH`` 0 restarts the controller at the end of
  the first cycle in which the register holds the new mode, which is the
  reading of the cap controller testbench.
* The scheduler count that ``gw_acct`` compares with its cap is the
  ``OCC_SCHED`` of the same cycle, and the checkpoint count is the reference
  count at the start of the cycle.

Requirements coverage
---------------------

The table maps every invariant and corner case of the requirements, and the
checks earlier listed as not made, to the check or test that makes it. Each
check with an entry in the last column was shown to fail by running a
scratch copy of the harness, outside the repository, with its expectation
deliberately broken, on the run given there. No switch for this exists in
the harness. The directed tests were not tried this way.

.. list-table::
   :header-rows: 1
   :widths: 22 34 12 32

   * - Requirement
     - Check or test
     - State
     - Broken expectation and what it gave
   * - Every physical register is exactly one of free, mapped or in flight
     - register ownership, every cycle of every run. Also the bounded proof
       of ``make formal`` on the small build.
     - checked
     - every live destination counted twice: ``smoke`` 1 fails in cycle 2
   * - No thread ever exceeds its cap
     - caps and cap level, every cycle of every run, against the cap model
       with its exact miss hold. ``caps-trace``, ``caps-hold`` and
       ``caps-uncapped`` (``make test-top-caps``) move the levels over 40
       to 78 epoch ends, hold a thread at the miss caps and run one thread
       uncapped. ``caps-low`` on the small build.
     - checked, the scheduler with the engine's own count held to a lower
       bound
     - caps at three quarters: ``caps`` 1 fails (32 INT above a cap of 30).
       ``LEVEL_INIT`` expected one higher: ``smoke`` 1 on the small build
       fails in the first cycle after reset. Miss hold of the model one cycle
       early at its start or one cycle longer at its end: ``stress`` 1 and
       ``smoke`` 1 on the small build fail the stall split or caps check
       170 to 1,229 cycles after reset.
   * - An event on one thread never changes another's mappings, occupancy
       or order
     - isolation, in the cycle after every flush, for every other thread:
       ``OCC_*`` and the registers of its maps and live destinations. At
       every issue and commit, the source tags, commit order, ``dst_preg``
       and values of every thread.
     - checked
     - ``OCC_ROB`` expected one higher after another thread's flush:
       ``stress`` 1 fails in cycle 16. A ``force`` in a copy of the
       testbench top that adds one to thread 1's ``occ_r`` of the reorder
       buffer in the cycle after a flush of thread 0: ``stress`` 1 on the
       small build fails the isolation check 124 cycles after reset. The same
       fault on ``sched_occ_r`` is caught in that cycle by the ``OCC_SCHED``
       lower bound of the occupancy check, not by the isolation bound.
   * - Every poison bit names a shadow slot held by a live load, at every
       clock edge (the same-cycle rule of :doc:`replay_protocol`)
     - RTL assertions ``a_poison_live`` of ``gw_busy``, ``gw_sched_ready`` and
       ``gw_sched_delay`` and ``a_lookup_poison_live`` of ``gw_busy``, in
       every Verilator run (``--assert``). At the ports, the poison and slot
       announcement checks of every issue.
     - checked in the RTL
     - not tried
   * - Every issued micro-op completes exactly once despite replays
     - completion count, every cycle of every run
     - checked
     - cancelled issues not counted as dropped: ``stress`` 1 fails at the
       commit of a replayed load
   * - Corner case 1, a mispredict with an older commit and a trap on another
       thread
     - ``corner-meet``
     - passes
     - a wrong restart index, a wrong trap cause, or one slot of C taken
       out of the group: each fails
   * - Corner case 2, all 16 checkpoints held
     - ``corner-ckpt-full``. ``measure-1t`` reaches it (``STALL_CKPT``)
       without a check of the resume.
     - passes
     - a wrong ``OCC_CKPT`` value, or two checkpoints demanded at the
       resume: each fails
   * - Corner case 3, a cap lowered below a thread's holdings mid-group
     - ``corner-cap-lower`` on thread 0, and ``corner-cap-lower-t1`` to
       ``-t3``
     - passes
     - not tried
   * - Corner case 4, a flush while load dependents sit in replay
     - ``corner-replay-flush``
     - passes
     - kills counted one cycle late, or a wrong shadow slot: each fails
   * - Corner case 5, a parked thread releasing everything
     - ``corner-park-release``, and the parked check of every run with parks
     - passes
     - not tried
   * - Stall counters
     - stall causes every cycle, ``STALL_*`` reads at the end of every
       drained run
     - checked
     - a stall expected only two micro-ops short: ``smoke`` 1 fails in cycle
       13
   * - ``STALL_CAP`` against ``STALL_POOL``
     - stall split, every cycle that the caps decide
     - checked where decided
     - ``STALL_POOL`` in place of ``STALL_CAP`` in either rule: ``caps`` 1
       fails in cycle 65 and 82
   * - Fetch gate outside park
     - fetch gate, every cycle of every run
     - checked
     - a failed cap check not accepted: ``stress`` 1 fails in cycle 78. The
       fill cycle not counted as missed: ``stress`` 1 fails in cycle 3,014
   * - Cap levels after an epoch end
     - ``caps-trace``, ``LEVEL`` against the cap model in the middle of 40
       epochs, and ``caps-thread-bounds``, with the level check in every
       cycle of 16 per-thread epochs. No random run reaches an epoch end at
       the reset EPOCH.
     - checked in ``make test-top-caps``
     - model STEP one larger: ``caps-trace`` 1 fails in epoch 2
   * - Miss hold, ``MISS_LEVEL`` after ``MISS_DELAY`` for ``MISS_HOLD``
     - ``caps-hold`` against the hold estimated from the ports. In every
       random run with ``MISS_HOLD_EN`` set, the stall split also fails on
       a ``STALL_CAP`` outside the possible hold of a thread, which bounds
       both ends of the hold within four cycles.
     - checked
     - model hold from 24 cycles earlier or to 48 cycles later:
       ``caps-hold`` 1 fails. Invariant hold window 24 cycles late at
       either end: ``stress`` 1 fails in cycles 72 and 122
   * - Four renames per cycle for one thread with free resources
     - ``rename_1t`` of ``measure-1t`` (``make test-top-measure``), MISSED
       below 4.0. The run fails when its window renames no group of three or
       no group of four checkpoints.
     - missed, see the measurement above
     - branch quads requested with no branches in the mix
       (``--weights=33,0,2,0,28,4,17,0 --branch-groups=0.0000001``):
       ``measure-1t`` 1 fails with no group of three or four
   * - No rename slot lost by other threads during a mispredict
     - ``mispredict_lost_slots`` of ``measure-mispredict`` and
       ``measure-mispredict-2t`` (``make test-top-measure``), MISSED on any
       lost slot
     - checked, see the measurement above
     - full groups counted as lost: ``measure-mispredict`` 1 gives 983 and
       MISSED

Not checked
-----------

These parts of :doc:`interface` are not checked by the testbench:

* whether a thread is stopped early, below its cap, except through the
  stall split,
* ``STALL_POOL`` against the pools themselves, and the split in cycles that
  the caps do not decide,
* the upper side of the scheduler and checkpoint caps,
* the level algorithms outside the cap runs, because the every-cycle caps
  check takes the level from ``o_level``,
* APB writes other than the ``MISS_HOLD_EN`` write of the ``caps`` test and
  the cap controller settings of the cap runs, ``i_pstrb`` and writes to
  counters,
* the announcement for a load whose thread is flushed in its status cycle and
  which survives the flush,
* the ``ckpt`` field of an issue bundle, which is returned on the resolution
  port but not compared with any reference.

The directed tests aim at four of the ``requests that meet`` cases of
:doc:`interface` (a mispredict with commits and a trap on another thread, a
trap and a park, a park with commits, a park with micro-ops only in the
rename queue) and at a cap lowered while a share is checked. The others are
reached only by the random tests.
