gw_sched
========

``gw_sched`` is the unified scheduler. It holds ``SCHED_ENTRIES`` micro-ops
between dispatch and release, binds each one to an issue port when it is
written, and selects on each port the oldest ready micro-op, which appears on
the port in the next cycle. It drives one wakeup bus per port and compares every
waiting source with those six buses and the two late buses.

==========================================================  ======================================================
Port                                                        Use
==========================================================  ======================================================
``i_ds``, ``i_src_ready``, ``i_src_poison``                 DS slots and their source state from ``gw_busy``
``o_iss_valid``, ``o_iss``                                  issue ports
``i_div_busy``, ``i_fdiv_busy``                             unit busy of :doc:`../interface`
``o_wake_valid``, ``o_wake_tag``, ``o_wake_poison``         scheduled buses, raw
``i_late_valid``, ``i_late``                                late buses
``i_phase``                                                 shadow slot phase of ``gw_replay``
``o_load_sel_valid``, ``o_load_sel_entry``, ``o_load_sel``  load selected on P3 (index 0) or P4 (index 1)
``i_clear_mask``, ``i_cancel_mask``                         masks of this cycle
``i_load_release_*``, ``i_load_retry_*``                    status outcome of a load's entry
``i_flush``                                                 flush commands
``o_release[t]``, ``o_kill[t]``                             entries of thread t released or killed in the previous
                                                            cycle
``i_slot_live``                                             read by the assertions only
==========================================================  ======================================================

The unit is split into ``gw_sched_write`` (entry choice, binding),
``gw_sched_ready`` with ``gw_sched_wakeup`` (source state, requests),
``gw_sched_select`` with ``gw_sched_age`` and ``gw_sched_delay`` (pickers,
broadcast, issue) and ``gw_sched_release``. An entry is waiting when it is valid
and not issued. Entry contents, poison and age bits are not reset, because they
are written at dispatch before use.

Dispatch and port binding
-------------------------

Every valid ``i_ds`` slot with ``needs_sched`` is written at the end of DS,
unless its thread is flushed in the same cycle. A written slot with b written
slots below it and a above takes the (b+1)-th lowest free entry when b is at
most a, and otherwise the (a+1)-th highest. The entries of one cycle therefore
rise with the slot number, which is their age order, so the age matrix sets the
pairs written together without comparing slots. An entry released in a cycle is
free from the next, and the credits of ``gw_acct`` guarantee room. Sources are
written with ``i_src_ready`` and ``i_src_poison`` as given, because ``gw_busy``
has already applied the cycle's broadcasts, clears and cancels. A source with
``src_valid`` low is written ready with no poison.

A slot is bound to the legal port of its class (``class_ports``) with the fewest
waiting entries, ties going to the lower port. The counts are held in
``bind_count_r``, the waiting entries of the previous cycle plus the slots bound
in it, so entries that leave in the previous cycle are still counted. Within a
group the slots of one class are spread exactly as binding them one after
another would spread them, while slots of different classes do not see each
other's binds (a branch and an ALU micro-op of one group can both take P0).

Select and broadcast
--------------------

An entry requests its port when all of these hold, each from a register:

* it is waiting and bound to the port, and its three sources are ready,
* its broadcast cycle is free on the port (for a micro-op with a destination
  other than DIV, FDIV and STORE),
* for DIV or FDIV, the registered unit busy is low and no DIV or FDIV was
  selected on the port in the previous two cycles,
* for a load, no older store of its thread holds a valid entry.

Each picker grants the oldest request of its port, in dispatch order.

===========  ==========  ===========================  ===============================
Class        Port        Broadcast on the port's bus  Dependent selectable
===========  ==========  ===========================  ===============================
ALU, BRANCH  P0, P1, P2  S                            S+1
MUL          P2          S+2                          S+3
LOAD         P3, P4      S+3, speculative             S+4
FPU          P5          S+3                          S+4
DIV, FDIV    P2, P5      never (late bus 1)           one cycle after the late report
STORE        P4          never
===========  ==========  ===========================  ===============================

S is the select cycle. ALU and branch tags go onto the bus straight from the
picker. A micro-op with delay d is written into stage d-1 of its port's delay
line (two stages on P2, three on P3 to P5) at the end of S and reaches stage 0
in S+d. The valid bit of stage d reserves the bus d cycles ahead, so a MUL
selected on P2 in cycle n blocks P2's ALU and branch requests in n+2.

The broadcast poison is the union of the source poison as held at the start of
S, and a load adds the bit of its own slot, ``5 l + i_phase`` of cycle S (l = 0
for P3, 1 for P4). The late buses wake with no poison. A source woken by several
buses in one cycle takes the union. Source 2, always an FP register, compares
only with P3, P4, P5 and the late buses, so P0 to P2 drive the FP bit of their
tag as zero and the FP bit of source 2 is not stored.

``o_wake_*`` are driven before the cycle's clears and cancels, so every receiver
(``gw_busy`` and the scheduler's own compare) takes a broadcast whose poison
meets ``i_cancel_mask`` as no broadcast and drops the bits of ``i_clear_mask``
from what it stores. The masks act on sources, entries and delay-line stages as
:doc:`../replay_protocol` (Status handling) gives. A source cancelled in a cycle
can be woken again in that cycle by a broadcast without a cancelled bit, and an
entry selected in the cycle of a cancel returns to waiting like an issued one.

Issue and release
-----------------

``o_iss[p]`` is loaded with the micro-op selected in S and is on the port in
S+1. Its ``poison`` is the union of its source poison with the clears of S
removed. A micro-op cancelled in S is still issued with the cancelled bit, and
the execution units drop it on ``o_spec_cancel`` in S+1. A micro-op whose entry
is killed in S is not issued. Each port reads out only the fields its classes
use (``ckpt`` on P0 and P1, source 2 on P5, the FP bit of ``dst_tag`` on P3 to
P5, and the ``uop_class`` bits that differ between its classes) and drives the
others as constants.

``o_load_sel*`` report in S the load that will be on P3 or P4 in S+1, so a load
killed in S is not reported. A load cancelled in S is reported with the
cancelled bit in its poison, and ``gw_replay`` takes its slot as dead.

Entries are released as :doc:`../replay_protocol` (Release, slots and flush)
gives, an entry without poison in its select cycle. A load's entry is released
by ``i_load_release_valid`` (hit or miss), or returned to waiting with its
sources unchanged by ``i_load_retry_valid``. Stores leave like other micro-ops,
so a younger load can be selected in the cycle after its last older store is
released.

Flush and counts
----------------

A flush of thread t kills every valid entry and delay-line stage of t, the stage
written in the flush cycle included, if ``full`` is set or the entry is younger
than ``i_flush[t].seq``. Killed entries are free in the next cycle. A micro-op
of t selected in the flush cycle and killed is neither issued, reported as a
load selection nor counted as released. Its select-cycle broadcast and the
stage-0 broadcast of the flush cycle are not suppressed, because the registers
they name are freed by the flush and cleared again when they are next allocated.

``o_release[t]`` and ``o_kill[t]`` count the entries of t released or killed in
the previous cycle. A killed entry is counted only in ``o_kill``, even when its
load release or select falls in the same cycle. The release and kill vectors
settle late, behind the flush decision and ``gw_replay``, so they are registered
and counted in the next cycle, with the thread read from the freed entry.

Timing
------

The select, broadcast and wakeup loop closes in one cycle. It runs from
registers through the request AND, the picker of P0, P1 or P2, the one-hot mux
of tag and poison, and the eight-bus compare with its cancel test, back to the
source ready flops. The store check applies only to P3 and P4, whose picks never
broadcast in the select cycle, so its 64-wide OR stays off the loop.

Assertions
----------

The parts assert the rules above: dispatch only into free entries, one legal
port per entry, at most one grant per port and exactly one when a port has a
request, an age order that is antisymmetric and agrees with the sequence order
within each thread, one broadcast per bus and cycle, no source left ready with a
cancelled bit or holding a cleared bit, the operand rules of each class, and
release and kill counts that match the entries that left. ``a_poison_live`` in
``gw_sched_ready`` and ``gw_sched_delay`` checks that each poison bit of a valid
entry or stage names a slot held by a live load.
