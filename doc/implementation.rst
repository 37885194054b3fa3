Implementation
==============

The engine is implemented with the OpenROAD flow scripts on the ASAP7 PDK, at
one clock of 384 MHz (2604 ps). The full build is synthesized and timed at
full size. The small build is laid out unit by unit, because at about 125,000
cells it is well past the size that routes in an hour on a 24 GB machine. Every
unit is laid out from the same ``syn/config.mk`` and ``syn/constraint.sdc``.

Flow
----

Synthesis reads the file list of the build through the slang front end of
Yosys. Yosys runs without its own ABC pass (``SYNTH_ARGS = -noabc``), and the
flow then maps the netlist with ABC against the slow corner. There are no RAM
macros. Every array stays in flops, because each needs more ports than a
fakeram macro offers, so the flow's memory size limit is lifted. Timing is
checked at two corners.

The full build is synthesized unit by unit. Each of the eleven units goes
through the flow's synthesis step as its own top, flat, and ``gw_top`` goes
through it with every unit left as an empty box (``SYNTH_BLACKBOXES``). The
twelve netlists are then read together and timed as one engine. Synthesized
whole and flat, the full build handed about 1.2 million gates to one ABC run,
which did not finish in two hours, and with its units kept as modules Yosys
grew to 7.1 GB before technology mapping. Split by unit, the runs are
independent, each needs a fraction of the memory, and ABC maps each unit in
its own process. The full build uses the
flow's ABC area script (``ABC_AREA = 1``), the lighter of its two scripts, to
keep the unit runs short. The speed script has not been run unit by unit. The small build's
whole-engine netlist keeps its units as modules (``SYNTH_HIERARCHICAL = 1``),
so that it is reported per unit too. Layout runs of single units are flat.

.. list-table:: Corners
   :header-rows: 1

   * - Corner
     - Libraries
     - Voltage
     - Temperature
     - Used for
   * - WC
     - RVT, SS, NLDM
     - 0.63 V
     - 100 C
     - synthesis mapping, setup and hold
   * - BC
     - RVT, FF, NLDM
     - 0.77 V
     - 25 C
     - setup and hold

Constraints
-----------

``syn/constraint.sdc`` is used unchanged by synthesis, by the timing of the
synthesized netlist and by every layout run. Every port other than the clock
has its own minimum and maximum delay.

.. list-table:: Constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``core_clock`` on ``i_clk``
     - 2604 ps
   * - Input delay, maximum
     - 651 ps (a quarter of the cycle)
   * - Input delay, minimum
     - 260 ps
   * - Output delay, maximum
     - 651 ps
   * - Output delay, minimum
     - 52 ps
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2 fF

The minimum input delay stands for a neighbor on the same clock tree, whose
earliest launch is its own insertion delay plus a clock-to-output. Measured
against the ideal clock alone, every input would need hold buffers that only
make up for the insertion delay of the block.

The reset ``i_rst_n`` is synchronous and has the same input delays as the
data inputs. Before placement it is a single unbuffered net that loads every
flop, so ``syn/sta.tcl`` disables timing through the ``i_rst_n`` port (with
``set_disable_timing``). Neither its paths nor its slew then reach the data
pins, and only data paths are timed. The layout flow buffers the reset net
during placement, and from then on reset paths are timed like any other
input.

Make targets
------------

The targets are defined in ``syn/rules.mk`` and run from the repository root.
Every run directory is placed under ``build/syn``.

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Work
   * - ``synth``
     - Full build through the flow's synthesis step unit by unit
       (``synth-netlist``), then OpenSTA on the assembled netlist at WC and
       BC. Prints cells, flops, area and the worst slacks of the engine and
       of every unit, and the worst path groups. Fails if a report or a unit
       row is missing, or a slack is negative.
   * - ``synth-netlist``
     - ``synth-unit-UNIT`` for every unit of ``SYNTH_UNITS`` and for
       ``gw_top``, ``SYNTH_JOBS`` at a time.
   * - ``synth-unit-UNIT``
     - One unit of the full build through the flow's synthesis step.
       ``synth-unit-gw_top`` leaves every unit of ``SYNTH_UNITS`` as an
       empty box.
   * - ``synth-sta``, ``small-sta``
     - Timing of the existing netlists of the full or the small build, as in
       ``synth``.
   * - ``pnr``
     - ``pnr-units``, ``pnr-check``, ``gate-reset`` and ``gate-top``.
   * - ``pnr-units``
     - Small build, each unit of ``PNR_UNITS`` through the flow to detailed
       route.
   * - ``pnr-check``
     - For every unit, extraction from the routed wires and timing at both
       corners. Fails if a net is not routed, the router reports a DRC
       violation, a setup or hold slack is negative, or any report is missing
       or cannot be read.
   * - ``unit-sizes``
     - Each unit of ``SIZE_UNITS`` synthesized by Yosys alone as its own
       top, ``UNIT_JOBS`` at a time. Gives the gates after techmap (fine
       gates), the generic cells after ABC (small build only, by default)
       and the flop bits of every unit.
   * - ``unit-structures-UNIT``
     - The 40 RTL lines of one unit with the most fine gates, and its
       largest registers in flop bits, from the netlist left by
       ``unit-sizes``.
   * - ``gate-reset``
     - Small build through synthesis, then the reset testbench on that netlist
       in Icarus.
   * - ``gate-top``
     - Runs the command in ``GATE_TOP_TEST`` with ``GATE_NETLIST`` and
       ``GATE_CELL_MODELS`` in its environment. Fails while no such command is
       given.

.. list-table:: Variables
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SYN_OUT``
     - ``build/syn``
     - root of the run directories
   * - ``SYN_CORES``
     - 2
     - threads of every flow step
   * - ``SYN_MEM_KB``
     - 16000000
     - address-space limit of every flow step
   * - ``PNR_UNITS``
     - all eleven units, smallest first
     - units laid out by ``pnr-units`` and checked by ``pnr-check``, and
       the units every timing report must list
   * - ``SYNTH_UNITS``
     - all eleven units, largest first
     - units of the full build synthesized on their own
   * - ``SYNTH_JOBS``
     - 3
     - flow runs of ``synth-netlist`` at a time
   * - ``UNIT_BUILD``
     - ``small``
     - build sized by ``unit-sizes``
   * - ``UNIT_ABC``
     - 1 for the small build, 0 for the full build
     - generic ABC pass in ``unit-sizes``
   * - ``UNIT_JOBS``, ``UNIT_MEM_KB``
     - 2, 5000000
     - Yosys runs of ``unit-sizes`` at a time, and the address-space limit
       of each
   * - ``GATE_TOP_TEST``
     - empty
     - top-level test on the netlist

Every flow step runs under ``nice``. The flow reruns every step from synthesis
when the RTL or the SDC changes.

Timing of the synthesized netlists
----------------------------------

``make synth`` synthesizes the full build and times it before placement.
``make small-sta`` times the synthesized small build with the same script.
Clocks are ideal at this stage, so hold slack before placement only shows
that no path is short against the minimum input delay.

A cell belongs to the unit whose instance contains it. Cells that the flow
creates in ``gw_top`` itself are reported as ``top``, and output ports as
``port``. The slack of a unit is that of its worst capturing endpoint. Paths
are grouped by their start and end register (all bits of one register form one
group), and each group is reported with its worst slack, its logic depth (the
cells between launch and capture) and the units it starts and ends in. The
script writes these reports into the ``sta`` folder of the run.

.. list-table:: Timing reports
   :header-rows: 1

   * - File
     - Content
   * - ``summary.txt``
     - cells, flops and cell area of the engine, worst slack and failing
       endpoints per check and corner
   * - ``units.txt``
     - cells, flops, cell area, and worst setup and hold slack at WC and BC,
       per unit
   * - ``setup_WC.txt`` and the like
     - every failing path group of that check and corner, or the ten worst
       groups when fewer fail
   * - ``setup_WC_units.txt`` and the like
     - the same paths by start and end unit
   * - ``setup_WC_paths.rpt``, ``hold_BC_paths.rpt``
     - the worst full paths, cell by cell

.. list-table:: Small build before placement (``make small-sta``)
   :header-rows: 1

   * - Item
     - Value
   * - Cells
     - 124,983
   * - Flops
     - 8,328
   * - Cell area
     - 14,308 um2
   * - Worst setup slack, WC / BC
     - -216.0 ps / 1070.1 ps
   * - Failing setup endpoints, WC
     - 40
   * - Worst hold slack, WC / BC
     - 73.8 ps / 36.7 ps

Every failing endpoint of the small build lies on one path group. Its logic
grows with the scheduler, so the same group is expected to fail by more in the
full build.

.. list-table:: Failing paths before placement, WC
   :header-rows: 1

   * - Build
     - Start point
     - End point
     - Slack
     - Logic levels
     - Logic
   * - small
     - ``u_sched.valid_r``
     - ``u_sched.port_r``
     - -216.0 ps
     - 55
     - Port binding at dispatch. The waiting entries of each port are
       counted over the whole scheduler, then the four slots of the group
       choose their ports one after the other, each adding to the count of
       the port chosen by the slot before.

Full build
----------

The figures of this section were measured on the RTL of commit 9df2d17 (the
RTL of b1e6449 differs only in formatting), before any of the area and timing
changes made since. They stand until the next full run replaces them.

Size per unit
~~~~~~~~~~~~~

Each unit was synthesized by Yosys alone as its own top (``make unit-sizes
UNIT_BUILD=full``). The count is of single-bit gates after techmap and before
ABC (fine gates), so it overstates the mapped cell count, but it keeps the RTL
line that produced each gate, and it ranks the units and their structures
fairly. The generic ABC pass was left out at this size, because it ran for more
than 30 minutes on each of the three largest units.

.. list-table:: Full build per unit (``make unit-sizes UNIT_BUILD=full``)
   :header-rows: 1

   * - Unit
     - Fine gates
     - Flop bits
   * - gw_sched
     - 329,111
     - 12,090
   * - gw_busy
     - 249,074
     - 4,917
   * - gw_rob
     - 223,905
     - 13,962
   * - gw_freelist
     - 196,763
     - 9,480
   * - gw_acct
     - 47,401
     - 1,817
   * - gw_tsel
     - 21,387
     - 2,874
   * - gw_capctl
     - 19,287
     - 537
   * - gw_csr
     - 4,574
     - 893
   * - gw_replay
     - 4,264
     - 383
   * - gw_flush
     - 3,907
     - 308

gw_rat is missing from the table. Yosys exceeded the 5 GB limit of
``unit-sizes`` on it (3.8 GB resident), and a first attempt was ended by the
machine running out of memory. The ten other units add up to 1.10 million fine
gates and 47,261 flop bits. With the map tables and checkpoints of gw_rat
(12,288 bits by their declared sizes), the flops are somewhat above the
architecture's estimate of 55,000, while the gates are far above its 300,000
cells.

Largest structures
~~~~~~~~~~~~~~~~~~

The structures below are the largest groups of fine gates by RTL line
(``make unit-structures-UNIT UNIT_BUILD=full``). Each has the size that
follows from its ports times its entries times its width.

.. list-table:: Largest structures of the full build
   :header-rows: 1

   * - Unit
     - Structure
     - Fine gates
     - Reason for the size
   * - gw_sched
     - Issue read-out of the selected entries
     - 82,296
     - Six ports each read a 98-bit entry, with its poison, out of 64 by a
       one-hot AND-OR.
   * - gw_sched
     - Age matrix, its six grant rows, the pair update at dispatch and the
       store-before-load block
     - 60,978
     - 2,016 order flops, and for each of six ports a 64 by 64 grant. Any
       two entries can be written in one cycle, so every pair compares the
       dispatch slots of its two entries.
   * - gw_sched
     - Wakeup compare and the woken poison
     - 51,648
     - 64 entries times 3 sources times 8 tag buses, each a 9-bit equality.
   * - gw_busy
     - Write ports of the ready and poison table
     - about 150,000
     - Each of the 12 writes (6 wake buses, 2 late buses, 4 allocations) is
       a write at a dynamic index, so it becomes a mux layer over all 448
       registers of 11 bits, chained behind the write before it.
   * - gw_busy
     - Dispatch read ports
     - 59,004
     - 12 reads (4 slots, 3 sources) of 11 bits over 448 registers.
   * - gw_busy
     - Cancel and clear update
     - 18,327
     - Every register compares its 10 poison bits with the cancel and clear
       masks each cycle.
   * - gw_rob
     - Report, miss and dispatch lookups (``holds``)
     - 32,606
     - 14 reads of valid, owner and sequence number over 192 entries.
   * - gw_rob
     - Commit and head reads
     - about 50,000
     - Four commit slots and four thread heads each read fetch tag,
       destination and cause over all 192 entries, although a head lies in a
       known bank.
   * - gw_rob
     - Entry writes at R1, DS and completion
     - 74,416
     - 4, 4 and 8 write ports into every one of 192 entries.
   * - gw_freelist
     - Allocation masks of the checkpoints
     - 105,384
     - 16 masks of 448 bits, each updated with the allocations of its owner
       thread through a 4:1 mux, and set up for a new checkpoint from a
       vector written at a dynamic index.
   * - gw_freelist
     - Restore
     - 13,888
     - OR of every selected mask, 16 by 448 bits.
   * - gw_freelist
     - Per-thread allocation and commit vectors
     - 21,552
     - Four 448-bit vectors per kind, each built at a dynamic thread index.

Synthesis runs
~~~~~~~~~~~~~~

The machine (8 cores, 24 GB) was shared with other builds during every run
below, at a load of 30 to 48, so the times are wall times under that load.

.. list-table:: Full-build synthesis runs on commit 9df2d17
   :header-rows: 1

   * - Run
     - Outcome
     - Time
     - Peak memory
   * - Whole engine, flat, ABC speed script (``make synth`` as it stood
       before the split)
     - Yosys handed 1,213,523 gates to ABC after 15 minutes, and ABC did not
       finish in two hours. A run with the area script did not finish in one.
     - more than 2 hours
     - 3.9 GB in Yosys, 1.7 GB in ABC
   * - Whole engine, units kept as modules (``make synth
       SYNTH_HIERARCHICAL=1``)
     - Ended by the machine's OOM killer in the techmap step, before ABC
     - 63 minutes
     - 7.1 GB in Yosys
   * - gw_busy alone (``make synth-unit-gw_busy``)
     - Finished, 199,361 cells, 20,690 um2
     - 55 minutes, of which 12 in ABC
     - 4.1 GB
   * - gw_sched alone (``make synth-unit-gw_sched``)
     - In ABC after 63 minutes, not finished when this was written
     - more than 63 minutes
     - 1.0 GB so far

Timing of gw_busy alone
~~~~~~~~~~~~~~~~~~~~~~~

The whole engine could not be timed, because the other units had not been
synthesized. gw_busy was timed as its own top (``make synth-unit-sta-gw_busy``),
so its ports carry the quarter-cycle budgets of the SDC rather than the logic
of its neighbors. Timing took 151 s and 1.1 GB.

.. list-table:: gw_busy of the full build before placement (``make synth-unit-sta-gw_busy``)
   :header-rows: 1

   * - Item
     - Value
   * - Cells, flops, cell area
     - 199,361, 4,917, 20,690 um2
   * - Worst setup slack, WC / BC
     - 731.1 ps / 1022.4 ps
   * - Worst hold slack, WC / BC
     - 162.8 ps / 81.4 ps
   * - Failing endpoints
     - none

.. list-table:: Worst path groups of gw_busy alone, setup at WC
   :header-rows: 1

   * - Slack
     - Logic levels
     - Start point
     - End point
     - Logic
   * - 731.1 ps
     - 20
     - ``i_ds`` (source tags)
     - ``o_src_poison``
     - Dispatch ready lookup, 448:1 read of the poison bits and the same-cycle
       bypass from the tag buses
   * - 769.2 ps
     - 18
     - ``i_ds``
     - ``o_src_ready``
     - The same lookup, ready bit
   * - 1370.6 ps
     - 15
     - ``i_cancel_mask``
     - ``int_poison_r``
     - Cancel and clear update of the table
   * - 1374.1 ps
     - 15
     - ``i_wake_tag``
     - ``fp_ready_r``
     - Wake bus write into the table

The lookup itself takes about 570 ps, the cycle less both budgets and the
slack. In the engine it starts at the DS slot flops of gw_rat and ends in the
source-ready flops of the scheduler, so its margin depends on the scheduler's
entry write, which is not yet timed.

In the hierarchical run Yosys held the whole design and ran the coarse passes
twice, once before the hierarchy was chosen and once after, and it grew to
7.1 GB against 3.9 GB for the flat run. Unit by unit, no process holds more
than one unit.

Area changes after the full-build measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the measurement above, five units were made smaller. Each figure comes
from the unit synthesized alone by Yosys at full size, with the command given
in the unit's section, before and after the change. They were not run again
when the units were merged, and no whole-engine figure exists after them.

.. list-table:: Unit sizes before and after
   :header-rows: 1

   * - Unit
     - Change
     - Before
     - After
   * - ``gw_rat``
     - Mapped-register vectors built only for assertions, four checkpoint
       writes from overlays of two thread reads
     - 242,282 cells
     - 150,149 cells
   * - ``gw_freelist_file`` (integer file)
     - Each mask bit updated from the slot that allocates the register,
       in place of per-thread decodes
     - 117,424 cells
     - 84,269 cells
   * - ``gw_rob``
     - Commit reads two ports per bank, destination fields written at R1,
       dispatch ownership check turned into an assertion
     - 223,905 fine gates
     - 199,927 fine gates
   * - ``gw_sched_delay``
     - Delay stages that no class writes are left out
     - 3,451 cells
     - 2,127 cells
   * - ``gw_sched``
     - Each port reads out only the fields its classes use, source 2 is
       compared only against the buses that can carry an FP tag, and a
       dispatch group is written in slot order, so the age matrix compares
       no slots
     - 328,262 fine gates, 11,923 flop bits
     - 284,584 fine gates, 11,775 flop bits

``gw_acct`` grew from 38,079 to 41,220 cells, because it now offers four free
checkpoints per cycle. A merged form of the ``gw_busy`` table writes gave
fewer gates before ABC but more cells after it (198,574 against 190,856), so
it was not kept (see :doc:`units/gw_busy`).

Layout of the small build
-------------------------

``make unit-sizes`` gives the generic gate count of every unit. The small
build as a whole maps to 124,983 ASAP7 cells (8,328 flops, 14,308 um2), from
the flow's synthesis step run by ``make gate-reset``. Layout is therefore run
per unit. Each unit is the top of its own run, with its ports as pins and the
same SDC, so every boundary of a unit is timed against the quarter-cycle
budgets.

.. list-table:: Unit sizes of the small build (``make unit-sizes``)
   :header-rows: 1

   * - Unit
     - Generic gates
   * - gw_flush
     - 1,575
   * - gw_replay
     - 1,885
   * - gw_csr
     - 2,665
   * - gw_capctl
     - 5,186
   * - gw_freelist
     - 7,391
   * - gw_acct
     - 11,232
   * - gw_tsel
     - 12,714
   * - gw_rat
     - 12,953
   * - gw_rob
     - 20,614
   * - gw_busy
     - 24,193
   * - gw_sched
     - 31,659

The counts include the submodules of each unit. gw_sched is the largest unit
at about 32,000 gates and fits the 40,000-cell limit of a layout run.

.. list-table:: Layout results, small build (``make pnr-units`` and ``make pnr-check``)
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells after route
     - Cell area after route (um2)
     - Run time (s)
     - Peak memory (GB)
     - Unrouted nets
     - DRC violations
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
   * - gw_flush
     - 1,768
     - 2,244
     - 274.6
     - 1,317
     - 2.6
     - 0
     - 0
     - 482.9 / 919.3
     - 91.3 / 45.1
   * - gw_replay
     - 2,407
     - 2,427
     - 311.5
     - 1,418
     - 3.6
     - 0
     - 0
     - 489.4 / 933.2
     - 104.2 / 51.5
   * - gw_csr
     - 3,580
     - 3,854
     - 525.5
     - 621
     - 2.0
     - 0
     - 0
     - 603.5 / 981.9
     - 101.1 / 50.5
   * - gw_capctl
     - 5,809
     - 5,808
     - 715.8
     - 813
     - 2.4
     - 0
     - 0
     - 353.2 / 1223.3
     - 105.6 / 50.1
   * - gw_freelist
     - 4,942
     - 4,767
     - 613.1
     - 1,232
     - 2.5
     - 0
     - 0
     - 1073.2 / 1564.2
     - 121.3 / 59.2

gw_acct does not meet setup as a layout top. After global route its worst
path runs from ``i_head_uop`` to ``o_r1`` through about 40 cells and misses by
463 ps at WC. That path is a feed-through of the unit, which the SDC budgets at
a quarter cycle on each side. In the engine it runs from the rename queue flops
of gw_tsel to the allocation flops at the end of R1, and the timing of the
whole small build before placement shows no failure on it.

Slacks are measured after extraction from the routed wires, with propagated
clocks. Cells after route include clock buffers, hold buffers and tap cells,
and exclude fillers. Run time is the wall time of the whole flow at two threads
on a shared machine, and peak memory is that of the largest step (detailed
route in every run).

Gate-level reset check
----------------------

``syn/gw_gate_reset_tb.sv`` drives the netlist of the small build with the
ASAP7 cell models (the ``*RVT*.v`` and ``empty.v`` models of the platform).
Every flop starts unknown. All inputs other than clock, reset, park and APB
are held at zero. The expected values are those of the interface
specification.

.. list-table:: Checks
   :header-rows: 1

   * - Phase
     - Check
   * - Reset, 4 cycles
     - Every control output (``o_dec_ready``, ``o_iss_valid``,
       ``o_cmt_valid``, ``o_flush_valid``, ``o_trap_valid``, ``o_pready``,
       ``o_parked``) is known and low.
   * - Idle, 20 cycles
     - Every control output is known, ``o_dec_ready`` is high on every slot
       and the valid outputs and ``o_parked`` are low.
   * - APB reads
     - ``ID`` reads 0x47570100 and ``LEVEL_LOW`` reads 8 with ``o_pready``
       high and ``o_pslverr`` low. Offset 0x038 completes with ``o_pslverr``
       high and reads zero.
   * - Park of thread 0
     - A flush is reported on thread 0 only, ``o_parked[0]`` rises within 16
       cycles and the decode ready of thread 0 is low. ``o_parked`` falls
       within two cycles of the release.

The testbench prints ``PASS`` only when every check holds. With reset held
high from the start it reports unknown control outputs and fails.

Not run
-------

The following were not run, or did not finish, in the time available:

* Synthesis of the full build to the end (``make synth``). The unit runs
  were limited to two at a time on the shared machine, and gw_rat, gw_rob,
  gw_freelist and the smaller units were still queued.
* Timing of the full build as one netlist, which needs every unit.
* Detailed route and the checks of gw_acct, which was still routing. Its
  figures above are from global route.
* Layout of gw_tsel, gw_rat, gw_busy, gw_rob and gw_sched. They are the
  largest units, from about 13,000 to 32,000 gates. Each is within the
  40,000-cell limit, and at the rates above each takes between half an hour
  and two hours.
* Layout of the small build as one block, because at 124,983 cells it is
  three times the 40,000-cell limit.
* The reset check on a routed netlist. The small build is not laid out as a
  whole, so the check runs on its synthesized netlist. ``make pnr-check``
  writes the routed netlist of each unit (``5_route.v``), and that of
  gw_flush elaborates in Icarus with the same cell models.
* The top-level functional test on the netlist (``make gate-top``), which has
  no test yet and fails for that reason.

The figures were taken on the RTL of commit 07e2500, with gw_sched and its
submodules as they stood before they were committed. Later commits have not
been run through the flow.
