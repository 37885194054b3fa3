Cap controller and register block verification
==============================================

``gw_capctl`` and ``gw_csr`` are verified by unit testbenches in ``dv/caps``.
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

Directed tests set the commits of each epoch exactly and also check the
expected levels by hand, independently of the model.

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
     - the first epoch without a trial, accepts, reverts on equal and lower
       counts, grace turns counted per passed-over thread, parked threads
       skipped without losing grace, epochs with every thread parked or in
       grace, the stored count refreshed by such an epoch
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
       run so that no level leaves the bounds
   * - random
     - the same with LOW, HIGH and LEVEL_INIT also written at random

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
       mode changes
   * - the thread just reverted
     - it is the last thread the search visits, and it is passed over and
       its grace decremented when every other thread is passed over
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
   * - cap controller, every directed test but reset and invalid settings
     - 246,000 per seed
     - 0
     - pass
   * - cap controller, random inside bounds, 200,000 cycles per seed
     - 7.8 million per seed (full), 4.6 million (small)
     - 0
     - pass
   * - cap controller, reset
     - 2,196
     - 8
     - fail
   * - cap controller, invalid settings
     - 82,721
     - 292
     - fail
   * - cap controller, random, 200,000 cycles per seed
     - 7.8 million per seed
     - 543, 884 and 591 divergences (251 in the small build)
     - fail

The random runs of each seed reach 16,000 to 24,000 epochs, with 480 to 720
accepted trials, 3,400 to 5,800 reverts and 120 to 240 mode restarts. Every
divergence of the random test has a level outside the bounds in the cycle
before it. The unit's own assertion at ``rtl/gw_capctl.sv`` line 353 fires
61, 106 and 99 times on seeds 1 to 3 (27 times in the small build), in the
same cases.

Known issues
------------

.. list-table::
   :header-rows: 1

   * - Case
     - Expected
     - Seen
   * - reset with LEVEL_INIT 40 for 1 to 3 cycles, ``o_level`` in the first
       cycle after reset
     - 40, because after reset every cap level is LEVEL_INIT
     - 0 (``o_cap`` and ``o_miss_cap`` also 0), and 40 from the second cycle
   * - global mode, LOW 8, HIGH 128, STEP 4, LEVEL_INIT 2, first epoch
     - 8, because a level outside the bounds returns inside at its first step
     - 6
   * - per-thread mode, LOW 8, HIGH 128, LEVEL_INIT 511, thread 0 tried
       (128) and reverted, then tried again downward
     - 128
     - 503
   * - LOW and HIGH written so that a level is left outside them, for
       example LOW 53 with a level of 45 going up by STEP 5
     - 53
     - 50

The wrap of the stall counters is not run, because 2^32 cycles take over an
hour in simulation. ``+wrap=N`` on the register block testbench counts every
counter of every thread for N cycles and reads them, which was run for
20 million cycles. The register block is tested in the full build only,
because the specification gives the register map for four threads. In the
small build only the size, reset and random tests of the cap controller run,
since the directed tests use levels above the 5-bit level of that build.
