Load speculation and replay protocol
====================================

A load's dependents are woken before the load's status is known, on the
assumption that it hits. Every speculative wakeup carries a bit naming the
load's shadow slot, and every value woken from it inherits the bit. When the
status arrives, the bit is either cleared everywhere (hit) or every micro-op
holding it is cancelled and waits for a correct wakeup (miss or bank
conflict). The engine and the execution units agree on the outcome through
``o_spec_clear`` and ``o_spec_cancel``.

The rules below are stated to the cycle. Cycle numbers are relative to S,
the cycle in which the load port picker selects the load. The load appears on
its issue port in S+1, which is the cycle I of :doc:`interface`. The protocol
was model-checked in Murphi before its RTL was written, and the rules below
include what the models showed to be necessary.

Timing
------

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

Only the dependents selected in S+4 can be in flight with the bit, so exactly
one cycle of dependents is cancelled by a miss or a conflict.

Poison bits
-----------

Each poison mask has one bit per shadow slot (10 bits). Every tag broadcast
carries a mask:

* the load delay line broadcast in S+3 carries the load's own slot bit and the
  bits of its source as they stood when it was selected,
* an ALU micro-op broadcasts in the cycle it is selected, carrying the bits of
  its sources, so its dependent can be selected in the next cycle,
* the late buses (fills, DIV and FDIV completions) carry no bits.

Every scheduler source and every busy-table register keeps the mask it was
woken with. A source that is speculatively ready at dispatch inherits the
mask of the busy-table register, with the same-cycle bypass from the tag
buses.

The ``poison`` field of an issue bundle is the union of the masks of the
micro-op's sources as held by its entry when it was selected. It never
contains a load's own slot bit. The load's own status is handled by the LSU,
and a miss puts the load's own bit on ``o_spec_cancel`` in S+5, which would
drop the missing load from the LSU before its fill.

Status handling
---------------

A status belongs to the issue that took the slot four cycles earlier, and is
matched to it by slot, never by the load's entry. The same load can have two
issues in the LSU at once: an issue cancelled by its source, which still owes
its status, and the reissue after the source's fill. The slot table holds for
each slot the load's entry and a live flag. The flag is cleared when the issue
is cancelled (a bit of its sources is cancelled) or killed by a flush. A status
for a slot whose flag is clear drives nothing.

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

A load's sources carry no poison when its own status arrives, because every
load they depend on reported at least four cycles before the load was
selected. The load therefore leaves the scheduler on a hit or a miss without
waiting for any other status.

Same-cycle rule
---------------

``clear_mask`` and ``cancel_mask`` of a cycle act on every value that is
written at the end of that cycle, not only on the state at its start:

* the dispatch ready lookup, including its bypass (DR-04),
* every tag broadcast of the cycle, so a broadcast holding a cancelled bit
  wakes nothing and the cleared bits are not written (DR-04),
* every delay-line stage, including the stage written by a load selected in
  the cycle (DR-14).

A micro-op is therefore never woken, dispatched or placed in the delay line
with a bit that is cancelled or retired at the same clock edge. At every clock
edge each bit held by a source, a busy-table register or a delay-line stage
names a slot that is held by a live issue. The RTL should carry this as an
assertion, because a clear or cancel missed at one edge breaks it at that
edge, long before a wrong result or a hang shows.

Entry release
-------------

An entry is released when its micro-op has issued and no source holds a
poison bit, that is, when every load it speculatively depended on has hit. A
load's entry is held until its own status and is released on a hit or a miss
(DR-11). A released entry holds no poison, so no later cancel can reach it,
and the execution units never drop a micro-op whose entry has been released.

Shadow slots
------------

A slot is held from S to S+4 and freed by the engine's delay line at the end
of S+4, whatever the LSU reports and whether or not the issue was cancelled
or killed (DR-09). A load selected in S+5 on the same port takes the same
slot, so a slot is always free when its cycle comes round. The LSU reports
exactly one status for every load issue, including issues that the engine
has cancelled or killed.

A micro-op that keeps a bit after the hit that retired it can be dropped by
the cancel of the next load in that slot. Without ``o_spec_clear`` a DIV that
was selected in S+4 on a hit, and whose entry was therefore released, is
dropped five or more cycles later when the slot's next load misses, and never
completes. The same holds for a missed load in the LSU that was issued with the
bit of a load that hit.

Flush
-----

A flush of thread t in cycle F kills t's waiting, issued and cancelled entries
at the end of F, clears the live flag of every slot of a killed load, and
drops the delay-line stages of killed loads. A micro-op of t in DS in cycle F
is not written. A micro-op of t that the picker selects in F and that the
flush kills is not issued, so a load selected in F and killed takes no slot and
owes no status. The models issue such a micro-op anyway. That is the more
general case for the protocol, because its status is then ignored like that of
any killed load. From F+1 the execution units and the LSU send no
completion, wakeup or fill for a killed micro-op. Reports for killed
micro-ops that arrive in F are dropped by the engine. Statuses are always
reported, and are ignored for killed loads.

Loads and stores
----------------

A load is selected only after every older store of its own thread has left the
scheduler, and the LSU forwards store data to it. Stores carry no destination
and wake nothing, so they take no part in poison propagation, and neither
model contains them. A load held back by an older store is close to a load
dispatched later, which both models cover. What is left out is a load that is
ready but held while younger micro-ops of its thread are already waiting.

Models
------

Two Murphi models are in ``dv/model``. ``make model`` generates each verifier
with rumur, compiles it with ``-O2 -mcx16`` and runs it on two threads. Both
check the same properties:

* every micro-op that completes does so exactly once, and never before its
  producer,
* no micro-op reads a source operand before the producer's data is valid
  (a ghost flag per value, set by a hit, a fill or an execution),
* the execution units never drop a micro-op whose entry has been released,
* every poison bit in the engine names a held, live slot,
* a slot is free when its cycle comes round (cycle model), and a status
  always finds its slot held by its load,
* liveness: from every reachable state, a state is reachable in which every
  micro-op has completed or been flushed, every entry is released, every slot
  is free and nothing is in flight.

The liveness property is rumur's: a state must remain reachable from every
state, so a hang or a leaked slot is found without fairness assumptions,
while an environment that conflicts without end is not reported.

==================  ===============================================  ==============================
Model               Contents                                         Left out
==================  ===============================================  ==============================
``replay_msg.m``    Messages between the engine and the units:       Cycle timing. It is replaced
                    issue, speculative wakeup, status, clear,        by ordering: a status is
                    cancel, fill, completion and flush kill, with    handled only after its load's
                    an ordered path from the engine to the units     wakeup, a micro-op runs only
                    (depth 3) and one back from the LSU and one      when the bits it carries are
                    from the other units (depth 2 each). The         resolved, and an ALU consumer
                    dispatch lookup and every wakeup are separate    runs after its ALU producer.
                    steps, so clears and cancels can meet them. One  One shadow slot per load port,
                    thread: L1 load, DV divide on L1, L2 load on     so two loads are in flight
                    L1, AL ALU on L2, A2 ALU on AL. One flush of     only on different ports. No
                    any suffix of the program. A message that the    second thread, stores, MUL or
                    receiving state does not expect fails an         DIV busy. A full channel
                    assertion.                                       stalls its sender. Issues are
                                                                     told apart by a one-bit issue
                                                                     number.
``replay_cycle.m``  The pipeline cycle by cycle: select from flops   At most one micro-op per
                    with the oldest-first picker, ALU broadcast at   thread is dispatched per
                    select, the load delay line to S+3, status in    cycle. No stores, MUL,
                    S+4 with the same-cycle rule, ten shadow slots   result-bus reservation, DIV
                    with live flags, per-source ready and poison,    busy input or FP port. Both
                    the busy table, the dispatch lookup with         ALU micro-ops use P0. A
                    bypass, registered ``o_spec_clear`` and          flushed thread presents no
                    ``o_spec_cancel`` in S+5, the LSU status pipe,   new-path micro-ops. Status
                    a DIV of any latency on the late bus, fills on   outcomes of issues that the
                    any later cycle (one per cycle). Thread 0 runs   engine ignores are still
                    L1, DV, L2, AL and A2 as in the message model,   chosen freely.
                    and thread 1 runs an independent load L3 on
                    either port. One flush of thread 0 from any
                    micro-op on, or of thread 1, in any cycle.
==================  ===============================================  ==============================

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

Each review fault was planted on a copy of a model, outside the repository,
and the copy was run. Every fault was found.

=====================  ==================================  ======================  ===============
Fault                  Change                              Cycle model             Message model
=====================  ==================================  ======================  ===============
DR-04, lookup          The dispatch lookup reads the       stale poison, then      stale poison,
                       busy-table flops and the bypass     operand read before     then operand
                       without the cycle's clears and      its data is valid       read before its
                       cancels.                                                    data is valid
DR-04, broadcast       An ALU broadcast in its select      stale poison, then      stale poison,
                       cycle is not filtered.              operand read before     then operand
                                                           its data is valid       read before its
                                                                                   data is valid
DR-09                  No status is sent for a killed      slot still held when    liveness (the
                       load, and the slot is freed only    its cycle comes round   slot is never
                       by a status.                                                freed)
DR-11                  A load's entry is released at       liveness (the           status for a
                       issue like any other.               conflicting load never  load whose
                                                           completes)              entry is
                                                                                   released
DR-14                  The delay-line stage written in     stale poison, then      stale poison,
                       the status cycle is not filtered.   operand read before     then liveness
                       In the message model, load wakeups  its data is valid       (a consumer
                       in flight are not filtered.                                 waits for ever)
no ``o_spec_clear``    The units do not remove cleared     released micro-op with  cancel of a
                       bits. In the message model a clear  poison in the units,    micro-op with
                       still ends the wait for the         then cancel of a        no entry
                       status.                             micro-op with no entry
own slot bit on issue  A load's issue bundle carries its   cancel of a micro-op    cancel of a
                       own slot bit.                       with no entry (the      micro-op with
                                                           missed load)            no entry (the
                                                                                   missed load)
=====================  ==================================  ======================  ===============

Where two checks are given, the first is the one that fails first, and the
second is the data or progress failure found with the structural checks
removed from the copy.

Counterexamples as directed tests
---------------------------------

Each case below is a counterexample found by a model, reduced to the
stimulus that a unit test of ``gw_sched`` with ``gw_replay`` and ``gw_busy``
can drive. S is the select cycle of the first load. Expected is the correct
behavior, and seen is what the faulty design did.

===============  ====================================  ===============  ==========================
Case             Stimulus                              Expected         Seen
===============  ====================================  ===============  ==========================
DR-04 lookup     L1 is selected on P3 in S. DV (DIV    DV is written    DV is written ready with
                 on L1) reaches DS in S+4, the cycle   not ready and    L1's bit, is selected in
                 in which L1's status is a miss.       is selected      S+5 and reads L1's
                                                       only after L1's  register in S+6, before
                                                       fill.            the fill.
DR-04 broadcast  L1 is selected on P3 in S and hits.   AL returns to    A2 takes AL's broadcast
                 L2 (load on L1) is selected on P3 in  waiting, its     through the lookup bypass,
                 S+4. AL (ALU on L2) is dispatched in  broadcast in     is selected in S+9 and
                 S+7 and selected in S+8, the cycle    S+8 wakes        reads AL's result in S+10,
                 in which L2's status is a miss. A2    nothing and A2   although AL was dropped in
                 (ALU on AL) reaches DS in S+8.        is written not   S+9.
                                                       ready.
DR-09            Thread 1's load L3 is selected on P3  L3's status is   With no status for the
                 in cycle F, in which thread 1 is      ignored, the     killed load and the slot
                 flushed. Thread 0's L1 is selected    delay line       freed only by a status,
                 on P3 in F+5.                         frees the slot   the slot is still held in
                                                       at the end of    F+5. Five such flushes on
                                                       F+4 and L1       a port stop every load of
                                                       takes it in      every thread on it.
                                                       F+5.
DR-11            Thread 1's load L3 has no sources     L3 is selected   L3's entry was released at
                 and is selected on P4 in S. Its       again from S+5   issue, nothing reissues it
                 status in S+4 is a conflict.          and completes.   and it never completes.
DR-14            L1 is selected on P3 in S. L2 (load   L2's delay-line  L2's stage broadcasts in
                 on L1) is selected on P3 in S+4, the  stage is         S+7 with both slot bits.
                 cycle in which L1's status is a       dropped in S+4.  AL is selected in S+8 and
                 miss. AL (ALU on L2) is dispatched    AL stays not     reads L2's result in S+9,
                 in S+7.                               ready until L2   but L2's issue was dropped
                                                       is reissued      in S+5.
                                                       after L1's
                                                       fill.
clear            L1 is selected on P3 in S and hits.   DV completes.    Without ``o_spec_clear``
                 DV (DIV on L1) is selected in S+4                      DV still carries L1's bit,
                 and its entry is released by the                       ``o_spec_cancel`` in S+10
                 hit. L2 (load on L1) reaches DS in                     drops it and nothing
                 S+4 and is selected on P3 in S+5,                      reissues it.
                 taking L1's slot. L2's status in S+9
                 is a miss, while DV is still
                 executing.
own bit          L1 is selected on P3 in S. Its        The LSU keeps    With its own slot bit on
                 status in S+4 is a miss.              L1 and sends     the issue bundle, L1
                                                       its fill.        matches ``o_spec_cancel``
                                                                        in S+5, the LSU drops it
                                                                        and no fill comes.
status by slot   L1 is selected on P3 in S. L2 (load   The status in    With statuses matched to
                 on L1) is selected in S+4, the cycle  S+8 drives       the load instead of the
                 in which L1's status is a miss, so    nothing,         slot, the reissue is taken
                 L2's issue is cancelled. L1's fill    because its      as missed in S+8 and
                 arrives in S+5 and L2 is selected     slot is not      filled in S+9, the cycle
                 again on the same port in S+6. The    live. L2's       in which its own delay
                 status of the cancelled issue in S+8  reissue is       line broadcasts, so L2's
                 is a miss.                            decided by its   tag is broadcast twice.
                                                       own status in
                                                       S+10.
===============  ====================================  ===============  ==========================

The last case was found while the cycle model kept one LSU record per
micro-op, as an RTL tracking loads by entry would. The message model found the
same faults as the cycle model, and its counterexamples reduce to the cases
above.
