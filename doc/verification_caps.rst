Cap controller and register block verification
==============================================

``gw_capctl`` and ``gw_csr`` have unit testbenches in ``dv/caps``, and the cap
controller is also run at the top level. The unit testbenches are
SystemVerilog, built with ``verilator --binary --timing --assert`` from random
initial state, so the assertions of both units run in every test. Expected
values come from a reference model written from :doc:`interface` and
:doc:`units/gw_capctl`.

======================  ============================================================
File                    Content
======================  ============================================================
``gw_caps_ref_pkg.sv``  model of the three cap modes and the cap derivation, random
                        generator
``gw_capctl_tb.sv``     ``gw_capctl`` testbench, directed and random
``gw_csr_tb.sv``        ``gw_csr`` testbench with an APB4 master and a register
                        model
``gw_csr_wrap.cc``      C++ harness that counts ``COMMITTED`` across its 32-bit wrap
``gw_regs_test.cc``     checks ``sw/include/gw_regs.h`` against the register tables
``rules.mk``            ``test-capctl``, ``test-csr`` and ``test-csr-wrap``
======================  ============================================================

Cap controller testbench
------------------------

The testbench drives ``i_cfg``, ``i_commit`` and ``i_park_active`` and compares
``o_level``, ``o_cap`` and ``o_miss_cap`` with the model in every cycle. The
model registers its outputs from the level in force and the configuration of
the previous cycle. Commits are placed in random slots, because only their
number counts. Epochs of 8 to 64 cycles are used, so a run covers tens of
thousands of epochs. During reset the testbench presents the reset values of
``MODE`` and ``LEVEL_INIT``, as ``gw_top`` does. Directed tests set the commits
of each epoch exactly, and their levels, worked out by hand from
:doc:`units/gw_capctl`, are checked against both the unit and the model. After
a mismatch in a random test the model state of the two cycles before it is
printed and both sides are reset, so each divergence is counted once.

======================  ================================================================
Test                    Cases
======================  ================================================================
structure sizes         ``RES_SIZE`` of ``gw_pkg`` against :doc:`design` and
                        :doc:`interface`
reset                   levels in the first cycle after reset, reset in mid-epoch during
                        a trial
fixed mode and caps     levels 0 to 511 against ratios 0, 8, 255, default and random,
                        saturation at every size, miss caps, one-cycle delay of a
                        ``FIXED_LEVEL`` write
global bounce           steps to HIGH and LOW, steps past a bound, LOW equal to HIGH,
                        9-bit sums that would wrap
threshold               a count equal to the stored count plus THRESHOLD and one more,
                        THRESHOLD 0 and all ones
grace                   GRACE epochs held whatever the count, then a first epoch, GRACE
                        0
DR-15                   a level at HIGH that went into grace and then improved steps
                        down, in both adaptive modes
per-thread trials       first epoch without a trial, acceptance, a first rejection
                        (turn) and a second (grace), the reversed flag cleared by an
                        acceptance, grace counted per passed-over candidate, parked
                        threads skipped, epochs without a trial
joint trials            acceptance with every thread moved in its own direction, one and
                        two rejections, grace of the joint candidate, the joint
                        direction turned at HIGH and at LOW, a parked thread left out,
                        joint trials in two epochs in a row
per-thread mode change  flags, grace counts and directions cleared by a change to global
                        mode and back, round-robin position kept
invalid settings        LOW above HIGH, STEP 0, LEVEL_INIT 0, 2, 200 and 511, MODE 3,
                        EPOCH 0 with a mode write
mode and EPOCH changes  mode writes in mid-epoch taking effect at its end, a trial
                        dropped by a mode change, a mode written back, EPOCH lowered
                        below the counter
random inside bounds    four runs of 50,000 cycles per seed with random commit rates,
                        parks, resets and register writes inside fixed LOW and HIGH,
                        failing unless accepts, turns, graces, joint acceptances, a
                        joint turn at a bound and a joint candidate passed over were
                        reached
random                  the same with LOW, HIGH and LEVEL_INIT written at random
======================  ================================================================

The small build has two threads, so its per-thread mode has three candidates.
The per-thread tests with levels worked out by hand are for four threads, and
in the small build they compare the unit with the model only.

Register block testbench
------------------------

The APB4 master drives a setup and an access phase for every transfer, with
idle gaps of zero to four cycles, and random address, data, strobes and
``i_pprot`` while ``i_psel`` is low. ``o_prdata``, ``o_pready`` and
``o_pslverr`` are checked in the access phase, and ``o_cfg`` against the
register model in every cycle. ``i_commit`` and ``i_stall`` carry random
traffic, with at most one stall cause per thread per cycle.

======================  ================================================================
Test                    Cases
======================  ================================================================
reset values            every register after a reset under traffic, ``o_cfg`` against
                        ``CFG_RESET``
access types            all ones, zeros and random data to every configuration and
                        status address, read back
byte strobes            all 16 PSTRB patterns on every configuration register
unmapped and unaligned  gaps, addresses past the last thread, unaligned and 200 random
                        addresses
o_cfg fields            400 random writes to the configuration page
status registers        LEVEL and the seven occupancies of every thread while the inputs
                        change
counters                3,000 random reads and clears under traffic, a clear in a cycle
                        in which the counter counts
reset in traffic        40 resets in the setup or access phase of a write, an access in
                        the first cycle after each
random traffic          20,000 transfers with random strobes, gaps, back-to-back
                        transfers and resets
counter wrap            ``COMMITTED`` counted at four a cycle for 2^30 cycles and read
                        across the wrap (``test-csr-wrap``)
======================  ================================================================

Top level
---------

The top-level cap runs use the harness of :doc:`verification_top` with the
monitor of ``dv/harness/tb_caps.cc``. The monitor programs the registers
through APB, counts micro-ops on the commit port and keeps its own climber of
both adaptive modes, written from :doc:`units/gw_capctl`. It takes no value
from inside the engine except ``r1_slot``. In the middle of every epoch it
reads ``LEVEL`` of every thread and compares it with the model.

For every allocated group the monitor checks that each thread's integer and FP
registers, reorder buffer, load queue and store queue entries, counted after
the commits and kills of the cycle, plus the demand of its share, stay within
the cap in force. The miss hold is estimated from the ports. A thread is
surely held once its head has waited on a miss for ``MISS_DELAY`` plus four
cycles, and for ``MISS_HOLD`` minus four cycles after. It is surely not held
when no wait came within four cycles of ``MISS_DELAY`` in the last
``MISS_HOLD`` plus four cycles. In other cycles, and for four cycles after an
epoch end or a register write, no cap is checked for the thread. The exact
check of every cycle is the caps invariant of :doc:`verification_top`.

======================  ====================================================  ==================================
Test                    Setting                                               Passes when
======================  ====================================================  ==================================
``caps-trace``          mix ``fp_alu_split``, LOW 16, HIGH 64, STEP 12,       every ``LEVEL`` read agrees with
                        LEVEL_INIT 28, EPOCH 1,500, THRESHOLD 30, GRACE 2,    the model, the global level turned
                        MODE written to global in epoch 0, to per-thread in   at a bound twice and went into
                        epoch 14 and back to global in epoch 22, 40 epochs    grace, a joint trial ran, every
                                                                              cap check holds
``caps-hold``           fixed level 64, EPOCH 512, reset miss settings,       thread 0 allocated past the miss
                        thread 0 with a 300-cycle miss every 256 micro-ops,   caps before MISS_DELAY and never
                        40,000 cycles                                         while surely held
``caps-uncapped``       fixed level 16, EPOCH 512, threads 1 to 3 on          thread 0 allocated past its own
                        300-cycle miss chains, 30,000 cycles                  caps while every other thread was
                                                                              surely held
``caps-thread-bounds``  per-thread mode, LOW 32, HIGH 48, GRACE 0, EPOCH      every thread's level in force
                        256, THRESHOLD 2^20, 16 epochs                        reached HIGH and LOW, with the
                                                                              level checked every cycle
``isolation-*``         the four isolation variants below at reset settings   every neighbor at least 0.85
======================  ====================================================  ==================================

``make test-top-caps`` runs these on seed 1 and is part of ``make test``. A
failing run listed in ``dv/caps/known_failing.txt`` or a missed isolation
target in ``dv/harness/known_missed.txt`` is reported as a known issue, and
neither list has an entry of this target.

Mixes
~~~~~

The ten mixes of ``dv/tests/cases/caps_mixes.txt`` set per thread the class
weights, the share and fill time of missing loads, dependent load chains, the
register window and decode backpressure. Other threads run the integer mix of
the rename measurements, and no mix has exceptions. At the reset ratios the
caps of four threads at level 32 add up to the size of every pool, so a thread
that holds its caps while it waits takes room from the others above level 32.
Divide threads queue in the one divider, which a low level keeps short.
Memory-bound threads beside idle ones gain from high levels. Fills of 40
cycles stay below the reset ``MISS_DELAY`` of 48.

================  ==================================================================
Mix               Threads
================  ==================================================================
``l2_chains``     three dependent chains of loads filled after 40 cycles, one
                  integer thread
``chain_serial``  two 40-cycle load chains, two integer threads on x0 to x2
``div_hogs``      three threads with 25% DIV and 10% FDIV on x0 to x6, one integer
                  thread
``div_queue``     three threads with 30% DIV and 5% FDIV, one integer thread with 3%
                  DIV
``div_pair``      two threads as in ``div_queue``, two integer threads with 3% DIV
``fdiv_queue``    three FP threads with 25% FDIV, one integer thread with 3% FDIV
``l2_alone``      one loop with 40% loads, 80% of them filled after 40 cycles, three
                  nearly idle threads
``l2_pair``       two loops with 55% loads filled after 40 cycles, two nearly idle
                  threads
``fp_alu_split``  two FP threads with 5% FDIV, two integer threads on x0 to x8
``chain_mixed``   a 300-cycle miss chain, a 40-cycle load chain, an L2 loop and an
                  integer thread
================  ==================================================================

Level sweep
~~~~~~~~~~~

``make measure-caps`` runs ``dv/caps/measure_caps.py sweep`` outside CI. On
seeds 1 to 3 it runs every mix in fixed mode at every level from LOW to HIGH in
STEP, in global mode and in per-thread mode, with LOW 8, HIGH 128, STEP 8,
LEVEL_INIT 40 and GRACE 5 (the reset values), EPOCH 512 and THRESHOLD 5 (the
reset rate of 0.01 per cycle), 540 runs in all. A run lasts 101 epochs and its
commits are counted over epochs 1 to 100, because a ``MODE`` write takes
effect at the end of epoch 0. Per-thread mode is within 3% on a seed when it
commits at least 0.97 times the best fixed total of that seed, and the figure
is the number of mixes within 3% on the worst seed. ``JOBS`` (6) runs go at a
time, ``CAPS_SWEEP_FLAGS="--reuse"`` keeps the logs of a sweep that was cut,
and the report is ``build/caps/measure-caps.txt``.

``make measure-isolation`` runs ``measure_caps.py isolation`` on seeds 1 to 3
in per-thread and in global mode with EPOCH 1,024 and THRESHOLD 10, so that 32
epochs end in the window. Thread 0 runs a chain of loads that miss for 300
cycles, and the same seed again with thread 0 parked is the baseline. Each
neighbor's commits over cycles 2,000 to 34,000 are divided by its baseline,
and the lowest ratio over the seeds is reported. The variants are ``alu``
(integer neighbors, all loads hit), ``l2`` (every load filled after 40
cycles), ``fp`` (42% FPU, 14% loads) and ``two`` (thread 3 parked).

Readings of the specification
-----------------------------

.. list-table::
   :header-rows: 1

   * - Subject
     - Reading taken
   * - a step from outside the bounds
     - limited to the bounds, keeping its direction
   * - a step up from HIGH
     - lands on HIGH and turns down, leaving the level unchanged
   * - direction after a revert
     - the reverse of the trial's direction
   * - round-robin position
     - thread 0 first after reset, kept over mode changes, moved only when a
       trial is chosen
   * - the candidate just rejected
     - visited last, and passed over when every other candidate is
   * - candidates not reached by the search
     - not passed over, their grace kept
   * - threads moved by a joint trial
     - every thread unparked when the trial is chosen, including threads in
       grace or at a bound
   * - turn of the joint direction
     - on acceptance, when the step of any moved thread came back reversed at a
       bound
   * - flags touched by a trial
     - only those of the candidate tried
   * - a second rejection with GRACE 0
     - clears the reversed flag and starts no grace
   * - a mode written and written back in an epoch, MODE 2 and 3
     - compared at the epoch end, no restart
   * - a mode write with EPOCH 0
     - in force from the cycle after the unit first sees it
   * - unaligned addresses
     - unmapped, PSLVERR, read zero, nothing written
   * - a counter write
     - clears the whole counter, tested with every strobe set
   * - LEVEL and occupancy reads
     - inputs held two cycles before an access
   * - stall causes
     - at most one per thread and cycle

The specification does not say whether a running trial follows LOW, HIGH or
STEP written during its epoch, or whether the epoch count survives EPOCH set to
0 and back. The random tests write LOW, HIGH and STEP only while no trial runs.

Results
-------

============================================  ================================  =====================  ================
Run                                           Result                            Make target            Commit
============================================  ================================  =====================  ================
``gw_regs.h`` offsets, fields, reset values   114 checks, 0 errors              ``test-csr``           665b9e4
register block, seeds 1 to 3                  186,000 to 187,000 checks per     ``test-csr``           665b9e4
                                              seed, 0 errors
``COMMITTED`` wrap, 2^30 cycles               3 checks, 0 errors                ``test-csr-wrap``      665b9e4
cap controller, full build, seeds 1 to 3      16,120,829 checks per seed, 0     ``test-capctl``        9c3aac1
                                              errors
cap controller, small build, seed 7           9,543,676 checks, 0 errors        ``test-capctl``        9c3aac1
``caps-trace``                                pass, 160 ``LEVEL`` reads equal   ``test-top-caps``      9c3aac1
                                              to the model, 68,113 cap checks
``caps-hold``                                 pass, 39,181 cap checks, 644      ``test-top-caps``      9c3aac1
                                              allocations past the miss caps
                                              before MISS_DELAY, 383 within
                                              them while held
``caps-uncapped``                             pass, 12,896 uncapped cycles of   ``test-top-caps``      9c3aac1
                                              thread 0, 268 cap checks
isolation at reset settings, seed 1           met, lowest 0.996 (``alu``),      ``test-top-caps``      9c3aac1
                                              0.995 (``l2``), 1.000 (``fp``),
                                              0.999 (``two``)
per-thread within 3% of the best fixed level  missed, 5 of 10 mixes on the      ``measure-caps``       7b66bc8, 7f12961
                                              worst seed (7 on seed 1, 6 on
                                              seed 2, 5 on seed 3)
isolation with the controller acting          missed, ``fp`` in per-thread      ``measure-isolation``  7b66bc8
                                              mode at 0.804
============================================  ================================  =====================  ================

The cap controller rows ran with ``rtl/gw_capctl.sv`` of commit c976330. Each
random test of a seed reaches 12,643 to 20,261 epochs in the full build with
424 to 634 accepted and 4,648 to 8,819 rejected trials, 1,732 to 3,041 joint
trials (154 to 224 accepted) and 108 to 135 mode restarts. The adaptive runs of
``measure-caps`` and every run of ``measure-isolation`` ran on commit 7b66bc8,
and the 480 fixed-level runs on commit 7f12961, whose fixed mode is the same.
Every ``LEVEL`` read of those runs agreed with the model.

================  =====  =======  =========  ========  ========  ========  ===========  ======
Mix               Seed   Best     Best       Level 40  Level     Global /  Per-thread   Within
                         level    total                128       best      / best       3%
================  =====  =======  =========  ========  ========  ========  ===========  ======
``l2_chains``     1      32       131,641    61,408    8,851     0.071     1.368        yes
``chain_serial``  1      32       171,063    156,804   10,318    0.145     1.053        yes
``div_hogs``      1      32       126,712    82,101    36,245    0.297     1.024        yes
``div_queue``     1      8        18,456     15,165    16,141    0.870     0.850        no
``div_pair``      1      8        31,435     25,290    26,630    0.823     0.992        yes
``l2_alone``      1      96       42,379     35,863    42,051    0.977     0.928        no
``l2_pair``       1      112      52,171     44,643    52,135    0.986     0.980        yes
``fp_alu_split``  1      48       204,685    204,606   183,698   0.931     0.999        yes
``chain_mixed``   1      40       168,464    168,464   10,042    0.514     1.142        yes
``fdiv_queue``    1      8        22,961     18,130    19,978    0.861     0.846        no
``l2_chains``     2      32       131,178    61,120    8,753     0.070     1.364        yes
``chain_serial``  2      32       170,496    155,956   10,374    0.157     1.054        yes
``div_hogs``      2      32       125,979    83,233    36,084    0.339     1.077        yes
``div_queue``     2      8        18,481     15,203    16,102    0.868     0.849        no
``div_pair``      2      8        30,127     24,600    26,097    0.846     0.890        no
``l2_alone``      2      104      41,998     35,970    41,897    0.994     0.968        no
``l2_pair``       2      88       52,499     45,010    52,366    0.984     0.978        yes
``fp_alu_split``  2      48       204,657    204,577   185,567   0.923     0.998        yes
``chain_mixed``   2      40       169,176    169,176   9,533     0.482     1.169        yes
``fdiv_queue``    2      8        22,930     19,063    20,829    0.892     0.886        no
``l2_chains``     3      32       131,164    61,359    8,687     0.070     1.370        yes
``chain_serial``  3      32       170,885    156,812   10,348    0.146     1.016        yes
``div_hogs``      3      32       125,847    82,059    36,963    0.320     1.087        yes
``div_queue``     3      8        18,327     15,373    15,794    0.860     0.858        no
``div_pair``      3      8        30,302     24,697    25,871    0.849     0.933        no
``l2_alone``      3      104      42,415     35,891    42,197    0.949     0.929        no
``l2_pair``       3      88       53,184     45,023    52,974    0.986     0.954        no
``fp_alu_split``  3      48       204,666    204,559   185,724   0.942     0.999        yes
``chain_mixed``   3      40       168,346    168,346   9,677     0.514     1.175        yes
``fdiv_queue``    3      8        22,766     18,963    20,771    0.904     0.878        no
================  =====  =======  =========  ========  ========  ========  ===========  ======

Totals are commits over epochs 1 to 100 from ``make measure-caps``. A trial is
decided on the count of one 512-cycle epoch, which varies by 7% to 30% (one
standard deviation over the epochs without a trial) in the missed mixes, while
a step of all four threads changes the fixed total near the best level by
10.6% or less, so trials are accepted at rates that do not follow the best
level. In ``div_queue`` no thread ran at level 8 on any seed, and in
``l2_alone`` thread 0 was never held above 72 against its best level of 96 or
104.

=======  ==========  =======  =======  =======  ==============================  ======
Variant  Mode        Thread   Thread   Thread   Neighbors' ``STALL_CAP``        Result
                     1        2        3        cycles, with the chain and
                                                alone
=======  ==========  =======  =======  =======  ==============================  ======
``alu``  per-thread  0.999    0.998    0.998    12 to 45, 0 to 51               met
``l2``   per-thread  0.981    1.007    0.929    7,244 to 17,149, 6,965 to       met
                                                16,855
``fp``   per-thread  0.807    1.028    0.804    254 to 27,396, 9,727 to 29,892  missed
``two``  per-thread  0.989    1.005    parked   1,322 to 1,588, 100 to 1,776    met
``alu``  global      0.998    0.999    0.997    0, 0                            met
``l2``   global      0.984    0.986    0.982    177 to 364, 606 to 815          met
``fp``   global      0.999    0.998    0.999    0 to 230, 120 to 874            met
``two``  global      0.998    0.998    parked   1 to 7, 1 to 12                 met
=======  ==========  =======  =======  =======  ==============================  ======

Ratios are the lowest over seeds 1 to 3 from ``make measure-isolation`` on
commit 7b66bc8. Thread 0 committed 105 loads of its chain in every window and
was surely held at the miss caps in nearly all of it. In the ``fp`` variant the
neighbors stop at a cap in most window cycles, and the climber takes different
paths with the chain and in the baseline, so one neighbor falls to 0.804 while
another rises to 1.383. The three neighbors together commit 0.999 to 1.001 of
their baseline.

The wrap of the stall counters is not run, because 2^32 cycles take over an
hour. ``+wrap=N`` on the register block testbench counts every counter for N
cycles and was run for 20 million. The register block is tested in the full
build only, because the specification gives its map for four threads.
