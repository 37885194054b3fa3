Implementation
==============

The engine is implemented with the OpenROAD flow scripts on the ASAP7 PDK at one
clock of 384 MHz (2604 ps). The full build is synthesized and timed at full
size. The small build maps to about 130,000 cells, far more than routes in an
hour on a 24 GB machine, so it is placed and timed as a whole and laid out to
detailed route unit by unit. Each run reads the same ``syn/config.mk`` and
``syn/constraint.sdc``.

Flow
----

Synthesis reads the file list of the build through the slang front end of Yosys
without its own ABC pass (``SYNTH_ARGS = -noabc``), and the flow maps the
netlist with ABC against the slow corner. There are no RAM macros, because every
array needs more ports than a fakeram macro offers, so arrays stay in flops and
the flow's memory size limit is lifted. The full build is synthesized unit by
unit, because one flat run hands over a million gates to a single ABC process.
Each of the eleven units is its own flat top with the ABC area script
(``ABC_AREA = 1``), ``gw_top`` is synthesized with each unit as an empty box
(``SYNTH_BLACKBOXES``), and the twelve netlists are read together as one
engine. The small build keeps its units as modules
(``SYNTH_HIERARCHICAL = 1``), so it is reported per unit, and unit layout runs
are flat.

Nothing buffers the engine's ports before placement, so a registered output
(``o_iss``, ``o_cmt``) holds for only the clock-to-output of its flop and the
APB response follows ``i_psel`` through two gates. Against the minimum port
delays below these paths fail hold at BC by up to 21.5 ps. The assembled
netlist is therefore given hold buffers by OpenROAD (``repair_timing -hold``,
``syn/hold_repair.tcl``) with the hold margin (``HOLD_SLACK_MARGIN``, 10 ps),
the buffer and the excluded cells of the layout flow, and without parasitics.
No buffer may cost a setup violation. The repaired netlist is the one that
``make synth`` and ``make small-sta`` time, and ``hold_repair.txt`` gives the
slacks before and after and the number of buffers. The gate-level checks use
the netlist as synthesized, without these buffers.

======  =============  =======  ===========  =======================
Corner  Libraries      Voltage  Temperature  Used for
======  =============  =======  ===========  =======================
WC      RVT, SS, NLDM  0.63 V   100 C        mapping, setup and hold
BC      RVT, FF, NLDM  0.77 V   0 C          setup and hold
======  =============  =======  ===========  =======================

Constraints
-----------

``syn/constraint.sdc`` is used unchanged by synthesis, by the timing of the
netlists and by every layout run, and gives each port other than the clock its
own minimum and maximum delay with its reason.

Every port delay is taken against the clock at the clock pin of one register
of the block (``-reference_pin``). A unit laid out alone with its clock tree
then sees each neighbor launch and capture behind the same insertion delay as
its own registers, so that delay is neither charged to its outputs nor credited
to its inputs. With ideal clocks the reference is the clock edge itself.
Minimum delays are set for the fast corner, where hold binds. Every input,
reset included, has a minimum delay of -5 ps: 25 ps, a little below the fastest
BC clock-to-output of the library's flops (about 30 ps for ``DFFHQNx1``), less
30 ps of skew between the reference register and the receiving one. This is
below every maximum input delay. Every output has a minimum delay of -45 ps, so
it must hold for a receiver on the same tree for its hold time (at most about
14 ps, at WC) and the same skew. At WC the clock-to-output of 64 ps covers the
larger skew of that corner. Before placement the reset is a
single unbuffered net that loads each flop, so ``syn/sta.tcl`` disables timing
through ``i_rst_n`` and only data paths are timed. The layout flow buffers the
reset during placement, and from then on it is timed like any other input.

A unit laid out as its own top sees its neighbors only through its port delays.
A quarter cycle on each side is too little for a path that runs straight through
a unit late in the cycle and too much for an input that a neighbor drives from a
flop, so the maximum delays of unit ports are derived from the whole small
engine. ``make port-budgets`` reads the synthesized small build with
``syn/port_budgets.tcl`` and follows each port of each unit instance to the
cells that drive and load it. The maximum input delay of a port is the latest
arrival at its driver, and the maximum output delay is the cycle less the
earliest required time at any receiver outside the unit, both at WC over each
bit of the port and both with ``WIRE_PS`` (100 ps) added for the wire that the
netlist does not have. A path from one unit into the next is therefore checked
with 100 ps less slack than it has in the engine, and a path through a unit with
200 ps less. Where synthesis dissolves ``gw_freelist`` or ``gw_sched``, the
ports of its parts are followed instead. The script writes the SDC lines of each
unit, selected by ``current_design``, so the engine and the full build keep the
quarter-cycle defaults. A port with no timed neighbor keeps the default.

A new derivation never lowers a budget. ``syn/port_budgets.tcl`` reads the
budgets already in the SDC and writes the larger of that value and the present
one, marking a kept value in its comment, so a unit laid out against the old
budget is never relaxed by the new one. It also lists each port whose SDC
budget is below the present engine's, and ``make budget-check`` fails when there
is one. The present budgets are derived from the small build of commit 7208d5d
over those of c2c65c1. 54 of the 187 budgets rose, and 24 were kept.

Make targets
------------

The targets are in ``syn/rules.mk`` and run from the repository root, with run
directories under ``build/syn`` (``SYN_OUT``). Every flow step runs under
``nice`` with ``SYN_CORES`` (2) threads. The flow calls, and not OpenSTA,
``pnr-check``, the hold repair or the gate-level simulations, have an
address-space limit of ``SYN_MEM_KB``. A target fails when a report, a unit
row or a slack is missing or cannot be read, when a checked slack is negative or larger than 1e6 ps in
magnitude, or when the constraints fail their own checks. OpenSTA gives a check
without a timed path its infinity as the worst slack, and ``summary.txt``
records such a slack as ``none``. The clock ``core_clock`` must be on ``i_clk``
with the period of ``CLOCK_PERIOD_PS`` in ``syn/rules.mk``, which is kept apart
from the SDC under check. Every input other than the clock and every output
must have a minimum and a maximum delay for both edges against the rising edge
of that clock, with the minimum below the maximum, as read back with
``write_sdc``. A delay against the falling clock edge fails, and so does a port
whose minimum equals its maximum, which ``write_sdc`` writes as one line
without ``-min`` or ``-max``. No endpoint may be unconstrained
(``check_setup -unconstrained_endpoints``). A check that cannot run or cannot
read its input fails as well. The flow is called with ``-j1``, because its copy
rules for the floorplan and global-route SDCs name files that have no rule of
their own and stop a parallel make in a fresh run directory. Plain ``make pnr``
lays the units out one after another, and ``make -j3 pnr`` runs three serial
flow calls at once.

============================================  =======================================================================
Target                                        Work
============================================  =======================================================================
``synth``                                     each unit of ``SYNTH_UNITS`` and ``gw_top`` (``synth-netlist``,
                                              ``SYNTH_JOBS`` at a time), then hold repair of the assembled full build
                                              and OpenSTA on it at WC and BC (``synth-sta``)
``synth-unit-UNIT``, ``synth-unit-sta-UNIT``  one unit of the full build through synthesis, and hold-repaired and
                                              timed as its own top
``small-sta``                                 the small build before placement, hold repair and timing as in
                                              ``synth``
``port-budgets``                              unit port budgets from the small netlist (``budgets.txt``,
                                              ``budgets.sdc``)
``budget-check``                              ``port-budgets``, failing when a budget of the SDC is missing or below
                                              the present engine's
``small-place``                               the small build through global placement, resizing and detailed
                                              placement, then OpenROAD timing with placement parasitics and ideal
                                              clocks (``small-place-sta``)
``pnr``                                       ``budget-check``, ``small-place``, ``pnr-units``, ``pnr-check``,
                                              ``gate-reset`` and ``gate-top``
``pnr-units``, ``pnr-unit-UNIT``              units of ``PNR_UNITS`` of the small build through detailed route
``pnr-check``                                 extraction and timing of every routed unit, failing on an unrouted net,
                                              a router DRC violation, a negative or unbounded setup or hold slack, a
                                              clock other than the stated one, a port delay that fails the checks
                                              above, or an unconstrained endpoint
``gate-reset``, ``gate-top``                  gate-level checks below
============================================  =======================================================================

Each timing run writes ``summary.txt`` (cells, flops, area, worst slack and
failing endpoints per check and corner, the clock period, and the numbers of
port delay problems and unconstrained endpoints), ``units.txt`` (cells, flops,
area and worst slacks per unit, a unit's slack being that of its worst
capturing endpoint), the worst path groups by start and end register, and the
worst full paths. ``make pnr-check`` writes ``pnr_check.txt`` for each unit.
Both list every port delay problem and unconstrained endpoint in
``constraints.txt``.

Results
-------

===================================  ==============================  ======================================  =========
Item                                 Result                          Make target                             Commit
===================================  ==============================  ======================================  =========
Full build, cells, flops, area       1,080,510, 61,708, 123,637 um2  ``make synth``                          6d78068
Full build hold buffers              1,152, worst hold before        ``make synth``                          6d78068
                                     repair -0.0 / -21.5 ps
Full build, worst setup, WC / BC     +100.2 / +1060.4 ps, no         ``make synth``                          6d78068
                                     failing endpoint
Full build, worst hold, WC / BC      +21.5 / +10.0 ps, no failing    ``make synth``                          6d78068
                                     endpoint
Small build placed, cells, flops,    126,168, 9,158, 15,407.7 um2    ``make pnr`` (small-place)              4c21278
area
Small build placed, worst setup, WC  +61.8 / +861.4 ps, 0 failing    ``make pnr`` (small-place)              4c21278
/ BC                                 endpoints
Small build placed, worst hold, WC   +35.6 / +13.6 ps                ``make pnr`` (small-place)              4c21278
/ BC
Unit layouts passing every check     11 of 11                        ``make pnr``                            4c21278
Reset from X on the small netlist    pass, 432 checks, 0 errors      ``make gate-reset``                     6d78068
Generated cell models against the    192 cells, 53,899 vectors, 0    ``make gate-models-check``              6d78068
platform models                      mismatches
Top-level runs on the small netlist  14 of 14 pass, 93,556 cycles     ``make gate-top``                       6d78068
===================================  ==============================  ======================================  =========

The full build figures come from one ``make synth`` (with ``SYNTH_JOBS=2``) in
a clean checkout of commit 6d78068, which passed in about an hour beside unit
layouts. Before repair, hold failed on six endpoints, all at engine ports:
``i_psel`` to ``o_pready`` and ``o_pslverr`` (-21.5 and -4.2 ps at BC) and
``i_park`` into the ready flops of ``gw_tsel`` (-2.3 ps). The worst path
runs from the flush restore of ``gw_flush`` (``o_restore``) through
``gw_replay`` into the miss marks of ``gw_rob``, 61 logic levels and 2,483 ps,
and the ALU wakeup and select loop of ``gw_sched`` closes in one cycle. Wire
load is not counted before placement, and the full build is not placed. Each
row below is a unit timed inside the whole engine after the hold repair, and
its cells include the hold buffers placed in it. Slacks are in ps.
``synth-unit-gw_sched`` and ``synth-unit-gw_rob`` need about 4.7 GB and 5.5 GB,
and the hold repair 6.2 GB.

===============  =======  ======  ==========  ===============  ============
Unit             Cells    Flops   Area (um2)  Setup WC / BC    Hold WC / BC
===============  =======  ======  ==========  ===============  ============
``gw_rob``       252,439  14,058  28,450      100.2 / 1264.3   76.8 / 35.6
``gw_sched``     222,447  11,903  26,063      271.9 / 1326.7   33.0 / 12.4
``gw_rat``       210,674  13,432  23,893      461.6 / 1571.2   73.8 / 36.7
``gw_busy``      156,470  4,917   17,361      573.0 / 1465.5   111.9 / 55.3
``gw_freelist``  102,170  9,480   12,392      266.9 / 1472.1   103.5 / 51.5
``gw_acct``      47,507   1,827   5,235       525.4 / 1380.5   82.9 / 38.5
``gw_tsel``      41,407   2,874   4,706       624.5 / 1642.2   21.5 / 10.0
``gw_capctl``    29,837   1,559   3,440       1412.1 / 2037.8  78.7 / 38.7
``gw_csr``       6,746    955     920         658.3 / 1664.5   39.6 / 16.4
``gw_flush``     5,483    312     586         1479.4 / 1727.0  31.6 / 12.4
``gw_replay``    4,555    391     534         545.9 / 1462.9   62.0 / 29.7
===============  =======  ======  ==========  ===============  ============

``make small-place`` places and resizes the whole small engine and times it with
placement parasitics. ``gw_flush`` drives its flush, flush-pending and restore
commands and ``gw_rob`` its commit valids without a reset term, because each
unit that reads them is in reset in the same cycle. Only the engine's own ports
(flush, trap, parked and commit valids) are gated with ``i_rst_n``, so the reset
input, which arrives 651 ps into the cycle, does not run on through the head
selection and the R1 grant. The worst path (36 logic levels) starts at the head
sequence number of ``gw_rob`` and runs through ``gw_flush`` and the cancel mask
of ``gw_replay`` into the wakeup poison flops of ``gw_sched``, and every path
between units meets setup and hold at both corners after placement.

Each unit of the small build is the top of its own layout run, with its ports as
pins and the budgets of the SDC. A unit is laid out with ``make pnr-unit-UNIT``
and checked with ``make -o pnr-unit-UNIT pnr-check PNR_UNITS=UNIT``. Every row
below comes from one plain ``make pnr`` in a checkout of commit 4c21278, which
found in place the eleven layouts made from commits d09655b to 6d78068, whose
RTL, SDC and flow configuration are the same, and passed ``budget-check``,
``small-place``, ``pnr-check``, ``gate-reset`` and ``gate-top``. Slacks are taken after
extraction from the routed wires with propagated clocks, and cells include
clock, hold and tap cells.

===============  ======  ==========  =============  ============
Unit             Cells   Area (um2)  Setup WC / BC  Hold WC / BC
===============  ======  ==========  =============  ============
``gw_tsel``      16,306  1,988.8     270.5 / 522.1  25.5 / 10.0
``gw_rat``       15,373  2,044.9     509.6 / 663.7  34.5 / 11.7
``gw_freelist``  4,976   641.5       415.9 / 841.8  59.0 / 18.8
``gw_acct``      14,619  1,717.8     101.1 / 419.3  44.5 / 2.6
``gw_capctl``    15,840  2,015.9     588.2 / 666.9  33.0 / 8.8
``gw_flush``     2,209   262.8       98.8 / 266.7   20.6 / 6.7
``gw_replay``    2,484   324.5       118.7 / 504.0  33.9 / 8.1
``gw_csr``       4,606   621.6       299.4 / 720.8  35.0 / 15.3
``gw_busy``      15,500  1,776.5     13.2 / 363.6   60.8 / 8.8
``gw_rob``       18,581  2,179.3     106.8 / 319.2  72.7 / 14.7
``gw_sched``     19,019  2,539.3     199.3 / 351.7  37.2 / 6.2
===============  ======  ==========  =============  ============

Each unit of the table has every net routed, no router DRC violation, the
stated clock, no port delay problem and no unconstrained endpoint.
``pnr-check`` reads the same SDC, so its reference register is the first of
``all_registers`` in the routed database. Hold repair in the clock tree step placed 1,458 hold buffers
in all, 1,108 of them in ``gw_rat``, whose inputs load registers directly.
Layout took ``gw_sched`` 124, ``gw_busy`` 111, ``gw_rob`` 106, ``gw_tsel``
100, ``gw_acct`` 76 and ``gw_capctl`` 41 minutes of wall time, with up to
three units and a full synthesis at once and detailed routes paused for
memory. The largest peak was 12.6 GB (``gw_busy``), the others at most 7.2 GB.
``gw_busy`` applies the cancel mask of its dispatch lookup after the table read
and the tag compares, so the late mask passes through the last few cells only
(:doc:`units/gw_busy`).

Gate-level checks
-----------------

``make gate-reset`` drives the synthesized small build in Icarus with the
platform's ``*RVT*.v`` and ``empty.v`` cell models. Each flop starts unknown,
and every input other than clock, reset, park and APB is held at zero, so no
micro-op enters the engine. The expected values are those of :doc:`interface`.
The first check is made after the first rising edge, because the reset is
synchronous.

In every checked cycle each control output (``o_dec_ready``, ``o_fetch_gate``,
``o_flush_valid``, ``o_trap_valid``, ``o_parked``, ``o_iss_valid``,
``o_spec_cancel``, ``o_spec_clear``, ``o_cmt_valid``, ``o_pready`` and
``o_pslverr``) must be known, and ``o_trap_valid``, ``o_iss_valid``,
``o_spec_cancel``, ``o_spec_clear`` and ``o_cmt_valid`` must be zero.
:doc:`interface` gives ``o_pready`` only in reset and in access phases, and
``o_pslverr`` only in access phases, so in other cycles the two are only
checked to be known. The phases add these checks.

==================  ================================================================================================
Phase               Check
==================  ================================================================================================
Reset, 4 cycles     ``o_dec_ready``, ``o_fetch_gate``, ``o_flush_valid``, ``o_parked`` and ``o_pready`` low
Idle, 20 cycles     ``o_dec_ready`` high on every slot, ``o_fetch_gate``, ``o_flush_valid`` and ``o_parked`` low
APB reads           as idle in the setup phase, the access phase and the cycle after it. ``ID`` reads 0x47570100
                    and ``LEVEL_LOW`` 8 with ``o_pready`` high and ``o_pslverr`` low. Offset 0x080 completes with
                    ``o_pready`` and ``o_pslverr`` high and reads zero.
Park of thread 0    every cycle from the one after ``i_park[0]`` rises until ``o_parked[0]`` rises, at most 16.
                    Thread 0 has ``o_dec_ready`` low and ``o_fetch_gate`` high, and ``o_flush_valid[0]`` is high
                    in the first of these cycles only. Thread 1 is as idle, with ``o_parked[1]`` low.
                    ``o_parked[0]`` must have risen by the last cycle.
Release, 2 cycles   as idle, from the cycle after ``i_park[0]`` falls
==================  ================================================================================================

``make gate-top`` runs the top-level harness of :doc:`verification_top` on the
same netlist. The platform models are built from UDPs and specify blocks, which
Verilator does not accept, so ``syn/gate_models.py`` writes a model of every
cell type in the netlist from its Liberty ``function``, ``ff`` and ``latch``
groups, and stops on a ``statetable`` cell. The testbench is built with
``GW_GATE``, reads only ``gw_pkg`` from ``rtl/``, and takes its internal vectors
from the ports of the units that drive them, because the netlist splits the nets
of ``gw_top``. Synthesis ties ``o_int_mapped`` and ``o_fp_mapped`` to zero,
because only assertions read them, so the register ownership check is turned off
(``--skip-check ownership``). The RTL assertions are not part of the netlist,
and Verilator runs it with two states. Every other check runs as on the RTL, and
the known-failing list is not read. The runs are those of ``make
test-top-small``. Each of the fourteen ends with the same summary line
(cycles, commits, transfers, issues, replays, cancels and events) on the
netlist of 6d78068 as ``make test-top-small`` gives on the RTL of 2ab0f83,
whose RTL and testbench are the same.

``make gate-models-check`` runs ahead of ``make gate-top`` and compares in
Icarus every cell of the WC libraries that ``syn/gate_models.py`` can model with
the platform model of the same cell, so it needs no netlist. Combinational cells
take every input combination. Flops and latches are first loaded through their
clock or enable with clear and preset released, then take 2,000 steps from a
fixed seed, each changing one input, with the outputs compared after every step.
A mismatch, an unknown platform output after the load, a cell with no platform
model or with other pins, and a sequence that leaves an output at one value or
never asserts a control all fail the check. The integrated clock gates
(``ICG*``) are described by a ``statetable`` and are not modelled, so a netlist
that contains one stops in ``syn/gate_models.py``. A flop with both clear and
preset wakes on both edges of its clock and controls, so that releasing one
control hands the state to the other, as in the platform model. The check
compares logic only, in four-state Icarus against the TT platform models, while
``make gate-top`` runs the same models in two-state Verilator.
