Top-level verification
======================

The top-level testbench runs ``gw_top`` in Verilator against C++ models of
every neighbor and one transaction-level reference model. The SystemVerilog
wrapper ``dv/tb/gw_tb_top.sv`` flattens the packed ports of ``gw_top`` into
plain vectors and brings out the R1 rename group (``r1_slot``) for the
mispredict latency measurement. No other internal signal is read. The models
and checks are in ``dv/harness`` and were written from :doc:`interface`
alone.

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
   * - Tests
     - ``tb_main.cc``
     - test settings and command line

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
0.9 and writes a link register with probability 0.2. A small share of the
micro-ops carry a decode exception or raise an execution exception, which the
reference treats as a trap that does not write its destination. The next
program index is then the first micro-op of the trap handler.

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
   * - ``iss``
     - four log programs with mispredicts, misses and conflicts
   * - ``measure-1t``, ``measure-4t``, ``measure-mispredict``,
       ``measure-isolation``
     - the measurements below
   * - ``caps-trace``, ``caps-hold``, ``caps-uncapped``, ``caps-mix``,
       ``isolation-alu``, ``isolation-l2``, ``isolation-fp``,
       ``isolation-two``
     - cap controller runs, described in :doc:`verification_caps`

A test name with ``@rand`` runs with ``+verilator+rand+reset+2`` and a seed,
so every flop starts at a random value before reset.

.. list-table:: Make targets (``make -f dv/harness/rules.mk`` from the repository root)
   :header-rows: 1

   * - Target
     - Runs
     - Run time
   * - ``test-top-smoke``
     - ``idle`` 1, ``smoke`` 1 and 2
     - 2 s
   * - ``test-top-random``
     - ``smoke`` 3 and 4, ``single`` 1 and 2, ``stress`` 1 to 3, ``reset``
       1 and 2, ``caps`` 1, ``smoke@rand`` 11, ``stress@rand`` 12,
       ``reset@rand`` 13
     - 18 s
   * - ``test-top-iss``
     - ``iss`` 1 and 2, after building the logs
     - 12 s
   * - ``test-top-measure``
     - the four measurements
     - 6 s
   * - ``test-top-caps`` (``dv/caps/measure.mk``)
     - ``caps-trace``, ``caps-hold`` and ``caps-uncapped`` on seed 1, and
       the four isolation runs on seed 1
     - 8 min on a loaded machine (11 runs of 30,000 to 60,000 cycles)

Run times are for the simulation alone. The Verilator build of the binary
takes 8 minutes with two jobs, and a change to the harness sources alone
recompiles them in about 10 seconds. Note that the Verilator step depends on
``rules.mk`` itself, so an edit of that file runs the full build again.

Each run prints one line with PASS or FAIL, the test, the seed and its run
time, followed by the fields of its MEASURE line and, for a failure, the log
and its first error. A target ends with a count of passed and failed runs and
exits non-zero if any run failed or missed its target. The binary is
``build/top/obj/Vgw_tb_top``, and logs of the make targets are kept in
``build/top/logs``. A test stops at its first error unless
``--max-errors`` says otherwise. The options below change a test's settings,
which is useful to reach past a known failure while it is being fixed. The
make targets use none of them.

.. list-table:: Options
   :header-rows: 1

   * - Option
     - Effect
   * - ``--test=NAME``, ``--seed=N``
     - test and seed
   * - ``--cycles=N``, ``--length=N``
     - cycle limit, micro-ops per thread
   * - ``--max-errors=N``
     - errors before the run stops
   * - ``--verbose``
     - prints every transfer, issue, completion, commit, flush and busy cycle
   * - ``--threads=MASK``
     - threads that run programs
   * - ``--weights=A,B,...``
     - class weights in ``uop_class_e`` order
   * - ``--max-group=N``, ``--withhold=P``
     - largest decode group, probability of a cycle with no valid slot
   * - ``--unit-busy=P``
     - probability of a random busy cycle of the DIV and FDIV units
   * - ``--iss-dir=DIR``
     - folder of the commit logs and ELF files (``build/iss``)

Measurements
------------

Each measurement prints one line of the form
``MEASURE name=NAME value=V target=T unit=U result=R`` (the mispredict
line adds the mean, the count and how many were within the target), where R
is ``met``, ``missed``, or ``incomplete`` when the run failed before its window
closed. A missed target makes an otherwise clean run exit with status 3 and the word
MISSED. The rate tests also clear the ``STALL_*`` counters of every active
thread at the start of the window and print them at its end, so a missed rate
can be traced to checkpoints, caps, free pools or slots.

.. list-table::
   :header-rows: 1

   * - Name
     - Setting
     - Target
   * - ``rename_1t``
     - thread 0 alone, threads 1 to 3 parked from reset, no mispredicts,
       misses or backpressure, 65% ALU and branch, 18% loads, 8% stores,
       3% MUL, 6% FPU. Transfers per cycle over cycles 500 to 2,500.
     - at least 4.0
   * - ``rename_4t``
     - the same mix on four threads
     - at least 3.6
   * - ``mispredict_to_r1``
     - four threads on the ``rename_4t`` mix with 20% of the checkpointed
       branches mispredicted. From the cycle of the mispredicting
       ``i_resolve`` to the first cycle in which ``r1_slot`` holds a valid
       micro-op of that thread transferred after the flush. The largest value
       is reported, with the mean.
     - at most 4 cycles
   * - ``isolation``
     - threads 1 to 3 on the ``rename_4t`` mix. Thread 0 runs a chain of
       loads, each taking its address from the previous one and missing for
       300 cycles. Thread 0 is parked until cycle 5,000. The commits of each
       other thread over cycles 1,000 to 5,000 are compared with its commits
       over cycles 6,000 to 10,000, and the smallest ratio is reported.
     - at least 0.85

.. list-table:: Results (``make -f dv/harness/rules.mk test-top-measure``, seed 1)
   :header-rows: 1

   * - Name
     - Value
     - Target
     - Result
   * - ``rename_1t``
     - 3.995 micro-ops per cycle
     - 4.0
     - missed
   * - ``rename_4t``
     - 3.999 micro-ops per cycle
     - 3.6
     - met
   * - ``mispredict_to_r1``
     - 5 cycles at most, 3.06 on average, 227 of 230 within 4
     - 4
     - missed
   * - ``isolation``
     - 0.999
     - 0.85
     - met

In ``rename_1t`` the window counts 8 ``STALL_CKPT`` cycles. The groups before
them hold three checkpoint requests, and at most two checkpoints are taken per
cycle. With branches removed from the mix (``--weights=65,0,3,0,18,8,6,0``)
the rate is 3.998 with 5 ``STALL_POOL`` cycles, although the free lists hold
far more registers than the thread uses. In the ``mispredict_to_r1`` cases
of 5 cycles the recovering thread has a full group in its rename queue in the
cycle after the flush, and R1 is given to other threads for two more cycles.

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
* Two issues on one port may share a result cycle when the earlier one is
  killed or cancelled by the cycle of the later issue, because the units drop
  it and it never uses the completion bus.

Not checked
-----------

These parts of :doc:`interface` are not checked by the testbench:

* the fetch gate, except that it is high while a thread is parked,
* the stall counters, which are only printed,
* the upper side of the scheduler and checkpoint caps. Cap levels after an
  epoch end, the miss hold and the upper side of the other caps are checked
  by the cap runs of :doc:`verification_caps` only,
* APB writes other than the ``MISS_HOLD_EN`` write of the ``caps`` test and
  the cap controller settings of the cap runs, ``i_pstrb`` and writes to
  counters,
* the announcement for a load whose thread is flushed in its status cycle and
  which survives the flush,
* the ``ckpt`` field of an issue bundle, which is returned on the resolution
  port but not compared with any reference,
* the small build, which this testbench does not run.

The ``requests that meet`` cases of :doc:`interface` are reached only by the
random tests, and no test aims at a particular one.
