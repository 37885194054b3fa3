Reorder buffer unit verification
================================

The testbench ``dv/rob/gw_rob_tb.sv`` runs ``gw_rob`` on its own and plays every
unit around it: ``gw_acct`` (the R1 group, ``i_seq_next`` and the checkpoint
pool), ``gw_rat`` (the DS slots), the execution units, ``gw_replay`` (miss
marks), the LSU fills and ``gw_flush``. It is written from :doc:`interface`,
:doc:`design`, :doc:`units/gw_rob`, the unit documents of those neighbors,
``gw_pkg`` and the port list of ``gw_rob``, without reading the body of the
unit. Expected values come from the reference model
``dv/rob/gw_rob_ref_pkg.sv``. The model keeps each thread's live micro-ops by
sequence number, from its head to ``seq_next``, and has no chains, so a chain
that links or restores the wrong entry shows up as a wrong commit, head or trap.
It is built with ``verilator --binary --timing --assert`` from random initial
state, so the assertions of ``gw_rob`` run in every test.

Stimulus
--------

The testbench works once per cycle at the falling edge. It reads the offer,
chooses the cycle's inputs from the model state, and one time step later checks
every output. The model then takes the same inputs at the clock edge. Cycle 0
is the first cycle after reset.

The neighbor models keep to the rules of the documents:

* a group holds up to four slots from at most two threads, each share a prefix
  of consecutive sequence numbers from ``i_seq_next``, in bank ``seq mod 4`` on
  offered row 0, or row 1 when the first thread of the group uses the bank,
* a checkpoint-taking branch gets a free checkpoint, and a checkpoint freed in
  cycle c is taken again no earlier than c+1,
* the DS slot follows two cycles after R1, and a completion comes two or more
  cycles after DS, on a port of its class, at most one per port and late bus,
* a load may get one miss mark and is then completed by a fill on late bus 0,
* a checkpointed branch resolves in its completion cycle, and a mispredict is
  applied in the next cycle unless a trap, a park or an older mispredict of the
  thread wins,
* a trap request seen in cycle c gives a full flush in c+1, a park gives a full
  flush and keeps the thread out of R1 for up to 40 cycles, and
  ``i_flush_pend`` is set in every flush cycle and, at random, without a flush,
* no group of a thread is presented while its ``i_flush_pend`` is set, and
  ``i_seq_next`` is rewound at the flush as ``gw_acct`` does it,
* reports for micro-ops killed by a flush stop after the flush cycle. In the
  flush cycle they may still arrive, and a DS slot of the flushed thread is
  shown or dropped at random.

Reports that must be dropped are also sent on idle ports: a completion, late
report or miss mark naming a free entry not claimed in that cycle, or a live
entry under another thread or sequence number, some with the exception bit set.

Checks
------

=====================================  ==========================================================================
Output                                 Check in every cycle after reset
=====================================  ==========================================================================
``o_pre_valid``, ``o_pre_row``         Offered rows are free and distinct, row 1 only with row 0. An unclaimed
                                       row stays on offer (in place 0 if row 0 was claimed), and each other place
                                       holds the lowest or the highest row that was free after the last cycle's
                                       commits and flushes and not on offer. The count is the unclaimed rows plus
                                       as many free rows as fit. The offer must not change with the inputs of its
                                       own cycle.
``o_commit``                           Every slot equals the model's apply register. With ``valid`` set the
                                       thread, sequence number, entry, fetch tag and load and store flags are
                                       compared, and with ``dst_valid`` set the destination fields and
                                       ``old_preg``.
``o_trap_req``                         Valid exactly when the oldest micro-op of the thread is complete with an
                                       exception and ``i_flush_pend`` is clear, with its sequence number, fetch
                                       tag and cause.
``o_head_valid``, ``o_head_seq``       Valid when the head differs from ``i_seq_next`` of the same cycle. The
                                       sequence number is compared in every cycle.
``o_head_ftag``                        Compared while the head is valid.
``o_head_missed``                      Set exactly when the oldest micro-op is a load with a miss mark and no
                                       completion.
=====================================  ==========================================================================

In reset cycles after the first, and in the first cycle after reset, every
commit slot must be invalid. The first offer after reset is checked for free,
distinct rows only, because the documents do not give it. Fields whose valid is
low are not compared, because the documents leave them open.

Every directed case must reach the event it was written for, and at the end of
a run every event kind must have been reached (the third eligible thread only in
the full build). Any failed check fails the run, and ``make test-rob`` also
fails on an assertion of the unit.

Directed cases
--------------

Each case but the two reset cases starts from a reset of one or two cycles and
holds every micro-op until the case releases it. Every case ends by draining
the window.

============================  ========================================================================================
Case                          Stimulus
============================  ========================================================================================
``append_on_commit``          The last entry of a chain is decided in the cycle in which the same thread appends to
                              that bank.
``dr01``                      DR-01. Seq 0 to 19 commit, another thread takes rows they freed, then branch 20
                              mispredicts and the thread appends again (8 instead of 20 in the small build).
``dr01_commit_in_flush``      As ``dr01``, with seq 16 to 19 on the commit port in the flush cycle.
``restore_partial``           A restore leaves one chain with the branch and the others empty, then six appends.
``commit_order``              Every thread has three, then four, micro-ops completed in one cycle, so the second
                              share is cut and a third eligible thread waits.
``trap_head``                 A completed exception behind an older micro-op that completes last, then a decode
                              exception behind an older micro-op.
``mispredict_commit_trap``    A mispredict with older commits on the commit port in its flush cycle, and a trap of
                              another thread in the same cycle.
``bank_full``                 One thread takes every entry. A freed row is offered in the next cycle and claimed
                              while its commit is still on the commit port.
``head_missed``               A load with a miss mark stays at the head for 30 cycles until its fill.
``four_ckpt``                 Four branches in one group, restored youngest first.
``reset_idle_inputs``         Four resets of one to three cycles in random traffic, with a group in the first cycle
                              after each.
``reset_active_inputs``       As above with random values on every input during reset.
============================  ========================================================================================

The random phases run 4,000 cycles each times ``+scale`` (3,000 for the last)
and drain the window at their end. ``random_mixed`` uses the default mix,
``random_recovery`` raises mispredicts, traps, parks and blocked commits,
``random_full_window`` keeps the window full with long latencies and misses,
and ``random_stray_reset`` sends many reports that must be dropped and resets
about every 600 cycles.

Readings of the documents
-------------------------

* When a free place of the offer is filled, either the lowest or the highest
  free row is accepted. When both places are filled, the two rows must be the
  lowest and the highest, in either order.
* ``o_head_valid`` compares the head with ``i_seq_next`` of the same cycle, and
  ``o_trap_req`` is masked by ``i_flush_pend`` of the same cycle.
* A miss mark and a completion for one entry in one cycle, a report naming an
  entry claimed in the same cycle, and a DS write in the cycle of a completion
  of the same entry are not driven, because the documents give no order for
  them.

Results
-------

``make test-rob-build`` builds both configurations into ``build/vrob``.
``make test-rob`` runs seeds 1 to 3 of the full build and 4 and 5 of the small
build at ``+scale=5``. A run also takes ``+test=directed`` or ``+test=random``.
``make test-rob`` is part of ``make test``.

=====  ====  ============  ======  =======  =========  ===================  =======
Build  Seed  Cases passed  Cycles  Commits  Checks     Make target          Commit
=====  ====  ============  ======  =======  =========  ===================  =======
full   1     17 of 17      78,414  72,147   1,997,565  ``make test-rob``    ebd4d67
full   2     17 of 17      78,634  72,903   2,003,110  ``make test-rob``    ebd4d67
full   3     17 of 17      78,431  71,953   1,997,353  ``make test-rob``    ebd4d67
small  4     17 of 17      78,177  26,549   1,220,769  ``make test-rob``    ebd4d67
small  5     17 of 17      78,227  26,629   1,221,684  ``make test-rob``    ebd4d67
=====  ====  ============  ======  =======  =========  ===================  =======

No check failed and no assertion of ``gw_rob`` fired. On one core, with an
empty compiler cache and the machine loaded by other jobs, ``make test-rob``
took 106 s from a clean ``build/vrob`` and 117 s with ``COVERAGE=1``, most of
it in the two builds.

``make test-rob-faults``, outside CI, applies the ``gw_rob`` rows of the mutant
table and of the planted-fault table to copies of the tree with
``dv/mutants/apply.sh``, builds the small configuration and runs seed 1. A row
passes when the checks of the testbench fail, whatever the assertions report.

===  =====================================================  ========================  =======
Row  First failed check                                     Make target               Commit
===  =====================================================  ========================  =======
M02  commit slot 3 invalid where seq 4 is due               ``make test-rob-faults``  ebd4d67
M04  head valid one cycle after reset with nothing renamed  ``make test-rob-faults``  ebd4d67
F1   no row offered in any bank                             ``make test-rob-faults``  ebd4d67
F2   head fetch tag of the wrong entry                      ``make test-rob-faults``  ebd4d67
===  =====================================================  ========================  =======
