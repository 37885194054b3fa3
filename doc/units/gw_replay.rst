gw_replay
=========

``gw_replay`` holds the shadow slots of the loads in flight and turns each LSU
status into the engine's clear and cancel masks, the release or reissue of the
load's scheduler entry and the miss mark of its reorder buffer entry. The
protocol it implements is given in :doc:`../replay_protocol`.

==========================================================  =============================================
Port                                                        Use
==========================================================  =============================================
``o_phase``                                                 shadow slot phase, to ``gw_sched``
``i_load_sel_valid``, ``i_load_sel_entry``, ``i_load_sel``  load selected on P3 (index 0) or P4 (index 1)
``i_lsu_valid``, ``i_lsu_status``                           LSU status of each load port
``o_clear_mask``, ``o_cancel_mask``                         masks of this cycle
``o_load_release_*``, ``o_load_retry_*``                    scheduler entry of the load
``o_miss``                                                  miss mark to ``gw_rob``
``o_spec_clear``, ``o_spec_cancel``                         masks of the previous cycle
``o_slot_live``                                             slots held by a live load
``i_flush``                                                 flush commands
==========================================================  =============================================

There are ``NUM_SLOTS`` slots, ``SHADOW_DEPTH`` (5) per load port. The phase is
a free-running count from 0 to 4. A load selected in cycle S on port p is
written into slot ``5 p + o_phase`` and reports in S+4, so the slot that reports
on port p in a cycle is ``5 p + ((o_phase + 1) mod 5)``. The slot is freed at
the end of S+4 whatever the LSU reports. ``o_clear_mask`` and ``o_cancel_mask``
are combinational from ``i_lsu_valid``, ``i_lsu_status`` and ``i_flush``, are
used in the same cycle by ``gw_sched`` and ``gw_busy``, and are registered onto
``o_spec_clear`` and ``o_spec_cancel``. ``o_slot_live`` (held and live) feeds
only the poison assertions of ``gw_sched`` and ``gw_busy``.

Each slot holds the thread, sequence number, reorder buffer entry, scheduler
entry and poison of its load. These fields are not reset, and every output taken
from them is gated by the slot's live flag, which is.

Status outcome
--------------

A status acts only if its slot is live when it arrives. An encoding other than
hit or miss is handled as a conflict, so the load is issued again. The entry,
ROB and sequence fields of the outputs are zero when their valid is low.

========  ==================  =================================  =================================
Status    Mask                Scheduler entry                    Reorder buffer
========  ==================  =================================  =================================
hit       ``o_clear_mask``    ``o_load_release_valid``
miss      ``o_cancel_mask``   ``o_load_release_valid``           ``o_miss`` (thread, entry, seq)
conflict  ``o_cancel_mask``   ``o_load_retry_valid``
========  ==================  =================================  =================================

Dead loads
----------

A slot is written live unless the load's thread is flushed in the selection
cycle or the load's poison meets that cycle's cancel mask. The second case is a
load selected in the cycle its producer's status cancels it, and the scheduler
drops the issue at the same edge. A held slot becomes dead at the end of a cycle
in which its poison meets the cancel mask, or its thread is flushed with
``full`` set or with a boundary older than the load. A flush in the status cycle
makes the status drive nothing.

In the status cycle the load is also dead if its poison names the slot of the
other port whose status cancels in the same cycle. That slot's cancel is taken
from its own live flag, flush and status only, before the dead-load filtering,
so no combinational loop runs between the ports. ``gw_sched`` never produces
this case (``a_poison_names_live_slot``), but the outcome is defined for any
input.

The poison held in a slot is not cleared by later hits. A cleared slot reports
again five cycles after its previous status, which is after the status of any
slot held with it, so a stale bit never meets a later cancel.

Assertions
----------

The unit asserts that a status arrives exactly four cycles after each load
selection (``a_status_when_selected``), that a status is legal, that a slot is
never written while held, that a live slot is held, that two live slots never
name one scheduler entry, that the masks are disjoint, and
``a_poison_names_live_slot``.
