gw_capctl
=========

``gw_capctl`` holds the cap level of every thread and turns it into the caps
of the seven structures. It counts the micro-ops committed by all threads over
an epoch of EPOCH cycles and, at the end of each epoch, moves the levels in
global or per-thread mode. The algorithms compare counts over equal epochs, so
no divider is needed.

Levels and caps
---------------

The level in force for thread t is FIXED_LEVEL[t] in fixed mode, the shared
level in global mode, and in per-thread mode the thread's accepted level or,
for the thread on trial, its trial level. Each cycle the caps
``min(level * ratio / 8, size)`` and the miss caps
``min(MISS_LEVEL * ratio / 8, size)`` are registered, so a level or register
change reaches ``gw_acct`` one cycle later. ``o_level`` is registered in the
same way and is what the LEVEL status register reads. Both registers take the
values of the reset configuration (LEVEL_INIT and its caps) in reset.

Epochs
------

The epoch counter counts cycles from 0. The epoch ends in the cycle in which
the counter reaches EPOCH - 1 or more, so lowering EPOCH in mid-epoch ends the
epoch at once. The epoch's count includes the commits of its last cycle. With
EPOCH 0 the counter stays at zero and no level moves.

The bounds are LOW and HIGH, swapped when LOW is above HIGH. A step moves a
level by STEP in its direction, and the result is then compared with the
bounds. A result at or above HIGH becomes HIGH with the direction down. A
result at or below LOW becomes LOW with the direction up. STEP 0 leaves the
level and the direction unchanged. The same rule brings a level that lies
outside the bounds (set by LEVEL_INIT, or left there by a write of LOW or
HIGH) onto a bound at its first step, and a step up from HIGH leaves the
level at HIGH with the direction down.

An improvement is a count that exceeds the stored count by more than
THRESHOLD.

Global mode
-----------

Global mode is the hill climber of the reference paper (Güngörer and Küçük,
"Dynamic Capping of Physical Register Files in Simultaneous Multi-threading
Processors for Performance", section 2 and Algorithm 1), with the bounds and grace rules fixed.
At the end of an epoch:

1. In a grace period, the grace count is decremented and the level holds.
   When it reaches zero the next evaluation is a first epoch.
2. Otherwise, on a first epoch or an improvement, the count is stored and the
   level takes one step.
3. Otherwise the level holds and a grace period of GRACE epochs starts (with
   GRACE 0 the next evaluation is a first epoch).

Per-thread mode
---------------

Per-thread mode makes one trial per epoch. A trial runs one epoch with one
thread moved by a step (a thread trial) or with every unparked thread moved by
a step together (a joint trial), and is kept when the epoch's count is an
improvement. The joint trial lets the threads travel together when they all
gain from the same move. A single thread's step changes the count by less
than the count varies from one epoch to the next, so thread trials alone find
such a move only after many epochs.

There are five candidates, taken round-robin in the order thread 0, 1, 2, 3
and the joint candidate. Each thread keeps an accepted level, a direction, a
grace count and a reversed flag. The joint candidate keeps a direction, a
grace count and a reversed flag of its own, and no level. The first epoch
after reset or a mode change runs the accepted levels alone and stores the
count. At the end of each later epoch:

1. If a trial ran and the count is an improvement, the trial is accepted and
   the count is stored. A thread trial leaves the thread at its trial level
   with the direction that its step gave. A joint trial leaves every thread
   it moved at its trial level, and the threads keep their own directions.
   The joint direction turns if the step turned the direction of any thread
   it moved, which happens only at a bound. The candidate's reversed flag is
   cleared.
2. If a trial ran and was not accepted, every thread returns to its accepted
   level and the candidate's direction reverses. If the candidate's reversed
   flag was clear, it is set and no grace starts, so the next trial of the
   candidate goes the other way. If it was set, the trial in the other
   direction has failed too, so the flag is cleared and the candidate's grace
   count becomes GRACE.
3. If no trial ran, the count is stored.
4. The next trial is chosen from the candidate after the last one tried. A
   thread is passed over if it is parked or in grace. The joint candidate is
   passed over if it is in grace or every thread is parked. Every candidate in
   grace that is passed over has its grace count decremented, because it has
   sat out one of its turns, except a parked thread, and the joint candidate
   while every thread is parked.
5. A thread trial runs the chosen thread one step from its accepted level in
   its own direction. A joint trial runs every unparked thread one step from
   its accepted level in the joint direction, each step clamped and turned at
   the bounds as above. A parked thread keeps its accepted level.

After reset the first candidate considered is thread 0. A mode change does
not move the round-robin pointer.

Mode changes
------------

A write of MODE takes effect at the end of the current epoch, or in the next
cycle when EPOCH is 0. The new mode starts with every level at LEVEL_INIT,
every direction up (the joint direction too), no grace, every reversed flag
clear and a first epoch. MODE 3 is per-thread mode.

Assertions
----------

The unit asserts that a global step stays within the bounds, that trials run
only in per-thread mode and that no cap exceeds its structure size.
