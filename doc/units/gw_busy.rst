gw_busy
=======

``gw_busy`` is the ready table of the physical registers. Each integer and FP
register has a ready bit and a poison vector of ``NUM_SLOTS`` bits, which names
the shadow slots of the loads whose hit the value still depends on. The table is
written by allocation in R1, by the eight tag buses and by the load status
outcome of ``gw_replay``. It is read in DS for every source of the group, with a
bypass from the buses of the same cycle.

==================  ========  =======================================================================
Register            Per       Content
==================  ========  =======================================================================
``ready_r[f][r]``   register  the value can be read by a micro-op selected from the next cycle on
                              (reset to 1)
``poison_r[f][r]``  register  shadow slot bits the value was woken with, read only while the register
                              is ready (reset to 0)
==================  ========  =======================================================================

File ``f`` is 0 for the integer file and 1 for the FP file. Every register is
ready with no poison after reset. The architecturally mapped registers must be,
and a free register is cleared when it is allocated. Integer register 0 has no
flops and reads as a constant, ready with no poison.

Table update
------------

The table is written at the end of every cycle in the order below. A later step
overrides an earlier one on the same register.

=============  ==========================================  ========================================
Step           Condition                                   Effect
=============  ==========================================  ========================================
cancel         the register's poison has a bit in          not ready, no poison
               ``i_cancel_mask``
clear          every register                              the bits of ``i_clear_mask`` are removed
                                                           from its poison
scheduled bus  ``i_wake_valid[b]`` and                     ready, poison ``i_wake_poison[b]``
               ``i_wake_poison[b]`` has no bit in          without the bits of ``i_clear_mask``
               ``i_cancel_mask``
late bus       ``i_late_valid[k]`` and                     ready, no poison
               ``i_late[k].tag_valid``
allocation     ``i_r1[s].valid`` with ``int_dst`` or       not ready, no poison, for
               ``fp_dst``                                  ``i_r1[s].preg`` of that file
zero register  integer register 0                          ready, no poison
=============  ==========================================  ========================================

A scheduled broadcast whose poison meets the cycle's cancel mask sets nothing,
so a register never becomes ready on a value cancelled at the same edge.
Allocation is applied last, so a stray broadcast for a killed micro-op in the
cycle its register is handed out again cannot leave the new destination ready.
Such a broadcast breaks the flush contract and is flagged by
``a_wake_not_allocated`` and ``a_late_not_allocated``. A tag whose register
number is not below the size of its file is ignored. Allocation clears the
poison too, so a register that is not ready never holds poison.

The twelve writers (6 scheduled buses, 2 late buses and 4 allocations) are
decoded once each. The register number is split into two halves, each half is
decoded to a one-hot vector, and a register's hit from a writer is the AND of
one bit of each. Every register then forms its next state in one level from its
twelve hits:

* ready when no allocation hits and the register is kept, woken by a scheduled
  bus or completed by a late bus,
* poison bit i as the OR over the scheduled buses of hit and bus bit i, or the
  kept bit i without ``i_clear_mask``, and no poison when a late bus hits.

A register is kept when it is ready, its poison has no bit in
``i_cancel_mask`` and no scheduled bus hits it. The OR over the scheduled buses
gives the result of the step order only because two live scheduled buses never
carry the same tag (``a_wake_distinct``). Two late buses or two allocations on
one register write the same value, so they need no such rule.

Dispatch lookup
---------------

Source k of ``i_ds[s]`` reads, in the same cycle, the state that the register
would have after this cycle's cancel, clear and broadcasts, without the
allocation step:

* a live scheduled bus with the same tag gives ready with the bus poison minus
  ``i_clear_mask``,
* a late bus with ``tag_valid`` and the same tag gives ready with no poison,
* otherwise the table entry is read. It is ready only if its poison has no bit
  in ``i_cancel_mask``, and its poison is given minus ``i_clear_mask``.

Source 2 reads the FP table alone, and its bypass compares only the buses that
carry an FP tag, because the interface allows only an FP register there
(``a_source2_fp``). Sources 0 and 1 read either table by the file bit of the
tag. A slot with ``valid`` low, a source with ``src_valid`` low and integer
register 0 on source 0 or 1 read ready with no poison. A source that is not
ready always reads no poison. A source produced by an earlier slot of the same
group correctly reads not ready, because its register was allocated in R1 two
cycles before and no broadcast can have reached it.

``o_src_ready`` and ``o_src_poison`` depend on the tag buses and on the clear
and cancel masks of the same cycle. The masks come from the LSU status inputs
through ``gw_replay``, so that input path runs through the lookup into the
scheduler's entry write.

Assertions
----------

``a_not_ready_no_poison``
   A register that is not ready holds no poison.
``a_masks_disjoint``
   No slot is both cleared and cancelled in one cycle.
``a_alloc_not_zero``, ``a_alloc_one_file``, ``a_alloc_in_file``
   An allocation names one file and a register other than integer 0 that
   exists in that file.
``a_alloc_distinct``
   Two slots of a group never allocate the same register.
``a_wake_not_allocated``, ``a_late_not_allocated``
   No bus carries the tag of a register allocated in the same cycle.
``a_wake_in_file``, ``a_source_in_file``
   Bus and source tags name existing registers.
``a_source2_fp``
   A valid source 2 names an FP register.
``a_wake_distinct``
   Two live scheduled buses never carry the same tag in one cycle.
``a_poison_live``
   Every poison bit of a register that is not free names a slot held by a live
   load (``i_slot_live``). A free register can keep the bits of a load killed
   by a flush, because the status of a dead slot clears nothing, and
   allocation clears them.
``a_lookup_poison_live``
   Every poison bit of a dispatch lookup names a slot held by a live load.

``i_slot_live``, ``i_int_free`` and ``i_fp_free`` are used by these assertions
only.
