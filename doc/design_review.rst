Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row below is a case that fails on the plan as
reviewed, its severity, the fix in the design or the reason for none, and the
test or run that exercises the case. Rows DR-01 to DR-15 come from the first
reading of the plan and R2-1 to R2-5 from a second. Rows R3-1 to R3-8 come from
a reading of the per-thread cap rules, and R4-1 to R4-13 from a reading of the
rules that fix them.

=====  ==========================================  =============  ======================================  ==================================
Id     Failing case                                Severity       Fix                                     Test or run
=====  ==========================================  =============  ======================================  ==================================
DR-01  A branch of thread t resolves late while    cross-thread   Chain emptiness per thread and bank is  ``make test-top-directed``
       its older micro-ops commit and free their   corruption,    derived from the head and next          (dr01-late-restore), ``make
       entries, and thread u takes one. The        hang           sequence numbers after every commit     test-top-random`` (mispredicts
       restore repairs t's tails but leaves its                   and restore. An append to an empty      while older micro-ops of the
       heads on freed entries, so t's next append                 chain writes the head, and a link       thread commit and other threads
       links into u's entry.                                      written in a cycle is bypassed to a     allocate), chain assertions of
                                                                  commit in that cycle.                   gw_rob
DR-02  Checkpoints k1 and k2 of one thread         deadlock       Checkpoint occupancy is the number of   ``make test-rename`` (checkpoints
       resolve in either order. A pointer                         live checkpoints the thread owns.       restored and resolved in both
       difference counts one order wrong, and the                                                         orders), ``make test-top-random``
       thread deadlocks on its checkpoint cap.                                                            (occupancy returns to zero at the
                                                                                                          end of every run)
DR-03  Groups accepted in the two cycles before a  deadlock       Owner and sequence fields are written   ``make test-rename``
       mispredict are killed in R2 and DS without                 at allocation. Micro-ops killed in R2   (``o_ds_kill`` counted for R2 and
       returning their scheduler credits, so park                 and DS return their credits in the      DS), ``make test-top-random``
       never finishes.                                            flush cycle.                            (parks complete and scheduler
                                                                                                          occupancy drains)
DR-04  A load's status arrives in the cycle of a   data           Each cycle's clears and cancels are     ``make test-sched`` (dr04_lookup,
       dispatch lookup or a broadcast carrying     corruption,    applied to the lookups and to every     dr04_broadcast), ``make model``
       its slot bit. On a miss the new entry is    deadlock       broadcast of that cycle.                with the planted faults of
       written ready. On a hit a stale bit                                                                :doc:`replay_protocol`
       survives and later waits for another
       thread's miss.
DR-05  A trap and a park meet, or an idle thread   data           The flush carries a redirect flag,      ``make test-top-directed``
       is parked. The park names a stale fetch     corruption     clear when the thread held nothing.     (dr05-trap-park), ``make
       tag as restart point and the faulting                                                              test-top-random`` (the harness
       micro-op runs again.                                                                               checks the redirect and fetch tag
                                                                                                          of every PARK flush)
DR-06  Decode ready depended on decode valid       timing         Rename queues of 8 entries with a       The top-level harness checks the
       through about 25 gate levels.                              registered ready.                       registered ready rule. The path is
                                                                                                          left to ``make synth``.
DR-07  Unit busy gated the picker inside the       timing         Busy is registered, DIV and FDIV are    ``make test-sched`` (dr07), the
       one-cycle wakeup loop.                                     blocked for two cycles after an issue,  busy check of every top-level run
                                                                  and every picker request comes from
                                                                  flops.
DR-08  A MUL selected in cycle n and an ALU        deadlock       Per-port result-bus reservation.        ``make test-sched`` (dr08,
       micro-op selected in n+2 broadcast on P2                                                           dr08_pair), the result-bus check
       in the same cycle, and one tag is lost.                                                            of every top-level run
DR-09  Shadow slots freed only by a status leak    deadlock of    Slots are freed by the engine's own     ``make test-sched`` (dr09), ``make
       when the statuses of killed loads are not   every thread   delay line, and the LSU reports a       model``
       sent. After ten leaks no load can issue.                   status for every issue.
DR-10  A thread in a chain of 300-cycle misses     missed target  Miss hold at MISS_LEVEL, checkpoints    ``make test-top-measure``
       holds its whole share, and its neighbors                   capped by ratio, and one trial per      (measure-isolation)
       get about 76% of their throughput. The                     epoch against the accepted
       per-thread controller reacts far too                       configuration's count.
       slowly.
DR-11  A load released at issue gets a conflict    deadlock       A load's entry is held until its own    ``make test-sched`` (dr11), ``make
       status and has no entry to reissue from.                   status.                                 model``
DR-12  Six registers are free and four             double         The free-pool check uses the count of   ``make test-rename``
       pre-selected. The next check sees six and   allocation     valid pre-selected registers.           (dr12_low_pool)
       accepts four destinations while only two
       are pre-selected.
DR-13  A park flushes a thread in the cycle its    data           A full flush is computed from the       ``make test-rename`` (full flushes
       micro-ops commit, freeing the registers     corruption     state after that cycle's commits, and   with commits in the flush cycle),
       that the commit maps.                                      the thread's commit decisions are       ``make test-top-directed``
                                                                  blocked in the flush cycle.             (dr13-park-commit), ``make
                                                                                                          test-top-random`` (parks under
                                                                                                          traffic)
DR-14  A load selected in the cycle of its         deadlock,      Clears and cancels are applied to       ``make test-sched`` (dr14), ``make
       producer's status carries a stale slot bit  data           every delay-line stage, the one         model``
       in its delay line.                          corruption     written in that cycle included.
DR-15  The reference climber steps above HIGH      level outside  The direction is set at the bounds,     ``make test-capctl`` (DR-15)
       after a grace period, and never restarts    bounds         and the first evaluation after grace
       after grace.                                               is a first epoch.
R2-1   A load issues before an older store of its  data           A load waits in the scheduler until     ``make test-sched`` (store_load),
       thread to the same address, because the     corruption     every older store of its thread has     the load ordering check of the
       LSU learns of a store only at its issue.                   left it, and the LSU forwards from its  top-level LSU model
                                                                  store queue.
R2-2   A thread is parked with an empty reorder    data           Ready falls in the cycle after the      ``make test-top-directed``
       buffer while handler micro-ops sit in its   corruption     park input rises, the flush follows a   (r2-2-park-queue), ``make
       rename queue. The flush clears the                         cycle later, and the restart point is   test-top-random`` (the harness
       redirect flag and empties the queue, and                   the reorder buffer head or else the     fails a PARK flush with redirect
       the handler micro-ops are lost.                            rename queue head.                      clear while a micro-op of the
                                                                                                          thread is live or queued)
R2-3   A long-latency micro-op carries the bit of  hang           ``o_spec_clear`` announces hits, and    ``make test-sched`` (spec_clear),
       a load that hit. A load that misses reuses                 the units remove those bits.            ``make model`` (no-clear fault)
       the slot, and its cancel drops the
       micro-op, which has no entry to reissue
       from.
R2-4   Neighbors' ALU work takes P2's completion   starvation of  DIV and FDIV complete on late bus 1,    ``make test-top-directed``
       bus in every cycle, so a finished DIV       a thread       which carries completion as well as     (r2-4-div-bound), every top-level
       never completes.                                           wakeup, and missed loads on late bus    run completes DIV and FDIV on late
                                                                  0.                                      bus 1
R2-5   A neighbor's loads that hit in L2 are       missed target  The hold starts only after the head     ``make measure-isolation``
       reported as misses, so the neighbor is                     has waited MISS_DELAY cycles, and the   (neighbors filled from L2 after 40
       held at MISS_LEVEL and isolation fails.                    one thread not held runs uncapped.      cycles, FP neighbors, two
                                                                                                          neighbors), ``make test-top-caps``
                                                                                                          (``caps-hold``, ``caps-uncapped``
                                                                                                          and the isolation variants on seed
                                                                                                          1)
R3-1   Per-thread mode decides a trial on one      missed target  Reference and trial epochs alternate,   ``make measure-caps``, not yet run
       epoch, whose count varies by 7% to 30%,                    and each trial is judged against the    on these rules
       while a step of every thread moves the                     reference epoch just before it. EPOCH,
       total by 10.6% at most, so trials are kept                 SETTLE and THRESHOLD are set from the
       at rates that do not follow the best                       measured spread of that difference,
       level.                                                     drift between adjacent epochs
                                                                  included.
R3-2   A trial that lowers a level pays the drain  missed target  Every epoch counts commits from cycle   ``make measure-caps``, not yet run
       inside its own epoch, so downward trials                   SETTLE on.                              on these rules
       show little gain. In ``div_queue`` no
       thread ran at level 8, the best fixed
       level.
R3-3   A trial that takes from one neighbor and    missed target  A trial is refused when a guarded       ``make measure-isolation``, not
       gives to another leaves the total                          thread falls below ``R - (R >> SHIFT)   yet run on these rules
       unchanged and is kept on noise. One FP                     - SLACK`` of its reference count R
       neighbor fell to 0.804 of its baseline                     (R4-1, R4-6).
       while another rose to 1.383.
R3-4   Joint steps reach LOW. The next joint step  lost epochs    A trial forced at a bound sets the      ``make test-capctl`` (forced
       is turned upward and its refusal counts as                 reversed flag, so its refusal ends the  trials, kept up to the bounds)
       the first of two, so a second trial is                     joint phase or starts the thread's
       spent on the same step before the joint                    grace at once.
       phase ends. The same holds for a thread at
       a bound.
R3-5   A thread parks in the reference or the      wrong          A trial during whose reference or       ``make test-capctl`` (parked
       trial epoch, and its count drops to zero    decision       trial epoch the park state of any       threads)
       in one of them, so the guard decides on                    thread changed is void (R4-3).
       the park, not on the trial.
R3-6   The joint phase returns after a round of    undefined      The joint phase returns after twice as  ``make test-capctl`` (per-thread
       thread trials with none accepted, but with  behavior       many refused thread trials in a row as  rules)
       threads in grace or parked a round can                     there are unparked threads.
       hold no trial, so its end is not defined.
R3-7   With EPOCH 1 or 2 the next epoch ends       wrong          In per-thread mode EPOCH 1 and 2 act    ``make test-capctl`` (per-thread
       before the three-cycle per-thread           decision       as 3. An assertion in ``gw_capctl``     timing)
       evaluation of the last one is applied.                     checks that the evaluation pipeline is
                                                                  empty at every per-thread epoch end.
R3-8   With one thread unparked the caps do not    wrong levels   No trial is chosen while fewer than     ``make test-capctl`` (parked
       apply, so per-thread trials measure         on unpark      two threads are unparked.               threads)
       nothing and the levels walk on noise.
R4-1   Threads 1 to 3 are FP-bound and feed one    high           Every thread unparked at the choice is  ``make test-capctl`` (per-thread
       another. A thread trial lowers thread 2,                   guarded in every trial, the thread on   rules), ``make test-top-caps``
       which loses 25% while threads 1 and 3                      trial included.                         (caps-trace, which fails on the
       gain, and the total passes the bar. The                                                            RTL when the harness climber
       thread on trial is not guarded, so the                                                             leaves the thread on trial
       trial is kept.                                                                                     unguarded)
R4-2   Each accepted trial may cost a neighbor     medium         Not fixed. The guard bounds each        None, known limitation
       just under its guard margin, so its losses                 trial, and the compounding is a
       compound over successive trials.                           limitation in :doc:`units/gw_capctl`.
R4-3   A thread parks or unparks during the        medium         Such a trial is void. The accepted      ``make test-capctl`` (parked
       reference or trial epoch, and the change                   levels return and no direction, flag,   threads, random), ``make
       of its count decides the trial.                            grace count, phase or count of the      test-top-caps`` (caps-park, void
                                                                  controller changes.                     trials on parks checked against
                                                                                                          the harness climber)
R4-4   A rising program phase does not cancel in   medium         The claim is removed. THRESHOLD must    ``make measure-caps``, not yet run
       the difference of adjacent epochs, so null                 cover the drift between adjacent        on these rules
       trials are kept while it lasts, against                    epochs and is chosen from the measured
       the rules' claim that slow phases cancel.                  spread of their difference, which
                                                                  includes it.
R4-5   One noisy refusal of a joint trial ends     medium         The thread phase starts with every      ``make test-capctl`` (per-thread
       the joint phase, every thread starts the                   direction set to the joint direction    rules)
       thread phase going up, and the joint phase                 and every reversed flag clear. The
       never returns while trials are accepted.                   joint phase returns after u thread
                                                                  trials in a row are accepted in one
                                                                  direction.
R4-6   A thread with a reference count of 14 gets  medium         GUARD holds SHIFT and SLACK, and the    ``make test-capctl`` (window and
       a floor of 13 at SHIFT 3, so one micro-op                  floor is ``R - (R >> SHIFT) - SLACK``   guard), ``make test-csr``
       of noise refuses the trial.                                saturating at 0. The reset values are
                                                                  provisional until the spread is
                                                                  measured.
R4-7   A level below 8 gives a checkpoint cap of   high           Every cap and miss cap is ``max(1,      ``make test-capctl`` (fixed mode
       0, and level 0 gives every cap 0, so at a                  min(level * ratio / 8, size))``.        and caps), ``make test-top-caps``
       legal setting the thread stops at its next                                                         (caps-floor, fixed levels 0, 3 and
       branch for good, in every mode.                                                                    7)
R4-8   With SETTLE below 3 in per-thread mode the  low            In per-thread mode a SETTLE below 3     ``make test-capctl`` (window and
       first counted cycles run the caps of the                   acts as 3, exactly the cycle in which   guard)
       previous configuration, because the levels                 the new caps are in force.
       of a new epoch reach the caps in its cycle
       3.
R4-9   EPOCH is written to 0 during a trial, and   low            While EPOCH is 0 the accepted levels    ``make test-capctl`` (per-thread
       the trial levels stay in force unjudged                    are in force, an evaluation in flight   timing)
       for as long as EPOCH is 0.                                 is dropped, and the first epoch after
                                                                  it is a reference epoch.
R4-10  With STEP 0 the rules both held a level     low            STEP 0 leaves every level unchanged in  ``make test-capctl`` (invalid
       and clamped a level outside the bounds                     both modes, also outside the bounds.    settings)
       onto a bound.                                              The global bounds assertion covers
                                                                  non-zero steps only.
R4-11  A trial forced at a bound while the         low            Such a trial is not run. It counts as   ``make test-capctl`` (per-thread
       candidate's reversed flag is set repeats                   refused in both directions, and the     rules, forced trials)
       the move just refused.                                     next candidate is chosen in the same
                                                                  choice.
R4-12  A count wraps in a very long window, so a   low            Counts and totals saturate at ``2^32 -  No test. Saturation needs over
       large count compares as a small one.                       1``.                                    ``10^9`` cycles of simulation and
                                                                                                          is not reached by any run.
R4-13  THRESHOLD is given without the window it    low            THRESHOLD is stated per counted window  None, wording only
       applies to.                                                of EPOCH - SETTLE cycles.
=====  ==========================================  =============  ======================================  ==================================
