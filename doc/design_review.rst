Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below is a case that fails on the
plan as it stood, the severity of that failure, the fix now in the design, and
the test or run that exercises the case. A second reading of the plan found
the cases R2-1 to R2-5. Readings of the per-thread cap rules found the cases
R3-1 to R3-8 and, on the rules that fixed those, R4-1 to R4-13.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - A branch of thread t resolves late while its older micro-ops commit and
       free their entries, and thread u takes one. The restore repairs t's
       tails but leaves its heads on freed entries, so t's next append links
       into u's entry.
     - cross-thread corruption, hang
     - Chain emptiness per thread and bank is derived from the head and next
       sequence numbers and recomputed after every commit and restore. An
       append to an empty chain writes the head. A link written in a cycle is
       bypassed to a commit in that cycle.
     - ``make test-top-directed`` (dr01-late-restore), ``make test-top-random`` (stress runs: mispredicts while older micro-ops of the thread commit and other threads allocate), with the chain assertions of gw_rob.
   * - DR-02
     - Checkpoints k1 and k2 of one thread resolve in either order. A pointer
       difference counts one of the orders wrong, and the thread deadlocks on
       its checkpoint cap.
     - deadlock
     - Checkpoint occupancy is the number of live checkpoints the thread owns.
     - ``make test-rename`` (checkpoints restored and resolved in both orders), ``make test-top-random`` (occupancy returns to zero at the end of every run).
   * - DR-03
     - Groups accepted in the two cycles before a mispredict are killed in R2
       and DS. Their scheduler credits were never returned, so park never
       finishes.
     - deadlock
     - Owner and sequence fields are written at allocation. Micro-ops killed in
       R2 and DS return their credits in the flush cycle.
     - ``make test-rename`` (``o_ds_kill`` counted for R2 and DS), ``make test-top-random`` (parks complete and scheduler occupancy drains).
   * - DR-04
     - A load's status arrives in the cycle of a dispatch lookup or a
       broadcast carrying its slot bit. On a miss the new entry is written
       ready, and on a hit a stale bit survives and later waits for another
       thread's miss.
     - data corruption, deadlock
     - Each cycle's clears and cancels are applied to the lookups and to every
       broadcast of that cycle.
     - ``make test-sched`` (dr04_lookup, dr04_broadcast), ``make model`` with the planted faults of :doc:`replay_protocol`.
   * - DR-05
     - A trap and a park meet, or an idle thread is parked. The park names a
       stale fetch tag as restart point and the faulting micro-op runs again.
     - data corruption
     - The flush carries a redirect flag, clear when the thread held nothing.
     - ``make test-top-directed`` (dr05-trap-park), ``make test-top-random`` (traps and parks; the harness checks every PARK flush's redirect and fetch tag).
   * - DR-06
     - Decode ready depended on decode valid through about 25 gate levels.
     - timing
     - Rename queues of 8 entries with a registered ready.
     - The top-level harness checks that ready follows the registered rule. The path is left to ``make synth``.
   * - DR-07
     - Unit busy gated the picker inside the one-cycle wakeup loop.
     - timing
     - Busy is registered, DIV and FDIV are blocked for two cycles after an
       issue, and every picker request comes from flops.
     - ``make test-sched`` (dr07), and the busy check of every top-level run.
   * - DR-08
     - A MUL selected in cycle n and an ALU micro-op selected in n+2 broadcast
       on P2 in the same cycle. One tag is lost.
     - deadlock
     - Per-port result-bus reservation.
     - ``make test-sched`` (dr08, dr08_pair), and the result-bus check of every top-level run.
   * - DR-09
     - Shadow slots freed only by a status leak when the statuses of killed
       loads are not sent. After ten leaks no load can issue.
     - deadlock of every thread
     - Slots are freed by the engine's own delay line, and the LSU reports a
       status for every issue.
     - ``make test-sched`` (dr09), ``make model``.
   * - DR-10
     - A thread in a chain of 300-cycle misses holds its whole share, and its
       neighbors get about 76% of their throughput. The per-thread controller
       reacts far too slowly.
     - missed target
     - Miss hold at MISS_LEVEL. Checkpoints capped by ratio. One trial per
       epoch against the accepted configuration's count.
     - ``make test-top-measure`` (measure-isolation).
   * - DR-11
     - A load released at issue gets a conflict status and has no entry to
       reissue from.
     - deadlock
     - A load's entry is held until its own status.
     - ``make test-sched`` (dr11), ``make model``.
   * - DR-12
     - Six registers free, four pre-selected. The next check sees six and
       accepts four destinations while only two are pre-selected.
     - double allocation
     - The free-pool check uses the count of valid pre-selected registers.
     - ``make test-rename`` (dr12_low_pool).
   * - DR-13
     - A park flushes a thread in the cycle its micro-ops commit, freeing the
       registers that commit maps.
     - data corruption
     - A full flush is computed from the state after that cycle's commits, and
       commit decisions of the thread are blocked in the flush cycle.
     - ``make test-rename`` (full flushes with commits in the flush cycle), ``make test-top-directed`` (dr13-park-commit), ``make test-top-random`` (parks under traffic).
   * - DR-14
     - A load selected in the cycle of its producer's status carries a stale
       slot bit in its delay line.
     - deadlock, data corruption
     - Clears and cancels are applied to every delay-line stage, the one
       written in that cycle included.
     - ``make test-sched`` (dr14), ``make model``.
   * - DR-15
     - The reference climber steps above HIGH after a grace period, and never
       restarts after grace.
     - level outside bounds
     - The direction is set at the bounds, and the first evaluation after grace
       is a first epoch.
     - ``make test-capctl`` (DR-15).
   * - R2-1
     - A load issues before an older store of its thread to the same address,
       because the LSU learns of a store only when it issues.
     - data corruption
     - A load waits in the scheduler until every older store of its thread has
       left it. The LSU forwards from its store queue.
     - ``make test-sched`` (store_load), and the load ordering check of the top-level LSU model.
   * - R2-2
     - A thread is parked with an empty reorder buffer while handler
       micro-ops sit in its rename queue. The flush clears the redirect flag
       and empties the queue, so the handler loses them.
     - data corruption
     - Ready falls in the cycle after the park input rises, the flush follows a
       cycle later, and the restart point is the reorder buffer head or else
       the rename queue head.
     - ``make test-top-directed`` (r2-2-park-queue), ``make test-top-random`` (parks under traffic; the harness fails a PARK flush with redirect clear while a micro-op of the thread is live or queued).
   * - R2-3
     - A long-latency micro-op carries the bit of a load that hit. The slot is
       reused by a load that misses, and the cancel drops the micro-op, which
       has no entry to reissue from.
     - hang
     - ``o_spec_clear`` announces hits, and the units remove those bits.
     - ``make test-sched`` (spec_clear), ``make model`` (no-clear fault).
   * - R2-4
     - Neighbors' ALU work takes P2's completion bus in every cycle, so a
       finished DIV never completes.
     - starvation of a thread
     - DIV and FDIV complete on late bus 1, which carries completion as well
       as wakeup. Missed loads complete on late bus 0.
     - ``make test-top-directed`` (r2-4-div-bound), and every top-level run completes DIV and FDIV on late bus 1.
   * - R2-5
     - A neighbor's loads that hit in L2 are reported as misses, so the
       neighbor is held at MISS_LEVEL and isolation fails.
     - missed target
     - The hold starts only after the head has waited MISS_DELAY cycles, and
       the one thread not held runs uncapped.
     - ``make measure-isolation`` (neighbors whose loads are filled from L2 after 40 cycles, FP neighbors, two neighbors), and ``make test-top-caps`` (``caps-hold``, ``caps-uncapped`` and the isolation variants on seed 1).
   * - R3-1
     - Per-thread mode decides a trial on one epoch, whose count varies by 7%
       to 30%, while a step of every thread moves the total by 10.6% at most.
       Trials are kept at rates that do not follow the best level.
     - missed target
     - Reference and trial epochs alternate, and each trial is judged against
       the reference epoch just before it. EPOCH, SETTLE and THRESHOLD are
       set from the measured spread of that difference, which includes the
       drift between adjacent epochs.
     - ``make measure-caps``, not yet run on these rules.
   * - R3-2
     - A trial that lowers a level pays the drain inside its own epoch, so
       downward trials show little gain. In ``div_queue`` no thread ever ran
       at level 8, the best fixed level.
     - missed target
     - Every epoch counts commits from cycle SETTLE on.
     - ``make measure-caps``, not yet run on these rules.
   * - R3-3
     - A trial that takes from one neighbor and gives to another leaves the
       total unchanged and is kept on noise. One FP neighbor fell to 0.804 of
       its baseline while another rose to 1.383.
     - missed target
     - A trial is refused when a guarded thread falls below
       ``R - (R >> SHIFT) - SLACK`` of its reference count R (R4-1, R4-6).
     - ``make measure-isolation``, not yet run on these rules.
   * - R3-4
     - Joint steps reach LOW. The next joint step cannot go lower and is
       turned upward, and its refusal counts as the first of two, so a second
       trial is spent on the same upward step before the joint phase ends.
       The same holds for a thread at a bound.
     - lost epochs
     - A trial forced at a bound sets the reversed flag, so its refusal ends
       the joint phase or starts the thread's grace at once.
     - ``make test-capctl`` (forced trials, kept up to the bounds)
   * - R3-5
     - A thread parks in the reference epoch or the trial epoch. Its count
       drops to zero in one of them, so the guard refuses or passes the trial
       on the park, not on the trial.
     - wrong decision
     - A trial during whose reference or trial epoch the park state of any
       thread changed is void (R4-3).
     - ``make test-capctl`` (parked threads)
   * - R3-6
     - The joint phase is entered again after a round of thread trials with
       none accepted. While threads rest in grace or are parked a round can
       hold no trial at all, so the rule does not say when the round ends.
     - undefined behavior
     - The joint phase is entered again after twice as many refused thread
       trials in a row as there are unparked threads.
     - ``make test-capctl`` (per-thread rules)
   * - R3-7
     - With EPOCH 1 or 2 the next epoch ends before the three-cycle
       per-thread evaluation of the last one is applied.
     - wrong decision
     - In per-thread mode EPOCH 1 and 2 act as 3. An assertion in
       ``gw_capctl`` checks that the evaluation pipeline is empty at every
       per-thread epoch end.
     - ``make test-capctl`` (per-thread timing)
   * - R3-8
     - With one thread unparked the caps do not apply, so per-thread trials
       measure nothing and the levels walk on noise.
     - wrong levels on unpark
     - No trial is chosen while fewer than two threads are unparked.
     - ``make test-capctl`` (parked threads)
   * - R4-1
     - Threads 1 to 3 are FP-bound and feed one another. A thread trial lowers
       thread 2, which loses 25% while threads 1 and 3 gain, and the total
       passes the bar. The thread on trial was not guarded, so the trial is
       kept.
     - high
     - Every thread unparked at the choice is guarded in every trial, the
       thread on trial included.
     - ``make test-capctl`` (per-thread rules), ``make test-top-caps`` (caps-trace, which fails on the RTL when the harness climber leaves the thread on trial unguarded)
   * - R4-2
     - Each accepted trial may cost a neighbor just under its guard margin,
       so its losses compound over successive trials.
     - medium
     - Not fixed. The guard bounds each trial, and the compounding is listed
       as a limitation in :doc:`units/gw_capctl`.
     - None, known limitation.
   * - R4-3
     - A thread parks or unparks during the reference or trial epoch, and
       the change of its count decides the outcome of the trial.
     - medium
     - Such a trial is void. The accepted levels return and no direction,
       flag, grace count, phase or count of the controller changes.
     - ``make test-capctl`` (parked threads, random), ``make test-top-caps`` (caps-park, void trials on parks checked against the harness climber)
   * - R4-4
     - A rising program phase does not cancel in the difference of adjacent
       epochs, so null trials are kept while it lasts. The rules claimed that
       slow phases cancel.
     - medium
     - The claim is removed. THRESHOLD must cover the drift between adjacent
       epochs and is chosen from the measured spread of their difference,
       which includes it.
     - ``make measure-caps``, not yet run on these rules.
   * - R4-5
     - One noisy refusal of a joint trial ends the joint phase, every thread
       then starts the thread phase going up, and the joint phase never
       returns while trials are accepted.
     - medium
     - The thread phase starts with every direction set to the joint
       direction and every reversed flag clear. The joint phase is entered
       again after u thread trials in a row are accepted in one direction.
     - ``make test-capctl`` (per-thread rules)
   * - R4-6
     - A thread with a reference count of 14 gets a floor of 13 at
       SHIFT 3, so one micro-op of noise refuses the trial.
     - medium
     - GUARD holds SHIFT and SLACK, and the floor is
       ``R - (R >> SHIFT) - SLACK`` saturating at 0. The reset values are
       provisional until the spread is measured.
     - ``make test-capctl`` (window and guard), ``make test-csr``
   * - R4-7
     - A level below 8 gives a checkpoint cap of 0, and level 0 gives every
       cap 0, so the thread stops at its next branch for good at a legal
       setting, in every mode.
     - high
     - Every cap and miss cap is ``max(1, min(level * ratio / 8, size))``.
     - ``make test-capctl`` (fixed mode and caps), ``make test-top-caps`` (caps-floor, fixed levels 0, 3 and 7)
   * - R4-8
     - With SETTLE below 3 in per-thread mode the first counted cycles run
       the caps of the previous configuration, because the levels of a new
       epoch reach the caps in its cycle 3.
     - low
     - In per-thread mode a SETTLE below 3 acts as 3, which is exactly the
       cycle in which the new caps are in force.
     - ``make test-capctl`` (window and guard)
   * - R4-9
     - EPOCH is written to 0 during a trial, and the trial levels stay in
       force unjudged for as long as EPOCH is 0.
     - low
     - While EPOCH is 0 the accepted levels are in force, an evaluation in
       flight is dropped, and the first epoch after it is a reference
       epoch.
     - ``make test-capctl`` (per-thread timing)
   * - R4-10
     - With STEP 0 the rules both held a level and clamped a level outside
       the bounds onto a bound.
     - low
     - STEP 0 leaves every level unchanged in both modes, also outside the
       bounds. The global bounds assertion covers non-zero steps only.
     - ``make test-capctl`` (invalid settings)
   * - R4-11
     - A trial forced at a bound while the candidate's reversed flag is set
       repeats the move that was just refused.
     - low
     - Such a trial is not run. It counts as refused in both directions, and
       the next candidate is chosen in the same choice.
     - ``make test-capctl`` (per-thread rules, forced trials)
   * - R4-12
     - A count wraps in a very long window, so a large count compares as a
       small one.
     - low
     - Counts and totals saturate at ``2^32 - 1``.
     - No test. Saturation needs over ``10^9`` cycles of simulation and is
       not reached by any run.
   * - R4-13
     - THRESHOLD was given without the window it applies to.
     - low
     - THRESHOLD is stated per counted window of EPOCH - SETTLE cycles.
     - None, wording only.
