Load speculation and replay protocol
====================================

A load's dependents are woken before its status is known, on the assumption that
it hits. Every speculative wakeup carries the bit of the load's shadow slot, and
each value woken from it inherits the bit. On a hit the bit is cleared
everywhere. On a miss or a bank conflict each micro-op holding it is cancelled
and waits for a correct wakeup. The execution units learn the outcome from
``o_spec_clear`` and ``o_spec_cancel``, whose port view is specified in
:doc:`interface` (Speculative issue and cancel). The unit parts are in
:doc:`units/gw_sched`, :doc:`units/gw_busy` and :doc:`units/gw_replay`.

Cycles are counted from S, the cycle in which the picker selects the load. The
load appears on its issue port in S+1, the cycle I of :doc:`interface`.

=====  ===============================================================================================================
Cycle  Event
=====  ===============================================================================================================
S      The load is selected on P3 (l = 0) or P4 (l = 1), takes shadow slot ``5 l + (S mod 5)`` and is written into the
       load delay line.
S+1    The load is on the issue port with the poison of its sources.
S+3    The delay line broadcasts the load's destination tag.
S+4    Dependents can be selected. The LSU reports the status, the engine applies the clear or the cancel, and the
       delay line frees the slot at the end of the cycle whatever the status.
S+5    ``o_spec_clear`` or ``o_spec_cancel`` carries the slot bit to the execution units. A load selected on the same
       port takes the slot again.
=====  ===============================================================================================================

Only the dependents selected in S+4 can be in flight with the bit, so exactly
one cycle of dependents is cancelled by a miss or a conflict.

Poison bits
-----------

A poison mask has one bit per shadow slot (10 bits). The delay-line broadcast of
a load in S+3 carries its own slot bit and its source bits as they stood at
selection. An ALU micro-op broadcasts in its select cycle with the bits of its
sources. The late buses (fills, DIV and FDIV) carry no bits. Every scheduler
source and every busy-table register keeps the mask it was woken with, and a
source that is speculatively ready at dispatch inherits the mask of the
busy-table register or of the same-cycle bypass.

The ``poison`` of an issue bundle is the union of the masks of its sources when
it was selected, never with the load's own slot bit, because a cancel of that
bit in S+5 would drop the missing load from the LSU before its fill.

Status handling
---------------

A status belongs to the issue that took the slot four cycles earlier and is
matched by slot, never by the load's entry, because one load can have two issues
in the LSU at once (one cancelled by its source, still owing its status, and the
reissue). Each slot holds the load's entry and a live flag, cleared when the
issue is cancelled or killed. A status for a slot that is not live drives
nothing.

========  ==========================================================================================================
Status    Engine in S+4
========  ==========================================================================================================
hit       The slot bit is set in ``clear_mask`` and removed from each source, busy-table register and delay-line
          stage. The load completes and its entry is released.
miss      The slot bit is set in ``cancel_mask``. Each source holding it returns to not ready, and every issued entry
          holding it returns to waiting, its destination not ready and, for a load, its slot dead. Every busy-table
          register holding the bit and the load's destination return to not ready. The load's entry is released
          and its reorder buffer entry marked missed.
conflict  As for a miss, except that the load's entry returns to waiting with its sources still ready and can be
          selected again from S+5.
========  ==========================================================================================================

In S+5 the execution units act on ``o_spec_clear`` and ``o_spec_cancel`` as
:doc:`interface` (Speculative issue and cancel) requires, the bundle on the
issue port and the loads held by the LSU included. The LSU keeps a missed load
for its fill on late bus 0 and forgets a conflicting one.

A load's sources carry no poison when its own status arrives, because each load
they depend on reported at least four cycles before it was selected. The load
therefore leaves the scheduler on a hit or a miss without waiting for any other
status.

The ``clear_mask`` and ``cancel_mask`` of a cycle act on each value written at
the end of that cycle, not only on the state at its start: on the dispatch
lookup and its bypass (DR-04), on every tag broadcast of the cycle, so a
broadcast holding a cancelled bit wakes nothing and cleared bits are not written
(DR-04), and on every delay-line stage, the one written in the cycle included
(DR-14). A micro-op is therefore never woken, dispatched or placed in the delay
line with a bit cancelled or retired at the same edge. At every edge each bit
held by a source, a busy-table register or a delay-line stage names a slot held
by a live issue. The RTL asserts this (``a_poison_live``), because a missed
clear or cancel breaks it at that edge, long before a wrong result or a hang
shows.

Release, slots and flush
------------------------

An entry is released when its micro-op has issued and no source holds a poison
bit, that is when each load it speculatively depended on has hit. A load's entry
is held until its own status and released on a hit or a miss (DR-11). A released
entry holds no poison, so no cancel can reach a micro-op whose entry is gone.

A slot is held from S to S+4 and freed by the engine's delay line at the end of
S+4, whatever the LSU reports and whether or not the issue was cancelled or
killed (DR-09). The engine ignores the statuses of cancelled or killed issues.
The units must obey ``o_spec_clear`` (R2-3), because a bit that outlives its
hit could be cancelled by the next load in the slot.

A flush of thread t in cycle F kills t's waiting, issued and cancelled entries
at the end of F, clears the live flag of the slot of every killed load and drops
the delay-line stages of killed loads. A micro-op of t selected in F and killed
is not issued, so it takes no slot and owes no status. The models issue it
anyway, which is the more general case.

A load is selected only after every older store of its thread has left the
scheduler. Stores wake nothing, so neither model contains them. A load held back by a store is close to a load
dispatched later, which both models cover, but a ready load held while younger
micro-ops of its thread already wait is left out.

Models
------

Two Murphi models are in ``dv/model``. ``make model`` generates each verifier
with rumur, compiles it with ``-O2 -mcx16`` and runs it on two verifier threads.
Both check that:

* each micro-op that completes does so exactly once and never before its
  producer,
* no micro-op reads a source before the producer's data is valid (a ghost flag
  per value, set by a hit, a fill or an execution),
* the execution units never drop a micro-op whose entry has been released,
* each poison bit in the engine names a held, live slot,
* a slot is free when its cycle comes round (cycle model), and a status always
  finds its slot held by its load,
* from every reachable state a state is reachable in which each micro-op has
  completed or been flushed, each entry is released, each slot is free and
  nothing is in flight (rumur's liveness). A hang or a leaked slot is found
  without fairness assumptions, while an environment that conflicts forever is
  not reported.

``replay_msg.m`` models the messages between the engine and the units (issue,
speculative wakeup, status, clear, cancel, fill, completion and flush kill) on
an ordered path to the units of depth 3 and paths of depth 2 back from the LSU
and from the other units. The dispatch lookup and every wakeup are separate
steps, so clears and cancels can meet them. One thread runs L1 (load), DV (DIV
on L1), L2 (load on L1), AL (ALU on L2) and A2 (ALU on AL), with one flush of
any suffix, and a message that the receiving state does not expect fails an
assertion. Ordering replaces cycle timing. A status follows its load's wakeup,
a micro-op runs only when its bits are resolved, and an ALU consumer runs after
its producer. A full channel stalls its sender, and issues are told apart by a
one-bit issue number. The model leaves out a second slot per load port, a
second thread, stores, MUL and DIV busy.

``replay_cycle.m`` models the pipeline cycle by cycle: select from flops with
the oldest-first picker, ALU broadcast at select, the load delay line to S+3,
the status in S+4 with the same-cycle rule, ten slots with live flags,
per-source ready and poison, the busy table, the dispatch lookup with bypass,
registered ``o_spec_clear`` and ``o_spec_cancel`` in S+5, the LSU status pipe, a
DIV of any latency and fills in any later cycle (one per cycle). Thread 0 runs
L1, DV, L2, AL and A2, and thread 1 an independent load L3 on either port, with
one flush of thread 0 from any micro-op on, or of thread 1, in any cycle. It
dispatches at most one micro-op per thread per cycle, puts both ALU micro-ops on
P0, and leaves out stores, MUL, result-bus reservation, DIV busy and the FP
port. A flushed thread presents no new path, and the outcomes of ignored
statuses are still chosen freely.

.. table:: Results of ``make model`` (commit not recorded)

   ==================  =======  ===========  ===========  ========
   Model               States   Rules fired  Run time     Result
   ==================  =======  ===========  ===========  ========
   ``replay_msg.m``    554,885  2,477,235    33 to 41 s   no error
   ``replay_cycle.m``  322,980  1,552,350    99 to 116 s  no error
   ==================  =======  ===========  ===========  ========

Run times are for two verifier threads on a shared machine, liveness included.

Planted faults
--------------

Each fault below was planted on a copy of a model outside the repository, and
every one was found. Where two findings are given, the second is the data or
progress failure found with the structural checks removed.

===================  ================================  ================================  =============================
Fault                Change                            Cycle model                       Message model
===================  ================================  ================================  =============================
DR-04, lookup        The dispatch lookup ignores the   stale poison, then operand read   the same
                     cycle's clears and cancels.       before its data is valid
DR-04, broadcast     An ALU broadcast in its select    stale poison, then operand read   the same
                     cycle is not filtered.            before its data is valid
DR-09                No status for a killed load, and  slot still held when its cycle    liveness, the slot is never
                     the slot freed only by a status.  comes round                       freed
DR-11                A load's entry is released at     liveness, the conflicting load    status for a load whose entry
                     issue.                            never completes                   is released
DR-14                The delay-line stage written in   stale poison, then operand read   stale poison, then liveness
                     the status cycle is not filtered  before its data is valid
                     (in the message model, load
                     wakeups in flight).
no ``o_spec_clear``  The units keep cleared bits (in   released micro-op with poison in  cancel of a micro-op with no
                     the message model a clear still   the units, then cancel of a       entry
                     ends the wait).                   micro-op with no entry
own slot bit         A load's issue bundle carries     cancel of the missed load, which  the same
                     its own slot bit.                 has no entry
===================  ================================  ================================  =============================

Counterexamples as directed tests
---------------------------------

Each counterexample of the cycle model is reduced to a case of the ``gw_sched``
unit testbench (:doc:`verification_sched`), and those of the message model
reduce to the same cases. ``status_by_slot`` is the counterexample to an engine
that matches a status by the load's entry instead of its slot.

==================  ================================================  ================================================
Case                Stimulus                                          Expected
==================  ================================================  ================================================
``dr04_lookup``     L1 is selected on P3 in S. DV (DIV on L1)         DV is written not ready and selected only after
                    reaches DS in S+4, when L1's status is a miss.    L1's fill.
``dr04_broadcast``  L1 is selected on P3 in S and hits. L2 (load on   AL returns to waiting, its broadcast wakes
                    L1) is selected in S+4. AL (ALU on L2) is         nothing and A2 is written not ready.
                    selected in S+8, when L2's status is a miss, and
                    A2 (ALU on AL) reaches DS in S+8.
``dr09``            Thread 1's load L3 is selected on P3 in cycle F,  L3's status is ignored, the slot is freed at the
                    in which thread 1 is flushed. Thread 0's L1 is    end of F+4 and L1 takes it.
                    selected on P3 in F+5.
``dr11``            Thread 1's load L3 has no sources, is selected    L3 is selected again from S+5 and completes.
                    on P4 in S, and conflicts in S+4.
``dr14``            L1 is selected on P3 in S. L2 (load on L1) is     L2's stage is dropped in S+4, and AL waits for
                    selected in S+4, when L1's status is a miss. AL   L2's reissue after L1's fill.
                    (ALU on L2) is dispatched in S+7.
``spec_clear``      L1 hits. DV (DIV on L1) is selected in S+4 and    DV completes.
                    released by the hit. L2 takes L1's slot in S+5
                    and misses in S+9 while DV executes.
``own_bit``         L1 is selected in S and misses in S+4.            The LSU keeps L1 and fills it.
``status_by_slot``  L2 (load on L1) is selected in S+4, when L1       The status in S+8 drives nothing, and the
                    misses, so that issue is cancelled. L1 fills in   reissue is decided by its own status in S+10.
                    S+5 and L2 is selected again in S+6. The
                    cancelled issue's status in S+8 is a miss.
==================  ================================================  ================================================
