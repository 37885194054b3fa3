Cap controller and register block verification
==============================================

``gw_capctl`` and ``gw_csr`` have unit testbenches in ``dv/caps``, and the cap
controller is also run at the top level. The unit testbenches are SystemVerilog,
built with ``verilator --binary --timing --assert`` from random initial state,
so the assertions of both units run in every test. Expected values come from the
reference model ``gw_caps_ref_pkg.sv`` (the three cap modes, the cap derivation
and a random generator), written from :doc:`interface` and
:doc:`units/gw_capctl`. ``gw_capctl_tb.sv`` tests the cap controller and
``gw_csr_tb.sv`` the register block. ``gw_csr_wrap.cc`` counts ``COMMITTED``
across its 32-bit wrap, and ``gw_regs_test.cc`` checks ``sw/include/gw_regs.h``
against the register tables. ``rules.mk`` gives ``test-capctl``, ``test-csr``
and ``test-csr-wrap``.

Cap controller testbench
------------------------

The testbench drives ``i_cfg``, ``i_commit`` and ``i_park_active`` and compares
``o_level``, ``o_cap`` and ``o_miss_cap`` with the model in every cycle. Commits
are placed in random slots, because only their number counts. Epochs of 8 to 64
cycles give tens of thousands of epochs per run. During reset the testbench
presents the reset values of ``MODE`` and ``LEVEL_INIT``, as ``gw_top`` does.
Directed tests set the commits of each epoch exactly, and their levels, worked
out by hand from :doc:`units/gw_capctl`, are checked against both the unit and
the model. After a mismatch in a random test both sides are reset, so each
divergence is counted once.

======================  ============================================================================================
Test                    Cases
======================  ============================================================================================
structure sizes         ``RES_SIZE`` of ``gw_pkg`` against :doc:`design` and :doc:`interface`
reset                   levels in the first cycle after reset, reset in mid-epoch during a trial
fixed mode and caps     levels 0 to 511 against ratios 0, 8, 255, default and random, the floor of 1 below level 8,
                        saturation at every size, miss caps, one-cycle delay of a ``FIXED_LEVEL`` write
global bounce           steps to HIGH and LOW, steps past a bound, LOW equal to HIGH, sums that would wrap in 9 bits
threshold               a total equal to the stored total plus THRESHOLD and one more, THRESHOLD 0 and all ones
grace                   GRACE epochs held whatever the count, then a first epoch, GRACE 0
DR-15                   a level at HIGH that went into grace and then improved steps down, in both adaptive modes
per-thread rules        far trials refused, then the joint phase, kept and refused trials in both directions, the
                        guard on every thread including the one on trial, SLACK, the thread phase and its return to
                        the joint phase, a HIGH write in a reference epoch without a trial
far trials              far trials kept, refused, retried once without the threads below their floors, not retried
                        below the bar, skipped when every thread is at the target, made void and chosen again,
                        threads at LOW left there by a downward joint trial
trial pairs             trials of 1, 2 and 3 pairs kept and refused on their sums, PAIRS 0, PAIRS written during a
                        trial, a park in the reference epoch of the second pair, EPOCH 0 and a mode change in the
                        second pair
forced trials           a thread at LOW whose trial goes down forced upward, trials at HIGH turned, a repeat of a
                        refused forced trial skipped, LOW equal to HIGH with both far stages skipped
kept up to the bounds   joint trials kept until each bound
window and guard        commits before and after SETTLE, SETTLE below 3 and at EPOCH or more, bar and floors taken at
                        the reference epoch, BAR_SHIFT 0, guard refusals at SHIFT 0 to 31 with and without SLACK,
                        trials made void by a SETTLE write
parked threads          threads parked at the choice, void trials on a park change in the reference or trial epoch,
                        one thread unparked, every thread parked but one in the second pair of a trial
nothing counted         every trial refused, far stages, phases and grace going on
per-thread timing       trial levels in force from cycle 3 of the epoch, EPOCH 0 in the evaluation and in a trial,
                        a mode change in the evaluation
per-thread mode change  state cleared by a change to global mode and back, far trial first
invalid settings        LOW above HIGH, STEP 0 inside and outside the bounds with the far trials skipped, LEVEL_INIT
                        0, 2, 200 and 511, MODE 3, EPOCH 0 with a mode write
mode and EPOCH changes  mode writes in mid-epoch, a trial dropped by a mode change, EPOCH 0 dropping an evaluation
                        in flight, EPOCH lowered below the counter
random inside bounds    four runs of 50,000 cycles per seed with random commit rates, parks, resets and register
                        writes inside fixed LOW and HIGH
random                  the same with LOW, HIGH and LEVEL_INIT written at random
======================  ============================================================================================

The random tests write LOW, HIGH, STEP, EPOCH, SETTLE and TRIAL at any time,
including while a trial runs. They draw PAIRS from 0 to 3 and BAR_SHIFT from 0
to 8, with other values now and then. Writes of EPOCH, SETTLE, LOW and HIGH are
drawn at a quarter of the rate of the other fields, because each one that
changes a value makes the running trial void. Each random test fails unless the
model reached every outcome at least once: kept and refused trials in both
directions, forced trials, joint trials kept, graces, turns passed in grace,
both phase changes, references without a trial, restarts, global steps and
graces, void trials (some on the settings record), far trials kept and refused
in both stages, skipped far stages, void far trials, and trials of several pairs
kept and refused. Guard refusals, far retries and evaluations dropped by EPOCH 0
are too rare on some seeds of the two-thread build, so the directed cases
require them. Most directed per-thread tests are worked out for four threads,
and in the small build they compare the unit with the model only. The clamped
steps case drives per-thread steps past HIGH and LOW, up from below LOW and
down from above HIGH, and requires each return arm of the level and cap
functions, which Verilator does not count, to be reached as seen by probes of
the unit's signals. The testbench also asserts that the run count of accepted
thread trials stays below ``NUM_THREADS`` during every thread trial.

``make test-capctl-saturate`` runs outside CI. In global mode it stores a total
of 4,000, then runs one epoch of 2^30 + 16 cycles at four commits a cycle, and
expects the level to step again to 56, where a wrapped total would hold it at
48. A per-thread reference sum that saturates is not tested.

Register block testbench
------------------------

The APB4 master drives a setup and an access phase for every transfer, with idle
gaps of zero to four cycles, and random address, data, strobes and ``i_pprot``
while ``i_psel`` is low. ``o_prdata``, ``o_pready`` and ``o_pslverr`` are
checked in the access phase, and ``o_cfg`` against the register model in every
cycle. ``i_commit`` and ``i_stall`` carry random traffic, with at most one stall
cause per thread per cycle. The register block is tested in the full build only,
because the specification gives its map for four threads.

======================  ============================================================================================
Test                    Cases
======================  ============================================================================================
reset values            every register after a reset under traffic, ``o_cfg`` against ``CFG_RESET``, TRIAL and the
                        GUARD reset value
access types            all ones, zeros and random data to every configuration and status address, read back
byte strobes            all 16 PSTRB patterns on every configuration register
unmapped and unaligned  gaps, addresses past the last thread, unaligned and 200 random addresses
o_cfg fields            400 random writes to the configuration page
status registers        LEVEL and the seven occupancies of every thread while the inputs change
counters                3,000 random reads and clears under traffic, a clear in a cycle in which the counter counts
reset in traffic        40 resets in the setup or access phase of a write, an access in the first cycle after each
random traffic          20,000 transfers with random strobes, gaps, back-to-back transfers and resets
counter wrap            ``COMMITTED`` counted at four a cycle for 2^30 cycles and read across the wrap
                        (``test-csr-wrap``)
======================  ============================================================================================

The wrap of the stall counters is not run, because 2^32 cycles take over an
hour. ``+wrap=N`` counts every counter for N cycles and was run for 20 million.

Top level
---------

The top-level cap runs use the harness of :doc:`verification_top` with the
monitor of ``dv/harness/tb_caps.cc``. The monitor programs the registers through
APB, counts micro-ops on the commit port and reads ``LEVEL`` of every thread in
the middle of every epoch. Its climber of both adaptive modes, written from
:doc:`units/gw_capctl`, is also the cap model that every top-level run compares
with ``o_level`` in every cycle. It takes no value from inside the engine except
``r1_slot``.

For every allocated group the monitor checks that each thread's integer and FP
registers, reorder buffer, load queue and store queue entries, counted after the
commits and kills of the cycle, plus the demand of its share, stay within the
cap in force. The miss hold is estimated from the ports. A thread is surely held
once its head has waited on a miss for ``MISS_DELAY`` plus four cycles, and for
``MISS_HOLD`` minus four cycles after. It is surely not held when no wait came
within four cycles of ``MISS_DELAY`` in the last ``MISS_HOLD`` plus four cycles.
In other cycles, and for four cycles after an epoch end or a register write, no
cap is checked for the thread. The exact check of every cycle is the caps
invariant of :doc:`verification_top`.

======================  ==================================================  ==============================================
Test                    Setting                                             Passes when
======================  ==================================================  ==============================================
``caps-trace``          thread 0 a chain of 300-cycle misses, threads 1     ``LEVEL`` was read in every epoch and every
                        and 2 FP, thread 3 on eight registers, LOW 16,      read agrees with the model, joint or thread
                        HIGH 40, STEP 12, LEVEL_INIT 28, EPOCH 1,000,       trials were kept and refused in both
                        SETTLE 250, THRESHOLD 0, GRACE 2, PAIRS 2,          directions, a far trial was kept and one
                        BAR_SHIFT 0, GUARD SHIFT 3 and SLACK 64, global     refused, a trial of two pairs was judged, the
                        mode from epoch 1, per-thread mode from epoch 21,   guard refused a trial, a lowered thread still
                        SLACK 0 and PAIRS 1 from epoch 33, global mode      drained at SETTLE, the global level turned at
                        from epoch 81, 92 epochs                            both bounds and went into grace
``caps-hold``           fixed level 64, EPOCH 512, reset miss settings,     thread 0 allocated past the miss caps before
                        thread 0 with a 300-cycle miss every 256            MISS_DELAY and never while surely held
                        micro-ops, 40,000 cycles
``caps-uncapped``       fixed level 16, EPOCH 512, threads 1 to 3 on        thread 0 allocated past its own caps while
                        300-cycle miss chains, 30,000 cycles                every other thread was surely held
``caps-floor``          fixed levels 0, 3, 7 and 40, groups of one          every thread commits at least 100 micro-ops
                        micro-op below level 8, 20,000 cycles               within its caps
``caps-park``           per-thread mode, EPOCH 512, SETTLE 64, PAIRS 2,     at least one trial was void on a park change
                        BAR_SHIFT 0, GRACE 1, a park every 6,000 cycles,
                        40,000 cycles
``caps-thread-bounds``  per-thread mode, LOW 32, HIGH 48, LEVEL_INIT 40,    every thread's level in force reached HIGH and
                        STEP 8, GRACE 0, EPOCH 256, SETTLE 256, PAIRS 1,    LOW in a thread trial of its own, with the
                        EPOCH 0 for 46 cycles from the cycle after the      level checked every cycle
                        end of epoch 25, 30 epochs
``caps-thread-low``     ``l2_chains``, LOW 32, HIGH 64, STEP 8, LEVEL_INIT  every ``LEVEL`` read agrees with the model, in
                        40, EPOCH 2,048, SETTLE 1,024, PAIRS 2, BAR_SHIFT   the model a thread was at LOW at two epoch
                        4, GRACE 1, fixed mode in epoch 1, per-thread mode  ends in a row, and epochs ended with SETTLE
                        from epoch 2, STEP 0 and SETTLE 2 from epoch 16,    below 3 and with STEP 0 and a level outside
                        LOW 48 from epoch 17, 20 epochs                     the bounds
``caps-far-retry``      thread 0 a chain of 300-cycle misses, thread 1 a    every ``LEVEL`` read agrees with the model,
                        loop of 40-cycle loads, thread 2 the integer mix,   the model ran a far trial again after a
                        thread 3 parked, miss hold off, LOW 32, HIGH 64,    refusal on floors, and the epoch of that trial
                        STEP 32, LEVEL_INIT 64, EPOCH 2,048, SETTLE 256,    reads the held thread at its accepted level
                        PAIRS 2, BAR_SHIFT 4, GUARD SHIFT 4 and SLACK 16,   beside threads at LOW
                        fixed mode in epoch 1, per-thread mode from epoch
                        2, 12 epochs
``caps-run-joint``      threads 0 and 1 the integer mix, threads 2 and 3    every ``LEVEL`` read agrees with the model,
                        parked, LOW 8, HIGH 16, STEP 8, LEVEL_INIT 8,       the model entered the joint phase after a run
                        EPOCH 1,024, SETTLE 256, PAIRS 1, BAR_SHIFT 4,      of accepted thread trials, and the epoch of
                        fixed mode in epoch 1, per-thread mode from epoch   its joint trial reads both threads one STEP up
                        2, HIGH 32 from epoch 6, 15 epochs
``caps-repeat-skip``    as ``caps-run-joint``, with decode withholding      every ``LEVEL`` read agrees with the model,
                        thread 1 in 95% of cycles and giving it groups of   the model skipped a repeat trial of thread 1,
                        one micro-op, and LOW 16 and HIGH 24 from epoch 6   and the next epoch reads thread 1 at its
                                                                            accepted level
``isolation-*``         the four isolation variants below at reset          every neighbor at least 0.85
                        settings
======================  ==================================================  ==============================================

In fixed mode the ``caps-trace`` mix commits about 1,710 micro-ops per counted
window at level 16, 2,230 at 28 and 2,490 at 40, so from LEVEL_INIT 28 the far
trial down is refused and the far trial up is kept. Thread 0 commits only 16 to
90 micro-ops per window, and its noise would often make a guard without slack
refuse. SLACK is 64 during the far trials and 0 after them to give guard
refusals in the thread phase. ``caps-thread-bounds`` counts no cycle (SETTLE
equals EPOCH), so every trial is refused and a thread trial is the only move of
one thread alone. Its pause drops the evaluation of the last thread trial, and
the trial chosen after the pause is judged, because the change of EPOCH in the
first cycle after EPOCH 0 sets no settings record. ``caps-thread-low`` expects
``l2_chains`` (best fixed level 32) to keep its far trial down to LOW. Its
register writes in epoch 0 are followed by a fixed epoch, so per-thread mode
starts again with the new bounds and no settings change in its first epoch.

A write of EPOCH, SETTLE, LOW or HIGH in epoch 0 of a per-thread run makes the
first trial void, so ``caps-park`` counts only trials made void by a park
change, and ``caps-thread-bounds`` runs its far trial down a second time.

``make test-top-caps`` runs these on seed 1 and is part of ``make test``.
Neither ``dv/caps/known_failing.txt`` nor ``dv/harness/known_missed.txt`` has an
entry of this target.

Mixes
~~~~~

The ten mixes of ``dv/tests/cases/caps_mixes.txt`` set per thread the class
weights, the share and fill time of missing loads, dependent load chains, the
register window and decode backpressure. Other threads run the integer mix of
the rename measurements, and no mix has exceptions. At the reset ratios the caps
of four threads at level 32 add up to the size of every pool, so above level 32
a thread that holds its caps while it waits takes room from the others. Divide
threads queue in the one divider, which a low level keeps short, and
memory-bound threads beside idle ones gain from high levels. Fills of 40 cycles
stay below the reset ``MISS_DELAY`` of 48.

================  ==========================================================================================
Mix               Threads
================  ==========================================================================================
``l2_chains``     three dependent chains of loads filled after 40 cycles, one integer thread
``chain_serial``  two 40-cycle load chains, two integer threads on x0 to x2
``div_hogs``      three threads with 25% DIV and 10% FDIV on x0 to x6, one integer thread
``div_queue``     three threads with 30% DIV and 5% FDIV, one integer thread with 3% DIV
``div_pair``      two threads as in ``div_queue``, two integer threads with 3% DIV
``fdiv_queue``    three FP threads with 25% FDIV, one integer thread with 3% FDIV
``l2_alone``      one loop with 40% loads, 80% of them filled after 40 cycles, three nearly idle threads
``l2_pair``       two loops with 55% loads filled after 40 cycles, two nearly idle threads
``fp_alu_split``  two FP threads with 5% FDIV, two integer threads on x0 to x8
``chain_mixed``   a 300-cycle miss chain, a 40-cycle load chain, an L2 loop and an integer thread
================  ==========================================================================================

Level sweep and adaptive settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make measure-caps-fixed`` runs ``dv/caps/measure_caps.py sweep`` outside CI on
every mix in fixed mode at every level from LOW 8 to HIGH 128 in STEP 8, on
seeds 1 to 3, 480 runs with every harness check on. A short run spends epoch 0
of 1,024 cycles at LEVEL_INIT 40, because a ``MODE`` write takes effect at the
end of an epoch, and lasts 12 epochs (12,288 cycles). The monitor prints every
thread's commits in each 128-cycle block of the window. From these logs
``make measure-caps-spread`` gives the best level of each seed, its margin over
the better neighbor, and the spread of the epoch total at epoch lengths of 512
to 8,192 cycles.

The best of 16 short runs is biased upward on the noisy mixes, so the bar of the
target comes from long runs. ``make measure-caps-long`` runs, for every mix and
seed, the short sweep's best level and one STEP either side within LOW to HIGH,
each in fixed mode over exactly the window of the adaptive runs (EPOCH 4,096,
200 epochs, cycles 4,096 to 819,200). The best fixed rate of a seed is the best
of its long runs. From the long runs at that level, ``spread --long`` forms
epochs of 4,096 cycles counted from cycle 1,024 (SETTLE), takes them alternately
as reference and trial epochs, sums P of each, and gives the RMS of the
difference of the sums as a percent of the reference sum, for the total and for
every thread. This is the noise of a per-thread trial that changes nothing,
which the bar and the guard must clear.

.. table:: Trial noise at equal levels, total (``make measure-caps-long``, seed 1, scripts of 901565a on RTL fd660ce)

   ================  ========  =======  =======  =======  =======  =============
   Mix               One STEP  P = 1    P = 2    P = 3    P = 4    Reference sum
                                                                   at P = 1
   ================  ========  =======  =======  =======  =======  =============
   ``l2_chains``     37.5%     0.78%    0.47%    0.40%    0.37%    7,893
   ``chain_serial``  9.3%      1.13%    0.85%    0.56%    0.54%    10,257
   ``div_hogs``      23.9%     1.91%    1.36%    1.08%    1.05%    7,571
   ``div_queue``     9.2%      13.15%   9.19%    6.50%    6.34%    1,121
   ``div_pair``      9.6%      9.95%    7.14%    6.25%    5.50%    1,867
   ``l2_alone``      0.37%     7.49%    4.35%    3.51%    2.81%    2,501
   ``l2_pair``       0.00%     4.60%    3.13%    2.43%    2.43%    3,157
   ``fp_alu_split``  0.27%     0.06%    0.05%    0.04%    0.03%    12,283
   ``chain_mixed``   6.4%      2.17%    1.49%    1.38%    1.31%    10,197
   ``fdiv_queue``    6.0%      11.21%   8.61%    6.72%    6.33%    1,340
   ================  ========  =======  =======  =======  =======  =============

The one-STEP change is the change of the window total between adjacent long
levels near the best, relative to the best. Pooling seeds 1 and 2 gives nearly
the same figures (``div_queue`` 14.0%, 9.9%, 7.5% and 7.0%).

The reset values of the adaptive registers rest on these spreads.

=========  ==================  ==========================================================================================
Register   Value               Reason
=========  ==================  ==========================================================================================
EPOCH      4,096               At 3,072 counted cycles the adjacent-epoch difference is 0.7% to 4% of the total on the
                               mixes whose best level stands clearly above its neighbors, where one STEP changes the total
                               by 6% to 38%. At 1,024 cycles two standard deviations are 3% to 17%.
SETTLE     1,024               After a one-STEP move the total settles within one 128-cycle block in most mixes. The
                               slowest, ``chain_mixed`` raised to 48, stays about 35% low for about 900 cycles.
THRESHOLD  300                 Global mode only. Above two standard deviations of the adjacent-epoch difference of the
                               total on ``l2_chains``, ``chain_serial``, ``div_hogs``, ``fp_alu_split`` and
                               ``fdiv_queue``, and below the change of one STEP on the clear mixes.
PAIRS      2                   Two pairs lower the noise by 17% to 42% against one. Further pairs gain less (``div_queue``
                               13.2%, 9.2%, 6.5%, 6.3% for P = 1 to 4), because the program drifts over a trial, and
                               each pair adds two epochs to every trial. With two pairs the far trials and four joint
                               steps take 24 epochs, 12% of a run of 200.
BAR_SHIFT  6                   2^-6 (1.6%) is below the one-STEP change of every mix whose best level stands clear (6.0%
                               to 37.5%) and above the P = 2 noise of ``l2_chains``, ``chain_serial`` and
                               ``fp_alu_split``. ``div_hogs`` and ``chain_mixed`` lie just below it (1.36% and 1.49%),
                               so a trial without effect is kept there about one time in seven. On the divide mixes the
                               noise is larger than any useful bar, and the search relies on far trials.
GUARD      SHIFT 3, SLACK 384  2^-3 (12.5%) is the largest power-of-two fraction within the 15% that the isolation target
                               lets a neighbor lose. With SLACK 384 every thread of the ten mixes has its floor at least
                               2.7 standard deviations of its own P = 2 difference below its reference sum (the closest
                               is ``div_queue`` thread 3, 193 micro-ops RMS of 1,162).
=========  ==================  ==========================================================================================

``make measure-caps`` takes the fixed logs of the same windows, runs any that
are missing, and then runs per-thread and global mode on seeds 1 to 3 with the
reset values for 200 epochs (819,200 cycles), counted from epoch 1. With
``PAIRS`` 2 the far trials reach a bound by epoch 8. Per-thread mode is within
3% on a seed when its window commits at least 0.97 times those
of the best long fixed run of that seed, and the figure is the number of mixes
within 3% on the worst seed. ``JOBS`` (5) runs go at a time at ``nice``
``CAPS_NICE`` (10), and ``CAPS_SWEEP_FLAGS="--reuse"`` keeps the passing logs of
a sweep that was cut.

``make measure-isolation`` runs ``measure_caps.py isolation`` on seeds 1 to 3 in
per-thread and in global mode with the same settings and a window of 86,016
cycles (21 epochs), so that at least 20 epochs end in it. Thread 0 runs a chain
of loads that miss for 300 cycles, and the same seed again with thread 0 parked
is the baseline. Each neighbor's commits over the window are divided by its
baseline, and the lowest ratio over the seeds is reported. The variants are
``alu`` (integer neighbors, all loads hit), ``l2`` (every load filled after 40
cycles), ``fp`` (42% FPU, 14% loads) and ``two`` (thread 3 parked).

Readings of the specification
-----------------------------

The register block tests take these readings where :doc:`interface` leaves a
choice open.

====================================  ================================================================================
Subject                               Reading taken
====================================  ================================================================================
unaligned addresses                   unmapped, PSLVERR, read zero, nothing written
a counter write                       clears the whole counter, tested with every strobe set
LEVEL and occupancy reads             inputs held two cycles before an access
stall causes                          at most one per thread and cycle
====================================  ================================================================================

Results
-------

======================================  ================================================  ======================  =======
Run                                     Result                                            Make target             Commit
======================================  ================================================  ======================  =======
``gw_regs.h`` offsets, fields, reset    132 checks, 0 errors                              ``test-csr``            43611f4
values
register block, seeds 1 to 3            9 of 9 tests on each seed, 188,025 to 188,758     ``test-csr``            43611f4
                                        checks per seed, 0 errors
``COMMITTED`` wrap, 2^30 cycles         3 checks, 0 errors                                ``test-csr-wrap``       665b9e4
cap controller, full build, seeds 1     22 of 22 tests on each seed, 18,187,049 checks    ``test-capctl``         a107e7e
to 3                                    per seed, 0 errors, 0 divergences
cap controller, small build, seed 7     22 of 22 tests, 10,434,106 checks, 0 errors, 0    ``test-capctl``         a107e7e
                                        divergences
top-level cap tests, seed 1             10 of 10 pass, no level error                     ``test-top-caps``       f67173d
short fixed sweep, 10 mixes, seeds 1    480 of 480 runs pass                              ``measure-caps-fixed``  fd660ce
to 3
long fixed runs, 10 mixes, seeds 1 to   79 of 79 runs pass                                ``measure-caps-long``   fd660ce
3
per-thread within 3% of the best long   met, 10 of 10 mixes on each of seeds 1 to 3,      ``measure-caps``        44e938f
fixed level                             lowest ratio 0.978
isolation, per-thread mode              met, lowest 1.024 (``alu``), 1.013 (``l2``),      ``measure-isolation``   44e938f
                                        1.002 (``fp``), 0.999 (``two``)
isolation, global mode                  met, lowest 0.998 (``alu``), 0.986 (``l2``),      ``measure-isolation``   44e938f
                                        0.998 (``fp``), 0.999 (``two``)
======================================  ================================================  ======================  =======

Commit fd660ce has the RTL of 866dcec, before the present per-thread rules.
Commit 44e938f is the RTL of 8ca2ac0 with the harness of e7f4bce and the scripts
of 901565a, run with the reset register values, and every isolation window held
21 epoch ends. Fixed mode is the same in both, and the long runs of
``div_queue`` at level 8 and ``l2_chains`` at level 32 (seed 1) give the same
commits of every thread on 44e938f as on fd660ce. The RTL of b9957cc differs
from 8ca2ac0 in ``gw_busy`` only, and the per-thread run of ``div_queue`` (seed
1) gives the same commits of every thread on it.

Adaptive runs against the best long fixed level of each seed (``make
measure-caps``), as the ratio of window commits on seeds 1, 2 and 3. The
per-thread runs are of 44e938f, and the global runs of a107e7e, with the same
long fixed runs and the same RTL apart from ``gw_busy``:

================  ============  ===================  ======================  ===================
Mix               Best long     Per-thread mode      Levels after epoch 199  Global mode
                  fixed level                        of seed 1 (threads 0
                                                     to 3)
================  ============  ===================  ======================  ===================
``l2_chains``     32/32/32      1.175/1.158/1.175    16, 16, 32, 64          0.150/0.149/0.150
``chain_serial``  32/32/32      0.987/0.978/0.990    32, 24, 40, 40          0.262/0.262/0.262
``div_hogs``      32/32/32      1.215/1.076/0.989    8, 8, 8, 96             0.380/0.375/0.379
``div_queue``     8/8/8         1.532/1.257/1.518    16, 8, 8, 72            0.875/0.869/0.872
``div_pair``      8/8/8         1.401/1.501/1.371    8, 16, 72, 16           0.851/0.848/0.850
``l2_alone``      120/120/128   0.988/0.987/0.990    120, 120, 112, 120      0.906/0.906/0.899
``l2_pair``       120/80/88     0.992/0.992/0.991    128, 112, 112, 128      0.908/0.912/0.912
``fp_alu_split``  48/48/48      0.993/0.993/0.993    48, 40, 40, 40          0.923/0.923/0.921
``chain_mixed``   48/48/48      1.101/1.094/1.098    32, 32, 32, 72          0.499/0.500/0.526
``fdiv_queue``    8/8/8         1.518/1.680/1.430    8, 8, 16, 56            0.899/0.897/0.894
================  ============  ===================  ======================  ===================

Per-thread mode beats every common fixed level where the threads differ. In
the divide mixes the far trial down is kept on every seed, so every thread runs
at LOW from epoch 4, and later thread trials raise the integer thread alone (to
72 in ``div_queue``), which gives 26% to 68% more commits than the best common
level. The flat mixes (``l2_alone``, ``l2_pair``, ``fp_alu_split``) end within
one or two STEPs of their best level and lose about 1% to the trial epochs, and
``chain_serial`` loses 1% to 2.2% for the same reason. Global mode is within
3% of the best on no mix. It reaches 0.85 to 0.92 where the rate changes
slowly with the level, and 0.15 to 0.53 on the mixes whose rate falls off a
cliff above the best level (``l2_chains``, ``chain_serial``, ``div_hogs``,
``chain_mixed``), because its step in the last direction after each grace period
carries the shared level past the cliff (:doc:`units/gw_capctl`).
