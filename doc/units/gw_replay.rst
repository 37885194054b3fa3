gw_replay
=========

``gw_replay`` holds the shadow slots of the loads in flight and turns each LSU
status into the engine's clear and cancel masks, the release or reissue of the
load's scheduler entry and the miss mark of its reorder buffer entry. There are
``NUM_SLOTS`` slots, ``SHADOW_DEPTH`` (5) per load port. A load selected in
cycle S on load port p (0 for P3, 1 for P4) takes slot
``SHADOW_DEPTH * p + phase(S)`` from S to S+4, where the phase is a
free-running count from 0 to ``SHADOW_DEPTH - 1`` driven on ``o_phase``. The
engine's own count gives the slot back in S+4, whatever the LSU reports, so a
flushed load never keeps a slot.

===================================  ========  ==========================================================
Register                             Per       Content
===================================  ========  ==========================================================
``phase_r``                          unit      current phase, driven on ``o_phase`` (reset to 0)
``held_r``                           slot      a load was selected into the slot and its status is still
                                               due (reset to 0)
``live_r``                           slot      the load has been neither cancelled nor killed (reset to
                                               0)
``shadow_r``                         slot      thread, sequence number, ROB entry, scheduler entry and
                                               the poison bits the load was selected with (not reset,
                                               every output taken from it is gated by ``live_r``)
``spec_cancel_r``, ``spec_clear_r``  unit      the cycle's cancel and clear masks, driven on
                                               ``o_spec_cancel`` and ``o_spec_clear`` (reset to 0)
===================================  ========  ==========================================================

``o_slot_live`` is ``held_r & live_r``. It feeds only the poison assertions of
``gw_sched`` and ``gw_busy``.

==========  ========================================================================================
Cycle       Event
==========  ========================================================================================
S           ``i_load_sel_valid[p]`` writes slot ``SHADOW_DEPTH * p + o_phase``
S+1 to S+3  the slot is held, and becomes dead on a cancel or a flush
S+4         ``i_lsu_valid[p]`` reports the status, the outcome is driven in the same cycle and the
            slot is freed at the end of it
S+5         the outcome masks appear on ``o_spec_cancel`` and ``o_spec_clear``
==========  ========================================================================================

The slot that reports on port p in a cycle is
``SHADOW_DEPTH * p + ((o_phase + 1) mod 5)``. ``o_clear_mask`` and
``o_cancel_mask`` are combinational from ``i_lsu_valid``, ``i_lsu_status`` and
``i_flush`` and are used in the same cycle by ``gw_sched`` and ``gw_busy``.

Status outcome
--------------

A status acts only if its slot is live when it arrives, and drives nothing
otherwise.

========  ==================  =================================  =================================
Status    Mask                Scheduler entry                    Reorder buffer
========  ==================  =================================  =================================
hit       slot bit on         ``o_load_release_valid`` and
          ``o_clear_mask``    ``o_load_release_entry``
miss      slot bit on         ``o_load_release_valid`` and       ``o_miss`` with thread, ROB entry
          ``o_cancel_mask``   ``o_load_release_entry``           and sequence number
conflict  slot bit on         ``o_load_retry_valid`` and
          ``o_cancel_mask``   ``o_load_retry_entry``
========  ==================  =================================  =================================

An encoding other than hit or miss is handled as a conflict, so the load is
issued again. The entry, ROB and sequence fields of these outputs are zero when
their valid is low.

Dead loads
----------

A slot is written live unless the load's thread is killed by ``i_flush`` in the
selection cycle or the load's poison has a bit in that cycle's cancel mask. The
second case is a load selected in the cycle its producer load misses or
conflicts. The scheduler applies that cancel to the entry at the same edge, so
the issue is dropped and the entry waits again.

A held slot becomes dead at the end of any cycle in which its poison has a bit
in the cancel mask or its thread is flushed with ``full`` set or with a boundary
older than the load. A flush in the status cycle itself also makes the status
drive nothing.

In the status cycle the load is also dead if its poison names the slot of the
other port whose status is a miss or conflict in the same cycle. That slot's
cancel is taken before the dead-load filtering, from its ``live_r``, its flush
and its status only, so no combinational loop runs between the ports. This case
does not arise from ``gw_sched``, because the other port's slot was written in
the same cycle as the load and the bit would name a slot not held when the load
was selected (``a_poison_names_live_slot``). The outcome is still defined for
any input.

The poison held in a slot is not cleared by later hits. A slot that is cleared
while another is held reports again five cycles after its previous status,
which is after the held slot's own status, so a stale bit can never match a
later cancel.

Assertions
----------

============================  ======================================================================
Assertion                     Checks
============================  ======================================================================
``a_status_when_selected``    ``i_lsu_valid[p]`` is high exactly when a load was selected on port p
                              four cycles before
``a_status_legal``            a reported status is hit, miss or conflict
``a_slot_free_on_write``      a slot is never written while it is held
``a_poison_names_live_slot``  every bit of a selected load's poison names a slot that is held by a
                              live load
``a_selected_is_load``        only loads are reported on ``i_load_sel``
``a_masks_disjoint``          no slot is both cleared and cancelled in one cycle
``a_live_is_held``            a live slot is always held
``a_live_entries_distinct``   two live slots never name the same scheduler entry
============================  ======================================================================
