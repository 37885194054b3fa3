gw_capctl
=========

``gw_capctl`` holds the cap level of every thread and turns it into the caps
of the seven structures. It counts the micro-ops committed by each thread in a
window of every epoch of EPOCH cycles and, at the end of each epoch, moves the
levels in global or per-thread mode. The algorithms compare counts over equal
windows, so no divider is needed.

Levels and caps
---------------

The level in force for thread t is FIXED_LEVEL[t] in fixed mode, the shared
level in global mode, and in per-thread mode the thread's accepted level or,
while a trial moves it, its trial level. Each cycle the caps
``max(1, min(level * ratio / 8, size))`` and the miss caps
``max(1, min(MISS_LEVEL * ratio / 8, size))`` are registered, so a level or
register change reaches ``gw_acct`` one cycle later. ``o_level``, which the
LEVEL status register reads, is registered in the same way. In reset both
registers take LEVEL_INIT and its caps.

Epochs and the counting window
------------------------------

The epoch counter c counts cycles from 0. The EPOCH and SETTLE in force are the
register values, except that in per-thread mode an EPOCH of 1 or 2 acts as 3
and a SETTLE below 3 acts as 3, the mode being the mode in force in that cycle.
The epoch ends in the cycle in which c is the EPOCH in force minus 1 or more,
so lowering EPOCH in mid-epoch ends the epoch at once.

In every mode the unit keeps one count per thread and a total. A micro-op on
the commit port in a cycle with c at or above the SETTLE in force is added to
the count of its thread and to the total. The counts of an epoch therefore
cover cycles SETTLE to EPOCH - 1 and restart from zero in the first cycle of
the next epoch. Each count and the total are 32 bits and saturate at
``2^32 - 1``. The uncounted start of the epoch takes the drain of a thread whose
level fell, and both adaptive modes count the same window.

EPOCH 0 stops adaptation. In every cycle in which EPOCH is 0 the epoch
counter, the counts, the total and the park record are held at zero, no epoch
ends, and in per-thread mode the epoch kind becomes reference. When EPOCH is
written above zero again, an epoch starts from c = 0.

Park and settings records
~~~~~~~~~~~~~~~~~~~~~~~~~

Thread t is parked in cycle c when ``i_park_active[t]`` is high in c.
``i_park_active`` is the engine's ``i_park`` registered once by ``gw_flush``,
and it is low in the first cycle after reset. The park state changes in cycle
c when ``i_park_active`` of any thread differs from its value in c - 1, the
value before the first cycle after reset being taken as low. The park record
of an epoch is set when the park state changes in any cycle of the epoch, its
first and last cycles included.

The settings record of an epoch is set when the value of the EPOCH, SETTLE,
LEVEL_LOW or LEVEL_HIGH register in any cycle of the epoch, its first and last
cycles included, differs from its value in the cycle before. No record is set
in the first cycle after reset. While EPOCH is 0 the record is held clear, and
a change in the first cycle in which EPOCH is non-zero again does not set it,
because the epoch that starts there runs wholly at the new values. Per-thread
mode makes a trial void when either record of one of its epochs is set, so
every epoch of a trial is counted over the same window and every trial level
stays within the bounds it was chosen in.

Bounds and steps
----------------

The bounds are LOW and HIGH, swapped when LOW is above HIGH. A sum or
difference of a level and STEP is formed one bit wider than a level, a
difference below zero is taken as zero, and only then is the result compared
with the bounds. STEP 0 leaves every level unchanged in both adaptive modes,
also outside the bounds, and leaves the global direction unchanged.

In global mode a step moves the level by STEP in its direction. A result at or
above HIGH becomes HIGH with the direction down, and a result at or below LOW
becomes LOW with the direction up. With a non-zero STEP this brings a level
outside the bounds onto a bound at its first step.

In per-thread mode a step never turns a direction by itself. A level is blocked
upward when it is HIGH or more, and downward when it is LOW or less. A step of
an unblocked level is ``clamp(level + STEP)`` upward and ``clamp(level - STEP)``
downward, where clamp limits a value to LOW..HIGH, and a blocked level keeps its
value. A level outside the bounds is therefore brought inside by its first step
that is neither blocked nor of size 0.

Global mode
-----------

Global mode is the hill climber of the reference paper (Güngörer and Küçük,
"Dynamic Capping of Physical Register Files in Simultaneous Multi-threading
Processors for Performance", section 2 and Algorithm 1), with the bounds and
grace rules fixed (DR-15). The count used is the total of the epoch's window,
and an improvement is a total that exceeds the stored total by more than
THRESHOLD. In the last cycle of an epoch, with the register values of that
cycle:

1. In a grace period, the grace count is decremented and the level holds.
   When it reaches zero the next evaluation is a first epoch.
2. Otherwise, on a first epoch or an improvement, the total is stored and the
   level takes one step.
3. Otherwise the level holds and a grace period of GRACE epochs starts (with
   GRACE 0 the next evaluation is a first epoch).

The new level is in force from the next cycle.

Per-thread mode
---------------

Per-thread mode searches for a level per thread with trials. A trial moves one
thread by one step (a thread trial), every unparked thread by one step (a joint
trial) or every unparked thread to a bound (a far trial). It runs P pairs of
epochs, each a reference epoch at the accepted levels followed by a trial epoch
at the trial levels, and is judged on the counts summed over its trial epochs
against those summed over its reference epochs. P is the PAIRS field of TRIAL,
latched when the trial is chosen, and a PAIRS of 0 acts as 1.

The alternation cancels a program drift that is slow against one pair, and the
bar is a fraction of the reference sum, so it scales with the count. After
reset and after every mode change two far trials come first, to LOW and then to
HIGH, because a level can need 11 steps to reach a bound. Joint steps follow
until a joint step has been refused in both directions, and then thread trials.
The total can hide one thread's loss behind another's gain, so a trial is kept
only if every thread unparked at its choice stays above a floor taken from its
own reference sum.

State
~~~~~

==================================  ======================  ========================================================
State                               Reset and mode change   Meaning
==================================  ======================  ========================================================
accepted level, per thread          LEVEL_INIT              level in force outside the thread's trials
direction, per thread               up                      direction of the thread's next thread trial
reversed flag, per thread           clear                   the thread's last thread trial was refused (or forced at
                                                            a bound)
grace count, per thread             0                       turns the thread still rests in the thread phase
far stage                           down                    far trial still to run: down, up or none
far retry                           clear, none held        the far trial of the stage is run again once, with the
                                                            threads in its held set left at their accepted levels
phase                               joint                   joint phase or thread phase
joint direction                     up                      direction of the next joint trial
joint reversed flag                 clear                   the last joint trial was refused (or forced at a bound)
refusal count                       0                       thread trials refused in a row, saturating at ``2 *
                                                            NUM_THREADS``
accepted run count and direction    0, up                   thread trials accepted in a row, all in the run's
                                                            direction, saturating at ``NUM_THREADS``
turn pointer                        thread 0                first thread considered for the next thread trial
epoch kind                          reference               whether the running epoch is a reference or a trial
                                                            epoch
trial                               none                    whether a trial is running, its kind, its thread, the
                                                            set of threads it moved, their trial levels, its P and
                                                            the number of its pairs begun
sums                                zero                    per thread, the counts summed over the reference epochs
                                                            and over the trial epochs of the running trial
void record                         clear                   a park or settings record was set in an epoch of the
                                                            running trial
stored bar and floors               not set                 bar and per-thread floors of the last reference epoch,
                                                            always set before a trial is judged
==================================  ======================  ========================================================

End of a reference epoch
~~~~~~~~~~~~~~~~~~~~~~~~

Let C[u] be thread u's count of the epoch and C_total the epoch total. When no
trial is running, the reference sum of every thread becomes C[u] and the
reference total becomes C_total. When a trial is running, C[u] is added to the
reference sum of u and C_total to the reference total, and the void record is
set when the park record or the settings record of the epoch is set. Let R[u]
be the resulting reference sum and R_total the reference total. Sums and totals
are 32 bits and saturate at ``2^32 - 1``, so R_total can be less than the sum
of R[u] over the threads. The unit stores the bar

``R_total + (R_total >> BAR_SHIFT)``, with the shifted term taken as 0 when
BAR_SHIFT is 0,

formed 33 bits wide, so it does not wrap, and for every thread the floor

``R[u] - (R[u] >> SHIFT) - SLACK``, taken as 0 when it is negative,

where SHIFT and SLACK are the fields of GUARD. SHIFT 0 gives a floor of 0,
which turns the guard off.

When a trial is running, the next epoch is a trial epoch at the trial levels
stored at the choice, and nothing else changes. Otherwise the unit makes the
choice of the next epoch. The threads unparked at the choice are those with
``i_park_active`` low in the last cycle of the reference epoch, and u is their
number.

1. If u is below 2, the next epoch is a reference epoch and the choice changes
   no other state, because the caps do not apply and a trial could not be
   measured.
2. If the far stage is not none, the target is LOW for the stage down and HIGH
   for the stage up. When STEP is 0 the far stage becomes none. When every
   unparked thread outside the held set of the far retry has the target as
   its accepted level, the stage moves on (down to up, up to none), the far
   retry is cleared with no thread held, and this step is taken again.
   Otherwise the next epoch runs a far trial, in which every unparked thread
   outside the held set takes the target as its trial level, and the threads
   it moves are those threads. Steps 3 to 8 are not taken.
3. In the thread phase, if the refusal count is 2u or more, the joint phase is
   entered with the joint direction kept.
4. Otherwise, in the thread phase, if the accepted run count is u or more, the
   joint phase is entered with the run's direction as the joint direction.
5. On entering the joint phase in step 3 or 4, the joint reversed flag is
   cleared and the refusal count and accepted run count become 0.
6. In the joint phase the next epoch runs a joint trial. If every unparked
   thread is blocked in the joint direction, the trial is forced. A forced
   joint trial with the joint reversed flag already set is not run (step 7).
   Otherwise a forced trial turns the joint direction and sets the joint
   reversed flag. Every unparked thread then takes one step in the joint
   direction, and the threads it moves are the unparked threads.
7. A joint trial that is not run counts as refused in both directions. The
   thread phase starts as after a refused joint trial (see below) with the
   joint direction as it stands, and the choice goes on at step 8.
8. In the thread phase the threads are considered in turn from the turn
   pointer, wrapping after the last thread, for at most one lap of
   NUM_THREADS threads. The lap stops at the chosen thread, so the threads
   after it are not considered and keep their grace counts. A parked thread is
   passed over. A thread with a grace count above zero is passed over and its
   grace count is decremented. A thread that is blocked in its own direction
   while its reversed flag is set is not run. It counts as refused in both
   directions, so its direction is kept, its reversed flag is cleared, its
   grace count becomes GRACE, the refusal count is incremented, the accepted
   run count becomes 0, and it is passed over. The first thread in the lap
   that is not passed over is chosen, and the turn pointer moves to the thread
   after it. If the chosen thread is blocked in its own direction, the trial
   is forced, so its direction turns and its reversed flag is set. The thread
   then takes one step in its direction, which is the direction of the trial.
   If no thread is chosen in the lap, the turn pointer stays and the next
   epoch is a reference epoch.

When a trial is chosen, it is running from the next epoch on, with P taken from
PAIRS in the last cycle of the reference epoch and one pair begun. The void
record is set when the park record or the settings record of the reference
epoch is set, and cleared otherwise. It is cleared whenever a trial ends,
whether it was judged, found void, dropped by EPOCH 0 or ended by a mode
change.

A forced trial sets the reversed flag because the direction past the bound
cannot be tried, so it counts as tried and refused. A refusal of a forced
trial therefore ends the joint phase or starts the thread's grace at once.
A joint or thread trial runs at the accepted levels only when no step can
change them (STEP 0, or LOW equal to HIGH with the levels on the bound).

End of a trial epoch
~~~~~~~~~~~~~~~~~~~~

C[u] is added to the trial sum of thread u and C_total to the trial total, or
they become them in the trial epoch of the first pair, and the void record is
set when the park record or the settings record of the epoch is set.

A trial whose void record is set is void. It ends with no outcome. The accepted
levels return, the next epoch is a reference epoch with no trial running, and
no other state changes. Changes made at its choice (grace counts, the turn
pointer, the turn of a forced trial and the effects of candidates that were not
run) stand, and a far trial keeps its stage and its far retry, so it is chosen
again.

Otherwise, when fewer than P pairs have begun, the next epoch is the reference
epoch of the next pair, at the accepted levels, and nothing else changes.

Otherwise the trial is judged. Let T[u] be thread u's trial sum and T_total the
trial total. The guarded threads are the threads unparked at the choice, which
includes the thread of a thread trial. The trial is accepted when both hold:

* ``T_total`` is greater than the stored bar, and
* ``T[u]`` is at least the stored floor of u for every guarded thread u.

The trial then ends, and the next epoch is a reference epoch with no trial
running.

======  ==================================================  ==================================================
Trial   Accepted                                            Refused
======  ==================================================  ==================================================
far     Every moved thread takes its trial level (the       No level changes. When T_total is greater than the
        target of the stage) as its accepted level. The     bar and the far retry is clear, the far retry is
        far stage moves on (down to up, up to none), and    set, its held set becomes the guarded threads below
        the far retry is cleared with no thread held.       their floors, and the stage is kept. Otherwise the
                                                            far stage moves on, and the far retry is cleared
                                                            with no thread held.
joint   Every moved thread takes its trial level as its     The joint direction turns. If the joint reversed
        accepted level. The joint reversed flag is          flag was clear it is set. If it was set, both
        cleared. The joint direction is kept, so the next   directions have been refused and the thread phase
        joint trial goes the same way.                      starts.
thread  The thread takes its trial level as its accepted    The thread's direction turns. If its reversed flag
        level, its reversed flag is cleared and the         was clear it is set. If it was set, it is cleared
        refusal count becomes 0. If the accepted run count  and the grace count becomes GRACE. The refusal
        is above 0 and the run's direction is the trial's   count is incremented and the accepted run count
        direction, the count is incremented. Otherwise the  becomes 0.
        count becomes 1 and the run takes the trial's
        direction.
======  ==================================================  ==================================================

When the thread phase starts, every thread's direction is set to the joint
direction as it stands after the refusal, every reversed flag and the joint
reversed flag are cleared, and the refusal count and accepted run count become
0. Grace counts are kept.

Far and joint trials leave the directions, reversed flags and grace counts of
the threads unchanged, and they move threads that rest in grace. A far trial
changes no state but the accepted levels, the far stage and the far retry. The
thread phase runs until 2u thread trials in a row have been refused, or u in a
row have been accepted in the same direction, with u taken at the choice that
checks it.

Timing
~~~~~~

Let E be the last cycle of an epoch. The per-thread evaluation uses the counts
of the epoch (the commits of E included), the park record of the epoch (a
change in E included), ``i_park_active`` of E, and LOW, HIGH, STEP, GRACE,
GUARD and TRIAL of E. The evaluation is pipelined over cycles E+1 and E+2, and
its result (accepted levels, the next epoch kind and the trial levels) is in
force from cycle E+3, the third cycle of the next epoch. In cycles E+1 and E+2
the levels in force of the ended epoch still apply. ``o_level`` and the caps
follow one cycle later, from E+4, which is cycle 3 of the epoch.

.. table:: Per-thread evaluation pipeline

   =====  ============================================  ============================================
   Cycle  End of a reference epoch                      End of a trial epoch
   =====  ============================================  ============================================
   E      final sums, park record and settings          final sums, park record and settings
          registered                                    registered
   E+1    bar, ``R >> SHIFT`` and steps of every        trial total compared with the bar and every
          level in both directions registered           sum with its floor, results and void record
                                                        registered
   E+2    floors registered, next trial chosen or       trial judged, outcome applied, or the next
          running trial kept, trial levels registered   pair begun
   E+3    trial levels in force                         accepted levels in force
   =====  ============================================  ============================================

An evaluation is dropped without effect when EPOCH is 0 in E+1 or E+2, or
when the mode changes in one of those cycles.

Special cases
~~~~~~~~~~~~~

Most cases follow from the rules above. These do not, or not plainly.

* When a park leaves fewer than two threads unparked, a trial already running
  goes on to the end of its next trial epoch at its trial levels and is then
  void.
* With no cycle counted both sums are zero and every trial is refused. The
  levels never move, while the far stage, phases, flags and grace counts go on
  as for refused trials. A reference sum that saturates also refuses the trial,
  because the bar does not wrap.
* While EPOCH is 0 the accepted levels are in force from the second cycle in
  which EPOCH is 0 on, because the epoch kind becomes reference at the end of
  the first. The first such cycle keeps the levels in force of the cycle before
  it, unless it is E+3 of an evaluation, whose result is in force. A trial
  running when EPOCH is written to 0 ends without a judgement and changes no
  other state, and a far trial keeps its stage. The epoch that starts when
  EPOCH becomes non-zero is a reference epoch with no trial running.

Limitations
~~~~~~~~~~~

The guard bounds the loss of a thread in one trial only, so losses can
compound over a run of accepted trials. It does not know the miss hold, and a
thread held at MISS_LEVEL is guarded and tried like any other. Where one
thread's step changes the total by less than the spread of the summed
difference, thread trials are kept almost at random and thread levels wander by
a step or two about the best level, which costs little by the same measure. A
drain longer than SETTLE falls into the counted window of the trial epoch, and
the reference epoch after it can start below its own caps, so such a trial is
judged partly on the drain. The far trials are taken only after reset and
after a mode change, so a program whose best level moves later is followed by
joint and thread steps alone.

Mode changes
------------

The mode changes at the end of a cycle that is the last cycle of an epoch, or
in which EPOCH is 0, when the MODE field of CTRL in that cycle names another
mode than the mode in force (MODE 2 and 3 being one mode). A CTRL write takes
effect at the end of its access phase, so a write whose access phase is the
last cycle of an epoch is taken at the end of the next epoch, and a change
written back before the epoch ends changes nothing.

No per-thread evaluation is made for the epoch in which the mode changes, and
an evaluation in flight is dropped. The new mode's levels are in force from the
cycle after the change (FIXED_LEVEL in fixed mode, and in both adaptive modes
LEVEL_INIT as it reads in the change cycle, before a write whose access phase
is that cycle), and ``o_level`` and the caps follow one cycle later. The
adaptive state takes the values of the state table, and global mode starts with
a first epoch. In fixed mode a write of FIXED_LEVEL[t] is in force from the
cycle after its access phase.

The reset values of EPOCH, SETTLE, THRESHOLD, TRIAL and GUARD were chosen from
the spread of the fixed-level runs of ``make measure-caps-fixed``, as given in
:doc:`../verification_caps` (Level sweep and adaptive settings).

Structure
---------

====================  ===========================================================================================
Module                Content
====================  ===========================================================================================
``gw_capctl``         mode, global climber, per-thread state, trial outcomes, level in force and assertions
``gw_capctl_epoch``   epoch counter, counting window, park and settings records, epoch totals and the reference
                      and trial sums, built up during the epoch so that the final sums are registered at E
``gw_capctl_judge``   bar and floors of a reference epoch, compares of a trial epoch (E+1 and E+2)
``gw_capctl_choice``  far stage and far retry, joint phase and the thread lap of a choice
``gw_capctl_caps``    scaling of a level to the caps of the seven structures
====================  ===========================================================================================

Assertions
----------

The unit asserts that a global step of non-zero size stays within the bounds,
that trials run only in per-thread mode, that the evaluation pipeline is empty
at every per-thread epoch end, that a thread trial moves its own thread alone,
that no trial moves a thread parked at its choice, that a far trial moves every
thread it moves to the same bound at its choice, that the thread of a thread
trial is not in grace, that a reversed flag and a grace count are never both
set, that no trial level lies outside the bounds unless it equals the accepted
level at its choice, and that every cap lies between 1 and its structure size.
