gw_sched
========

``gw_sched`` is the unified scheduler. It holds ``SCHED_ENTRIES`` micro-ops
between dispatch and release, binds each one to an issue port when it is
written, and selects on every port the oldest micro-op that is ready. A selected
micro-op appears on its issue port in the next cycle. The scheduler drives one
wakeup bus per port and compares every waiting source against those six buses
and the two late buses.

====================  ==============================================================================
Module                Content
====================  ==============================================================================
``gw_sched``          instances of the parts below, the tag bus outputs, ``release_r``, ``kill_r``
                      and the release and kill counts per thread
``gw_sched_write``    free entry choice, port binding with ``bind_count_r``, the settled source
                      state of each slot, and ``entry_r`` and ``port_r``
``gw_sched_ready``    source tags as compared, the unit busy and spacing state, and the requests of
                      every port, around an instance of ``gw_sched_wakeup``
``gw_sched_select``   the select-cycle broadcast, the bus merge, the entry read-out, the issue
                      register and the load selection report, around instances of ``gw_sched_age``
                      and ``gw_sched_delay``
``gw_sched_release``  ``valid_r``, ``issued_r``, the flush kill, load release and retry, and the
                      release of every entry
``gw_sched_age``      the age matrix, the six pickers and the store-to-load check
``gw_sched_wakeup``   the ready and poison state of every source and the tag compare
``gw_sched_delay``    the fixed-latency delay lines, whose valid bits are also the result-bus
                      reservation
``gw_sched_pkg``      the entry type, the delay constants, the class properties and the operand
                      rules
====================  ==============================================================================

``gw_sched_ready`` and ``gw_sched_release`` also drive, as plain nets, the
signals read by the coverage bind ``gw_sched_cover``.

==================================  ============  ========================================================
Register                            Per           Content
==================================  ============  ========================================================
``valid_r``                         entry         the entry holds a micro-op (reset to 0)
``issued_r``                        entry         the micro-op was selected and is waiting for release
                                                  (reset to 0)
``entry_r``                         entry         thread, ROB entry, sequence number, class, source tags
                                                  and valid bits, destination tag and valid, checkpoint,
                                                  payload
``port_r``                          entry         bound port, one-hot
``bind_count_r``                    port          waiting entries bound to the port in the previous cycle,
                                                  plus the slots bound to it in that cycle (reset to 0)
``ready_r``, ``poison_r``           source        the source is ready, and the shadow slot bits it was
                                                  woken with (``ready_r`` reset to 0)
``j_older_r``                       pair of       set when the higher-numbered entry is older,
                                    entries       ``SCHED_ENTRIES * (SCHED_ENTRIES - 1) / 2`` flops
``stage_r``                         port and      valid, tag, poison, thread and sequence number of a
                                    delay         delayed broadcast (reset to 0)
``unit_busy_r``, ``unit_recent_r``  port          ``i_div_busy`` (P2) or ``i_fdiv_busy`` (P5) of the
                                                  previous cycle, and a DIV or FDIV selected on the port
                                                  in each of the previous two cycles (reset to 0)
``o_iss_valid``, ``o_iss``          port          issue register (valid reset to 0)
==================================  ============  ========================================================

A waiting entry is valid and not issued. Entry contents, poison bits and age
bits are not reset because they are written at dispatch before they are used.

Dispatch and port binding
-------------------------

Every ``i_ds`` slot with ``valid`` and ``needs_sched`` set is written into a
free entry at the end of DS, unless its thread has ``i_flush[t].valid`` in the
same cycle. Up to four slots are written per cycle. Free entries are taken from
both ends of ``~valid_r``. A written slot with b written slots below it and a
above it takes the (b+1)-th lowest free entry when b is at most a, and otherwise
the (a+1)-th highest. The entries written in one cycle therefore rise with the
slot number, which is also their age order, so the age matrix sets the pairs
written together without comparing slots. An entry released in a cycle is free
from the next cycle. The scheduler credits of ``gw_acct`` guarantee that enough
entries are free.

Each source is written with ``i_src_ready`` and ``i_src_poison`` as given,
because ``gw_busy`` has already applied the broadcasts, clears and cancels of
the cycle to them. A source with ``src_valid`` low is written ready with no
poison, and a source that is not ready is written with no poison.

A slot is bound to one legal port of its class (``class_ports``). Among several
legal ports it takes the one with the fewest waiting entries, and ties go to the
lower port number. The counts are held in ``bind_count_r``, so the binding
never waits for a population count, and entries that leave in the previous
cycle (selected, released, cancelled or killed) are still counted.

The four slots are bound at the same time. For each class the unit computes,
from ``bind_count_r`` alone, the ports that the next four micro-ops of that
class would take if they were bound one after another, each to the least loaded
legal port with the counts raised by the earlier ones. Slot k takes entry i of
its class's list, where i is the number of lower slots of the group with the
same class. A group of four ALU micro-ops is therefore spread exactly as
sequential binding would spread it. Slots of different classes do not see each
other's binds within a group (a branch and an ALU micro-op of one group can both
take P0), and the counts of the next cycle include them. The list entry of the
m-th micro-op added to port p is found by counting, for every other legal port
q, how many micro-ops it would take before that one. That number is
``bind_count_r[p] - bind_count_r[q] + m`` plus one when q is the lower port,
limited to 0 and ``RENAME_WIDTH``. The sum of these counts plus m is the
position of the micro-op in the list.

Select and broadcast
--------------------

An entry requests its port when every condition below holds, each from a
register:

* it is waiting and bound to the port,
* its three sources are ready,
* its broadcast cycle is free on the port, checked only for a micro-op that
  broadcasts (a destination and a class other than DIV, FDIV and STORE),
* for DIV or FDIV, the registered unit busy is low and no DIV or FDIV was
  selected on the port in the previous two cycles,
* for a load, no older store of the same thread holds a valid entry.

Each port's picker grants the request whose entry is older than every other
request of that port. The order is dispatch order, and within a group the lower
slot is older.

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

S is the select cycle. A micro-op without a destination never broadcasts. A
port has only the delay stages its classes need (``PORT_DEPTH``), none on P0
and P1, two on P2 and three on P3, P4 and P5. ALU and branch destinations are
driven onto the bus straight from the picker. A micro-op with delay d is written
into stage d-1 at the end of S and reaches stage 0 in S+d. The valid bit of
stage d is the reservation of the bus d cycles ahead, so a MUL selected on P2 in
cycle n blocks P2's ALU and branch requests in n+2.

The broadcast poison is the union of the micro-op's source poison bits as held
at the start of S. A load also sets the bit of its own shadow slot,
``5 l + i_phase`` of cycle S, where l is 0 for P3 and 1 for P4. The late buses
wake with no poison when ``i_late_valid[k]`` and ``i_late[k].tag_valid`` are
set. A source woken by several buses in one cycle takes the union of their
poison.

Sources 0 and 1 compare against all eight buses. Source 2, which is always an
FP register, compares only against P3, P4, P5 and the late buses, because the
classes of P0 to P2 have integer destinations. The buses of P0 to P2 drive the
FP bit of their tag as zero, and the FP bit of source 2 is not stored.

Clears and cancels
------------------

``i_clear_mask`` and ``i_cancel_mask`` take effect in the cycle they are
driven. The buses ``o_wake_valid``, ``o_wake_tag`` and ``o_wake_poison`` are
driven raw, before that cycle's clears and cancels. Every receiver, which is
``gw_busy`` and the scheduler's own compare, must treat a broadcast whose poison
has a bit in ``i_cancel_mask`` as no broadcast, and must remove the bits of
``i_clear_mask`` from the poison it stores. In the same cycle the scheduler
applies the masks as follows.

* A ready source whose poison has a cancelled bit becomes not ready with no
  poison. It can be woken again in the same cycle by a broadcast that carries no
  cancelled bit.
* Every other ready source loses its cleared bits.
* An issued entry, or an entry selected in this cycle, with a cancelled bit in
  any source returns to waiting. It is not released.
* A delay-line stage, including the stage written in this cycle, is dropped if
  its poison has a cancelled bit, and otherwise loses its cleared bits.

Issue and release
-----------------

``o_iss_valid[p]`` and ``o_iss[p]`` are a register loaded with the micro-op
selected on p in S, so it is on the port in S+1. Its ``poison`` is the union of
its source poison bits with the clears of S removed. A micro-op cancelled in S
is still issued, carrying the cancelled bit, and the execution units drop it
when they see ``o_spec_cancel`` in S+1. A micro-op whose entry is killed by a
flush in S is not issued. Each port reads out of the selected entry only the
fields that its classes use, and drives the others as constants.

================================  ===============================================  ================
Field                             Read out on                                      Elsewhere
================================  ===============================================  ================
``ckpt``                          P0, P1 (only branches take checkpoints)          zero
``src_valid[2]``, ``src_tag[2]``  P5 (only FPU and FDIV have source 2), FP bit     zero
                                  constant 1
FP bit of ``dst_tag``             P3, P4, P5                                       zero
``uop_class``                     the bits that differ between the port's classes  the value common
                                  (bit 0 on P0, P1, P4 and P5, bits 1 and 0 on     to the port's
                                  P2, none on P3)                                  classes
================================  ===============================================  ================

A DIV on P2 (or FDIV on P5) appears on its port only if ``i_div_busy`` (or
``i_fdiv_busy``) was low two cycles earlier, and at least three cycles after the
previous DIV (or FDIV) on that port. The busy input of the cycle just before the
issue is not looked at, because the select must run from registers.

``o_load_sel_valid[l]``, ``o_load_sel_entry[l]`` and ``o_load_sel[l]`` report
in S the load selected on P3 (l = 0) or P4 (l = 1), with the bundle that will be
on the port in S+1. They are set exactly when a load will be issued, so a load
killed in S is not reported. A load cancelled in S is reported with the
cancelled bit in its poison, and ``gw_replay`` must treat its slot as dead.

An entry other than a load is released in the first cycle, from its select cycle
on, in which it is issued, no source bit is cancelled and no poison bit remains
after that cycle's clears. Without poison it is released in its select cycle. A
load's entry is held after selection until its own status. In that cycle
``i_load_release_valid`` releases it (hit or miss) and ``i_load_retry_valid``
returns it to waiting with its sources unchanged. A missed load is not issued
again, and its destination is woken by the fill on late bus 0. Stores leave the
scheduler like other micro-ops, so a younger load of the same thread can be
selected in the cycle after its last older store is released.

Flush and accounting
--------------------

When ``i_flush[t].valid`` is set, every valid entry of thread t is killed if
``full`` is set or if its sequence number is younger than ``i_flush[t].seq``,
whether it is waiting or issued. Delay-line stages of t are killed by the same
rule, including a stage written in that cycle. Killed entries are free in the
next cycle. A micro-op of t selected in the flush cycle and killed is neither
issued, reported as a load selection, nor counted as released. Its select-cycle
broadcast (ALU or branch) and the stage-0 broadcast of the flush cycle are not
suppressed. The registers they name are freed by the flush, and their ready bits
are cleared again when they are next allocated.

``o_release[t]`` is the number of entries of thread t released in the previous
cycle and ``o_kill[t]`` the number killed by a flush in the previous cycle. An
entry that is killed is counted only in ``o_kill``, even when its load release
or its select falls in the same cycle, so every freed entry is counted exactly
once. The release and kill vectors settle late in the cycle, behind the flush
decision and ``gw_replay``, so they are registered (``release_r``, ``kill_r``)
and counted per thread in the next cycle. The thread of a freed entry is read
from the entry itself, which is invalid in the counting cycle and can be written
no earlier.

Timing
------

The select, broadcast and wakeup loop closes in one cycle. It starts at the
``ready_r``, ``valid_r``, ``issued_r``, ``port_r``, ``stage_r`` and
``unit_*_r`` registers, goes through the request AND, the age picker of P0, P1
or P2, the one-hot mux of the destination tag and poison, the eight-bus compare
with the cancel test of each bus, and ends at ``ready_r``. The store check of
loads is applied only on P3 and P4, whose picks never broadcast in the select
cycle, so its 64-wide OR tree stays off the loop. The reservation, the unit
busy and the DIV and FDIV spacing are registers. Other paths that start at the
pickers end at the issue register, the delay lines, ``o_load_sel`` and
``release_r``. Port binding runs on the DS class fields and ``bind_count_r``,
and the population count of the waiting entries of each port ends at
``bind_count_r``, off the dispatch path.

The entries are not banked by dispatch slot. Banking would remove the choice of
slot at every entry, but a slot whose bank is full would stall while other banks
have room, the credits of ``gw_acct`` would have to be kept per bank before the
slot of a micro-op is known, and a thread could no longer hold all 64 entries.

Assertions
----------

==============================  ====================================================================
Module                          Property
==============================  ====================================================================
gw_sched_write                  Dispatch never writes more slots than there are free entries, and
                                never over a valid entry.
gw_sched_ready                  Each port grants at most one entry, which is waiting, ready, bound
                                to the port and, for DIV and FDIV, not held.
gw_sched_write                  Every valid entry is bound to exactly one port that its class can
                                use.
gw_sched_select                 The age order of valid entries is antisymmetric and agrees with the
                                sequence order within each thread.
gw_sched_write                  The entries written in one cycle rise with the slot number.
gw_sched_write                  Every dispatch slot keeps the operand rules of its class (a
                                checkpoint only on a branch, source 2 only on FPU and FDIV and
                                always FP, and no FP destination on ALU, BRANCH, MUL and DIV).
gw_sched                        Releases plus kills reported for a thread never exceed its entries
                                that were valid in the previous cycle.
gw_sched                        The entries counted as released or killed are exactly those that
                                left the valid set in the previous cycle, and none is counted as
                                both.
gw_sched_select                 At most one broadcast per port bus per cycle.
gw_sched_release                Load release and retry name a valid, issued load entry.
gw_sched_ready                  ``i_clear_mask`` and ``i_cancel_mask`` never share a bit.
gw_sched_age                    At most one grant per port, and exactly one when the port has a
                                request.
gw_sched_wakeup                 No source ends a cycle ready with a cancelled bit or holding a
                                cleared bit (this also checks the dispatch inputs from ``gw_busy``),
                                and no source is written not ready with poison.
gw_sched_delay                  A delay line is written only into a free stage, with a delay from 1
                                to the port's depth.
gw_sched_ready, gw_sched_delay  Every poison bit of a valid entry or a valid delay-line stage names
                                a slot held by a live load (``a_poison_live``, against
                                ``i_slot_live`` from ``gw_replay``, which is used by these
                                assertions only).
==============================  ====================================================================
