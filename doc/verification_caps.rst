Cap controller and register block verification
==============================================

``gw_capctl`` and ``gw_csr`` are verified by unit testbenches in ``dv/caps``,
and the cap controller also at the top level.
Both are SystemVerilog testbenches built with ``verilator --binary --timing
--assert`` from random initial state (``--x-initial unique``, run with
``+verilator+rand+reset+2``), so the assertions at the end of each unit run
in every test. Expected values come from a reference model written from
:doc:`interface` and :doc:`units/gw_capctl`, never from the RTL.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Content
   * - ``dv/caps/gw_caps_ref_pkg.sv``
     - reference model of the three cap modes, cap derivation, and the
       random generator shared by both testbenches
   * - ``dv/caps/gw_capctl_tb.sv``
     - ``gw_capctl`` testbench, directed and random
   * - ``dv/caps/gw_csr_tb.sv``
     - ``gw_csr`` testbench with an APB4 master and a register model
   * - ``dv/caps/gw_csr_wrap.cc``
     - C++ harness that counts ``COMMITTED`` across its 32-bit wrap
   * - ``dv/caps/gw_regs_test.cc``
     - checks ``sw/include/gw_regs.h`` against the register tables
   * - ``dv/caps/rules.mk``
     - targets ``test-capctl``, ``test-csr`` and ``test-csr-wrap``

Cap controller testbench
------------------------

The testbench drives ``i_cfg``, ``i_commit`` and ``i_park_active`` directly
and compares ``o_level``, ``o_cap`` and ``o_miss_cap`` with the model in every
cycle. The model keeps the level state and the epoch counter, and registers
its outputs from the level in force and the configuration of the previous
cycle, as the unit description specifies. Commits are placed in random slots
with random threads, because only the number of valid slots counts. Epochs of
8 to 64 cycles are used, so a run covers tens of thousands of epochs. While
reset is asserted the testbench presents the register block's reset values
of MODE and LEVEL_INIT, as ``gw_top`` does.

Directed tests set the commits of each epoch exactly. Their expected levels
were worked out by hand from :doc:`units/gw_capctl` and are checked against
both the unit's ``o_level`` and the model's level, so a directed test also
checks the model. Checks of the model state (reversed flags, grace counts,
the joint direction and the round-robin position) confirm that each case was
reached.

.. list-table:: Cap controller tests
   :header-rows: 1

   * - Test
     - Cases
   * - structure sizes
     - ``RES_SIZE`` of ``gw_pkg`` against the sizes of :doc:`design` and the
       full-build numbers of :doc:`interface`
   * - reset
     - levels in the first cycle after reset, reset in mid-epoch with a
       trial running
   * - fixed mode and caps
     - levels 0 to 511 against ratios 0, 8, 255, default and random, cap
       saturation at every structure size, miss caps, one-cycle delay of a
       FIXED_LEVEL write, no adaptation in fixed mode
   * - global bounce
     - steps up to HIGH and down to LOW, steps that pass a bound, LOW equal
       to HIGH, 9-bit sums that would wrap
   * - threshold
     - a count equal to the stored count plus THRESHOLD, one more, THRESHOLD
       0 with equal counts, THRESHOLD all ones
   * - grace
     - GRACE epochs held whatever the count, then a first epoch on a lower
       count, GRACE 0
   * - DR-15
     - a level that reached HIGH, went into grace and improved afterwards
       steps down, in global and per-thread mode over 40 and 60 epochs
   * - per-thread trials
     - the first epoch without a trial, thread trials accepted, a thread
       rejected once on an equal or lower count (turned, no grace, tried the
       other way at its next turn) and then again (grace GRACE), the reversed
       flag cleared by an acceptance so that the next rejection only turns,
       grace decremented per passed-over candidate, parked threads skipped
       with their grace kept, the joint candidate kept in grace while every
       thread is parked and decremented when passed over otherwise, epochs
       without a trial refreshing the stored count
   * - joint trials
     - a joint trial after every thread has turned, accepted with every
       thread moved and with the threads keeping their own directions,
       rejected once (turned, no grace) and twice (grace GRACE), passed over
       in grace and decremented until it is tried again, the joint direction
       turned by an accepted trial at HIGH and at LOW (also when every level
       is already at LOW), a joint trial with thread 3 parked leaving it at
       its accepted level, a joint trial chosen in two epochs in a row while
       every thread is in grace
   * - per-thread mode change
     - reversed flags, grace counts and directions of the threads and of the
       joint candidate set before a change to global mode and back, all
       cleared afterwards, the round-robin position kept (thread 2 is tried
       first after thread 1), a joint trial moving threads that are in grace
   * - invalid settings
     - LOW above HIGH, STEP 0 in both modes, LEVEL_INIT 0, 2, 200 and 511,
       MODE 3 and a change from 3 to 2, EPOCH 0 with a mode write
   * - mode and EPOCH changes
     - mode writes in mid-epoch taking effect at the epoch end, a trial
       dropped by a mode change, a mode written back before the epoch end,
       EPOCH lowered below the counter
   * - random inside bounds
     - four runs of 50,000 cycles per seed with random commit rates per
       epoch, parks, resets and register writes, with LOW and HIGH fixed per
       run so that no level leaves the bounds. The test fails unless the run
       reached accepts, turns, graces, joint acceptances, a joint turn at a
       bound and a joint candidate passed over in grace
   * - random
     - the same with LOW, HIGH and LEVEL_INIT also written at random

The small build has two threads, so its per-thread mode has three
candidates (threads 0 and 1, then the joint candidate). The three per-thread
tests give levels by hand for four threads only. In the small build they run
epochs with set counts and parks instead, compared with the model in every
cycle, and check that accepts, graces, joint acceptances and joint turns
occurred.

After a mismatch in a random test the testbench prints the model state of
the two cycles before it, then resets both sides and carries on, so every
divergence is counted once.

Register block testbench
------------------------

The APB4 master drives a setup phase and an access phase for every transfer,
with idle gaps of zero to four cycles, and drives random address, data,
strobes and ``i_pprot`` while ``i_psel`` is low. ``o_prdata``,
``o_pready`` and ``o_pslverr`` are checked in the access phase, before the
clock edge. ``o_cfg`` is compared with the register model in every cycle.
``i_commit`` and ``i_stall`` carry random traffic in most tests, with at most
one stall cause per thread per cycle. ``i_level`` and ``i_occ`` change only in
idle bus cycles.

.. list-table:: Register block tests
   :header-rows: 1

   * - Test
     - Cases
   * - reset values
     - every register read after a reset with commit and stall traffic
       during it, ``o_cfg`` against the reset values and ``CFG_RESET``
   * - access types
     - all ones, zeros and random data written to every address of the
       configuration page and to every status register, then read back
   * - byte strobes
     - all 16 PSTRB patterns on every configuration register, over zeros
       and over ones
   * - unmapped and unaligned
     - gaps in both pages, addresses past the last thread, unaligned
       addresses and 200 random addresses, read and written, then a sweep
       of every register
   * - o_cfg fields
     - 400 random writes to the configuration page
   * - status registers
     - LEVEL and the seven occupancies of every thread while the inputs
       change
   * - counters
     - 3,000 random reads and clears under traffic, then for every counter
       a clear in a cycle in which the counter counts
   * - reset in traffic
     - 40 resets asserted in the setup or access phase of a write, followed
       by an access phase or a new transfer in the first cycle after reset,
       a sweep after each, and a read in the first cycle after reset
   * - random traffic
     - 20,000 transfers to any address with random strobes, gaps and
       back-to-back transfers, and occasional resets
   * - counter wrap
     - ``COMMITTED`` of thread 2 counted at four a cycle for 2^30 cycles and
       read across the wrap (``test-csr-wrap``)

Cap controller at the top level
-------------------------------

The top-level runs of the cap controller use the harness of
:doc:`verification_top` with a monitor in ``dv/harness/tb_caps.h`` and
``tb_caps.cc``. The monitor programs the register block through APB, counts
the micro-ops on the commit port, and keeps its own copy of the climber of
both adaptive modes, written in C++ from :doc:`units/gw_capctl` with the
readings below. It takes no value from inside the engine. The only internal
signal it reads is ``r1_slot`` of the testbench top, to see which micro-ops
are allocated in a cycle.

Epochs are counted from the first cycle after reset, and the count of an
epoch is the number of micro-ops on the commit port in its cycles. This
follows :doc:`design`, where the committed counts of ``gw_capctl`` and the
commit port are driven by the same register. A register write is applied to
the model when its access phase ends, so a write in the last cycle of an
epoch is seen from the next epoch, as :doc:`interface` requires. In the
middle of every epoch the monitor reads ``LEVEL`` of every thread and
compares it with the model, so the register lag of the level does not
matter.

Caps and the miss hold
~~~~~~~~~~~~~~~~~~~~~~

For every allocated group the monitor checks that each thread's integer
and FP registers, reorder buffer entries, load queue and store queue
entries, counted after the commits and kills of that cycle, plus the
demand of its share, stay within the cap in force. That count is never above
the engine's occupancy at the start of the cycle, so the commits and kills
of the cycle itself cannot make the check fail. The scheduler
and the checkpoints are not checked, because their release times are not
seen exactly at the ports.

The cap in force comes from the model's level, from MISS_LEVEL while the
thread is under miss hold, or is absent for the one unparked thread not
under miss hold. The hold is estimated from the ports. The head of a thread
is its oldest uncommitted micro-op, and it has waited on a miss from the
later of its LSU miss status and the cycle it became the head, until its
fill. A thread is surely held once that wait passes MISS_DELAY plus four
cycles, and for MISS_HOLD minus four cycles after. It is surely not held when
no wait has come within four cycles of MISS_DELAY in the last MISS_HOLD plus
four cycles. In the other cycles, and in the four cycles after an epoch end
or a register write, no cap is checked for the thread, because the flags and
caps are registered on their way to ``gw_acct``.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Setting
     - Passes when
   * - ``caps-trace``
     - mix ``fp_alu_split``, LOW 16, HIGH 64, STEP 12, LEVEL_INIT 28, EPOCH
       1,500, THRESHOLD 30, GRACE 2. MODE is written to global in the
       middle of epoch 0, to per-thread in the middle of epoch 14 and back
       to global in the middle of epoch 22, so that per-thread mode runs a
       trial of every candidate. 40 epochs.
     - every ``LEVEL`` read agrees with the model, the global level turned
       at a bound at least twice and dropped into grace at least once,
       per-thread mode ran a joint trial, and every cap check holds
   * - ``caps-hold``
     - fixed mode at level 64 (EPOCH 512, so that the MODE write takes
       effect at cycle 511), reset miss settings. Thread 0 runs one load
       that misses for 300 cycles every 256 micro-ops, with decode
       presenting about 1.4 micro-ops a cycle. Threads 1 to 3 run the
       integer mix. 40,000 cycles.
     - thread 0 allocated past the miss caps while its head had waited on a
       miss for less than MISS_DELAY minus four cycles, and never allocated
       past them while surely held
   * - ``caps-uncapped``
     - fixed mode at level 16, EPOCH 512. Threads 1 to 3 run chains of 300-cycle
       misses and are held. Thread 0 runs the integer mix with half its
       loads filled after 40 cycles. 30,000 cycles.
     - thread 0 allocated past its own caps while every other thread was
       surely held, and every cap check holds

``make test-top-caps`` runs the three tests on seed 1 and the four isolation
variants below on seed 1, and is part of ``make test``. A failing run listed
in ``dv/caps/known_failing.txt`` and a missed isolation target listed in
``dv/harness/known_missed.txt`` are reported as known issues and do not fail
the target. Neither list has an entry of this target.

Mixes
~~~~~

The ten mixes of ``dv/tests/cases/caps_mixes.txt`` set, per thread, the
class weights, the share of loads that miss and their fill time, dependent
load chains, the register window and decode backpressure of the random
program generator and the LSU model. Threads without settings run the
integer mix of the rename measurements (55% ALU, 10% branch, 18% loads, 8%
stores, 3% MUL, 6% FPU), and no mix has exceptions.

The mixes are chosen so that the cap level decides the throughput. At the
reset ratios the caps of four threads at level 32 add up to the size of
every pool (to within three integer registers), so a thread that
holds its caps while it waits (on a load chain or a divide) takes room from
the others above level 32, and the best level of such mixes lies near 32.
The divide mixes are built so that the few divides of the integer threads
queue in the one divider behind older divides of the other threads, a queue
that a low level keeps short, so their best level is expected at LOW.
Memory-bound threads beside nearly idle threads gain from caps far above
LEVEL_INIT, because their loads overlap more fills the more entries they
hold. Fills of
40 cycles stay below the reset MISS_DELAY of 48, so only the 300-cycle chain
of ``chain_mixed`` is ever under miss hold.

.. list-table::
   :header-rows: 1

   * - Mix
     - Threads
   * - ``l2_chains``
     - threads 0 to 2 on dependent chains of loads filled after 40 cycles,
       thread 3 on the integer mix
   * - ``chain_serial``
     - two 40-cycle load chains, and two integer threads on x0 to x2, so
       nearly every micro-op depends on the one before
   * - ``div_hogs``
     - three threads with 25% DIV and 10% FDIV on x0 to x6, one integer
       thread without divides
   * - ``div_queue``
     - three threads with 30% DIV and 5% FDIV on every register, one
       integer thread with 3% DIV
   * - ``div_pair``
     - two threads as in ``div_queue`` and two integer threads with 3% DIV
   * - ``fdiv_queue``
     - three FP threads with 25% FDIV, one integer thread with 3% FDIV
   * - ``l2_alone``
     - thread 0 a loop with 40% loads, 80% of them filled after 40 cycles,
       and three threads that present one micro-op in about one cycle of
       twenty
   * - ``l2_pair``
     - two loops with 55% loads, every one filled after 40 cycles, and two
       nearly idle threads as in ``l2_alone``
   * - ``fp_alu_split``
     - two FP threads with 5% FDIV, two integer threads on x0 to x8 (also
       the mix of ``caps-trace``)
   * - ``chain_mixed``
     - a chain of loads that miss for 300 cycles, a 40-cycle load chain, an
       L2 loop as in ``l2_alone`` and an integer thread

Level sweep
~~~~~~~~~~~

``make measure-caps`` runs ``dv/caps/measure_caps.py sweep`` outside CI. On
each of seeds 1 to 3 it runs every mix in fixed mode at every level from LOW
to HIGH in STEP, in global mode and in per-thread mode, and compares the
per-thread total with the best fixed total of the same seed. Per-thread
mode is within 3% on a seed when it commits at least 0.97 times that best
total. The target of :doc:`interface` is 8 of 10 mixes, and the figure
reported is the number of mixes within 3% on the worst seed.

.. list-table:: Sweep settings
   :header-rows: 1

   * - Setting
     - Value
   * - LOW, HIGH, STEP, LEVEL_INIT, GRACE
     - 8, 128, 8, 40, 5 (reset values)
   * - fixed levels
     - 8 to 128 in steps of 8, 16 levels
   * - EPOCH
     - 512 cycles
   * - THRESHOLD
     - 5, which keeps the reset rate of 0.01 per cycle
   * - run length
     - 101 epochs, commits counted over epochs 1 to 100 (51,200 cycles)
   * - seeds
     - 1, 2 and 3, so 540 runs

Epoch 0 runs in the reset mode at LEVEL_INIT in every run, because a MODE
write takes effect at the end of an epoch, so commits are counted from
epoch 1. Per-thread mode is the reset mode and is not restarted by the MODE
write, so its levels also start from the reset LEVEL_INIT of 40, and global
mode restarts from the LEVEL_INIT of 40 at the end of epoch 0. The epoch is
128 times shorter than at reset, so a per-thread trial is decided on about
one 128th of the commits.

A run takes 15 to 26 s of CPU time, so the 540 runs need about 3.3 hours of
CPU time, or about 35 minutes with six runs at a time (``JOBS``, default 6)
on free cores. With the machine shared at a load average of about 22 on
eight cores, a run took 100 to 200 s, and the sweep would take about four
hours at six runs at a time. At lighter load a run took 35 to 120 s. Runs
are started seed by seed and mix by mix, and
``CAPS_SWEEP_FLAGS="--reuse"`` keeps the passing logs of a sweep that was
cut, so that it can go on (``--mix`` sets the mixes and their order).

The adaptive runs read ``LEVEL`` of every thread in the middle of every
epoch and compare it with the reference climber. The reads of the
per-thread runs go into the report, ``build/caps/measure-caps.txt``, which also gives each fixed total,
the best level, and how far the best total lies above the better of the
totals at LEVEL_INIT and HIGH.

Isolation with the controller acting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make measure-isolation`` runs ``dv/caps/measure_caps.py isolation`` on
seeds 1 to 3, once in per-thread mode and once in global mode. Each variant
runs thread 0 on a chain of loads that miss for 300 cycles, and the same
seed again with thread 0 parked from reset as the baseline. Each neighbor's
commits over cycles 2,000 to 34,000 of the two runs are divided, and the
lowest ratio over the seeds is reported per neighbor. Every micro-op of
thread 0 is a load on the chain, so its commits in the window are its
misses, at least 100 of them. The target is 0.85 for every neighbor.

EPOCH is written to 1,024 with THRESHOLD 10, so that 32 epochs end inside
the window and the levels move during it. The other registers keep their
reset values. In global mode the MODE write takes effect at the end of
epoch 0, in cycle 1,023. ``STALL_CAP`` of every thread is cleared by a write
in cycle 2,000 and read in cycle 34,000, which gives the cycles in which
the thread's share stopped at a cap, the miss caps included. The cycles
under miss hold are counted by the estimate of the testbench described
above, as the cycles in which a thread is surely held, with the cycles in
which the estimate cannot tell given apart. ``make test-top-caps`` runs the
same variants on seed 1 at reset settings, where no epoch ends inside the
run.

.. list-table::
   :header-rows: 1

   * - Variant
     - Neighbors
   * - ``alu``
     - threads 1 to 3 on the integer mix, all loads hit
   * - ``l2``
     - the same, with every load filled from L2 after 40 cycles
   * - ``fp``
     - threads 1 to 3 on an FP register-hungry mix (42% FPU with FP
       results, 14% loads)
   * - ``two``
     - threads 1 and 2 on the integer mix, thread 3 parked throughout

Readings of the specification
-----------------------------

Where the specification leaves a choice open, the model takes the reading
below. Each one is a question for the specification.

.. list-table::
   :header-rows: 1

   * - Subject
     - Reading taken
   * - a step from a level outside the bounds
     - the result is limited to the bounds. A step up that stays below LOW
       lands on LOW and keeps going up, and a step down that stays above
       HIGH lands on HIGH and keeps going down
   * - a step up from a level at HIGH
     - it lands on HIGH and turns down, so such a trial leaves the level
       unchanged
   * - direction after a revert
     - the reverse of the direction the trial was made in
   * - round-robin position
     - thread 0 is tried first after reset, and the position is kept over
       mode changes. It moves only when a trial is chosen, so after an
       epoch without a trial the search starts after the last candidate
       that ran one
   * - the candidate just rejected
     - it is the last candidate the search visits, and it is passed over
       and its grace decremented when every other candidate is passed over
   * - candidates that the search does not reach
     - only the candidates visited before the chosen one are passed over,
       so the grace of a candidate after it is not decremented
   * - threads moved by a joint trial
     - every thread that is not parked in the cycle in which the trial is
       chosen, including threads in grace and threads whose level the step
       leaves unchanged at a bound. A thread parked or unparked during the
       trial keeps its part in it until the epoch end
   * - turn of the joint direction
     - on acceptance, the joint direction turns when the step of any moved
       thread came back with the other direction, which happens only at a
       bound. Every thread at HIGH on an upward joint trial therefore turns
       it, although no level changes
   * - flags touched by a trial
     - an outcome changes only the reversed flag, grace count and direction
       of the candidate tried. A joint acceptance leaves the flags, grace
       counts and directions of the threads alone
   * - a second rejection with GRACE 0
     - the reversed flag is cleared and no grace starts, so the next trial
       of the candidate goes in its first direction again
   * - the small build
     - with two threads there are three candidates, threads 0 and 1 and
       then the joint candidate
   * - a mode that is written and written back within an epoch, or MODE 2
       and 3
     - the mode in force is compared with the register at the epoch end, so
       neither restarts the controller
   * - a mode write with EPOCH 0
     - the new mode is in force from the cycle after the one in which the
       unit first sees it
   * - unaligned addresses
     - unmapped: PSLVERR, read zero, nothing written
   * - a counter write
     - clears the whole counter whatever the data. Only writes with every
       strobe set are tested
   * - LEVEL and occupancy reads
     - the testbench holds the inputs for two cycles before an access, so a
       registered copy and a direct read give the same value
   * - stall causes
     - at most one cause per thread per cycle reaches ``gw_csr``

The specification does not say whether a running trial follows LOW, HIGH or
STEP written during its epoch, or whether the epoch count survives EPOCH
set to 0 and back. The random tests write LOW, HIGH and STEP only while no
trial runs, and the EPOCH 0 test ends with a reset.

Results
-------

``make -f dv/caps/rules.mk test-capctl`` runs the cap controller testbench on
seeds 1 to 3 in the full build and seed 7 in the small build. ``test-csr``
runs the header check and the register block testbench on seeds 1 to 3.
``test-csr-wrap`` runs the wrap harness.

.. list-table::
   :header-rows: 1

   * - Run
     - Checks
     - Errors
     - Result
   * - ``gw_regs.h`` offsets, fields and reset values
     - 114
     - 0
     - pass
   * - register block, seeds 1 to 3, every test
     - 186,000 to 187,000 per seed
     - 0
     - pass
   * - ``COMMITTED`` wrap, 2^30 cycles
     - 3
     - 0
     - pass
   * - cap controller, full build, seeds 1 to 3, all 14 tests
     - 16,120,829 per seed
     - 0
     - pass
   * - cap controller, small build, seed 7, all 14 tests
     - 9,543,676
     - 0
     - pass

The top-level runs below are from ``make test-top-caps`` (seed 1, on
commit 9c3aac1 with ``rtl/gw_capctl.sv`` of commit c976330), ``make
measure-caps`` and ``make measure-isolation``. The adaptive runs of
``measure-caps`` and every run of ``measure-isolation`` ran on commit
7b66bc8, from a build of commit 1624bea, whose ``rtl/``, ``dv/harness`` and
``dv/caps/measure_caps.py`` are those of 7b66bc8. The 480 fixed-level runs
of ``measure-caps`` ran on commit 7f12961, which has the RTL of the earlier
per-thread rules, and were kept with ``CAPS_SWEEP_FLAGS=--reuse`` because
fixed mode did not change. Six of them (``div_queue`` seed 1 at level 8,
``l2_pair`` seed 3 at 88, ``fp_alu_split`` seed 2 at 48, ``chain_mixed``
seed 1 at 40, ``fdiv_queue`` seed 3 at 8 and ``l2_alone`` seed 2 at 96)
were run again on 7b66bc8 and gave the same commits on every thread.

.. list-table::
   :header-rows: 1

   * - Run
     - Checks
     - Result
   * - ``caps-trace``
     - 160 ``LEVEL`` reads over 40 epochs, all equal to the model. The
       global level took 11 steps, turned twice at 64 and dropped into
       grace 7 times, 4 of them on an improvement below THRESHOLD.
       Per-thread mode (epochs 15 to 22) ran 7 trials and accepted one. Its
       joint trial in epoch 19 ran the levels 40, 40, 52 and 40 and was
       rejected. 68,113 cap checks.
     - pass
   * - ``caps-hold``
     - 39,181 cap checks, 644 allocations of thread 0 past the miss caps
       while its head had waited less than MISS_DELAY, 383 allocations
       within the miss caps while it was held, 312 ``LEVEL`` reads
     - pass
   * - ``caps-uncapped``
     - 12,896 cycles in which thread 0 allocated past its own caps while
       threads 1 to 3 were held, 268 cap checks, 236 ``LEVEL`` reads
     - pass
   * - isolation at reset settings
     - the four variants on seed 1, where no epoch ends. Lowest neighbor
       ratios 0.996 (``alu``), 0.995 (``l2``), 1.000 (``fp``) and 0.999
       (``two``) against the target of 0.85, 105 misses of thread 0
     - met
   * - ``measure-caps``
     - 16 fixed levels, global and per-thread mode for each mix and seed,
       540 runs on seeds 1 to 3, in the table below. Every ``LEVEL`` read
       of the adaptive runs (404 per run) agreed with the model.
     - missed, 5 of 10 mixes on seed 3
   * - ``measure-isolation``
     - four variants on seeds 1 to 3, in per-thread and in global mode,
       105 misses of thread 0 in every window, lowest ratios in the table
       below. Every ``LEVEL`` read agreed with the model.
     - missed (``fp`` in per-thread mode)

.. list-table:: Sweep results (``make measure-caps``, global and per-thread mode on commit 7b66bc8, fixed levels on commit 7f12961, commits over epochs 1 to 100)
   :header-rows: 1

   * - Mix
     - Seed
     - Best level
     - Best total
     - Level 40
     - Level 128
     - Global / best
     - Per-thread / best
     - Within 3%

   * - ``l2_chains``
     - 1
     - 32
     - 131,641
     - 61,408
     - 8,851
     - 0.071
     - 1.368
     - yes
   * - ``chain_serial``
     - 1
     - 32
     - 171,063
     - 156,804
     - 10,318
     - 0.145
     - 1.053
     - yes
   * - ``div_hogs``
     - 1
     - 32
     - 126,712
     - 82,101
     - 36,245
     - 0.297
     - 1.024
     - yes
   * - ``div_queue``
     - 1
     - 8
     - 18,456
     - 15,165
     - 16,141
     - 0.870
     - 0.850
     - no
   * - ``div_pair``
     - 1
     - 8
     - 31,435
     - 25,290
     - 26,630
     - 0.823
     - 0.992
     - yes
   * - ``l2_alone``
     - 1
     - 96
     - 42,379
     - 35,863
     - 42,051
     - 0.977
     - 0.928
     - no
   * - ``l2_pair``
     - 1
     - 112
     - 52,171
     - 44,643
     - 52,135
     - 0.986
     - 0.980
     - yes
   * - ``fp_alu_split``
     - 1
     - 48
     - 204,685
     - 204,606
     - 183,698
     - 0.931
     - 0.999
     - yes
   * - ``chain_mixed``
     - 1
     - 40
     - 168,464
     - 168,464
     - 10,042
     - 0.514
     - 1.142
     - yes
   * - ``fdiv_queue``
     - 1
     - 8
     - 22,961
     - 18,130
     - 19,978
     - 0.861
     - 0.846
     - no
   * - ``l2_chains``
     - 2
     - 32
     - 131,178
     - 61,120
     - 8,753
     - 0.070
     - 1.364
     - yes
   * - ``chain_serial``
     - 2
     - 32
     - 170,496
     - 155,956
     - 10,374
     - 0.157
     - 1.054
     - yes
   * - ``div_hogs``
     - 2
     - 32
     - 125,979
     - 83,233
     - 36,084
     - 0.339
     - 1.077
     - yes
   * - ``div_queue``
     - 2
     - 8
     - 18,481
     - 15,203
     - 16,102
     - 0.868
     - 0.849
     - no
   * - ``div_pair``
     - 2
     - 8
     - 30,127
     - 24,600
     - 26,097
     - 0.846
     - 0.890
     - no
   * - ``l2_alone``
     - 2
     - 104
     - 41,998
     - 35,970
     - 41,897
     - 0.994
     - 0.968
     - no
   * - ``l2_pair``
     - 2
     - 88
     - 52,499
     - 45,010
     - 52,366
     - 0.984
     - 0.978
     - yes
   * - ``fp_alu_split``
     - 2
     - 48
     - 204,657
     - 204,577
     - 185,567
     - 0.923
     - 0.998
     - yes
   * - ``chain_mixed``
     - 2
     - 40
     - 169,176
     - 169,176
     - 9,533
     - 0.482
     - 1.169
     - yes
   * - ``fdiv_queue``
     - 2
     - 8
     - 22,930
     - 19,063
     - 20,829
     - 0.892
     - 0.886
     - no
   * - ``l2_chains``
     - 3
     - 32
     - 131,164
     - 61,359
     - 8,687
     - 0.070
     - 1.370
     - yes
   * - ``chain_serial``
     - 3
     - 32
     - 170,885
     - 156,812
     - 10,348
     - 0.146
     - 1.016
     - yes
   * - ``div_hogs``
     - 3
     - 32
     - 125,847
     - 82,059
     - 36,963
     - 0.320
     - 1.087
     - yes
   * - ``div_queue``
     - 3
     - 8
     - 18,327
     - 15,373
     - 15,794
     - 0.860
     - 0.858
     - no
   * - ``div_pair``
     - 3
     - 8
     - 30,302
     - 24,697
     - 25,871
     - 0.849
     - 0.933
     - no
   * - ``l2_alone``
     - 3
     - 104
     - 42,415
     - 35,891
     - 42,197
     - 0.949
     - 0.929
     - no
   * - ``l2_pair``
     - 3
     - 88
     - 53,184
     - 45,023
     - 52,974
     - 0.986
     - 0.954
     - no
   * - ``fp_alu_split``
     - 3
     - 48
     - 204,666
     - 204,559
     - 185,724
     - 0.942
     - 0.999
     - yes
   * - ``chain_mixed``
     - 3
     - 40
     - 168,346
     - 168,346
     - 9,677
     - 0.514
     - 1.175
     - yes
   * - ``fdiv_queue``
     - 3
     - 8
     - 22,766
     - 18,963
     - 20,771
     - 0.904
     - 0.878
     - no

Per-thread mode is within 3% on 7 of the 10 mixes on seed 1, on 6 on seed 2
and on 5 on seed 3, so the result is 5 of 10 on the worst seed against the
target of 8 of 10. It misses on ``div_queue`` (0.849 to 0.858 of the best
fixed total), ``fdiv_queue`` (0.846 to 0.886) and ``l2_alone`` (0.928 to
0.968) on every seed, on ``div_pair`` on seeds 2 and 3 (0.890 and 0.933)
and on ``l2_pair`` on seed 3 (0.954). The same sweep with the earlier
per-thread rules (``make measure-caps`` on commit 7f12961) gave 6, 5 and 5
of 10 on seeds 1 to 3. The joint trial and the reversed flags bring
``l2_pair`` within 3% on seeds 1 and 2, and on seed 3 the same five mixes
miss as before.

A second change of the per-thread rules was measured and not kept. It added a
sixth candidate after the joint one, a bound trial that runs every unparked
thread at HIGH or at LOW, with the direction, reversed flag and grace of the
other candidates, so that the levels could leave a local best level such as
LEVEL_INIT in ``div_queue``. The same sweep (``make measure-caps`` on commit
520bdca, per-thread runs only, the fixed and global totals above reused)
gave 2, 3 and 2 of 10 on seeds 1 to 3. Only ``l2_chains`` and
``chain_mixed`` stayed within 3% on every seed, ``div_hogs`` on seed 2 alone,
and ``fp_alu_split`` fell to 0.961 to 0.963. The mixes with their best level
at LOW did not gain (``div_queue`` 0.844 to 0.933, ``fdiv_queue`` 0.845 to
0.885, ``div_pair`` 0.828 to 0.944). A refused bound trial also costs the
epoch after it, because the threads that ran at HIGH still hold the shared
structures when their levels return. In ``chain_serial`` on seed 1 the bound
trials at HIGH in epochs 5 and 22 count 1,264 and 1,439 against a stored
1,550 and 1,599, and the thread trials that follow them count 218 and 225, so
those trials are refused as well. The rules were returned to the joint
trial and reversed flag described in :doc:`units/gw_capctl`, which give the
5 of 10 above.

On ``l2_chains``, ``chain_serial``, ``div_hogs`` and ``chain_mixed``
per-thread mode commits more than any fixed level on every seed (1.016 to
1.370 of the best), because it gives each thread a level of its own. In
``l2_chains`` the three chain threads end between 8 and 32 and the integer
thread at 80 or 88.

Six mixes have their best level more than 3% above the totals at both
LEVEL_INIT and HIGH, three of them (``div_queue``, ``fdiv_queue`` and
``div_pair``) at LOW. No mix has its best level reliably at HIGH. On seed 1
the totals of ``l2_alone`` from 96 to 128 lie within 1.3% of each other, and
those of ``l2_pair`` from 80 to 128 within 0.5%.

Global mode is below 0.35 of the best on ``l2_chains``, ``chain_serial`` and
``div_hogs``. As :doc:`units/gw_capctl` specifies, its first epoch after
every grace period takes a step in the last direction. Its totals are those
of the run on commit 7f12961 in every mix and seed.

The per-thread runs print the count of every epoch and the climber's state
(``--print-levels=1``), and their ``LEVEL`` reads give the levels in force.
The table below counts the trials on seed 3, where all five mixes miss.
The levels held are those outside trials, from epoch 0 to the levels left
after epoch 100.

.. list-table:: Per-thread trials of the missed mixes on seed 3, epochs 1 to 100
   :header-rows: 1

   * - Mix
     - Best level
     - Epochs without a trial
     - Thread trials accepted, up and down
     - Joint trials accepted, up and down
     - Levels held, threads 0 to 3
     - Per-thread / best
   * - ``div_queue``
     - 8
     - 22
     - 4 of 32, 4 of 31
     - 3 of 9, 0 of 6
     - 40 to 72, 40 to 72, 40 to 48, 40 to 64
     - 0.858
   * - ``fdiv_queue``
     - 8
     - 19
     - 5 of 33, 3 of 31
     - 1 of 9, 1 of 8
     - 40 to 64, 40 to 56, 16 to 40, 40 to 64
     - 0.878
   * - ``div_pair``
     - 8
     - 20
     - 4 of 31, 9 of 33
     - 1 of 8, 2 of 8
     - 8 to 40, 8 to 40, 40 to 72, 8 to 40
     - 0.933
   * - ``l2_alone``
     - 104
     - 28
     - 10 of 34, 0 of 24
     - 1 of 8, 0 of 6
     - 40 to 72, 40 to 72, 40 to 64, 40 to 64
     - 0.929
   * - ``l2_pair``
     - 88
     - 16
     - 10 of 38, 4 of 30
     - 3 of 10, 0 of 6
     - 40 to 96, 40 to 88, 40 to 56, 40 to 64
     - 0.954

In ``div_queue`` no thread ran at level 8 on any seed, not even in a trial.
The lowest level in force was 24 (thread 0, seed 2), and the levels held
never went below 40 on seeds 1 and 3 or below 32 on seed 2. They rose
instead, and after epoch 100 they stood between 48 and 88. Over the three
seeds 16 of 99 upward and 8 of 87 downward thread trials were accepted, and
8 of 27 upward and none of 18 downward joint trials. The three divide
threads commit about 3,000 micro-ops each at any level, so the total follows
integer thread 3, which commits 9,490 to 9,670 at fixed level 8 and 6,412 to
6,679 in per-thread mode.

In ``fdiv_queue`` only thread 2 was held below 32 on seeds 1 and 3, down to
16, and it ran at 8 only in trials (four epochs on each seed). On seed 2 no
thread was held below 24. In ``div_pair`` on seed 3 the two divide threads
and integer thread 3 were held at 16 or below from epochs 99, 56 and 85 and
reached 8 only after epoch 100, while integer thread 2 rose to 72. On seed 2
every level held stayed between 16 and 40, and the downward moves came from
joint trials (5 of 12 accepted), because no downward thread trial was
accepted (0 of 27).

In ``l2_alone`` only thread 0 matters, because the three nearly idle threads
commit the same at every level. Its best level is 96 or 104, but it was
never held above 72 on any seed, and its mean level in force over epochs 1
to 100 was between 54 and 67. In ``l2_pair`` on seed 3 threads 0 and 1 were
first held at 64 in epochs 48 and 49 and at 88 in epoch 82, so their mean
levels were 65 and 61 against the best of 88. On seeds 1 and 2 they reached
64 by epoch 22, and per-thread mode is within 3% there (0.980 and 0.978).

A trial is decided on the count of one epoch of 512 cycles. In the
epochs of the per-thread runs that ran no trial, that count varies by 19%
to 30% of its mean (one standard deviation) in the three divide mixes and
by 7% to 16% in ``l2_alone`` and ``l2_pair``. A step of all four threads
changes the fixed total by 0.2% to 10.6% between levels 8 and 40 in the
divide mixes and by 7.2% or less above level 40 in the two L2 mixes, a step
of one thread by less, and THRESHOLD is 5. Trials are therefore accepted in
either direction at rates that do not follow the best level. Because a first
rejection only turns the candidate, without a grace period, 8 to 30 of the
100 epochs of a per-thread run go without a trial.

.. list-table:: Isolation with the controller acting, lowest ratio over seeds 1 to 3 (``make measure-isolation``, commit 7b66bc8, EPOCH 1,024)
   :header-rows: 1

   * - Variant
     - Mode
     - Thread 1
     - Thread 2
     - Thread 3
     - Neighbors' ``STALL_CAP``, with the chain and alone
     - Result
   * - ``alu``
     - per-thread
     - 0.999
     - 0.998
     - 0.998
     - 12 to 45, 0 to 51
     - met
   * - ``l2``
     - per-thread
     - 0.981
     - 1.007
     - 0.929
     - 7,244 to 17,149, 6,965 to 16,855
     - met
   * - ``fp``
     - per-thread
     - 0.807
     - 1.028
     - 0.804
     - 254 to 27,396, 9,727 to 29,892
     - missed
   * - ``two``
     - per-thread
     - 0.989
     - 1.005
     - parked
     - 1,322 to 1,588, 100 to 1,776
     - met
   * - ``alu``
     - global
     - 0.998
     - 0.999
     - 0.997
     - 0, 0
     - met
   * - ``l2``
     - global
     - 0.984
     - 0.986
     - 0.982
     - 177 to 364, 606 to 815
     - met
   * - ``fp``
     - global
     - 0.999
     - 0.998
     - 0.999
     - 0 to 230, 120 to 874
     - met
   * - ``two``
     - global
     - 0.998
     - 0.998
     - parked
     - 1 to 7, 1 to 12
     - met

Thread 0 committed 105 loads of its chain in every window. It stopped at a
cap in 31,940 to 31,999 of the 32,000 window cycles and was surely under
miss hold in all of them. No neighbor was ever surely under miss hold. The
estimate could not tell for up to 492 cycles of an ``l2`` neighbor in
per-thread mode and 485 in global mode, whose 40-cycle fills come close to
MISS_DELAY, and for none of the other neighbors. In the ``LEVEL`` reads of
the runs with the chain, the neighbors' levels lay between 24 and 80 in
per-thread mode, and the shared level between 40 and 112 in global mode.

The ``fp`` variant misses in per-thread mode, at 0.804 (thread 3, seed 1)
and 0.807 (thread 1, seed 2). On seed 1 its neighbors stopped at a cap in
22,451 to 27,396 of the 32,000 window cycles, so each one's commits follow
its own level, and the climber took different paths in the run with the
chain and in the baseline, where thread 0 is parked and never tried. In
most epochs thread 3 ran at 32 and thread 2 at 40 to 48 with the chain, and
thread 3 at 40 to 48 and thread 2 at 24 to 32 in the baseline, so the
ratios are 0.804 for thread 3 and 1.383 for thread 2. The three neighbors
together commit 0.999 to 1.001 of their baseline on each seed, so thread 0
takes nothing from them. The spread of the ``l2`` ratios in per-thread mode
(0.929 to 1.025) has the same cause, and those neighbors together commit
0.977 to 0.993 of their baseline.

The header and register block rows were run with ``make test-csr`` on
commit 665b9e4. The cap controller rows were run with ``make test-capctl``
on commit 9c3aac1 with ``rtl/gw_capctl.sv`` of commit c976330. Each random
test of a seed runs four times 50,000 cycles and reaches 12,643 to 20,261
epochs in the full build, without a divergence from the model and without
an assertion failure. The outcomes counted per random test in the full build
are given below.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Per random test, seeds 1 to 3
   * - accepted trials
     - 424 to 634
   * - rejected trials
     - 4,648 to 8,819
   * - rejections that only turned the candidate
     - 2,417 to 4,535
   * - rejections that started a grace period
     - 2,231 to 4,284
   * - joint trials
     - 1,732 to 3,041
   * - joint trials accepted
     - 154 to 224
   * - joint directions turned at a bound
     - 40 to 115
   * - joint candidate passed over in grace
     - 1,399 to 2,672
   * - mode restarts
     - 108 to 135

The reset test reads ``LEVEL_INIT`` on every ``o_level`` in the first cycle
after reset, and the invalid settings test brings levels set outside LOW and
HIGH back onto a bound at their first step, as :doc:`units/gw_capctl`
specifies.

Known issues
------------

The wrap of the stall counters is not run, because 2^32 cycles take over an
hour in simulation. ``+wrap=N`` on the register block testbench counts every
counter of every thread for N cycles and reads them, which was run for
20 million cycles. The register block is tested in the full build only,
because the specification gives the register map for four threads. The cap
controller runs every test in both builds, because the level is 9 bits wide
in both, but in the small build the three per-thread tests check the unit
against the model only, without levels worked out by hand.

Since ``caps-trace`` stays in per-thread mode until epoch 22, its global
level turned only at HIGH in the seed 1 run and never reached LOW. The test
requires two turns at a bound, not one at each bound. A fault that
affects only the global turn at LOW is caught by the global bounce test of
the unit testbench but not by this top-level run.
