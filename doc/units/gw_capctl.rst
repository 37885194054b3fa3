gw_capctl
=========

``gw_capctl`` holds the cap level of every thread and turns it into the caps
of the seven structures. It counts the micro-ops committed by each thread in a
window at the end of every epoch of EPOCH cycles and, at the end of each
epoch, moves the levels in global or per-thread mode. The algorithms compare
counts over equal windows, so no divider is needed.

Levels and caps
---------------

The level in force for thread t is FIXED_LEVEL[t] in fixed mode, the shared
level in global mode, and in per-thread mode the thread's accepted level or,
while it is moved by a trial, its trial level. Each cycle the caps
``min(level * ratio / 8, size)`` and the miss caps
``min(MISS_LEVEL * ratio / 8, size)`` are registered, so a level or register
change reaches ``gw_acct`` one cycle later. ``o_level`` is registered in the
same way and is what the LEVEL status register reads. Both registers take the
values of the reset configuration (LEVEL_INIT and its caps) in reset.

Epochs and the counting window
------------------------------

The epoch counter c counts cycles from 0. The epoch ends in the cycle in which
c is EPOCH - 1 or more, so lowering EPOCH in mid-epoch ends the epoch at once.
In per-thread mode an EPOCH of 1 or 2 acts as 3, because the per-thread
evaluation takes three cycles (see below). With EPOCH 0 the counter stays at
zero, no epoch ends and no level moves.

In every mode the unit keeps one count per thread and a total. A micro-op on
commit slot k in a cycle with c at or above SETTLE is added to the count of
its thread and to the total. Commits in cycles with c below SETTLE are not
counted. The counts of an epoch therefore cover cycles SETTLE to EPOCH - 1,
the last cycle included, and restart from zero in the first cycle of the next
epoch. When SETTLE is EPOCH or more, no cycle is counted and every count is
zero. Counts are 32 bits and wrap.

A lowered cap does not reclaim anything, so a thread whose level falls only
stops allocating until its holdings drain below the new caps. The uncounted
start of the epoch takes that drain, and the count shows the lowered
configuration once it has settled. Global mode counts the same window, so both
adaptive modes compare equal windows.

Bounds and steps
----------------

The bounds are LOW and HIGH, swapped when LOW is above HIGH.

Global mode keeps the step rule of the reference climber. A step moves the
level by STEP in its direction and the result is compared with the bounds. A
result at or above HIGH becomes HIGH with the direction down. A result at or
below LOW becomes LOW with the direction up. STEP 0 leaves the level and the
direction unchanged. The same rule brings a level that lies outside the bounds
onto a bound at its first step.

Per-thread mode uses a step that never turns a direction by itself. A level is
blocked upward when it is HIGH or more, and blocked downward when it is LOW or
less. A step of an unblocked level is ``clamp(level + STEP)`` upward and
``clamp(level - STEP)`` downward, where a difference below zero is taken as
zero and clamp limits a value to LOW..HIGH. A blocked level keeps its value.
A level outside the bounds is therefore brought inside by its first step that
is not blocked.

Global mode
-----------

Global mode is the hill climber of the reference paper (Güngörer and Küçük,
"Dynamic Capping of Physical Register Files in Simultaneous Multi-threading
Processors for Performance", section 2 and Algorithm 1), with the bounds and
grace rules fixed. The count used is the total of the epoch's window. An
improvement is a total that exceeds the stored total by more than THRESHOLD.
In the last cycle of an epoch:

1. In a grace period, the grace count is decremented and the level holds.
   When it reaches zero the next evaluation is a first epoch.
2. Otherwise, on a first epoch or an improvement, the total is stored and the
   level takes one step.
3. Otherwise the level holds and a grace period of GRACE epochs starts (with
   GRACE 0 the next evaluation is a first epoch).

The evaluation uses the register values of the last cycle, and the new level
is in force from the next cycle.

Per-thread mode
---------------

Per-thread mode searches for a level per thread with trials. A trial moves
one thread (a thread trial) or every unparked thread (a joint trial) by one
step for one epoch, and is judged against the reference epoch run just before
it at the accepted levels. Reference and trial epochs alternate, so a trial
is compared with the configuration it came from under nearly the same program
phase, and slow phase changes cancel in the difference.

Rules
~~~~~

The rules answer four faults seen with the earlier per-thread rules:

* Noise. A count over one epoch varied by 7% to 30% while one step of every
  thread changed the total by 10.6% at most. A trial is now decided on the
  difference of two adjacent epochs, in which slow phases cancel, and
  THRESHOLD is set above the spread of that difference. A difference of
  adjacent epochs with no level change has the spread of the epochs' fast
  noise, which falls as the window grows, so EPOCH and SETTLE set how much
  signal a decision rests on.
* Drain. A lowered level showed its cost inside its own epoch and its gain
  only later. The counting window starts SETTLE cycles into every epoch, so
  a lowered level is counted after its drain.
* Speed. With five round-robin candidates a joint step came at most every
  fifth epoch. After reset and after every mode change, trials are joint
  steps until a joint step has been refused in both directions. An accepted
  joint step takes two epochs, so the levels leave LEVEL_INIT at one step per
  two epochs.
* Trading. The total counted a gain of one thread against the loss of
  another, and a trial that took from one neighbor to give to another was kept
  on noise. A trial is now kept only if no guarded thread falls by more than
  one part in ``2^GUARD`` of its reference count.

The reference epoch after the trial is not used. For noise that is
independent from epoch to epoch, averaging the references on both sides of a
trial lowers the spread of the difference by 13%, while an accepted trial
would then need a third epoch, because the reference after it ran the old
configuration. That would make a joint step take three epochs instead of two.

State
~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Reset and mode change
     - Meaning
   * - accepted level, per thread
     - LEVEL_INIT
     - level in force outside the thread's trials
   * - direction, per thread
     - up
     - direction of the thread's next thread trial
   * - reversed flag, per thread
     - clear
     - the thread's last thread trial was refused (or forced at a bound)
   * - grace count, per thread
     - 0
     - turns the thread still rests in the thread phase
   * - phase
     - joint
     - joint phase or thread phase
   * - joint direction
     - up
     - direction of the next joint trial
   * - joint reversed flag
     - clear
     - the last joint trial was refused (or forced at a bound)
   * - refusal count
     - 0
     - thread trials refused in a row, saturating at ``2 * NUM_THREADS``
   * - turn pointer
     - thread 0
     - first thread considered for the next thread trial
   * - epoch kind
     - reference
     - whether the running epoch is a reference or a trial epoch
   * - trial
     - none
     - kind of the trial in the running or last epoch, its thread, the set of
       threads it moved and their trial levels
   * - stored bar and floors
     - not set
     - ``R_total + THRESHOLD`` and, per thread,
       ``R[u] - (R[u] >> GUARD)`` of the last reference epoch, always set
       before a trial is judged

A thread is unparked in a cycle when ``i_park_active`` is low for it in that
cycle.

End of a reference epoch
~~~~~~~~~~~~~~~~~~~~~~~~~

Let R[u] be thread u's count of the reference epoch and R_total its total.
The unit stores the bar ``R_total + THRESHOLD`` (33 bits, so it does not
wrap) and, for every thread, the floor ``R[u] - (R[u] >> GUARD)``. GUARD 0
gives a floor of zero, which turns the guard off. It then chooses the next
epoch:

1. If fewer than two threads are unparked, the next epoch is a reference
   epoch and the choice changes no other state. The caps do not apply then, so a trial
   could not be measured.
2. If the phase is thread and the refusal count has reached twice the number
   of unparked threads, the phase becomes joint, the joint reversed flag is
   cleared and the refusal count becomes 0. The joint direction is kept.
3. In the joint phase the next epoch runs a joint trial. If every unparked
   thread is blocked in the joint direction, the trial is forced: the joint
   direction turns and the joint reversed flag is set. Every unparked thread
   then takes one step in the joint direction (a blocked level keeps its
   value). The threads it moves are the unparked threads.
4. In the thread phase the threads are considered in turn from the turn
   pointer, wrapping after the last thread. A parked thread is passed over.
   A thread with a grace count above zero is passed over and its grace count
   is decremented. The first unparked thread with a grace count of zero is
   chosen, and the turn pointer moves to the thread after it. If the chosen
   thread is blocked in its own direction, the trial is forced: its direction
   turns and its reversed flag is set. The thread then takes one step in its
   direction. If no thread is chosen, every unparked thread has been passed
   over, the turn pointer stays, and the next epoch is a reference epoch.

A forced trial sets the reversed flag because the direction past the bound
cannot be tried, so it counts as tried and refused. A refusal of a forced trial
therefore ends the joint phase or starts the thread's grace at once, instead
of spending a second trial on the same move. A trial runs at the accepted
levels only when no step can change them (STEP 0, or LOW equal to HIGH with
the levels on the bound).

End of a trial epoch
~~~~~~~~~~~~~~~~~~~~

Let T[u] be thread u's count of the trial epoch and T_total its total. The
trial is accepted when both hold:

* ``T_total`` is greater than the stored bar, and
* ``T[u]`` is at least the stored floor of u for every guarded thread u.

For a thread trial every thread except the one on trial is guarded. For a
joint trial every thread is guarded. A thread for which ``i_park_active`` was
high in any cycle of the reference epoch or of the trial epoch is not
guarded, because its counts then measure its park and not the trial.

The outcome is applied as follows, and the next epoch is a reference epoch.

.. list-table::
   :header-rows: 1

   * - Trial
     - Accepted
     - Refused
   * - joint
     - Every moved thread takes its trial level as its accepted level. The
       joint reversed flag is cleared. The joint direction is kept, so the
       next joint trial goes the same way.
     - The joint direction turns. If the joint reversed flag was clear it is
       set. If it was set, both directions have been refused, so the phase
       becomes thread, the flag is cleared and the refusal count becomes 0.
   * - thread
     - The thread takes its trial level as its accepted level, its reversed
       flag is cleared and the refusal count becomes 0.
     - The thread's direction turns. If its reversed flag was clear it is set.
       If it was set, it is cleared and the grace count becomes GRACE. The
       refusal count is incremented.

Joint trials leave the directions, reversed flags and grace counts of the
threads unchanged, and they move threads that rest in grace. The thread phase
runs until ``2 * u`` thread trials in a row have been refused, with u the
number of unparked threads at the choice, which gives every thread the chance
to be refused in both directions. The joint phase is then entered again, so
the levels follow a phase change that moves the best level of every thread
the same way.

Timing
~~~~~~

Let E be the last cycle of an epoch. The per-thread evaluation uses the counts
of the epoch (the commits of E included), ``i_park_active`` of E, and LOW,
HIGH, STEP and GRACE of E. THRESHOLD and GUARD enter through the bar and the
floors, and are taken in the last cycle of the reference epoch. The
evaluation is pipelined over cycles E+1 and E+2, and its result (accepted
levels, the next epoch kind and the trial levels) is in force from cycle
E+3, the third cycle of the next epoch. In cycles E+1 and E+2 the levels in
force of the ended epoch still apply. ``o_level`` and the caps follow one
cycle later, from E+4. A trial therefore reaches the caps in cycle 3 of its
epoch, and the accepted levels return in cycle 3 of the reference epoch
after it, both inside the uncounted start when SETTLE is 3 or more.

.. list-table:: Per-thread evaluation pipeline
   :header-rows: 1

   * - Cycle
     - End of a reference epoch
     - End of a trial epoch
   * - E
     - final counts registered
     - final counts registered
   * - E+1
     - bar and floors computed and registered
     - trial judged, outcome registered
   * - E+2
     - next trial chosen, trial levels registered
     - outcome applied
   * - E+3
     - trial levels in force
     - accepted levels in force

An evaluation in flight is completed even if EPOCH is written to 0 in the
meantime. A mode change cancels it.

Special cases
~~~~~~~~~~~~~

* A thread parked at a choice is not moved by the trial and keeps its accepted
  level. A thread that parks during a trial keeps the trial level in force
  until the trial ends and is then judged as above.
* With one unparked thread, or none, no trial is chosen and every epoch is a
  reference epoch. A trial already running is still judged.
* A THRESHOLD larger than any count refuses every trial, because the bar does
  not wrap. The levels never move, while the phases, flags and grace counts
  go on as for refused trials.
* A drain longer than SETTLE is partly counted. It lowers the count of a trial
  that lowers a level, so such a trial is judged on the cautious side and
  tends to be refused.
* STEP 0 runs every trial at the accepted levels. The levels hold, and the
  decisions move only the phases, flags and grace counts.
* EPOCH 0 holds the epoch counter, the counts and the record of parked
  threads at zero. The epoch kind and
  a trial in force are kept, and when EPOCH is written above zero again the
  same epoch runs on from cycle 0.

Mode changes
------------

A write of MODE takes effect at the end of the current epoch, or in the next
cycle when EPOCH is 0. No per-thread evaluation is made for the epoch in
which the mode changes, so a trial running then is dropped. The new mode
starts with every level at LEVEL_INIT (in force from the next cycle) and the
state of the table above, and global mode starts with a first epoch. MODE 3 is
per-thread mode.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Use
   * - EPOCH
     - epoch length in cycles
   * - SETTLE
     - first counted cycle of every epoch
   * - THRESHOLD
     - margin by which a total must exceed its reference
   * - GUARD
     - per-thread guard of per-thread mode, as a shift (0 turns it off)
   * - GRACE
     - epochs of rest in global mode, turns of rest in per-thread mode
   * - LOW, HIGH, STEP, LEVEL_INIT
     - bounds, step and starting level of both adaptive modes

The reset values of EPOCH, THRESHOLD, SETTLE and GUARD are provisional. They
have not yet been chosen from measured spread.

Assertions
----------

The unit asserts that a global step stays within the bounds, that trials run
only in per-thread mode, that a thread trial moves its own thread alone, that
no trial moves a thread parked at its choice, that a thread in grace is never
on trial, that a reversed flag and a grace count are never both set, that no
trial level lies outside the bounds unless it equals the accepted level, and
that no cap exceeds its structure size.
