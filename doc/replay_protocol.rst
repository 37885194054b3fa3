Load speculation and replay protocol
====================================

A load's dependents are woken before the load's status is known, on the
assumption that it hits. Every speculative wakeup carries a bit naming the
load's shadow slot, and every value woken from it inherits the bit. When the
status arrives, the bit is either cleared everywhere (hit) or every micro-op
holding it is cancelled and waits for a correct wakeup (miss or bank conflict).
The engine and the execution units agree on the outcome through
``o_spec_clear`` and ``o_spec_cancel``. The protocol was model-checked in Murphi
before its RTL was written, and the rules below include what the models showed
to be necessary. The port view is specified in :doc:`interface` (Speculative
issue and cancel), and each unit's part in :doc:`units/gw_sched`,
:doc:`units/gw_busy` and :doc:`units/gw_replay`.

Cycle numbers are relative to S, the cycle in which the load port picker selects
the load. The load appears on its issue port in S+1, the cycle I of
:doc:`interface`.

=====  =============================================================================================
Cycle  Event
=====  =============================================================================================
S      The load is selected on P3 (l = 0) or P4 (l = 1) and takes shadow slot ``5 l + (S mod 5)``.
       Its destination is written into the load delay line with the poison bits given below.
S+1    The load is on the issue port with the poison bits of its sources.
S+3    The delay line broadcasts the load's destination tag.
S+4    Dependents can be selected. The LSU reports the status. The engine applies the hit clear or
       the cancel, and its delay line frees the slot at the end of the cycle whatever the status.
S+5    ``o_spec_clear`` or ``o_spec_cancel`` carries the slot bit to the execution units. A load
       selected on the same port in this cycle takes the slot again.
=====  =============================================================================================

Only the dependents selected in S+4 can be in flight with the bit, so exactly one
cycle of dependents is cancelled by a miss or a conflict.

Poison bits
-----------

Each poison mask has one bit per shadow slot (10 bits). The load delay line
broadcast in S+3 carries the load's own slot bit and the bits of its source as
they stood when it was selected. An ALU micro-op broadcasts in the cycle it is
selected, carrying the bits of its sources, so its dependent can be selected in
the next cycle. The late buses (fills, DIV and FDIV completions) carry no bits.
Every scheduler source and every busy-table register keeps the mask it was woken
with, and a source that is speculatively ready at dispatch inherits the mask of
the busy-table register, with the same-cycle bypass from the tag buses.

The ``poison`` field of an issue bundle is the union of the masks of the
micro-op's sources as held by its entry when it was selected. It never contains
the load's own slot bit, because a miss puts that bit on ``o_spec_cancel`` in
S+5, which would drop the missing load from the LSU before its fill.

Status handling
---------------

A status belongs to the issue that took the slot four cycles earlier, and is
matched to it by slot, never by the load's entry. The same load can have two
issues in the LSU at once, an issue cancelled by its source, which still owes
its status, and the reissue after the source's fill. The slot table holds for
each slot the load's entry and a live flag, which is cleared when the issue is
cancelled (a bit of its sources is cancelled) or killed by a flush. A status for
a slot whose flag is clear drives nothing.

========  ===========================================================  ============================
Status    Engine in S+4                                                Execution units in S+5
========  ===========================================================  ============================
hit       The slot bit is set in ``clear_mask`` and removed from       ``o_spec_clear`` removes the
          every source, busy-table register and delay-line stage. The  bit from every micro-op in
          load completes and its entry is released.                    flight, including the bundle
                                                                       on the issue port and missed
                                                                       loads in the LSU.
miss      The slot bit is set in ``cancel_mask``. Every source         ``o_spec_cancel`` drops
          holding it returns to not ready. An issued entry holding it  every micro-op in flight
          returns to waiting, its destination returns to not ready,    whose poison holds the bit,
          and a load among them loses its live flag. Every busy-table  including the bundle on the
          register holding the bit and the load's own destination      issue port. The LSU keeps
          return to not ready. The load's entry is released and the    the missed load and later
          reorder buffer entry is marked missed.                       sends its fill on late bus
                                                                       0.
conflict  As for a miss, except that the load's entry returns to       As for a miss. The LSU
          waiting with its sources still ready, so it can be selected  forgets the load.
          again from S+5.
========  ===========================================================  ============================

A load's sources carry no poison when its own status arrives, because every load
they depend on reported at least four cycles before the load was selected. The
load therefore leaves the scheduler on a hit or a miss without waiting for any
other status.

``clear_mask`` and ``cancel_mask`` of a cycle act on every value written at the
end of that cycle, not only on the state at its start. They act on the dispatch
ready lookup and its bypass (DR-04), on every tag broadcast of the cycle, so a
broadcast holding a cancelled bit wakes nothing and cleared bits are not written
(DR-04), and on every delay-line stage, including the stage written by a load
selected in the cycle (DR-14). A micro-op is therefore never woken, dispatched
or placed in the delay line with a bit that is cancelled or retired at the same
clock edge. At every clock edge each bit held by a source, a busy-table register
or a delay-line stage names a slot that is held by a live issue. The RTL carries
this as an assertion (``a_poison_live``), because a clear or cancel missed at one
edge breaks it at that edge, long before a wrong result or a hang shows.

Release, slots and flush
------------------------

An entry is released when its micro-op has issued and no source holds a poison
bit, that is, when every load it speculatively depended on has hit. A load's
entry is held until its own status and is released on a hit or a miss (DR-11).
A released entry holds no poison, so no later cancel can reach it, and the
execution units never drop a micro-op whose entry has been released.

A slot is held from S to S+4 and freed by the engine's delay line at the end of
S+4, whatever the LSU reports and whether or not the issue was cancelled or
killed (DR-09). A load selected in S+5 on the same port takes the same slot, so
a slot is always free when its cycle comes round. The LSU reports exactly one
status for every load issue, including issues that the engine has cancelled or
killed. A micro-op that keeps a bit after the hit that retired it can be dropped
by the cancel of the next load in that slot. Without ``o_spec_clear`` a DIV that
was selected in S+4 on a hit, and whose entry was therefore released, would be
dropped five or more cycles later when the slot's next load misses, and never
complete. The same holds for a missed load in the LSU that was issued with the
bit of a load that hit.

A flush of thread t in cycle F kills t's waiting, issued and cancelled entries
at the end of F, clears the live flag of every slot of a killed load, and drops
the delay-line stages of killed loads. A micro-op of t in DS in cycle F is not
written. A micro-op of t that the picker selects in F and that the flush kills
is not issued, so a load selected in F and killed takes no slot and owes no
status. The models issue such a micro-op anyway, which is the more general case,
because its status is then ignored like that of any killed load. From F+1 the
execution units and the LSU send no completion, wakeup or fill for a killed
micro-op. Reports for killed micro-ops that arrive in F are dropped by the
engine. Statuses are always reported, and are ignored for killed loads.

A load is selected only after every older store of its own thread has left the
scheduler, and the LSU forwards store data to it. Stores carry no destination
and wake nothing, so they take no part in poison propagation, and neither model
contains them. A load held back by an older store is close to a load dispatched
later, which both models cover. What is left out is a load that is ready but
held while younger micro-ops of its thread are already waiting.

Models
------

Two Murphi models are in ``dv/model``. ``make model`` generates each verifier
with rumur, compiles it with ``-O2 -mcx16`` and runs it on two threads. Both
check the same properties:

* every micro-op that completes does so exactly once, and never before its
  producer,
* no micro-op reads a source operand before the producer's data is valid (a
  ghost flag per value, set by a hit, a fill or an execution),
* the execution units never drop a micro-op whose entry has been released,
* every poison bit in the engine names a held, live slot,
* a slot is free when its cycle comes round (cycle model), and a status always
  finds its slot held by its load,
* liveness, which is rumur's: from every reachable state a state is reachable in
  which every micro-op has completed or been flushed, every entry is released,
  every slot is free and nothing is in flight. A hang or a leaked slot is found
  without fairness assumptions, while an environment that conflicts without end
  is not reported.

==================  ========================================================  ======================================
Model               Contents                                                  Left out
==================  ========================================================  ======================================
``replay_msg.m``    Messages between the engine and the units: issue,         Cycle timing. It is replaced by
                    speculative wakeup, status, clear, cancel, fill,          ordering: a status is handled only
                    completion and flush kill, with an ordered path from the  after its load's wakeup, a micro-op
                    engine to the units (depth 3) and one back from the LSU   runs only when the bits it carries are
                    and one from the other units (depth 2 each). The          resolved, and an ALU consumer runs
                    dispatch lookup and every wakeup are separate steps, so   after its ALU producer. One shadow
                    clears and cancels can meet them. One thread: L1 load,    slot per load port, so two loads are
                    DV divide on L1, L2 load on L1, AL ALU on L2, A2 ALU on   in flight only on different ports. No
                    AL. One flush of any suffix of the program. A message     second thread, stores, MUL or DIV
                    that the receiving state does not expect fails an         busy. A full channel stalls its
                    assertion.                                                sender. Issues are told apart by a
                                                                              one-bit issue number.
``replay_cycle.m``  The pipeline cycle by cycle: select from flops with the   At most one micro-op per thread is
                    oldest-first picker, ALU broadcast at select, the load    dispatched per cycle. No stores, MUL,
                    delay line to S+3, status in S+4 with the same-cycle      result-bus reservation, DIV busy input
                    rule, ten shadow slots with live flags, per-source ready  or FP port. Both ALU micro-ops use P0.
                    and poison, the busy table, the dispatch lookup with      A flushed thread presents no new-path
                    bypass, registered ``o_spec_clear`` and                   micro-ops. Status outcomes of issues
                    ``o_spec_cancel`` in S+5, the LSU status pipe, a DIV of   that the engine ignores are still
                    any latency on the late bus, fills on any later cycle     chosen freely.
                    (one per cycle). Thread 0 runs L1, DV, L2, AL and A2 as
                    in the message model, and thread 1 runs an independent
                    load L3 on either port. One flush of thread 0 from any
                    micro-op on, or of thread 1, in any cycle.
==================  ========================================================  ======================================

.. table:: Results of ``make model``

   ==================  ========  ===========  ===========  ========
   Model               States    Rules fired  Run time     Result
   ==================  ========  ===========  ===========  ========
   ``replay_msg.m``    554,885   2,477,235    33 to 41 s   no error
   ``replay_cycle.m``  322,980   1,552,350    99 to 116 s  no error
   ==================  ========  ===========  ===========  ========

Run times are for two verifier threads on a shared machine and include the
liveness check. The figures are from ``make model`` (commit not recorded).

Planted faults
--------------

Each review fault was planted on a copy of a model, outside the repository, and
the copy was run. Every fault was found. Where two checks are given, the first
is the one that fails first, and the second is the data or progress failure
found with the structural checks removed from the copy.

=====================  ========================================  ========================  ========================
Fault                  Change                                    Cycle model               Message model
=====================  ========================================  ========================  ========================
DR-04, lookup          The dispatch lookup reads the busy-table  stale poison, then        stale poison, then
                       flops and the bypass without the cycle's  operand read before its   operand read before its
                       clears and cancels.                       data is valid             data is valid
DR-04, broadcast       An ALU broadcast in its select cycle is   stale poison, then        stale poison, then
                       not filtered.                             operand read before its   operand read before its
                                                                 data is valid             data is valid
DR-09                  No status is sent for a killed load, and  slot still held when its  liveness (the slot is
                       the slot is freed only by a status.       cycle comes round         never freed)
DR-11                  A load's entry is released at issue like  liveness (the             status for a load whose
                       any other.                                conflicting load never    entry is released
                                                                 completes)
DR-14                  The delay-line stage written in the       stale poison, then        stale poison, then
                       status cycle is not filtered. In the      operand read before its   liveness (a consumer
                       message model, load wakeups in flight     data is valid             waits for ever)
                       are not filtered.
no ``o_spec_clear``    The units do not remove cleared bits. In  released micro-op with    cancel of a micro-op
                       the message model a clear still ends the  poison in the units,      with no entry
                       wait for the status.                      then cancel of a
                                                                 micro-op with no entry
own slot bit on issue  A load's issue bundle carries its own     cancel of a micro-op      cancel of a micro-op
                       slot bit.                                 with no entry (the        with no entry (the
                                                                 missed load)              missed load)
=====================  ========================================  ========================  ========================

Counterexamples as directed tests
---------------------------------

Each case below is a counterexample found by a model, reduced to the stimulus
that a unit test of ``gw_sched`` with ``gw_replay`` and ``gw_busy`` can drive.
S is the select cycle of the first load. Expected is the correct behavior, and
seen is what the faulty design did. The last case was found while the cycle
model kept one LSU record per micro-op, as an RTL tracking loads by entry would.
The message model found the same faults as the cycle model, and its
counterexamples reduce to the same cases.

===============  ==============================================  ============================  ==============================
Case             Stimulus                                        Expected                      Seen
===============  ==============================================  ============================  ==============================
DR-04 lookup     L1 is selected on P3 in S. DV (DIV on L1)       DV is written not ready and   DV is written ready with L1's
                 reaches DS in S+4, the cycle in which L1's      is selected only after L1's   bit, is selected in S+5 and
                 status is a miss.                               fill.                         reads L1's register in S+6,
                                                                                               before the fill.
DR-04 broadcast  L1 is selected on P3 in S and hits. L2 (load    AL returns to waiting, its    A2 takes AL's broadcast
                 on L1) is selected on P3 in S+4. AL (ALU on     broadcast in S+8 wakes        through the lookup bypass, is
                 L2) is dispatched in S+7 and selected in S+8,   nothing and A2 is written     selected in S+9 and reads AL's
                 the cycle in which L2's status is a miss. A2    not ready.                    result in S+10, although AL
                 (ALU on AL) reaches DS in S+8.                                                was dropped in S+9.
DR-09            Thread 1's load L3 is selected on P3 in cycle   L3's status is ignored, the   With no status for the killed
                 F, in which thread 1 is flushed. Thread 0's L1  delay line frees the slot at  load and the slot freed only
                 is selected on P3 in F+5.                       the end of F+4 and L1 takes   by a status, the slot is still
                                                                 it in F+5.                    held in F+5. Five such flushes
                                                                                               on a port stop every load of
                                                                                               every thread on it.
DR-11            Thread 1's load L3 has no sources and is        L3 is selected again from     L3's entry was released at
                 selected on P4 in S. Its status in S+4 is a     S+5 and completes.            issue, nothing reissues it and
                 conflict.                                                                     it never completes.
DR-14            L1 is selected on P3 in S. L2 (load on L1) is   L2's delay-line stage is      L2's stage broadcasts in S+7
                 selected on P3 in S+4, the cycle in which L1's  dropped in S+4. AL stays not  with both slot bits. AL is
                 status is a miss. AL (ALU on L2) is dispatched  ready until L2 is reissued    selected in S+8 and reads L2's
                 in S+7.                                         after L1's fill.              result in S+9, but L2's issue
                                                                                               was dropped in S+5.
clear            L1 is selected on P3 in S and hits. DV (DIV on  DV completes.                 Without ``o_spec_clear`` DV
                 L1) is selected in S+4 and its entry is                                       still carries L1's bit,
                 released by the hit. L2 (load on L1) reaches                                  ``o_spec_cancel`` in S+10
                 DS in S+4 and is selected on P3 in S+5, taking                                drops it and nothing reissues
                 L1's slot. L2's status in S+9 is a miss, while                                it.
                 DV is still executing.
own bit          L1 is selected on P3 in S. Its status in S+4    The LSU keeps L1 and sends    With its own slot bit on the
                 is a miss.                                      its fill.                     issue bundle, L1 matches
                                                                                               ``o_spec_cancel`` in S+5, the
                                                                                               LSU drops it and no fill
                                                                                               comes.
status by slot   L1 is selected on P3 in S. L2 (load on L1) is   The status in S+8 drives      With statuses matched to the
                 selected in S+4, the cycle in which L1's        nothing, because its slot is  load instead of the slot, the
                 status is a miss, so L2's issue is cancelled.   not live. L2's reissue is     reissue is taken as missed in
                 L1's fill arrives in S+5 and L2 is selected     decided by its own status in  S+8 and filled in S+9, the
                 again on the same port in S+6. The status of    S+10.                         cycle in which its own delay
                 the cancelled issue in S+8 is a miss.                                         line broadcasts, so L2's tag
                                                                                               is broadcast twice.
===============  ==============================================  ============================  ==============================
