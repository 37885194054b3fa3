Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row below is a case that fails on the plan as
reviewed, its severity, the fix in the design or the reason for none, and the
test or run that exercises the case. Rows DR-01 to DR-15 come from the first
reading of the plan and R2-1 to R2-5 from a second. Rows R3-1 to R3-8 come from
a reading of the per-thread cap rules, R4-1 to R4-13 from a reading of the
rules that fix them, and R5-1 to R5-11 from a reading of the per-thread rules
with trials of several pairs, a scaled bar and far trials.

=====  ======================================  ============  ==================================  =============================
Id     Failing case                            Severity      Fix                                 Test or run
=====  ======================================  ============  ==================================  =============================
DR-01  A branch of thread t resolves late      cross-thread  Chain emptiness per thread and      ``make test-top-directed``
       while its older micro-ops commit and    corruption,   bank is derived from the head and   (dr01-late-restore), ``make
       free their entries, and thread u takes  hang          next sequence numbers after every   test-top-random``
       one. The restore repairs t's tails but                commit and restore. An append to    (mispredicts while older
       leaves its heads on freed entries, so                 an empty chain writes the head,     micro-ops of the thread
       t's next append links into u's entry.                 and a link written in a cycle is    commit and other threads
                                                             bypassed to a commit in that        allocate), chain assertions
                                                             cycle.                              of gw_rob
DR-02  Checkpoints k1 and k2 of one thread     deadlock      Checkpoint occupancy is the number  ``make test-rename``
       resolve in either order. A pointer                    of live checkpoints the thread      (checkpoints restored and
       difference counts one order wrong, and                owns.                               resolved in both orders),
       the thread deadlocks on its checkpoint                                                    ``make test-top-random``
       cap.                                                                                      (occupancy returns to zero at
                                                                                                 the end of every run)
DR-03  Groups accepted in the two cycles       deadlock      Owner and sequence fields are       ``make test-rename``
       before a mispredict are killed in R2                  written at allocation. Micro-ops    (``o_ds_kill`` counted for R2
       and DS without returning their                        killed in R2 and DS return their    and DS), ``make
       scheduler credits, so park never                      credits in the flush cycle.         test-top-random`` (parks
       finishes.                                                                                 complete and scheduler
                                                                                                 occupancy drains)
DR-04  A load's status arrives in the cycle    data          Each cycle's clears and cancels     ``make test-sched``
       of a dispatch lookup or a broadcast     corruption,   are applied to the lookups and to   (dr04_lookup,
       carrying its slot bit. On a miss the    deadlock      every broadcast of that cycle.      dr04_broadcast), ``make
       new entry is written ready. On a hit a                                                    model`` with the planted
       stale bit survives and later waits for                                                    faults of
       another thread's miss.                                                                    :doc:`replay_protocol`
DR-05  A trap and a park meet, or an idle      data          The flush carries a redirect flag,  ``make test-top-directed``
       thread is parked. The park names a      corruption    clear when the thread held          (dr05-trap-park), ``make
       stale fetch tag as restart point and                  nothing.                            test-top-random`` (the
       the faulting micro-op runs again.                                                         harness checks the redirect
                                                                                                 and fetch tag of every PARK
                                                                                                 flush)
DR-06  Decode ready depended on decode valid   timing        Rename queues of 8 entries with a   The top-level harness checks
       through about 25 gate levels.                         registered ready.                   the registered ready rule.
                                                                                                 The path is left to ``make
                                                                                                 synth``.
DR-07  Unit busy gated the picker inside the   timing        Busy is registered, DIV and FDIV    ``make test-sched`` (dr07),
       one-cycle wakeup loop.                                are blocked for two cycles after    the busy check of every
                                                             an issue, and every picker request  top-level run
                                                             comes from flops.
DR-08  A MUL selected in cycle n and an ALU    deadlock      Per-port result-bus reservation.    ``make test-sched`` (dr08,
       micro-op selected in n+2 broadcast on                                                     dr08_pair), the result-bus
       P2 in the same cycle, and one tag is                                                      check of every top-level run
       lost.
DR-09  Shadow slots freed only by a status     deadlock of   Slots are freed by the engine's     ``make test-sched`` (dr09),
       leak when the statuses of killed loads  every thread  own delay line, and the LSU         ``make model``
       are not sent. After ten leaks no load                 reports a status for every issue.
       can issue.
DR-10  A thread in a chain of 300-cycle        missed        Miss hold at MISS_LEVEL,            ``make test-top-measure``
       misses holds its whole share, and its   target        checkpoints capped by ratio, and    (measure-isolation)
       neighbors get about 76% of their                      one trial per epoch against the
       throughput. The per-thread controller                 accepted configuration's count.
       reacts far too slowly.
DR-11  A load released at issue gets a         deadlock      A load's entry is held until its    ``make test-sched`` (dr11),
       conflict status and has no entry to                   own status.                         ``make model``
       reissue from.
DR-12  Six registers are free and four         double        The free-pool check uses the count  ``make test-rename``
       pre-selected. The next check sees six   allocation    of valid pre-selected registers.    (dr12_low_pool)
       and accepts four destinations while
       only two are pre-selected.
DR-13  A park flushes a thread in the cycle    data          A full flush is computed from the   ``make test-rename`` (full
       its micro-ops commit, freeing the       corruption    state after that cycle's commits,   flushes with commits in the
       registers that the commit maps.                       and the thread's commit decisions   flush cycle), ``make
                                                             are blocked in the flush cycle.     test-top-directed``
                                                                                                 (dr13-park-commit), ``make
                                                                                                 test-top-random`` (parks
                                                                                                 under traffic)
DR-14  A load selected in the cycle of its     deadlock,     Clears and cancels are applied to   ``make test-sched`` (dr14),
       producer's status carries a stale slot  data          every delay-line stage, the one     ``make model``
       bit in its delay line.                  corruption    written in that cycle included.
DR-15  The reference climber steps above HIGH  level         The direction is set at the         ``make test-capctl`` (DR-15)
       after a grace period, and never         outside       bounds, and the first evaluation
       restarts after grace.                   bounds        after grace is a first epoch.
R2-1   A load issues before an older store of  data          A load waits in the scheduler       ``make test-sched``
       its thread to the same address,         corruption    until every older store of its      (store_load), the load
       because the LSU learns of a store only                thread has left it, and the LSU     ordering check of the
       at its issue.                                         forwards from its store queue.      top-level LSU model
R2-2   A thread is parked with an empty        data          Ready falls in the cycle after the  ``make test-top-directed``
       reorder buffer while handler micro-ops  corruption    park input rises, the flush         (r2-2-park-queue), ``make
       sit in its rename queue. The flush                    follows a cycle later, and the      test-top-random`` (the
       clears the redirect flag and empties                  restart point is the reorder        harness fails a PARK flush
       the queue, and the handler micro-ops                  buffer head or else the rename      with redirect clear while a
       are lost.                                             queue head.                         micro-op of the thread is
                                                                                                 live or queued)
R2-3   A long-latency micro-op carries the     hang          ``o_spec_clear`` announces hits,    ``make test-sched``
       bit of a load that hit. A load that                   and the units remove those bits.    (spec_clear), ``make model``
       misses reuses the slot, and its cancel                                                    (no-clear fault)
       drops the micro-op, which has no entry
       to reissue from.
R2-4   Neighbors' ALU work takes P2's          starvation    DIV and FDIV complete on late bus   ``make test-top-directed``
       completion bus in every cycle, so a     of a thread   1, which carries completion as      (r2-4-div-bound), every
       finished DIV never completes.                         well as wakeup, and missed loads    top-level run completes DIV
                                                             on late bus 0.                      and FDIV on late bus 1
R2-5   A neighbor's loads that hit in L2 are   missed        The hold starts only after the      ``make measure-isolation``
       reported as misses, so the neighbor is  target        head has waited MISS_DELAY cycles,  (neighbors filled from L2
       held at MISS_LEVEL and isolation                      and the one thread not held runs    after 40 cycles, FP
       fails.                                                uncapped.                           neighbors, two neighbors),
                                                                                                 ``make test-top-caps``
                                                                                                 (``caps-hold``,
                                                                                                 ``caps-uncapped`` and the
                                                                                                 isolation variants on seed 1)
R3-1   Per-thread mode decides a trial on one  missed        Reference and trial epochs          ``make measure-caps``, not
       epoch, whose count varies by 7% to      target        alternate, and each trial is        yet run on these rules
       30%, while a step of every thread                     judged against the reference epoch
       moves the total by 10.6% at most, so                  just before it. EPOCH, SETTLE and
       trials are kept at rates that do not                  THRESHOLD are set from the
       follow the best level.                                measured spread of that
                                                             difference, drift between adjacent
                                                             epochs included.
R3-2   A trial that lowers a level pays the    missed        Every epoch counts commits from     ``make measure-caps``, not
       drain inside its own epoch, so          target        cycle SETTLE on.                    yet run on these rules
       downward trials show little gain. In
       ``div_queue`` no thread ran at level
       8, the best fixed level.
R3-3   A trial that takes from one neighbor    missed        A trial is refused when a guarded   ``make measure-isolation``,
       and gives to another leaves the total   target        thread falls below ``R - (R >>      not yet run on these rules
       unchanged and is kept on noise. One FP                SHIFT) - SLACK`` of its reference
       neighbor fell to 0.804 of its baseline                count R (R4-1, R4-6).
       while another rose to 1.383.
R3-4   Joint steps reach LOW. The next joint   lost epochs   A trial forced at a bound sets the  ``make test-capctl`` (forced
       step is turned upward and its refusal                 reversed flag, so its refusal ends  trials, kept up to the
       counts as the first of two, so a                      the joint phase or starts the       bounds)
       second trial is spent on the same step                thread's grace at once.
       before the joint phase ends. The same
       holds for a thread at a bound.
R3-5   A thread parks in the reference or the  wrong         A trial during whose reference or   ``make test-capctl`` (parked
       trial epoch, and its count drops to     decision      trial epoch the park state of any   threads)
       zero in one of them, so the guard                     thread changed is void (R4-3).
       decides on the park, not on the trial.
R3-6   The joint phase returns after a round   undefined     The joint phase returns after       ``make test-capctl``
       of thread trials with none accepted,    behavior      twice as many refused thread        (per-thread rules)
       but with threads in grace or parked a                 trials in a row as there are
       round can hold no trial, so its end is                unparked threads.
       not defined.
R3-7   With EPOCH 1 or 2 the next epoch ends   wrong         In per-thread mode EPOCH 1 and 2    ``make test-capctl``
       before the three-cycle per-thread       decision      act as 3. An assertion in           (per-thread timing)
       evaluation of the last one is applied.                ``gw_capctl`` checks that the
                                                             evaluation pipeline is empty at
                                                             every per-thread epoch end.
R3-8   With one thread unparked the caps do    wrong levels  No trial is chosen while fewer      ``make test-capctl`` (parked
       not apply, so per-thread trials         on unpark     than two threads are unparked.      threads)
       measure nothing and the levels walk on
       noise.
R4-1   Threads 1 to 3 are FP-bound and feed    high          Every thread unparked at the        ``make test-capctl``
       one another. A thread trial lowers                    choice is guarded in every trial,   (per-thread rules), ``make
       thread 2, which loses 25% while                       the thread on trial included.       test-top-caps`` (caps-trace,
       threads 1 and 3 gain, and the total                                                       which fails on the RTL when
       passes the bar. The thread on trial is                                                    the harness climber leaves
       not guarded, so the trial is kept.                                                        the thread on trial
                                                                                                 unguarded)
R4-2   Each accepted trial may cost a          medium        Not fixed. The guard bounds each    None, known limitation
       neighbor just under its guard margin,                 trial, and the compounding is a
       so its losses compound over successive                limitation in
       trials.                                               :doc:`units/gw_capctl`.
R4-3   A thread parks or unparks during the    medium        Such a trial is void. The accepted  ``make test-capctl`` (parked
       reference or trial epoch, and the                     levels return and no direction,     threads, random), ``make
       change of its count decides the trial.                flag, grace count, phase or count   test-top-caps`` (caps-park,
                                                             of the controller changes.          void trials on parks checked
                                                                                                 against the harness climber)
R4-4   A rising program phase does not cancel  medium        The claim is removed. THRESHOLD     ``make measure-caps``, not
       in the difference of adjacent epochs,                 must cover the drift between        yet run on these rules
       so null trials are kept while it                      adjacent epochs and is chosen from
       lasts, against the rules' claim that                  the measured spread of their
       slow phases cancel.                                   difference, which includes it.
R4-5   One noisy refusal of a joint trial      medium        The thread phase starts with every  ``make test-capctl``
       ends the joint phase, every thread                    direction set to the joint          (per-thread rules)
       starts the thread phase going up, and                 direction and every reversed flag
       the joint phase never returns while                   clear. The joint phase returns
       trials are accepted.                                  after u thread trials in a row are
                                                             accepted in one direction.
R4-6   A thread with a reference count of 14   medium        GUARD holds SHIFT and SLACK, and    ``make test-capctl`` (window
       gets a floor of 13 at SHIFT 3, so one                 the floor is ``R - (R >> SHIFT) -   and guard), ``make test-csr``
       micro-op of noise refuses the trial.                  SLACK`` saturating at 0. The reset
                                                             values are provisional until the
                                                             spread is measured.
R4-7   A level below 8 gives a checkpoint cap  high          Every cap and miss cap is ``max(1,  ``make test-capctl`` (fixed
       of 0, and level 0 gives every cap 0,                  min(level * ratio / 8, size))``.    mode and caps), ``make
       so at a legal setting the thread stops                                                    test-top-caps`` (caps-floor,
       at its next branch for good, in every                                                     fixed levels 0, 3 and 7)
       mode.
R4-8   With SETTLE below 3 in per-thread mode  low           In per-thread mode a SETTLE below   ``make test-capctl`` (window
       the first counted cycles run the caps                 3 acts as 3, exactly the cycle in   and guard)
       of the previous configuration, because                which the new caps are in force.
       the levels of a new epoch reach the
       caps in its cycle 3.
R4-9   EPOCH is written to 0 during a trial,   low           While EPOCH is 0 the accepted       ``make test-capctl``
       and the trial levels stay in force                    levels are in force, an evaluation  (per-thread timing)
       unjudged for as long as EPOCH is 0.                   in flight is dropped, and the
                                                             first epoch after it is a
                                                             reference epoch.
R4-10  With STEP 0 the rules both held a       low           STEP 0 leaves every level           ``make test-capctl`` (invalid
       level and clamped a level outside the                 unchanged in both modes, also       settings)
       bounds onto a bound.                                  outside the bounds. The global
                                                             bounds assertion covers non-zero
                                                             steps only.
R4-11  A trial forced at a bound while the     low           Such a trial is not run. It counts  ``make test-capctl``
       candidate's reversed flag is set                      as refused in both directions, and  (per-thread rules, forced
       repeats the move just refused.                        the next candidate is chosen in     trials)
                                                             the same choice.
R4-12  A count wraps in a very long window,    low           Counts and totals saturate at       No test. Saturation needs
       so a large count compares as a small                  ``2^32 - 1``.                       over ``10^9`` cycles of
       one.                                                                                      simulation and is not reached
                                                                                                 by any run.
R4-13  THRESHOLD is given without the window   low           THRESHOLD is stated per counted     None, wording only
       it applies to.                                        window of EPOCH - SETTLE cycles.
R5-1   A trial made void by a park in the      high          The void record is set from the     ``make test-capctl`` (pairs
       reference epoch of its second pair                    records of the choice epoch at      and void trials)
       leaves the void record set, so every                  every choice and cleared whenever
       later trial can be void at once and                   a trial ends.
       the levels never move again.
R5-2   EPOCH, SETTLE, LOW or HIGH written      medium        Every epoch keeps a settings        ``make test-capctl``
       during a trial. A longer trial epoch                  record of those registers, and a    (register writes during a
       is accepted on its length alone, and a                trial with a record set in one of   trial)
       trial level outside the new bounds can                its epochs is void. The bounds
       be accepted.                                          assertion on trial levels holds at
                                                             the choice.
R5-3   At the spread of ``div_queue`` a        high          Not fixed. No trial length cures    ``make measure-caps``
       thread trial with no effect is kept                   it where one step is smaller than
       about as often as one with a small                    the spread. The far and joint
       gain, so thread levels wander near the                trials find the common level, and
       best.                                                 the wander is a known limitation.
R5-4   An integer thread beside divide-bound   medium        A far trial refused only on floors  ``make test-capctl`` (far
       threads loses more than its floor at                  is run once more with the threads   retry)
       LOW, so the far trial down is refused                 that lost held at their accepted
       and joint steps need four kept trials                 levels.
       in a row.
R5-5   A drain longer than SETTLE falls into   medium        Not fixed. SETTLE is chosen from    ``make test-top-caps`` (caps-
       the counted window, so the trial                      the measured drains, and the case   trace, drain past SETTLE)
       measures neither configuration.                       is a known limitation.
R5-6   A neighbor can lose up to its guard     medium        Not fixed. The guard bounds each    ``make measure-isolation``
       margin in each of several accepted                    trial, and the compounding is a
       trials while thread 0 is held at                      known limitation. The isolation
       MISS_LEVEL.                                           target is measured with the
                                                             controller acting.
R5-7   The lap of a thread choice can be read  low           The lap stops at the chosen         ``make test-capctl``
       to visit every thread, which changes                  thread.                             (per-thread rules)
       the grace counts of threads after the
       chosen one.
R5-8   The totals can be read as exact sums    low           The reference and trial totals are  None, wording only
       of the saturating thread sums or as                   their own 32-bit saturating sums
       saturating sums of their own.                         of the epoch totals.
R5-9   An accepted far trial can be read to    low           It takes the trial level of its     ``make test-capctl`` (far
       take LOW or HIGH of its last cycle or                 choice. Both are equal, because a   trials)
       the trial level of its choice.                        change of the bounds makes the
                                                             trial void.
R5-10  A park that leaves one thread unparked  low           The trial runs to the end of its    ``make test-capctl`` (parked
       can be read to stop a running trial at                next trial epoch and is void        threads)
       once or at the end of its next trial                  there.
       epoch.
R5-11  The direction given to every thread     low           The joint direction as it stands    ``make test-capctl``
       when the thread phase starts was                      after the refusal. The second       (per-thread rules)
       stated twice, and the two differ after                statement is removed.
       a run entry.
=====  ======================================  ============  ==================================  =============================
