Implementation
==============

The engine is implemented with the OpenROAD flow scripts on the ASAP7 PDK, at
one clock of 384 MHz (2604 ps). The full build is synthesized and timed at
full size. The small build is laid out unit by unit, because at about 129,000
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
     - 651 ps (a quarter of the cycle), unless a unit budget is given
   * - Input delay, minimum
     - 260 ps
   * - Output delay, maximum
     - 651 ps, unless a unit budget is given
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

Port budgets
~~~~~~~~~~~~

A unit that is laid out as its own top sees its neighbors only through the
delays of its ports. A quarter cycle on each side is too little for a path
that runs straight through a unit late in the cycle, and too much for an input
that a neighbor drives from a flop. The maximum delays of the unit ports are
therefore taken from the whole small engine. The maximum input delay of a port
is the latest arrival at its driver, and the maximum output delay is the part
of the cycle that its receivers still need after the port (the cycle less
the earliest required time at any receiver outside the unit). Both are taken
at WC over every bit of the port and include 100 ps for the wire between the
two units, which the synthesized netlist does not have. A path from one unit
into the next is therefore checked in each unit with 100 ps less slack than it
has in the engine, and a path through a unit with 200 ps less.

``make port-budgets`` reads the synthesized netlist of the small build
(``make gate-netlist``) with ``syn/port_budgets.tcl``, follows every port of
every unit instance to the cells that drive and load it, and writes a table
and the SDC lines of every unit. The lines are copied unchanged into
``syn/constraint.sdc``, where they are selected by the name of the design
(``current_design``), so the engine and the full-build runs of ``gw_top``
keep the quarter-cycle budgets. The units of the full build as their own
tops (``make synth-unit-sta-UNIT``) read the same lines, so they are now timed
against the budgets of the small build. Their figures in this document were
taken with the quarter-cycle budgets. The budgets below were derived from the
engine of commit 7f12961. gw_freelist is dissolved in that netlist, so its
ports are followed through the ports of its two register files.

The minimum delays are not derived. The engine is timed with ideal clocks,
and its earliest arrivals leave out the insertion delay of the neighbor, so
every port keeps the clock-tree figures above (260 ps on inputs, 52 ps on
outputs). The reset and the clock have no unit budget. Ports whose neighbor
is a port of the engine are budgeted like the others, at the quarter cycle of
the engine port plus the wire. Seven port groups have no timed neighbor in the
engine and keep the default of 651 ps. The mapped vectors of gw_rat are tied
to zero in synthesis, and the free vectors of gw_freelist and the live-slot
vector of gw_replay reach no timed endpoint.

.. list-table:: gw_flush (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``o_flush_valid``
     - 2
     - 52.1
     - 751
     - the engine ports need 651 ps
   * - ``o_flush``
     - 20
     - 52.1
     - 1616
     - gw_acct, gw_freelist, gw_rat, gw_replay, gw_rob, gw_sched and gw_tsel need 1515 ps
   * - ``o_trap_valid``
     - 2
     - 52.1
     - 752
     - the engine ports need 651 ps
   * - ``o_trap``
     - 44
     - 52.1
     - 752
     - the engine ports need 651 ps
   * - ``i_park``
     - 2
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``o_parked``
     - 2
     - 52.1
     - 752
     - the engine ports need 651 ps
   * - ``i_resolve_valid``
     - 2
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_resolve``
     - 156
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_ckpt_valid``
     - 4
     - 260.4
     - 211
     - from gw_acct at 111 ps
   * - ``i_ckpt_owner``
     - 4
     - 260.4
     - 224
     - from gw_acct at 124 ps
   * - ``i_seq_next``
     - 12
     - 260.4
     - 218
     - from gw_acct at 117 ps
   * - ``i_trap_req``
     - 58
     - 260.4
     - 803
     - from gw_rob at 702 ps
   * - ``i_ckpt_seq``
     - 24
     - 260.4
     - 213
     - from gw_acct at 112 ps
   * - ``i_ckpt_ftag``
     - 64
     - 260.4
     - 203
     - from gw_acct at 102 ps
   * - ``i_rob_head_valid``
     - 2
     - 260.4
     - 572
     - from gw_rob at 471 ps
   * - ``i_rob_head_seq``
     - 12
     - 260.4
     - 247
     - from gw_rob at 147 ps
   * - ``i_rob_head_ftag``
     - 32
     - 260.4
     - 775
     - from gw_rob at 674 ps
   * - ``i_rq_head_valid``
     - 2
     - 260.4
     - 332
     - from gw_tsel at 232 ps
   * - ``i_rq_head_ftag``
     - 32
     - 260.4
     - 235
     - from gw_tsel at 135 ps
   * - ``i_thread_empty``
     - 2
     - 260.4
     - 474
     - from gw_acct at 373 ps
   * - ``o_restore``
     - 8
     - 52.1
     - 525
     - gw_rat needs 425 ps
   * - ``o_flush_pend``
     - 2
     - 52.1
     - 1516
     - gw_rob and gw_tsel need 1415 ps
   * - ``o_park_active``
     - 2
     - 52.1
     - 1572
     - gw_acct, gw_capctl and gw_tsel need 1471 ps
   * - ``o_flush_port``
     - 178
     - 52.1
     - 752
     - the engine ports need 651 ps

.. list-table:: gw_replay (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``o_spec_cancel``
     - 10
     - 52.1
     - 752
     - the engine ports need 651 ps
   * - ``o_spec_clear``
     - 10
     - 52.1
     - 752
     - the engine ports need 651 ps
   * - ``i_lsu_valid``
     - 2
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_lsu_status``
     - 4
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_flush``
     - 20
     - 260.4
     - 845
     - from gw_flush at 744 ps
   * - ``o_phase``
     - 3
     - 52.1
     - 505
     - gw_sched needs 404 ps
   * - ``i_load_sel_valid``
     - 2
     - 260.4
     - 1587
     - from gw_sched at 1486 ps
   * - ``i_load_sel_entry``
     - 6
     - 260.4
     - 1045
     - from gw_sched at 944 ps
   * - ``i_load_sel``
     - 172
     - 260.4
     - 1653
     - from gw_sched at 1553 ps
   * - ``o_clear_mask``
     - 10
     - 52.1
     - 706
     - gw_busy and gw_sched need 605 ps
   * - ``o_cancel_mask``
     - 10
     - 52.1
     - 960
     - gw_busy and gw_sched need 860 ps
   * - ``o_load_release_valid``
     - 2
     - 52.1
     - 335
     - gw_sched needs 235 ps
   * - ``o_load_release_entry``
     - 6
     - 52.1
     - 345
     - gw_sched needs 244 ps
   * - ``o_load_retry_valid``
     - 2
     - 52.1
     - 319
     - gw_sched needs 219 ps
   * - ``o_load_retry_entry``
     - 6
     - 52.1
     - 333
     - gw_sched needs 232 ps
   * - ``o_miss``
     - 24
     - 52.1
     - 772
     - gw_rob needs 671 ps
   * - ``o_slot_live``
     - 10
     - 52.1
     - 651.0
     - no timed receiver in the engine, default

.. list-table:: gw_csr (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``i_psel``
     - 1
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_penable``
     - 1
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_pwrite``
     - 1
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_paddr``
     - 12
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_pwdata``
     - 32
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_pstrb``
     - 4
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_pprot``
     - 3
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``o_prdata``
     - 32
     - 52.1
     - 752
     - the engine ports need 651 ps
   * - ``o_pready``
     - 1
     - 52.1
     - 751
     - the engine ports need 651 ps
   * - ``o_pslverr``
     - 1
     - 52.1
     - 751
     - the engine ports need 651 ps
   * - ``i_commit``
     - 180
     - 260.4
     - 284
     - from gw_rob at 183 ps
   * - ``o_cfg``
     - 235
     - 52.1
     - 1658
     - gw_acct, gw_capctl and gw_tsel need 1557 ps
   * - ``i_level``
     - 18
     - 260.4
     - 201
     - from gw_capctl at 100 ps
   * - ``i_occ``
     - 126
     - 260.4
     - 219
     - from gw_acct at 118 ps
   * - ``i_stall``
     - 8
     - 260.4
     - 1334
     - from gw_acct at 1234 ps

.. list-table:: gw_capctl (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``i_cfg``
     - 235
     - 260.4
     - 212
     - from gw_csr at 111 ps
   * - ``i_park_active``
     - 2
     - 260.4
     - 214
     - from gw_flush at 114 ps
   * - ``i_commit``
     - 180
     - 260.4
     - 284
     - from gw_rob at 183 ps
   * - ``o_level``
     - 18
     - 52.1
     - 993
     - gw_csr needs 892 ps
   * - ``o_cap``
     - 126
     - 52.1
     - 1806
     - gw_acct needs 1706 ps
   * - ``o_miss_cap``
     - 63
     - 52.1
     - 1832
     - gw_acct needs 1731 ps

.. list-table:: gw_freelist (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``i_flush``
     - 40
     - 260.4
     - 845
     - from gw_flush at 744 ps
   * - ``i_commit``
     - 360
     - 260.4
     - 284
     - from gw_rob at 183 ps
   * - ``i_r1``
     - 856
     - 260.4
     - 1336
     - from gw_acct at 1236 ps
   * - ``i_ckpt_valid``
     - 8
     - 260.4
     - 211
     - from gw_acct at 111 ps
   * - ``i_ckpt_owner``
     - 8
     - 260.4
     - 224
     - from gw_acct at 124 ps
   * - ``o_int_pre_valid``
     - 4
     - 52.1
     - 1729
     - gw_acct needs 1628 ps
   * - ``o_int_pre``
     - 20
     - 52.1
     - 765
     - gw_acct needs 665 ps
   * - ``i_int_mapped``
     - 24
     - 260.4
     - 651.0
     - tied to zero by gw_rat in synthesis, default
   * - ``o_int_free``
     - 24
     - 52.1
     - 651.0
     - no timed receiver in the engine, default
   * - ``o_fp_pre_valid``
     - 4
     - 52.1
     - 1720
     - gw_acct needs 1619 ps
   * - ``o_fp_pre``
     - 20
     - 52.1
     - 725
     - gw_acct needs 624 ps
   * - ``i_fp_mapped``
     - 24
     - 260.4
     - 651.0
     - tied to zero by gw_rat in synthesis, default
   * - ``o_fp_free``
     - 24
     - 52.1
     - 651.0
     - no timed receiver in the engine, default

.. list-table:: gw_acct (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``i_resolve_valid``
     - 2
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_resolve``
     - 156
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_st_release_valid``
     - 1
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_st_release_thread``
     - 1
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_st_release_count``
     - 3
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_head_missed``
     - 2
     - 260.4
     - 737
     - from gw_rob at 637 ps
   * - ``i_cfg``
     - 235
     - 260.4
     - 212
     - from gw_csr at 111 ps
   * - ``i_flush``
     - 20
     - 260.4
     - 845
     - from gw_flush at 744 ps
   * - ``i_park_active``
     - 2
     - 260.4
     - 214
     - from gw_flush at 114 ps
   * - ``i_head_valid``
     - 8
     - 260.4
     - 351
     - from gw_tsel at 251 ps
   * - ``i_head_uop``
     - 632
     - 260.4
     - 240
     - from gw_tsel at 139 ps
   * - ``i_prio_order``
     - 2
     - 260.4
     - 418
     - from gw_tsel at 317 ps
   * - ``i_eligible``
     - 2
     - 260.4
     - 674
     - from gw_tsel at 573 ps
   * - ``o_take``
     - 6
     - 52.1
     - 682
     - gw_tsel needs 581 ps
   * - ``o_r1``
     - 428
     - 52.1
     - 713
     - gw_busy, gw_freelist, gw_rat and gw_rob need 613 ps
   * - ``i_int_pre_valid``
     - 4
     - 260.4
     - 212
     - from gw_freelist at 111 ps
   * - ``i_int_pre``
     - 20
     - 260.4
     - 216
     - from gw_freelist at 116 ps
   * - ``i_fp_pre_valid``
     - 4
     - 260.4
     - 214
     - from gw_freelist at 113 ps
   * - ``i_fp_pre``
     - 20
     - 260.4
     - 217
     - from gw_freelist at 116 ps
   * - ``i_rob_pre_valid``
     - 8
     - 260.4
     - 212
     - from gw_rob at 111 ps
   * - ``i_rob_pre_row``
     - 16
     - 260.4
     - 207
     - from gw_rob at 106 ps
   * - ``i_cap``
     - 126
     - 260.4
     - 200
     - from gw_capctl at 99 ps
   * - ``i_miss_cap``
     - 63
     - 260.4
     - 201
     - from gw_capctl at 100 ps
   * - ``i_commit``
     - 180
     - 260.4
     - 284
     - from gw_rob at 183 ps
   * - ``i_sched_release``
     - 8
     - 260.4
     - 744
     - from gw_sched at 643 ps
   * - ``i_sched_kill``
     - 8
     - 260.4
     - 608
     - from gw_sched at 507 ps
   * - ``i_ds_kill``
     - 8
     - 260.4
     - 878
     - from gw_rat at 777 ps
   * - ``o_ckpt_valid``
     - 4
     - 52.1
     - 2066
     - gw_flush and gw_freelist need 1966 ps
   * - ``o_ckpt_owner``
     - 4
     - 52.1
     - 541
     - gw_flush and gw_freelist need 440 ps
   * - ``o_ckpt_seq``
     - 24
     - 52.1
     - 374
     - gw_flush needs 274 ps
   * - ``o_ckpt_ftag``
     - 64
     - 52.1
     - 915
     - gw_flush needs 815 ps
   * - ``o_seq_next``
     - 12
     - 52.1
     - 2073
     - gw_flush and gw_rob need 1973 ps
   * - ``o_occ``
     - 126
     - 52.1
     - 1032
     - gw_csr and gw_tsel need 932 ps
   * - ``o_thread_empty``
     - 2
     - 52.1
     - 176
     - gw_flush needs 76 ps
   * - ``o_cap_fail``
     - 2
     - 52.1
     - 146
     - gw_tsel needs 46 ps
   * - ``o_stall``
     - 8
     - 52.1
     - 535
     - gw_csr needs 435 ps

.. list-table:: gw_tsel (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``i_dec_valid``
     - 8
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_dec_uop``
     - 632
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``o_dec_ready``
     - 8
     - 52.1
     - 752
     - the engine ports need 651 ps
   * - ``o_fetch_gate``
     - 2
     - 52.1
     - 752
     - the engine ports need 651 ps
   * - ``i_park``
     - 2
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``o_head_valid``
     - 8
     - 52.1
     - 1592
     - gw_acct and gw_flush need 1492 ps
   * - ``o_head_uop``
     - 632
     - 52.1
     - 1791
     - gw_acct and gw_flush need 1691 ps
   * - ``o_prio_order``
     - 2
     - 52.1
     - 1429
     - gw_acct needs 1329 ps
   * - ``o_eligible``
     - 2
     - 52.1
     - 1403
     - gw_acct needs 1303 ps
   * - ``i_take``
     - 6
     - 260.4
     - 1283
     - from gw_acct at 1182 ps
   * - ``i_cap_fail``
     - 2
     - 260.4
     - 1082
     - from gw_acct at 982 ps
   * - ``i_sched_occ``
     - 8
     - 260.4
     - 219
     - from gw_acct at 118 ps
   * - ``i_head_missed``
     - 2
     - 260.4
     - 737
     - from gw_rob at 637 ps
   * - ``i_cfg``
     - 235
     - 260.4
     - 212
     - from gw_csr at 111 ps
   * - ``i_flush``
     - 20
     - 260.4
     - 845
     - from gw_flush at 744 ps
   * - ``i_flush_pend``
     - 2
     - 260.4
     - 559
     - from gw_flush at 458 ps
   * - ``i_park_active``
     - 2
     - 260.4
     - 214
     - from gw_flush at 114 ps

.. list-table:: gw_rat (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``i_flush``
     - 20
     - 260.4
     - 845
     - from gw_flush at 744 ps
   * - ``i_commit``
     - 180
     - 260.4
     - 284
     - from gw_rob at 183 ps
   * - ``i_r1``
     - 428
     - 260.4
     - 1336
     - from gw_acct at 1236 ps
   * - ``o_ds``
     - 448
     - 52.1
     - 1093
     - gw_busy, gw_rob and gw_sched need 993 ps
   * - ``i_restore``
     - 8
     - 260.4
     - 550
     - from gw_flush at 449 ps
   * - ``o_ds_kill``
     - 8
     - 52.1
     - 758
     - gw_acct needs 657 ps
   * - ``o_int_mapped``
     - 24
     - 52.1
     - 651.0
     - no timed receiver in the engine, default
   * - ``o_fp_mapped``
     - 24
     - 52.1
     - 651.0
     - no timed receiver in the engine, default

.. list-table:: gw_busy (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``i_late_valid``
     - 2
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_late``
     - 50
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_r1``
     - 428
     - 260.4
     - 1336
     - from gw_acct at 1236 ps
   * - ``i_ds``
     - 448
     - 260.4
     - 898
     - from gw_rat at 797 ps
   * - ``o_src_ready``
     - 12
     - 52.1
     - 493
     - gw_sched needs 392 ps
   * - ``o_src_poison``
     - 120
     - 52.1
     - 404
     - gw_sched needs 304 ps
   * - ``i_wake_valid``
     - 6
     - 260.4
     - 844
     - from gw_sched at 743 ps
   * - ``i_wake_tag``
     - 36
     - 260.4
     - 847
     - from gw_sched at 747 ps
   * - ``i_wake_poison``
     - 60
     - 260.4
     - 865
     - from gw_sched at 764 ps
   * - ``i_clear_mask``
     - 10
     - 260.4
     - 1493
     - from gw_replay at 1392 ps
   * - ``i_cancel_mask``
     - 10
     - 260.4
     - 1496
     - from gw_replay at 1395 ps
   * - ``i_slot_live``
     - 10
     - 260.4
     - 234
     - from gw_replay at 133 ps
   * - ``i_int_free``
     - 24
     - 260.4
     - 203
     - from gw_freelist at 102 ps
   * - ``i_fp_free``
     - 24
     - 260.4
     - 202
     - from gw_freelist at 102 ps

.. list-table:: gw_rob (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``i_cmp_valid``
     - 6
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_cmp``
     - 108
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_late_valid``
     - 2
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_late``
     - 50
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``o_head_valid``
     - 2
     - 52.1
     - 1871
     - gw_flush needs 1771 ps
   * - ``i_flush``
     - 20
     - 260.4
     - 845
     - from gw_flush at 744 ps
   * - ``i_flush_pend``
     - 2
     - 260.4
     - 559
     - from gw_flush at 458 ps
   * - ``i_r1``
     - 428
     - 260.4
     - 1336
     - from gw_acct at 1236 ps
   * - ``o_pre_valid``
     - 8
     - 52.1
     - 1715
     - gw_acct needs 1614 ps
   * - ``o_pre_row``
     - 16
     - 52.1
     - 881
     - gw_acct needs 780 ps
   * - ``i_seq_next``
     - 12
     - 260.4
     - 218
     - from gw_acct at 117 ps
   * - ``i_ds``
     - 448
     - 260.4
     - 898
     - from gw_rat at 797 ps
   * - ``i_miss``
     - 24
     - 260.4
     - 1509
     - from gw_replay at 1409 ps
   * - ``o_commit``
     - 180
     - 52.1
     - 1694
     - the engine ports, gw_acct, gw_capctl, gw_csr, gw_freelist and gw_rat need 1594 ps
   * - ``o_trap_req``
     - 58
     - 52.1
     - 150
     - gw_flush needs 49 ps
   * - ``o_head_missed``
     - 2
     - 52.1
     - 828
     - gw_acct and gw_tsel need 728 ps
   * - ``o_head_seq``
     - 12
     - 52.1
     - 1813
     - gw_flush needs 1713 ps
   * - ``o_head_ftag``
     - 32
     - 52.1
     - 947
     - gw_flush needs 847 ps

.. list-table:: gw_sched (``make port-budgets``, engine of commit 7f12961)
   :header-rows: 1

   * - Port
     - Bits
     - Min (ps)
     - Max (ps)
     - Reason
   * - ``o_iss_valid``
     - 6
     - 52.1
     - 752
     - the engine ports need 651 ps
   * - ``o_iss``
     - 516
     - 52.1
     - 751
     - the engine ports need 651 ps
   * - ``i_div_busy``
     - 1
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_fdiv_busy``
     - 1
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_late_valid``
     - 2
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_late``
     - 50
     - 260.4
     - 751
     - from the engine ports at 651 ps
   * - ``i_flush``
     - 20
     - 260.4
     - 845
     - from gw_flush at 744 ps
   * - ``i_ds``
     - 448
     - 260.4
     - 898
     - from gw_rat at 797 ps
   * - ``i_clear_mask``
     - 10
     - 260.4
     - 1493
     - from gw_replay at 1392 ps
   * - ``i_cancel_mask``
     - 10
     - 260.4
     - 1496
     - from gw_replay at 1395 ps
   * - ``i_slot_live``
     - 10
     - 260.4
     - 234
     - from gw_replay at 133 ps
   * - ``i_src_ready``
     - 12
     - 260.4
     - 2011
     - from gw_busy at 1911 ps
   * - ``i_src_poison``
     - 120
     - 260.4
     - 2040
     - from gw_busy at 1939 ps
   * - ``o_wake_valid``
     - 6
     - 52.1
     - 868
     - gw_busy needs 768 ps
   * - ``o_wake_tag``
     - 36
     - 52.1
     - 920
     - gw_busy needs 819 ps
   * - ``o_wake_poison``
     - 60
     - 52.1
     - 946
     - gw_busy needs 845 ps
   * - ``i_phase``
     - 3
     - 260.4
     - 243
     - from gw_replay at 143 ps
   * - ``o_load_sel_valid``
     - 2
     - 52.1
     - 415
     - gw_replay needs 314 ps
   * - ``o_load_sel_entry``
     - 6
     - 52.1
     - 239
     - gw_replay needs 138 ps
   * - ``o_load_sel``
     - 172
     - 52.1
     - 694
     - gw_replay needs 593 ps
   * - ``i_load_release_valid``
     - 2
     - 260.4
     - 1388
     - from gw_replay at 1287 ps
   * - ``i_load_release_entry``
     - 6
     - 260.4
     - 1432
     - from gw_replay at 1332 ps
   * - ``i_load_retry_valid``
     - 2
     - 260.4
     - 1426
     - from gw_replay at 1326 ps
   * - ``i_load_retry_entry``
     - 6
     - 260.4
     - 1468
     - from gw_replay at 1367 ps
   * - ``o_release``
     - 8
     - 52.1
     - 846
     - gw_acct needs 746 ps
   * - ``o_kill``
     - 8
     - 52.1
     - 846
     - gw_acct needs 746 ps


Budgets of the present RTL
^^^^^^^^^^^^^^^^^^^^^^^^^^

``make port-budgets`` was run again on the synthesized small build of the RTL
of commit fd66d05, the netlist of ``make small-place``, with the script of
commit 492818e. The lines in
``syn/constraint.sdc`` are still those of commit 7f12961 above. Of the 187
budgeted port groups, 39 differ from them by more than 50 ps and are listed
below, and 69 by more than 20 ps. The same seven groups as before have no
timed neighbor. A positive change leaves the unit less of the cycle, a later
input or an earlier required output.

In this netlist gw_sched is dissolved as well. Its four parts remain, and
``syn/port_budgets.tcl`` follows each port of gw_sched to the ports of the
parts that it connects to. The release and kill counts, which gw_sched forms
itself, are followed through their nets in gw_top. The ports of a dissolved gw_sched are listed in the script,
so a new port of gw_sched must be added there. The cells that drive the
release and kill counts have no unit prefix, so the budgets of
``i_sched_release`` and ``i_sched_kill`` of gw_acct name gw_top as their
neighbor.

.. list-table:: Budgets changed by more than 50 ps, RTL of commit fd66d05 against ``syn/constraint.sdc`` (``make port-budgets``)
   :header-rows: 1

   * - Unit
     - Port
     - In ``constraint.sdc`` (ps)
     - RTL of fd66d05 (ps)
     - Change (ps)
   * - gw_flush
     - ``i_trap_req``
     - 803
     - 722
     - -81
   * - gw_flush
     - ``i_rob_head_valid``
     - 572
     - 520
     - -52
   * - gw_flush
     - ``i_rob_head_ftag``
     - 775
     - 697
     - -78
   * - gw_flush
     - ``o_flush_pend``
     - 1516
     - 1575
     - +59
   * - gw_replay
     - ``i_flush``
     - 845
     - 778
     - -67
   * - gw_replay
     - ``i_load_sel_valid``
     - 1587
     - 1302
     - -285
   * - gw_replay
     - ``i_load_sel``
     - 1653
     - 1552
     - -101
   * - gw_csr
     - ``o_cfg``
     - 1658
     - 1529
     - -129
   * - gw_freelist
     - ``i_flush``
     - 845
     - 778
     - -67
   * - gw_freelist
     - ``o_int_pre_valid``
     - 1729
     - 1654
     - -75
   * - gw_acct
     - ``i_head_missed``
     - 737
     - 634
     - -103
   * - gw_acct
     - ``i_flush``
     - 845
     - 778
     - -67
   * - gw_acct
     - ``i_eligible``
     - 674
     - 598
     - -76
   * - gw_acct
     - ``i_sched_release``
     - 744
     - 553
     - -191
   * - gw_acct
     - ``i_sched_kill``
     - 608
     - 542
     - -66
   * - gw_acct
     - ``o_seq_next``
     - 2073
     - 2018
     - -55
   * - gw_tsel
     - ``o_eligible``
     - 1403
     - 1477
     - +74
   * - gw_tsel
     - ``i_cap_fail``
     - 1082
     - 1178
     - +96
   * - gw_tsel
     - ``i_head_missed``
     - 737
     - 634
     - -103
   * - gw_tsel
     - ``i_flush``
     - 845
     - 778
     - -67
   * - gw_rat
     - ``i_flush``
     - 845
     - 778
     - -67
   * - gw_rat
     - ``o_ds``
     - 1093
     - 997
     - -96
   * - gw_busy
     - ``i_wake_valid``
     - 844
     - 781
     - -63
   * - gw_busy
     - ``i_wake_tag``
     - 847
     - 776
     - -71
   * - gw_busy
     - ``i_wake_poison``
     - 865
     - 812
     - -53
   * - gw_busy
     - ``i_clear_mask``
     - 1493
     - 1431
     - -62
   * - gw_busy
     - ``i_cancel_mask``
     - 1496
     - 1424
     - -72
   * - gw_rob
     - ``i_flush``
     - 845
     - 778
     - -67
   * - gw_rob
     - ``i_miss``
     - 1509
     - 1455
     - -54
   * - gw_rob
     - ``o_commit``
     - 1694
     - 1557
     - -137
   * - gw_sched
     - ``i_flush``
     - 845
     - 778
     - -67
   * - gw_sched
     - ``i_src_ready``
     - 2011
     - 1937
     - -74
   * - gw_sched
     - ``i_src_poison``
     - 2040
     - 1964
     - -76
   * - gw_sched
     - ``i_clear_mask``
     - 1493
     - 1431
     - -62
   * - gw_sched
     - ``i_cancel_mask``
     - 1496
     - 1424
     - -72
   * - gw_sched
     - ``i_load_release_valid``
     - 1388
     - 1334
     - -54
   * - gw_sched
     - ``i_load_release_entry``
     - 1432
     - 1375
     - -57
   * - gw_sched
     - ``i_load_retry_valid``
     - 1426
     - 1361
     - -65
   * - gw_sched
     - ``i_load_retry_entry``
     - 1468
     - 1406
     - -62

Of the listed groups, three leave the unit less of the cycle:
``o_flush_pend`` of gw_flush (59 ps), and ``o_eligible`` (74 ps) and
``i_cap_fail`` (96 ps) of gw_tsel. The other 36 gain. The flush of gw_flush
reaches its receivers 67 ps earlier, and the load selection of gw_sched
reaches gw_replay up to 285 ps earlier. The ports of gw_capctl and those
that face it (``o_cfg`` and ``i_level`` of gw_csr, ``i_cap`` and
``i_miss_cap`` of gw_acct) differ from ``syn/constraint.sdc`` by at most
41 ps, except ``o_cfg`` of gw_csr (129 ps less).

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
   * - ``port-budgets``
     - Port budgets of every unit of ``PNR_UNITS`` from the synthesized
       netlist of the small build, with ``WIRE_PS`` (100) between units.
       Writes ``budgets.txt`` and ``budgets.sdc`` into ``build/syn/small/gw_top/budgets``.
   * - ``small-place``
     - Small build as one block through the flow's placement step (global
       placement, resizing and detailed placement), then ``small-place-sta``.
   * - ``small-place-sta``
     - Timing of the placed small build in OpenROAD at WC and BC with
       parasitics estimated from the placement and ideal clocks, with the
       reports of ``small-sta`` in ``build/syn/small/gw_top/place/sta``.
       Fails like ``small-sta``.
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
     - Small build through synthesis, then the top-level harness on that
       netlist in Verilator, with cell models generated from the Liberty
       files. Runs ``GATE_RUNS`` and fails if any run fails or does not
       finish.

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
   * - ``WIRE_PS``
     - 100
     - wire allowance between two units in ``port-budgets``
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
   * - ``GATE_RUNS``, ``GATE_JOBS``
     - the runs of ``test-top-small``, 2
     - top-level runs of ``gate-top`` (as ``test:seed``), and its parallel
       runs and compile jobs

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

Small build
~~~~~~~~~~~

The small build is synthesized with its units kept as modules (``make
gate-netlist``, the synthesis step of ``make small-place``) and timed with
``make small-sta``. The figures below are of the RTL of commit fd66d05.
Synthesis took 1,049 s and timing 75 s on the shared machine. The small build
meets setup and hold at both corners before placement, and no endpoint fails.

.. list-table:: Small build before placement, RTL of commit fd66d05 (``make small-sta``)
   :header-rows: 1

   * - Item
     - Value
   * - Cells, flops, cell area
     - 130,068, 8,679, 15,347 um2
   * - Worst setup slack, WC / BC
     - 435.4 ps / 1097.9 ps
   * - Failing setup endpoints, WC / BC
     - 0 / 0
   * - Worst hold slack, WC / BC
     - 73.8 ps / 36.7 ps

gw_freelist and gw_sched have little logic of their own and are dissolved by
synthesis. The two files of gw_freelist remain as ``u_freelist.u_int`` and
``u_freelist.u_fp`` in ``gw_top``, and the four parts of gw_sched as
``u_sched.u_write``, ``u_sched.u_ready``, ``u_sched.u_select`` and
``u_sched.u_release``. Both are counted under their unit, and so are the
flops of gw_sched itself (``u_sched.release_r``, ``u_sched.kill_r``). The 202
cells without a unit are the logic of gw_sched itself (the release and kill
counts and the reset of their flops), which ABC maps into gw_top without a
name prefix.

.. list-table:: Small build per unit, RTL of commit fd66d05 (``make small-sta``, ``units.txt``)
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
   * - gw_acct
     - 15,045
     - 628
     - 1,699.1
     - 625.5
     - 1505.5
     - 100.7
     - 50.5
   * - gw_busy
     - 17,527
     - 517
     - 1,896.2
     - 741.7
     - 1521.1
     - 128.4
     - 62.0
   * - gw_capctl
     - 11,092
     - 381
     - 1,304.1
     - 954.0
     - 1811.9
     - 107.7
     - 49.1
   * - gw_csr
     - 3,911
     - 555
     - 526.2
     - 923.0
     - 1742.0
     - 99.0
     - 49.1
   * - gw_flush
     - 1,540
     - 220
     - 207.6
     - 1603.8
     - 1783.3
     - 113.1
     - 52.9
   * - gw_freelist
     - 5,420
     - 384
     - 656.4
     - 733.9
     - 1708.9
     - 97.6
     - 48.5
   * - gw_rat
     - 15,230
     - 1,566
     - 1,933.8
     - 896.1
     - 1788.0
     - 73.8
     - 36.7
   * - gw_replay
     - 2,403
     - 278
     - 303.1
     - 828.2
     - 1561.7
     - 103.9
     - 50.8
   * - gw_rob
     - 19,959
     - 1,121
     - 2,239.9
     - 640.3
     - 1473.3
     - 99.5
     - 49.4
   * - gw_sched
     - 20,983
     - 1,724
     - 2,622.0
     - 435.4
     - 1376.1
     - 101.1
     - 49.5
   * - gw_tsel
     - 16,756
     - 1,305
     - 1,936.6
     - 887.7
     - 1697.7
     - 101.6
     - 48.0
   * - output ports
     - 0
     - 0
     - 0
     - 866.8
     - 1097.9
     - 144.0
     - 97.3
   * - cells of gw_top itself
     - 202
     - 0
     - 21.9
     - none
     - none
     - none
     - none

A unit's slack is that of the worst path captured in it. The worst hold slack
at both corners is a direct flop-to-flop path inside gw_rat (``ds_nxt`` to
``o_ds``).

The worst path starts at the head sequence number of gw_rob
(``o_head_seq``), which decides a trap at the head. The trap becomes a full
flush in gw_flush, the flush kills the load shadow slots of the thread in
gw_replay and raises the cancel mask, and the cancel mask reaches the
poison lookup of gw_busy and the poison flops of the scheduler wakeup. Of its
2,161 ps, 419 ps are spent in gw_rob, 253 ps in gw_flush, 651 ps in
gw_replay, 541 ps in gw_busy and 297 ps in gw_sched. Six of the ten worst
groups start at the same register.

.. list-table:: Ten worst setup path groups at WC, RTL of commit fd66d05 (``make small-sta``, ``setup_WC.txt``)
   :header-rows: 1

   * - Slack (ps)
     - Logic levels
     - Start point
     - End point
   * - 435.4
     - 44
     - ``u_rob/o_head_seq``
     - ``u_sched.u_ready/u_wakeup/poison_r``
   * - 513.6
     - 43
     - ``u_rob/o_head_seq``
     - ``u_sched.u_ready/u_wakeup/o_ready``
   * - 625.5
     - 40
     - ``u_acct/held_r``
     - ``u_acct/sq_free_r``
   * - 634.8
     - 43
     - ``u_acct/held_r``
     - ``u_acct/lq_free_r``
   * - 640.3
     - 42
     - ``u_rob/o_head_seq``
     - ``u_rob/missed_r``
   * - 733.9
     - 37
     - ``u_acct/held_r``
     - ``u_freelist.u_int/o_pre``
   * - 741.7
     - 36
     - ``u_rob/o_head_seq``
     - ``u_busy/poison_r``
   * - 750.5
     - 35
     - ``u_acct/held_r``
     - ``u_freelist.u_fp/o_pre``
   * - 764.4
     - 39
     - ``u_rob/o_head_seq``
     - ``u_sched.release_r``
   * - 778.9
     - 38
     - ``u_rob/o_head_seq``
     - ``u_sched.u_release/issued_r``

The R1 grant of gw_acct (``held_r``) reaches the free-pool counts of gw_acct
with 625.5 ps of slack and the free-list pre-selection with 733.9 ps. The
port-to-port paths of the register block (``i_paddr`` to ``o_prdata``) have
the worst slack at BC. gw_capctl is that of commit fd66d05, without the bound
candidate of per-thread mode.


Full build
----------

The whole engine is timed on the RTL of commit fd66d05. The unit sizes, the
largest structures and the first synthesis runs below it were measured on the
RTL of commit 9df2d17 (the RTL of b1e6449 differs only in formatting), before
the area and timing changes, and the units as their own tops on commit
1570f38.

Whole engine
~~~~~~~~~~~~

``make synth`` synthesizes the eleven units and gw_top one by one and times
the assembled netlist with OpenSTA. The figures below are of the RTL of commit
fd66d05. The unit netlists were made with ``make synth-unit-UNIT`` from a tree
whose RTL differs from that commit only in one assertion of gw_rob, which
synthesis does not read, and the assembled netlist was timed with ``make
synth-sta``.

.. list-table:: Whole engine before placement, RTL of commit fd66d05 (``make synth``)
   :header-rows: 1

   * - Item
     - Value
   * - Cells
     - 1,073,917
   * - Flops
     - 60,674
   * - Cell area
     - 122,708 um2
   * - Worst setup slack, WC / BC
     - 110.5 ps / 1061.8 ps
   * - Failing setup endpoints, WC / BC
     - 0 / 0
   * - Worst hold slack, WC / BC
     - 73.8 ps / 36.7 ps

.. list-table:: Whole engine per unit, RTL of commit fd66d05 (``make synth``, ``units.txt``)
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
   * - gw_rob
     - 253,368
     - 14,058
     - 28,471
     - 110.5 / 1266.7
     - 99.8 / 49.4
   * - gw_sched
     - 222,445
     - 11,903
     - 26,063
     - 288.0 / 1319.8
     - 96.0 / 47.7
   * - gw_rat
     - 210,674
     - 13,432
     - 23,893
     - 461.6 / 1571.2
     - 73.8 / 36.7
   * - gw_busy
     - 162,654
     - 4,917
     - 17,902
     - 513.7 / 1454.4
     - 126.2 / 61.9
   * - gw_freelist
     - 102,170
     - 9,480
     - 12,392
     - 266.9 / 1470.6
     - 103.5 / 51.5
   * - gw_acct
     - 47,507
     - 1,827
     - 5,235
     - 525.4 / 1380.2
     - 104.8 / 52.9
   * - gw_tsel
     - 41,194
     - 2,874
     - 4,691
     - 624.5 / 1642.2
     - 96.2 / 47.7
   * - gw_capctl
     - 17,398
     - 587
     - 2,064
     - 755.2 / 1712.2
     - 102.6 / 50.5
   * - gw_csr
     - 6,410
     - 893
     - 873
     - 651.5 / 1659.6
     - 99.5 / 49.1
   * - gw_flush
     - 5,542
     - 312
     - 591
     - 1482.9 / 1727.9
     - 110.8 / 54.9
   * - gw_replay
     - 4,555
     - 391
     - 534
     - 573.6 / 1476.4
     - 103.2 / 50.9
   * - output ports
     - 0
     - 0
     - 0
     - 810.3 / 1061.8
     - 144.0 / 97.3

The slack of a unit is that of the worst path ending in it. The units hold
every cell of the netlist, and gw_top itself has none.

.. list-table:: Ten worst setup groups at WC, RTL of commit fd66d05 (``make synth``, ``setup_WC.txt``)
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Levels
   * - ``u_flush/o_restore``
     - ``u_rob/missed_r``
     - 110.5
     - 62
   * - ``u_acct/held_r``
     - ``u_freelist/u_fp.mask_r``
     - 266.9
     - 59
   * - ``u_acct/o_seq_next``
     - ``u_rob/o_pre_row``
     - 268.0
     - 67
   * - ``u_acct/held_r``
     - ``u_freelist/u_int.mask_r``
     - 271.0
     - 60
   * - ``u_acct/o_seq_next``
     - ``u_rob/o_pre_valid``
     - 274.5
     - 74
   * - ``u_flush/o_restore``
     - ``u_sched/u_write.bind_count_r``
     - 288.0
     - 59
   * - ``u_flush/o_restore``
     - ``u_sched/u_ready.u_wakeup.poison_r``
     - 288.7
     - 60
   * - ``u_flush/o_restore``
     - ``u_sched/u_ready.u_wakeup.o_ready``
     - 307.4
     - 58
   * - ``u_acct/held_r``
     - ``u_freelist/u_int.o_pre_valid``
     - 318.6
     - 55
   * - ``u_acct/held_r``
     - ``u_freelist/u_fp.inflight_r``
     - 320.7
     - 56

The whole engine meets setup and hold at both corners before placement, and no
endpoint fails. The worst path runs from the flush restore of gw_flush
(``o_restore``) through gw_replay into the miss marks of gw_rob
(``missed_r``). Of its 2,472 ps, 699 ps are spent in gw_flush, 847 ps in
gw_replay and 926 ps in gw_rob (``setup_WC_paths.rpt``). The R1 grant of
gw_acct (``held_r``) reaches the allocation masks of gw_freelist with 266.9 ps
to spare, and the sequence number of gw_acct (``o_seq_next``) the row
pre-selection of gw_rob with 268.0 ps. The ALU wakeup and select loop of
gw_sched stays in one cycle. At BC the worst setup path runs between two ports
of the engine (``i_paddr`` to ``o_prdata``). The worst hold path at both
corners is the direct ``ds_nxt`` to ``o_ds`` path of gw_rat, with no logic
level between the flops. Wire load is not counted before placement, and the
full build has not been placed.

The engine is about 3.6 times the architecture's estimate of 300,000 cells,
and its flops are above the estimate of 55,000. The excess is in the logic
around the storage: the read and write ports of the tables that every rename
slot, wakeup bus and commit slot reaches in one cycle (see `Largest
structures`_). gw_rob holds the owner and sequence number of its entries in
vectors of their own (``owner_r``, ``seq_r``), and the other fields in an
array of exactly ``ROB_ENTRIES`` words (``fields_r``). Held in one array, the
fields were merged by Yosys into one wide read port and the array rounded up
to 256 words, which built 64 words that no index reaches (4,096 flops).

.. list-table:: Full-build synthesis and timing runs, RTL of commit fd66d05 (``runtime.txt``)
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - ``synth-unit-gw_sched``
     - 6,923 s
     - 4.7 GB
   * - ``synth-unit-gw_rob``
     - 4,672 s
     - 5.4 GB
   * - ``synth-unit-gw_rat``, ``gw_acct``, ``gw_busy``, ``gw_freelist``
     - 1,749, 1,546, 1,474 and 1,355 s
     - 3.6, 1.2, 1.4 and 2.3 GB
   * - ``synth-unit-gw_tsel``, ``gw_capctl``
     - 500 and 264 s
     - 0.9 and 0.4 GB
   * - ``synth-unit-gw_csr``, ``gw_replay``, ``gw_flush``, ``gw_top``
     - 54 to 126 s
     - under 0.2 GB
   * - ``synth-sta``
     - 281 s
     - 4.9 GB

The runs shared the machine with other synthesis and layout runs, so the
times are wall times under load.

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

The table above is of commit 9df2d17. On commit c9abe28 the four largest
units after mapping are gw_sched, gw_rob, gw_rat and gw_busy, and their three
largest structures are below (gw_busy on commit 58bbbbd) (``make unit-sizes UNIT_BUILD=full`` and ``make
unit-structures-UNIT UNIT_BUILD=full``). The fine gates of gw_sched and
gw_busy come from the sections Size of :doc:`units/gw_sched` and
:doc:`units/gw_busy`.

.. list-table:: Largest structures of the four largest units
   :header-rows: 1

   * - Unit (fine gates)
     - Structure
     - Fine gates
     - Reason for the size
   * - gw_sched (284,584)
     - Entry read-out of the six issue ports
     - about 60,000
     - Each port reads the fields its classes use out of 64 entries by a
       one-hot AND-OR, in the select cycle.
   * - gw_sched
     - Age matrix, grants and the store check
     - 44,736
     - One dispatch order for all ports, a 64 by 64 grant per port, and the
       64 store bits of the entry's own thread for every load.
   * - gw_sched
     - Wakeup compare and the woken poison
     - 43,264
     - 1,344 comparators of 9 bits inside the one-cycle ALU loop. Source 2
       watches only the five buses that can carry an FP tag.
   * - gw_rob (203,327)
     - R1 claim of the entries
     - 28,380
     - Each of 192 entries compares its index with the four R1 slots.
   * - gw_rob
     - Ownership lookups of completion reports, miss marks and dispatch
       (``holds``)
     - 23,290
     - 14 reads of valid, owner and sequence number over 192 entries. A
       report of a killed micro-op must be dropped, so each is checked.
   * - gw_rob
     - Completion write
     - 17,240
     - Eight report ports into every entry.
   * - gw_rat (117,548)
     - Checkpoint writes
     - 24,576
     - 16 snapshots of 512 bits, each written from one of the four write
       ports in the cycle a branch in any slot takes it.
   * - gw_rat
     - Checkpoint reads for restore
     - 15,360
     - Two restore ports, each reading one of 16 snapshots in the cycle of
       the restore.
   * - gw_rat
     - Speculative map update at R2
     - 8,112
     - Each of the four threads' maps takes the destinations of the four
       R2 slots of that thread in slot order.
   * - gw_busy (147,144)
     - Table update
     - 88,954
     - Every one of the 448 registers forms its ready bit and 10 poison bits
       from the hits of 12 writers. The merge of the wake-bus poison is
       58,557 of it.
   * - gw_busy
     - Dispatch lookups
     - 51,605
     - 8 reads (4 slots, sources 0 and 1) of 11 bits over 448 registers and
       4 reads of source 2 over the 192 FP registers.
   * - gw_busy
     - Writer decode
     - 1,572
     - 12 tags decoded once to one-hot halves.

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
     - In ABC after 63 minutes, stopped. It takes 115 minutes on the RTL of
       commit fd66d05 (see `Whole engine`_).
     - more than 63 minutes
     - 1.0 GB when stopped

In the hierarchical run Yosys held the whole design and ran the coarse passes
twice, once before the hierarchy was chosen and once after, and it grew to
7.1 GB against 3.9 GB for the flat run. Unit by unit, no process holds more
than one unit.

Timing of the units as their own tops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit netlist of a full-build run of commit 1570f38 (``make synth``, unit
by unit) was timed as its own top with ``make synth-unit-sta-UNIT``. Each port
then carries the quarter-cycle budget of the SDC (651 ps on every input and
output). That budget is pessimistic for an input that is driven by a flop of
the neighbor, which arrives after a clock-to-output of about 100 ps, and
optimistic for an input that the neighbor computes late in the cycle, such as
the R1 slots that gw_acct drives. The whole-engine timing, with every unit in
one netlist, is not part of this section.

.. list-table:: Full build, units as their own tops, commit 1570f38 (``make synth-unit-sta-UNIT``)
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Failing endpoints WC
     - Worst group at WC (levels)
   * - gw_sched
     - 259,599
     - 11,923
     - 30,151
     - -453.3 / 453.5
     - 95.5 / 47.5
     - 56
     - ``i_flush`` to ``o_release`` (48)
   * - gw_rob
     - 247,626
     - 13,962
     - 28,295
     - -297.1 / 861.8
     - 101.5 / 49.9
     - 1,304
     - ``i_seq_next`` to ``o_pre_valid`` (65)
   * - gw_rat
     - 207,310
     - 13,432
     - 23,921
     - 987.3 / 1152.2
     - 73.8 / 36.7
     - 0
     - ``i_flush`` to ``o_ds_kill`` (7)
   * - gw_busy
     - 199,361
     - 4,917
     - 20,690
     - 731.1 / 1022.4
     - 162.8 / 81.4
     - 0
     - ``i_ds`` to ``o_src_poison`` (20)
   * - gw_freelist
     - 131,556
     - 9,480
     - 14,635
     - 493.2 / 1235.5
     - 105.8 / 52.0
     - 0
     - ``i_flush`` to ``u_int.o_pre`` (37)
   * - gw_acct
     - 45,382
     - 1,827
     - 4,905
     - -951.9 / 228.7
     - 112.6 / 55.1
     - 1,802
     - ``i_head_uop`` to ``o_r1`` (51)
   * - gw_tsel
     - 40,046
     - 2,874
     - 4,507
     - 1189.9 / 1250.2
     - 98.6 / 48.8
     - 0
     - ``i_flush_pend`` to ``o_fetch_gate`` (3)
   * - gw_capctl
     - 16,107
     - 537
     - 1,926
     - 172.1 / 1088.2
     - 101.2 / 49.8
     - 0
     - ``i_commit`` to ``trial_level_r`` (50)
   * - gw_csr
     - 6,410
     - 893
     - 873
     - 810.3 / 1061.8
     - 99.5 / 49.1
     - 0
     - ``i_paddr`` to ``o_prdata`` (11)
   * - gw_flush
     - 5,707
     - 308
     - 636
     - 617.4 / 970.4
     - 107.1 / 52.4
     - 0
     - ``i_ckpt_seq`` to ``o_flush_port`` (23)
   * - gw_replay
     - 4,555
     - 391
     - 534
     - 452.9 / 888.1
     - 103.2 / 50.9
     - 0
     - ``i_flush`` to ``o_miss`` (26)

The two failing groups of gw_sched run from port to port (``i_flush`` to
``o_release`` and ``o_kill``), so they are charged two quarter-cycle budgets
here. The worst path from a flop of gw_sched to a flop of gw_sched has 511.6 ps.

Three units fail as their own tops. Which of their paths also fail in the
engine follows from where their inputs come from.

* gw_rob. Every failing group starts at ``i_seq_next``, the sequence number
  register of gw_acct (``seq_alloc_r``). Its paths run through the commit
  decision into the entry valid bits, the row pre-selection and the commit
  read-out. With the register's clock-to-output in place of the input budget
  they have about 240 ps of slack, and the worst path from a flop of gw_rob
  to a flop of gw_rob has 239.3 ps (an OpenSTA query on the same netlist). These paths do not fail in the engine.
  The R1 slots, on the other hand, reached the pre-selection flops 1,049 ps
  after their arrival, which did not fail against the budget but does in the
  engine (next item).
* gw_acct. The R1 grant, from the rename queue heads (``i_head_uop``, flops
  of gw_tsel) to the R1 slots (``o_r1``), takes 2,254 ps inside the unit.
  After the clock-to-output of gw_tsel it leaves about 250 ps in the cycle
  for every unit that registers an R1 slot. The R1 paths into the checkpoint
  table of gw_acct itself fail in the engine by about 30 ps, and those into
  gw_rat, gw_freelist and gw_rob (before the change below) by about 350,
  700 and 800 ps. The grant into ``o_take`` takes 1,763 ps, and with
  the 580 ps that gw_tsel needs behind ``i_take`` that path has about 130 ps
  of slack in the engine. These figures are estimates from the unit runs.

The other units pass as their own tops. The worst group of gw_capctl starts
at the commit apply register of gw_rob, so it gains in the engine, and that of
gw_csr at the APB inputs, which keep their budget at the engine's ports. The
worst group of
gw_replay runs from ``i_flush`` through the unit to ``o_miss``, which gw_rob
registers after another 990 ps, so that path depends on how early the flush
decision of gw_flush is ready in the engine.


R1 grant and free-list update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The R1 grant of ``gw_acct_share`` and the R1 side of ``gw_freelist_file``
were restructured in commit 0a13714 (see the unit documents for the
structure). Both units were synthesized again at full size
(``make synth-unit-UNIT``) and timed as their own tops
(``make synth-unit-sta-UNIT``). The arrival behind a group of input ports
was taken with ``make synth-unit-paths-UNIT PATH_FROM=...``, which sets the
input budget of those ports to zero, so the arrival is the delay through the
unit from a port driven by a flop. The figures before the change are from
the same queries on the unit netlists of the whole-engine run of commit
c9abe28.

.. list-table:: R1 paths before and after commit 0a13714 (``make synth-unit-paths-UNIT``, WC)
   :header-rows: 1

   * - Unit
     - From
     - To
     - Before (ps, levels)
     - After (ps, levels)
   * - gw_acct
     - ``i_head_uop``
     - ``o_r1``
     - 2,146, 52
     - 1,528, 36
   * - gw_acct
     - ``i_head_uop``
     - ``o_take``
     - 1,721, 46
     - 1,330, 30
   * - gw_acct
     - ``i_head_uop``
     - ``u_ckpt.o_live``
     - 2,503, 70
     - 1,786, 47
   * - gw_freelist
     - ``i_r1``
     - ``u_int.o_pre_valid``
     - 1,238, 27
     - 707, 19
   * - gw_freelist
     - ``i_r1``
     - ``u_int.o_pre``
     - 1,232, 28
     - 697, 19
   * - gw_freelist
     - ``i_r1``
     - ``u_fp.o_pre``
     - 1,032, 24
     - 703, 19
   * - gw_freelist
     - ``i_r1``
     - ``u_int.mask_r``
     - 672, 15
     - 819, 20
   * - gw_freelist
     - ``i_r1``
     - ``u_fp.inflight_r``
     - 659, 16
     - 840, 19

.. list-table:: Units as their own tops after commit 0a13714 (``make synth-unit-sta-UNIT``)
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC (ps)
     - Failing endpoints WC
     - Worst group at WC (levels)
   * - gw_acct
     - 47,621
     - 5,232
     - -269.3
     - 453
     - ``i_miss_cap`` to ``o_r1`` (41)
   * - gw_freelist
     - 102,170
     - 12,392
     - 647.3
     - 0
     - ``i_commit`` to ``u_fp.o_pre`` (34)

Before the change gw_acct had 46,361 cells and gw_freelist 130,237 cells
and 14,480 um2. The grant reaches the R1 slots about 620 ps and ``o_take``
about 390 ps earlier. The worst group of gw_acct as a unit top now starts at
the miss caps (``i_miss_cap``), which pass the port budget of a quarter cycle
on each side of the unit, and in the engine this input is a flop of
gw_capctl. The pre-selection is now about 530 ps closer to the R1 slots. The allocation
masks and in-flight vectors are about 150 ps further from them, because every
taken-entry bit now drives a whole register vector through a buffer tree,
where the decoded register number of a slot did before. Keeping registered
one-hot copies of the offers would not shorten this, since the offers are
already decoded from flops off the R1 path. In the whole engine (`Whole
engine`_) the grant into the allocation masks is the second worst group, with
266.9 ps of slack.

The new grant was checked against the old one with a Yosys SAT proof of a
wrapper that drives both versions of ``gw_acct_share`` from the same inputs
and compares every output except the new ``offer`` field, for every input
with a legal thread order (a permutation). The proof passed in the small and
the full build. The wrapper is not part of the tree.

On the free-list testbench (``make test-rename``, ``gw_freelist_tb`` full
build, seed 1, 18,743 cycles) the simulation time fell from 32.0 s to 6.1 s
of CPU time, mostly from writing the per-register loops as vector
expressions.


Area changes after the full-build measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the whole-engine run of commit 1570f38, six units were made smaller.
Each figure comes from the unit synthesized alone by Yosys at full size, with
the command given in the unit's section, before and after the change. The
present whole engine is in `Whole engine`_.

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
   * - ``gw_busy``
     - Each table writer decoded once, every register's next state formed in
       one level from its hits (``make unit-sizes UNIT_BUILD=full``,
       ``make synth-unit-gw_busy``)
     - 249,074 fine gates, 199,361 cells, 20,690 um2
     - 158,939 fine gates, 183,730 cells, 20,159 um2
   * - ``gw_sched``
     - Each port reads out only the fields its classes use, source 2 is
       compared only against the buses that can carry an FP tag, and a
       dispatch group is written in slot order, so the age matrix compares
       no slots
     - 328,262 fine gates, 11,923 flop bits
     - 284,584 fine gates, 11,775 flop bits

``gw_acct`` grew from 38,079 to 41,220 cells, because it now offers four free
checkpoints per cycle. The ``gw_busy`` row is mapped to ASAP7, while an
earlier generic-gate count had favored the chained writes (see
:doc:`units/gw_busy`).

Changes to the RTL for timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Earlier runs of the whole engine failed at WC, and each failing group was
taken back to the RTL. On commit 1570f38, 28,506 endpoints failed, every one
reached from the mispredict capture flops of gw_flush through the flush
decision into the R1 grant of gw_acct (worst -1521.3 ps, 105 logic levels).
On commit c9abe28 the flush no longer reached the R1 grant, and two groups
still failed: the release of a flushed thread's scheduler entries into the
scheduler occupancy of gw_acct (-1033.8 ps, 93 levels), and the R1 grant from
the rename queue heads of gw_tsel into the free-list pre-selection
(-839.6 ps, 77 levels). The release count of gw_sched was then registered,
and the R1 grant restructured (`R1 grant and free-list update`_).

Two further paths were restructured. Neither adds a pipeline stage, so the
rename, dispatch and mispredict latencies are unchanged.

.. list-table:: Timing changes
   :header-rows: 1

   * - Unit
     - Change
     - Reason
   * - gw_flush
     - The owner and sequence number of the checkpoint named by a resolution,
       and the order of the two resolutions, are compared in the cycle the
       resolution arrives and registered (``match_r``, ``beaten_r``). The
       flush cycle reads only the valid bit of the checkpoint.
     - Every failing path of the small build started at the mispredict
       registers and spent 590 ps in gw_flush before the flush valid left
       the unit. The flush valid drives every entry of the ROB, the
       scheduler and the free-list masks, so its depth counts on every flush
       path of the full build too.
   * - gw_rob
     - Rows on offer to R1 are searched among the entries that are free after
       the cycle's commits and flushes and not on offer. An offer that R1
       leaves stays on offer, so only the check of two offers per bank
       against the claims follows the R1 slots.
     - The R1 slots from gw_acct arrive late in the cycle (see above), and
       the search for free rows behind the claims took 1,049 ps of the
       full build from R1 to the offer flops.

The owner and sequence number of a checkpoint cannot change between the two
cycles of a mispredict, because a checkpoint is written again only after it
was freed, and a free reaches the checkpoint pre-selection a cycle later. The
assertion ``a_live_as_table`` checks the registered compare against the
whole table in the flush cycle in every simulation.

The changes were checked with the runs below. The full-build tests ran on one
binary that holds both changes.

.. list-table:: Checks of the timing changes
   :header-rows: 1

   * - Run
     - Result
   * - ``make test-top-small``, after each change
     - 12 passed, 93,974 cycles over 3 seeds
   * - ``make test-top-smoke``
     - 3 passed, 5,482 cycles over 2 seeds
   * - ``make test-top-random``
     - 22 passed, 1,056,051 cycles over 22 seeds
   * - ``make test-top-measure-known``
     - unchanged: mispredict to first new-path R1 at most 4 cycles (mean 3.00
       to 3.01 over 653 mispredicts), no slot lost by other threads, 4.000
       renames per cycle with four threads, 3.967 with one (known miss)
   * - ``make lint``, ``make elab``
     - passed
   * - ``dv/mutants/run.sh`` on M21 (gw_flush), M02 and M04 (gw_rob)
     - all three killed by ``test-top-small``

Source 2 of gw_busy
~~~~~~~~~~~~~~~~~~~

Source 2 of each dispatch slot reads the FP table alone, because the
interface allows only an FP register there, and ``a_source2_fp`` checks that
rule in simulation. A variant that also took the allocation write off the
poison flops was measured (commit 58bbbbd, 158,684 cells with ``make
synth-unit-gw_busy``), but it was not kept: it let a newly allocated register
hold stale poison for a cycle and narrowed ``a_poison_live`` to ready
registers, and the faster R1 grant left the allocation path with ample slack
anyway. The present gw_busy has 162,654 cells in the whole engine (``make
synth``, `Whole engine`_), against 183,730 before the change.

.. list-table:: gw_busy alone, full build, fine gates
   :header-rows: 1

   * - Structure (``make unit-sizes UNIT_BUILD=full SIZE_UNITS=gw_busy``)
     - Commit c9abe28
     - Commit 58bbbbd
   * - Whole unit
     - 158,939
     - 147,144
   * - Dispatch lookups
     - 62,942
     - 51,605

The fine gates of commit 58bbbbd include the allocation variant, which
changed the table update by less than 500 fine gates (89,400 to 88,954).
The present gw_busy has 147,591 fine gates (commit 8a5dd54, same target).

Layout of the small build
-------------------------

``make unit-sizes`` gives the generic gate count of every unit. The small
build as a whole maps to 128,871 ASAP7 cells (8,645 flops, 15,248 um2) on
commit 665b9e4, from the flow's synthesis step (``make gate-netlist``). Layout
to detailed route is therefore run per unit. Each unit is the top of its own
run, with its ports as pins, the same configuration and the same SDC, so
every boundary of a unit is timed against its port budgets (see `Port
budgets`_).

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

Every unit is laid out with ``make pnr-unit-UNIT`` and checked with ``make -o
pnr-unit-UNIT pnr-check PNR_UNITS=UNIT``. The ``-o`` marks the flow target as
made, because the flow synthesizes a unit again whenever a file of the build
list or the SDC is newer than its results. Slacks are measured after
extraction from the routed wires, with propagated clocks. Cells after route
include clock buffers, hold buffers and tap cells, and exclude fillers. Run
time is the wall time of the whole flow at two threads, with up to four unit
layouts, a placement of the whole engine and several C++ compiles sharing the
eight cores of the machine (a load of about 20). Peak memory is that of the
largest step.

The flow is called with ``-j1`` from ``syn/rules.mk``. Its copy rules for the
SDCs of floorplan and global route name files that a step writes on the side
and that have no rule of their own. Under a parallel make such as ``make -j3
pnr-units`` every run in a fresh run directory therefore stopped at once, with
no rule to make ``2_1_floorplan.sdc``. The units are still laid out in
parallel, one serial flow call each.

.. list-table:: gw_csr, commit 86c31cd (``make pnr-unit-gw_csr``, ``make -o pnr-unit-gw_csr pnr-check PNR_UNITS=gw_csr``)
   :header-rows: 1

   * - Item
     - Result
   * - Cells after synthesis
     - 3,866
   * - Cells after route
     - 4,214
   * - Cell area after route
     - 569.2 um2
   * - Setup slack, WC / BC
     - 293.0 / 725.1 ps
   * - Hold slack, WC / BC
     - 110.2 / 54.2 ps
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0 of 4,397
   * - Run time, peak memory
     - 4,371 s, 3.4 GB
   * - ``make pnr-check``
     - pass

gw_csr passes every check. Its worst setup path at WC runs from ``i_paddr``
to ``o_prdata``, between two ports of the engine, and its worst hold path at BC
is the stall counter (``stall_count_r``).

.. list-table:: gw_replay, commit 86c31cd (``make pnr-unit-gw_replay``, ``make -o pnr-unit-gw_replay pnr-check PNR_UNITS=gw_replay``)
   :header-rows: 1

   * - Item
     - Result
   * - Cells after synthesis
     - 2,464
   * - Cells after route
     - 2,479
   * - Cell area after route
     - 323.3 um2
   * - Setup slack, WC / BC
     - 119.9 / 490.6 ps
   * - Hold slack, WC / BC
     - 104.1 / 51.5 ps
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0 of 2,538
   * - Run time, peak memory
     - 1,777 s, 1.7 GB
   * - ``make pnr-check``
     - pass

gw_replay passes every check. Its worst setup path at WC runs through the unit
from ``i_flush`` to ``o_cancel_mask`` and is charged the wire allowance twice.
Its worst hold path at BC is a bit of the shadow register (``shadow_r``).

.. list-table:: gw_flush, commit cebc706 (``make pnr-unit-gw_flush``, ``make -o pnr-unit-gw_flush pnr-check PNR_UNITS=gw_flush``)
   :header-rows: 1

   * - Item
     - Result
   * - Cells after synthesis
     - 1,546
   * - Cells after route
     - 2,036
   * - Cell area after route
     - 250.9 um2
   * - Setup slack, WC / BC
     - 89.1 / 251.0 ps
   * - Hold slack, WC / BC
     - 100.7 / 50.4 ps
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0 of 2,428
   * - Run time, peak memory
     - 1,291 s, 1.7 GB
   * - ``make pnr-check``
     - pass

gw_flush passes every check. Its worst setup path at WC runs through the unit
from ``i_rob_head_valid`` to ``o_flush``, and its worst hold path at BC ends
at the park register ``park_seen_r``. Commit cebc706 has the RTL, the
configuration and the SDC of commit fd66d05.

.. list-table:: gw_capctl, commit cebc706 (``make pnr-unit-gw_capctl``, ``make -o pnr-unit-gw_capctl pnr-check PNR_UNITS=gw_capctl``)
   :header-rows: 1

   * - Item
     - Result
   * - Cells after synthesis
     - 10,971
   * - Cells after route
     - 10,968
   * - Cell area after route
     - 1,328.0 um2
   * - Setup slack, WC / BC
     - 483.7 / 618.6 ps
   * - Hold slack, WC / BC
     - 109.0 / 50.3 ps
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0 of 11,251
   * - Run time, peak memory
     - 3,518 s, 3.9 GB
   * - ``make pnr-check``
     - pass

gw_capctl passes every check. Its worst setup path at WC runs from the flop
``o_miss_cap`` to its output port.

The layouts of the other units did not finish, and their state is given under
`Not run`_.

Whole engine placed
-------------------

``make small-place`` takes the small build as one block, with its units kept
as modules, through the flow's placement step (global placement, resizing
with ``repair_design`` and detailed placement), from the same configuration
and SDC. ``make small-place-sta`` then times it in OpenROAD at WC and BC with
parasitics estimated from the placement (``estimate_parasitics
-placement``). Clocks are still ideal, and the reset is buffered and timed
with the quarter-cycle input delay of the engine port. The figures below are
of the RTL and SDC of commit fd66d05, the same netlist as in `Small build`_.

.. list-table:: Whole small engine after placement, RTL of commit fd66d05 (``make small-place``, ``make small-place-sta``)
   :header-rows: 1

   * - Item
     - Value
   * - Cells, flops, cell area
     - 120,567, 8,497, 14,654 um2
   * - Worst setup slack, WC / BC
     - -38.2 ps / 873.3 ps
   * - Failing setup endpoints, WC / BC
     - 60 / 0
   * - Worst hold slack, WC / BC
     - 73.9 ps / 36.7 ps
   * - Worst setup slack from a flop, WC
     - 195.4 ps
   * - Run time, peak memory
     - 6,421 s and 2.1 GB for the flow (synthesis 1,049 s, floorplan 641 s,
       global placement 3,164 s, resizing 819 s, detailed placement 690 s),
       301 s and 1.5 GB for the timing

.. list-table:: Whole small engine after placement per unit (``make small-place-sta``, ``units.txt``)
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
   * - gw_acct
     - 13,542
     - 628
     - 1,591.9
     - 5.0
     - 987.7
     - 112.8
     - 55.6
   * - gw_busy
     - 15,709
     - 517
     - 1,767.1
     - 46.3
     - 975.0
     - 132.5
     - 64.2
   * - gw_capctl
     - 10,739
     - 381
     - 1,277.3
     - -11.1
     - 948.0
     - 109.8
     - 49.9
   * - gw_csr
     - 3,709
     - 555
     - 511.0
     - 120.6
     - 1025.6
     - 101.4
     - 50.0
   * - gw_flush
     - 1,370
     - 220
     - 195.7
     - 1271.9
     - 1574.5
     - 117.5
     - 53.9
   * - gw_freelist
     - 5,124
     - 384
     - 634.6
     - -38.2
     - 952.5
     - 99.5
     - 49.3
   * - gw_rat
     - 13,765
     - 1,402
     - 1,789.1
     - 54.8
     - 995.8
     - 73.9
     - 36.7
   * - gw_replay
     - 2,212
     - 268
     - 285.4
     - 343.6
     - 1119.9
     - 104.9
     - 51.4
   * - gw_rob
     - 18,102
     - 1,121
     - 2,109.2
     - 36.3
     - 956.8
     - 104.7
     - 51.5
   * - gw_sched
     - 18,907
     - 1,716
     - 2,472.7
     - 63.7
     - 988.3
     - 101.8
     - 49.8
   * - gw_tsel
     - 14,438
     - 1,305
     - 1,782.4
     - -15.6
     - 940.4
     - 109.7
     - 54.0
   * - output ports
     - 0
     - 0
     - 0.0
     - 377.6
     - 873.3
     - 173.6
     - 110.8
   * - cells of gw_top itself
     - 2,950
     - 0
     - 237.9
     - none
     - none
     - none
     - none

The cells of gw_top itself are the port buffers, the buffers that placement
and resizing inserted between units, and the logic of gw_sched itself.
Timing-driven global placement removes the 15,829 buffers of synthesis and
inserts about 6,100 of its own, so the engine has 9,501 cells fewer than its
synthesized netlist.

Setup fails at WC on 60 endpoints, and every failing path starts at the reset
port ``i_rst_n``. gw_flush gates its flush, flush-pending, restore, trap and
parked outputs with ``i_rst_n``, and gw_rob its commit valids, so the reset,
which arrives 651 ps into the cycle, runs on from those outputs like a flush
or a commit. The worst path leaves gw_flush on ``o_flush_pend[1]`` at 996 ps,
passes the head selection of gw_tsel and the R1 grant of gw_acct, and ends in
the pre-selection of the FP free list. The paths into the rename queue of
gw_tsel take the same route. The path into the trial level of gw_capctl
leaves gw_rob on a commit valid (``o_commit``) at 920 ps and runs through the
commit count of gw_capctl (an OpenROAD query on the same database).

.. list-table:: Failing setup path groups at WC (``make small-place-sta``, ``setup_WC.txt``)
   :header-rows: 1

   * - Slack (ps)
     - Logic levels
     - Failing endpoints
     - Start point
     - End point
   * - -38.2
     - 29
     - 7
     - ``i_rst_n``
     - ``u_freelist.u_fp/o_pre[*]``
   * - -15.6
     - 27
     - 48
     - ``i_rst_n``
     - ``u_tsel/rq_uop_r[*]``
   * - -11.1
     - 30
     - 3
     - ``i_rst_n``
     - ``u_capctl/trial_level_r[*]``
   * - -2.9
     - 28
     - 1
     - ``i_rst_n``
     - ``u_freelist.u_fp/o_pre_valid[*]``
   * - -0.2
     - 26
     - 1
     - ``i_rst_n``
     - ``u_tsel/o_head_uop[*]``

The paths that start at a flop pass. Against the synthesized netlist
(`Small build`_) they lose about 240 ps of setup slack at WC and 225 ps at
BC to the wires, and hold is unchanged.

.. list-table:: Worst setup path groups from a flop at WC (``make small-place-sta``, ``setup_WC_registers.txt``)
   :header-rows: 1

   * - Slack (ps)
     - Logic levels
     - Start point
     - End point
   * - 195.4
     - 35
     - ``u_flush/o_restore[*]``
     - ``u_sched.u_ready/u_wakeup/poison_r[*]``
   * - 215.3
     - 36
     - ``u_flush/o_restore[*]``
     - ``u_sched.u_ready/u_wakeup/o_ready[*]``
   * - 269.4
     - 33
     - ``u_acct/held_r[*]``
     - ``u_freelist.u_fp/o_pre[*]``
   * - 295.7
     - 28
     - ``u_acct/held_r[*]``
     - ``u_tsel/rq_uop_r[*]``
   * - 297.0
     - 26
     - ``u_acct/held_r[*]``
     - ``u_rob/fields_r[*][*]``
   * - 299.4
     - 33
     - ``u_acct/held_r[*]``
     - ``u_acct/sq_free_r[*]``
   * - 304.6
     - 32
     - ``u_acct/held_r[*]``
     - ``u_freelist.u_fp/o_pre_valid[*]``
   * - 306.0
     - 28
     - ``u_acct/held_r[*]``
     - ``u_tsel/o_head_uop[*]``

The flush restore of gw_flush (``o_restore``) leads the flop-to-flop paths.
It passes through the flush decision, the cancel mask of gw_replay and the
poison lookup of gw_busy into the wakeup of gw_sched (195.4 ps). The R1 grant
of gw_acct (``held_r``) follows, with 269.4 ps into the FP free list. The
worst hold path is the direct ``ds_nxt`` to ``o_ds`` path of gw_rat (36.7 ps
at BC).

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

On the RTL of commit fd66d05 (``make gate-reset``, on the netlist of ``make
small-place``) every phase passes, with 195 checks and no error. The
testbench was compiled in Icarus in 34 s and ran in 30 s.

The four head entries of each rename queue in gw_tsel are reset, because
without that reset the gate simulation stays unknown where the logic is not.
On commit 665b9e4, before the reset was added, the park phase failed with 2
errors in 195 checks. ``o_parked[0]`` was unknown in the first cycle of the
park request, so thread 0 was never seen parked. The unknown value started in
the R1 grant of gw_acct. From reset on, while ``o_take`` was known to be zero,
some bits of ``o_used`` and one checkpoint write valid of ``gw_acct_share``
were unknown, because the rename queue heads held data that was not reset and
the mapped gates do not mask it. ``o_used`` is selected by the take length
alone, so every binary value of those flops gives zero, and the unknown is a
pessimism of the gate simulation rather than a state the logic can reach. It
still entered the free pool counts (``lq_free_r``, ``sq_free_r``,
``sched_free_r``), the occupancy and the checkpoint pre-selection of gw_acct
at the first clock edge after reset, and from there the empty flag of the
thread that a park waits for.

Gate-level top-level test
-------------------------

``make gate-top`` runs the top-level harness of :doc:`verification_top` on
the synthesized netlist of the small build, the netlist that ``make
small-sta`` and ``make gate-reset`` also read. The platform's cell models are
built from UDPs and specify blocks, which Verilator does not accept, so
``syn/gate_models.py`` writes a model of every cell type that the netlist
instantiates into the run folder. An output pin takes its Liberty
``function``, an ``ff`` group becomes a clocked process with its
``next_state``, ``clear`` and ``preset``, and a ``latch`` group becomes a
latch. Cells described by a ``statetable`` (the clock gate ``ICGx1``) are not
modelled, and the generator stops if a netlist uses one. The small build of
commit fd66d05 uses 69 cell types, and its only flop is
``DFFHQx4_ASAP7_75t_R``.

The generated models were compared once with the platform models in Icarus,
outside the make targets, for all 192 RVT cells of the five libraries other
than the clock gate: every input combination of each combinational cell and
400 random half-cycles of each sequential cell, 16,927 known reference values
and no difference.

The testbench ``dv/tb/gw_tb_top.sv`` is built with ``GW_GATE`` defined, and
only ``gw_pkg`` is read from ``rtl/``, for the types and sizes of the harness.
The ports of the netlist are flat vectors with the bit order of the packed
structures, and they are connected by name. The every-cycle checks read eight
vectors inside ``gw_top``. The netlist splits those nets into single bits, so
the gate build reads the same values from the ports of the units that drive
them.

.. list-table:: Internal vectors read by the testbench
   :header-rows: 1

   * - Testbench port
     - RTL net in ``gw_top``
     - Netlist port
   * - ``o_r1_slot``
     - ``r1_slot``
     - ``u_acct.o_r1``
   * - ``o_int_free``, ``o_fp_free``
     - ``int_free``, ``fp_free``
     - ``u_freelist.u_int.o_free``, ``u_freelist.u_fp.o_free``
   * - ``o_int_mapped``, ``o_fp_mapped``
     - ``int_mapped``, ``fp_mapped``
     - ``u_rat.o_int_mapped``, ``u_rat.o_fp_mapped``
   * - ``o_occ``, ``o_stall``
     - ``occ``, ``stall``
     - ``u_acct.o_occ``, ``u_acct.o_stall``
   * - ``o_level``
     - ``level``
     - ``u_capctl.o_level``

Every check of the harness and of the reference model runs as on the RTL,
except the register ownership check. ``o_int_mapped`` and ``o_fp_mapped`` of
gw_rat are tied to zero when ``SYNTHESIS`` is defined, because only
assertions read them, so that check (every register exactly one of free,
committed-mapped or a live destination) is turned off in the gate build with
``--skip-check ownership``. With it on, every run fails in its second cycle
on register 0, which is then neither free nor mapped. The known-failing list
of the RTL runs is not read, so any failing run fails the target. The
assertions inside the RTL modules are not part of the netlist and are not
checked. Verilator simulates two-state logic, so flops without a reset start
from random values and unknown values are not seen. The reset from unknown
state is checked by ``make gate-reset``.

.. list-table:: Gate-level top-level runs, RTL and harness of commit fd66d05 (``make gate-top``)
   :header-rows: 1

   * - Item
     - Result
   * - Runs
     - the twelve runs of ``make test-top-small`` (``GATE_RUNS``), 12 of 12
       pass, 93,779 cycles. Every run ends on the same cycle, with the same
       counts of commits, issues, replays and events, as on the RTL (``make
       test-top-small`` on the same commit).
   * - Events in ``stress`` 1
     - 100 mispredicts, 21 traps, 10 parks, 117 misses, 146 bank conflicts
       and 220 replays
   * - Simulation speed
     - 1,663 cycles per second of run time at two runs at a time, against
       2,615 for the RTL model at eight (``make test-top-small``), so the
       netlist runs about 1.6 times slower
   * - Model build
     - 595 s and 2.3 GB in Verilator, 2,090 s for the C++ compile at two
       jobs

Not run
-------

The following were not run, or did not finish, in the time available:

* Layout of gw_sched, gw_rob, gw_busy, gw_freelist, gw_acct and gw_tsel on
  commit 86c31cd. gw_sched ended the first pass of detailed route with 9,573
  violations and gw_rob was in its second pass after 2.8 hours of flow, when
  both were stopped to give the memory to other runs. gw_busy was stopped in
  its first pass, and gw_freelist, gw_acct and gw_tsel did not start. After global route
  the worst setup slack at WC was +150.6 ps in gw_sched (``i_clear_mask`` to
  ``o_load_sel``), +33.5 ps in gw_rob (from the flop ``o_head_seq`` to
  ``o_head_valid``) and +9.0 ps in gw_busy (``i_cancel_mask`` to
  ``o_src_poison``, eight logic levels through the unit) (``5_global_route.rpt``).
  The launch clock of the gw_rob path reaches its flop 185 ps after the
  clock edge, through the clock tree of the unit, while the output budget is
  required against the ideal edge. An output driven from a flop is therefore
  charged the insertion delay of the unit's clock tree.
* Detailed route of gw_rat on commit 86c31cd. The out-of-memory killer of the
  kernel stopped it at 3.5 GB, a fifth of the way through its first pass,
  while other runs held the rest of the 24 GB. Started again from the global
  route, with its out-of-memory score raised so that the other layouts were
  kept, it was stopped the same way after 18 minutes at 1.6 GB. After global
  route its worst setup slack at WC was +438.7 ps (``i_flush`` to ``o_ds``).
* Routing of the small build as one block, because at about 121,000 cells it
  is three times the 40,000-cell limit. It is placed and timed
  (`Whole engine placed`_).
* The port budgets of the present RTL in ``syn/constraint.sdc``. They are
  derived (`Budgets of the present RTL`_) but not copied into the SDC,
  because a change to the SDC lays out every unit again.
* The reset check on a routed netlist. The small build is not laid out as a
  whole, so the check runs on its synthesized netlist. ``make pnr-check``
  writes the routed netlist of each unit (``5_route.v``), and that of
  gw_flush elaborates in Icarus with the same cell models.
* The gate-level runs on a routed netlist, for the same reason as the reset
  check.
