Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row is a case that fails on the plan as
reviewed, its severity, the fix in the design or the reason for none, and the
test or run that exercises the case. Rows DR-01 to DR-15 and R2-1 to R2-5 come
from two readings of the plan, R3-1 to R3-8 from a reading of the per-thread cap
rules, R4-1 to R4-13 from a reading of the rules that fix them, and R5-1 to
R5-11 from a reading of the rules with trials of several pairs, a scaled bar
and far trials.

=====  =====================================  ============  ====================================  ==========================
Id     Failing case                           Severity      Fix                                   Test or run
=====  =====================================  ============  ====================================  ==========================
DR-01  A branch of thread t resolves late     cross-thread  Chain emptiness per thread and bank   ``make test-top-directed``
       while its older micro-ops commit and   corruption,   is derived from the head and next     (dr01-late-restore),
       free their entries, and thread u       hang          sequence numbers after every commit   ``make test-top-random``
       takes one. The restore repairs t's                   and restore. An append to an empty    (restores beside commits
       tails but leaves its heads on freed                  chain writes the head, and a link is  of the thread and
       entries, so t's next append links                    bypassed to a commit in its cycle.    allocation of others),
       into u's entry.                                                                            gw_rob chain assertions
DR-02  Checkpoints k1 and k2 of one thread    deadlock      Checkpoint occupancy is the number    ``make test-rename`` (both
       resolve in either order. A pointer                   of live checkpoints the thread owns.  orders), ``make
       difference counts one order wrong,                                                         test-top-random``
       and the thread deadlocks on its                                                            (occupancy returns to zero
       checkpoint cap.                                                                            at the end of every run)
DR-03  Groups accepted in the two cycles      deadlock      Owner and sequence fields are         ``make test-rename``
       before a mispredict are killed in R2                 written at allocation. Micro-ops      (``o_ds_kill``), ``make
       and DS without returning their                       killed in R2 and DS return their      test-top-random`` (parks
       scheduler credits, so park never                     credits in the flush cycle.           complete and scheduler
       finishes.                                                                                  occupancy drains)
DR-04  A load's status arrives in the cycle   data          Each cycle's clears and cancels are   ``make test-sched``
       of a dispatch lookup or a broadcast    corruption,   applied to the lookups and to every   (dr04_lookup,
       carrying its slot bit. On a miss the   deadlock      broadcast of that cycle.              dr04_broadcast), ``make
       new entry is written ready. On a hit                                                       model`` with the planted
       a stale bit survives and later waits                                                       faults of
       for another thread's miss.                                                                 :doc:`replay_protocol`
DR-05  A trap and a park meet, or an idle     data          The flush carries a redirect flag,    ``make test-top-directed``
       thread is parked. The park names a     corruption    clear when the thread held nothing.   (dr05-trap-park), ``make
       stale fetch tag as restart point and                                                       test-top-random``
       the faulting micro-op runs again.                                                          (redirect and fetch tag of
                                                                                                  every PARK flush)
DR-06  Decode ready depended on decode valid  timing        Rename queues of 8 entries with a     The harness checks the
       through about 25 gate levels.                        registered ready.                     registered ready rule, and
                                                                                                  the path is left to ``make
                                                                                                  synth``.
DR-07  Unit busy gated the picker inside the  timing        Busy is registered, DIV and FDIV are  ``make test-sched``
       one-cycle wakeup loop.                               blocked for two cycles after an       (dr07), the busy check of
                                                            issue, and every picker request       every top-level run
                                                            comes from flops.
DR-08  A MUL selected in cycle n and an ALU   deadlock      Per-port result-bus reservation.      ``make test-sched`` (dr08,
       micro-op selected in n+2 broadcast on                                                      dr08_pair), the result-bus
       P2 in the same cycle, and one tag is                                                       check of every top-level
       lost.                                                                                      run
DR-09  Shadow slots freed only by a status    deadlock of   Slots are freed by the engine's own   ``make test-sched``
       leak when the statuses of killed       every thread  delay line, and the LSU reports a     (dr09), ``make model``
       loads are not sent. After ten leaks                  status for every issue.
       no load can issue.
DR-10  A thread in a chain of 300-cycle       missed        Miss hold at MISS_LEVEL, checkpoints  ``make test-top-measure``
       misses holds its whole share, and its  target        capped by ratio, and one trial per    (measure-isolation)
       neighbors get about 76% of their                     epoch against the accepted
       throughput. The per-thread controller                configuration's count.
       reacts far too slowly.
DR-11  A load released at issue gets a        deadlock      A load's entry is held until its own  ``make test-sched``
       conflict status and has no entry to                  status.                               (dr11), ``make model``
       reissue from.
DR-12  Six registers are free and four        double        The free-pool check uses the count    ``make test-rename``
       pre-selected. The next check sees six  allocation    of valid pre-selected registers.      (dr12_low_pool)
       and accepts four destinations while
       only two are pre-selected.
DR-13  A park flushes a thread in the cycle   data          A full flush is computed from the     ``make test-rename`` (full
       its micro-ops commit, freeing the      corruption    state after that cycle's commits,     flushes with commits),
       registers that the commit maps.                      and the thread's commit decisions     ``make test-top-directed``
                                                            are blocked in the flush cycle.       (dr13-park-commit), ``make
                                                                                                  test-top-random`` (parks
                                                                                                  under traffic)
DR-14  A load selected in the cycle of its    deadlock,     Clears and cancels are applied to     ``make test-sched``
       producer's status carries a stale      data          every delay-line stage, the one       (dr14), ``make model``
       slot bit in its delay line.            corruption    written in that cycle included.
DR-15  The reference climber steps above      level         The direction is set at the bounds,   ``make test-capctl``
       HIGH after a grace period, and never   outside       and the first evaluation after grace  (DR-15)
       restarts after grace.                  bounds        is a first epoch.
R2-1   A load issues before an older store    data          A load waits in the scheduler until   ``make test-sched``
       of its thread to the same address,     corruption    every older store of its thread has   (store_load), the load
       because the LSU learns of a store                    left it, and the LSU forwards from    ordering check of the
       only at its issue.                                   its store queue.                      top-level LSU model
R2-2   A thread is parked with an empty       data          Ready falls in the cycle after the    ``make test-top-directed``
       reorder buffer while handler           corruption    park input rises, the flush follows   (r2-2-park-queue), ``make
       micro-ops sit in its rename queue.                   a cycle later, and the restart point  test-top-random`` (no PARK
       The flush clears the redirect flag                   is the reorder buffer head or else    flush with redirect clear
       and empties the queue, and the                       the rename queue head.                while the thread holds or
       handler micro-ops are lost.                                                                queues a micro-op)
R2-3   A long-latency micro-op carries the    hang          ``o_spec_clear`` announces hits, and  ``make test-sched``
       bit of a load that hit. A load that                  the units remove those bits.          (spec_clear), ``make
       misses reuses the slot, and its                                                            model`` (no-clear fault)
       cancel drops the micro-op, which has
       no entry to reissue from.
R2-4   Neighbors' ALU work takes P2's         starvation    DIV and FDIV complete on late bus 1,  ``make test-top-directed``
       completion bus in every cycle, so a    of a thread   which carries completion as well as   (r2-4-div-bound), every
       finished DIV never completes.                        wakeup, and missed loads on late bus  top-level run completes
                                                            0.                                    DIV and FDIV on late bus 1
R2-5   A neighbor's loads that hit in L2 are  missed        The hold starts only after the head   ``make measure-isolation``
       reported as misses, so the neighbor    target        has waited MISS_DELAY cycles, and     (``l2``, ``fp`` and
       is held at MISS_LEVEL and isolation                  the one thread not held runs          ``two``), ``make
       fails.                                               uncapped.                             test-top-caps``
                                                                                                  (``caps-hold``,
                                                                                                  ``caps-uncapped``,
                                                                                                  ``isolation-*``)
R3-1   A trial is decided on one epoch,       missed        Reference and trial epochs            ``make measure-caps``
       whose count varies by 7% to 30%,       target        alternate, and a trial is judged
       while a step of every thread moves                   against the reference epoch before
       the total by 10.6% at most, so kept                  it. EPOCH, SETTLE and THRESHOLD are
       trials do not follow the best level.                 set from the measured spread of that
                                                            difference, drift included.
R3-2   A trial that lowers a level pays the   missed        Every epoch counts commits from       ``make measure-caps``
       drain inside its own epoch, so         target        cycle SETTLE on.
       downward trials show little gain. In
       ``div_queue`` no thread ran at level
       8, the best fixed level.
R3-3   A trial that takes from one neighbor   missed        A trial is refused when a guarded     ``make measure-isolation``
       and gives to another leaves the total  target        thread falls below ``R - (R >>
       unchanged and is kept on noise. One                  SHIFT) - SLACK`` of its reference
       FP neighbor fell to 0.804 of its                     count R (R4-1, R4-6).
       baseline while another rose to 1.383.
R3-4   Joint steps reach LOW. The next joint  lost epochs   A trial forced at a bound sets the    ``make test-capctl``
       step is turned upward and its refusal                reversed flag, so its refusal ends    (forced trials, kept up to
       counts as the first of two, so a                     the joint phase or starts the         the bounds)
       second trial is spent on the same                    thread's grace at once.
       step before the joint phase ends. The
       same holds for a thread at a bound.
R3-5   A thread parks in the reference or     wrong         A trial during whose reference or     ``make test-capctl``
       the trial epoch, and its count drops   decision      trial epoch the park state of any     (parked threads)
       to zero in one of them, so the guard                 thread changed is void (R4-3).
       decides on the park, not on the
       trial.
R3-6   The joint phase returns after a round  undefined     The joint phase returns after twice   ``make test-capctl``
       of thread trials with none accepted,   behavior      as many refused thread trials in a    (per-thread rules)
       but with threads in grace or parked a                row as there are unparked threads.
       round can hold no trial, so its end
       is not defined.
R3-7   With EPOCH 1 or 2 the next epoch ends  wrong         In per-thread mode EPOCH 1 and 2 act  ``make test-capctl``
       before the three-cycle per-thread      decision      as 3, and an assertion checks that    (per-thread timing)
       evaluation of the last one is                        the evaluation pipeline is empty at
       applied.                                             every per-thread epoch end.
R3-8   With one thread unparked the caps do   wrong levels  No trial is chosen while fewer than   ``make test-capctl``
       not apply, so per-thread trials        on unpark     two threads are unparked.             (parked threads)
       measure nothing and the levels walk
       on noise.
R4-1   Threads 1 to 3 are FP-bound and feed   high          Every thread unparked at the choice   ``make test-capctl``
       one another. A trial lowers thread 2,                is guarded in every trial, the        (per-thread rules), ``make
       which loses 25% while threads 1 and 3                thread on trial included.             test-top-caps``
       gain and the total passes the bar.                                                         (caps-trace fails when the
       The thread on trial is not guarded,                                                        harness climber leaves the
       so the trial is kept.                                                                      thread on trial unguarded)
R4-2   Each accepted trial may cost a         medium        Not fixed. The guard bounds each      None, known limitation
       neighbor just under its guard margin,                trial, and the compounding is a
       so its losses compound over                          limitation in
       successive trials.                                   :doc:`units/gw_capctl`.
R4-3   A thread parks or unparks during the   medium        Such a trial is void. The accepted    ``make test-capctl``
       reference or trial epoch, and the                    levels return and no direction,       (parked threads, random),
       change of its count decides the                      flag, grace count, phase or count of  ``make test-top-caps``
       trial.                                               the controller changes.               (caps-park, void trials on
                                                                                                  parks checked against the
                                                                                                  harness climber)
R4-4   A rising program phase does not        medium        The claim is removed. THRESHOLD must  ``make measure-caps``
       cancel in the difference of adjacent                 cover the drift between adjacent
       epochs, so null trials are kept while                epochs and is chosen from the
       it lasts, against the rules' claim                   measured spread of their difference,
       that slow phases cancel.                             which includes it.
R4-5   One noisy refusal of a joint trial     medium        The thread phase starts with every    ``make test-capctl``
       ends the joint phase, every thread                   direction at the joint direction and  (per-thread rules)
       starts the thread phase going up, and                every reversed flag clear. The joint
       the joint phase never returns while                  phase returns after u thread trials
       trials are accepted.                                 in a row accepted in one direction.
R4-6   A thread with a reference count of 14  medium        GUARD holds SHIFT and SLACK, and the  ``make test-capctl``
       gets a floor of 13 at SHIFT 3, so one                floor is ``R - (R >> SHIFT) -         (window and guard), ``make
       micro-op of noise refuses the trial.                 SLACK`` saturating at 0. The reset    test-csr``
                                                            values are provisional until the
                                                            spread is measured.
R4-7   A level below 8 gives a checkpoint     high          Every cap and miss cap is ``max(1,    ``make test-capctl``
       cap of 0, and level 0 gives every cap                min(level * ratio / 8, size))``.      (fixed mode and caps),
       0, so at a legal setting the thread                                                        ``make test-top-caps``
       stops at its next branch for good, in                                                      (caps-floor, fixed levels
       every mode.                                                                                0, 3 and 7)
R4-8   With SETTLE below 3 in per-thread      low           In per-thread mode a SETTLE below 3   ``make test-capctl``
       mode the first counted cycles run the                acts as 3, exactly the cycle in       (window and guard)
       caps of the previous configuration,                  which the new caps are in force.
       because the levels of a new epoch
       reach the caps in its cycle 3.
R4-9   EPOCH is written to 0 during a trial,  low           While EPOCH is 0 the accepted levels  ``make test-capctl``
       and the trial levels stay in force                   are in force, an evaluation in        (per-thread timing)
       unjudged for as long as EPOCH is 0.                  flight is dropped, and the first
                                                            epoch after it is a reference epoch.
R4-10  With STEP 0 the rules both held a      low           STEP 0 leaves every level unchanged   ``make test-capctl``
       level and clamped a level outside the                in both modes, also outside the       (invalid settings)
       bounds onto a bound.                                 bounds. The global bounds assertion
                                                            covers non-zero steps only.
R4-11  A trial forced at a bound while the    low           Such a trial is not run. It counts    ``make test-capctl``
       candidate's reversed flag is set                     as refused in both directions, and    (per-thread rules, forced
       repeats the move just refused.                       the next candidate is chosen in the   trials)
                                                            same choice.
R4-12  A count wraps in a very long window,   low           Counts and totals saturate at ``2^32  ``make
       so a large count compares as a small                 - 1``.                                test-capctl-saturate``,
       one.                                                                                       outside CI (one epoch of
                                                                                                  2^30 + 16 cycles at four
                                                                                                  commits a cycle in global
                                                                                                  mode)
R4-13  THRESHOLD is given without the window  low           THRESHOLD is stated per counted       None, wording only
       it applies to.                                       window of EPOCH - SETTLE cycles.
R5-1   A trial made void by a park in the     high          The void record is set from the       ``make test-capctl``
       reference epoch of its second pair                   records of the choice epoch at every  (pairs and void trials)
       leaves the void record set, so every                 choice and cleared whenever a trial
       later trial can be void at once and                  ends.
       the levels never move again.
R5-2   EPOCH, SETTLE, LOW or HIGH written     medium        Every epoch keeps a settings record   ``make test-capctl``
       during a trial. A longer trial epoch                 of those registers, and a trial with  (register writes during a
       is accepted on its length alone, and                 a record set in one of its epochs is  trial)
       a trial level outside the new bounds                 void. Trial levels are asserted
       can be accepted.                                     within the bounds of the choice.
R5-3   At the spread of ``div_queue`` a       high          Not fixed. No trial length cures it   ``make measure-caps``
       thread trial with no effect is kept                  where one step is smaller than the
       about as often as one with a small                   spread. The far and joint trials
       gain, so thread levels wander near                   find the common level, and the
       the best.                                            wander is a known limitation.
R5-4   An integer thread beside divide-bound  medium        A far trial refused only on floors    ``make test-capctl`` (far
       threads loses more than its floor at                 is run once more with the threads     retry)
       LOW, so the far trial down is refused                that lost held at their accepted
       and joint steps need four kept trials                levels.
       in a row.
R5-5   A drain longer than SETTLE falls into  medium        Not fixed. SETTLE is chosen from the  ``make test-top-caps``
       the counted window, so the trial                     measured drains, and the case is a    (caps-trace, drain past
       measures neither configuration.                      known limitation.                     SETTLE)
R5-6   A neighbor can lose up to its guard    medium        Not fixed. The guard bounds each      ``make measure-isolation``
       margin in each of several accepted                   trial, and the compounding is a
       trials while thread 0 is held at                     known limitation. The isolation
       MISS_LEVEL.                                          target is measured with the
                                                            controller acting.
R5-7   The lap of a thread choice can be      low           The lap stops at the chosen thread.   ``make test-capctl``
       read to visit every thread, which                                                          (per-thread rules)
       changes the grace counts of threads
       after the chosen one.
R5-8   The totals can be read as exact sums   low           The reference and trial totals are    None, wording only
       of the saturating thread sums or as                  their own 32-bit saturating sums of
       saturating sums of their own.                        the epoch totals.
R5-9   An accepted far trial can be read to   low           It takes the trial level of its       ``make test-capctl`` (far
       take LOW or HIGH of its last cycle or                choice. Both are equal, because a     trials)
       the trial level of its choice.                       change of the bounds makes the trial
                                                            void.
R5-10  A park that leaves one thread          low           The trial runs to the end of its      ``make test-capctl``
       unparked can be read to stop a                       next trial epoch and is void there.   (parked threads)
       running trial at once or at the end
       of its next trial epoch.
R5-11  The direction given to every thread    low           The joint direction as it stands      ``make test-capctl``
       when the thread phase starts was                     after the refusal. The second         (per-thread rules)
       stated twice, and the two differ                     statement is removed.
       after a run entry.
=====  =====================================  ============  ====================================  ==========================
