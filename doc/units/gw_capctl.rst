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

Per-thread mode makes one trial per epoch. Each thread keeps an accepted
level, a direction and a grace count. The first epoch after reset or a mode
change runs the accepted levels alone and stores the count. At the end of each
later epoch:

1. If a trial ran, it is accepted on an improvement: the thread keeps the
   trial level and direction and the count is stored. Otherwise the thread
   returns to its accepted level, its direction reverses and its grace count
   becomes GRACE.
2. If no trial ran, the count is stored.
3. The next trial is chosen round-robin from the thread after the last one
   tried. A thread is passed over if it is parked or in grace, and every
   unparked thread in grace that is passed over has its grace count
   decremented, because it has sat out one of its turns. The chosen thread
   runs the next epoch one step from its accepted level.

Mode changes
------------

A write of MODE takes effect at the end of the current epoch, or in the next
cycle when EPOCH is 0. The new mode starts with every level at LEVEL_INIT,
every direction up, no grace and a first epoch. MODE 3 is per-thread mode.

Assertions
----------

The unit asserts that a global step stays within the bounds, that trials run
only in per-thread mode and that no cap exceeds its structure size.
