gw_busy
=======

``gw_busy`` is the ready table of the physical registers. Each integer and FP
register has a ready bit and a poison vector of ``NUM_SLOTS`` bits, the shadow
slots of the loads whose hit its value still depends on. The table is written by
allocation in R1, by the eight tag buses and by the clear and cancel masks of
``gw_replay``, and it is read in DS for each source of the group with a bypass
from the buses of the same cycle. After reset each register is ready with no
poison. Integer register 0 has no flops and always reads ready with no poison.

===================================================  ==================================================
Port                                                 Use
===================================================  ==================================================
``i_r1``                                             allocated destinations
``i_ds``, ``o_src_ready``, ``o_src_poison``          dispatch lookup of each source
``i_wake_valid``, ``i_wake_tag``, ``i_wake_poison``  scheduled buses of P0 to P5, raw from ``gw_sched``
``i_late_valid``, ``i_late``                         late buses (fills, DIV and FDIV)
``i_clear_mask``, ``i_cancel_mask``                  masks of this cycle from ``gw_replay``
``i_slot_live``, ``i_int_free``, ``i_fp_free``       read by the assertions only
===================================================  ==================================================

Table update
------------

The table is written at the end of each cycle in the order below, a later step
overriding an earlier one on the same register.

=============  ====================================================  ==============================================
Step           Condition                                             Effect
=============  ====================================================  ==============================================
cancel         the register's poison meets ``i_cancel_mask``         not ready, no poison
clear          each register                                         the bits of ``i_clear_mask`` are removed from
                                                                     its poison
scheduled bus  ``i_wake_valid[b]``, and ``i_wake_poison[b]`` does    ready, poison ``i_wake_poison[b]`` without the
               not meet ``i_cancel_mask``                            bits of ``i_clear_mask``
late bus       ``i_late_valid[k]`` and ``i_late[k].tag_valid``       ready, no poison
allocation     a valid ``i_r1`` slot with ``int_dst`` or ``fp_dst``  ``preg`` not ready, no poison
zero register  integer register 0                                    ready, no poison
=============  ====================================================  ==============================================

A register therefore never becomes ready on a value cancelled at the same edge.
Allocation comes last, so a stray broadcast for a killed micro-op in the cycle
its register is handed out again cannot leave the new destination ready. Such a
broadcast breaks the flush contract and is flagged by ``a_wake_not_allocated``
and ``a_late_not_allocated``. A tag beyond the size of its file is ignored.

Each register forms its next state in one level from the hits of the twelve
writers. The poison of a register woken by a scheduled bus is the OR over the
buses that hit it, which equals the step order only because two live scheduled
buses never carry the same tag (``a_wake_distinct``).

Dispatch lookup
---------------

Source k of ``i_ds[s]`` reads the state that its register will have after this
cycle's cancel, clear and broadcasts, without the allocation step:

* a live scheduled bus with the same tag gives ready, with the bus poison less
  ``i_clear_mask``,
* a late bus with ``tag_valid`` and the same tag gives ready with no poison,
* otherwise the table is read. The register is ready only if its poison does not
  meet ``i_cancel_mask``, and its poison is given less ``i_clear_mask``.

Source 2 reads the FP table alone and compares only the buses that carry an FP
tag, because the interface allows only an FP register there (``a_source2_fp``).
Sources 0 and 1 select the table by the file bit of the tag. An invalid slot or
source, and integer register 0 on source 0 or 1, read ready with no poison, and
a source that is not ready reads no poison. A source produced by an earlier slot
of the same group reads not ready, because its register was allocated two cycles
before and no broadcast can have reached it.

The lookup depends on the tag buses and on the masks of the same cycle, so the
LSU status inputs reach the scheduler's entry write through ``gw_replay`` and
this unit. The cancel mask arrives last, so each lookup first forms its
candidates (the six scheduled buses and the table) with their poison, and the
mask enters only the cancel test of each candidate, the priority and the poison
select. Those candidate nets carry the ``keep`` attribute, because the mapper
sees no input arrival times and would otherwise place the mask under the table
read and the tag compares.

Assertions
----------

Besides the assertions named above, the unit asserts that a register that is not
ready holds no poison, that the masks are disjoint, that allocations and tags
name existing registers of one file, and ``a_poison_live``: each poison bit of a
register that is not free names a slot held by a live load. A free register is
left out because it can keep the bits of a load killed by a flush.
``a_lookup_poison_live`` checks the same for every dispatch lookup.
