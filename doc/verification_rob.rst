Reorder buffer unit verification
================================

The testbench ``dv/rob/gw_rob_tb.sv`` runs ``gw_rob`` alone and models
``gw_acct``, ``gw_rat``, the execution units, ``gw_replay``, the LSU fills and
``gw_flush``. It was written from :doc:`interface`, :doc:`design`, the unit
documents and the port list of ``gw_rob``, without reading the body of the
unit. The reference model ``dv/rob/gw_rob_ref_pkg.sv`` keeps the live micro-ops
of each thread by sequence number and has no chains, so a chain that links or
restores the wrong entry shows up as a wrong commit, head or trap. The build
uses ``verilator --binary --timing --assert`` with random initial state. At
each falling edge the testbench reads the offer, chooses the inputs from the
model state and checks every output one time step later, and the model takes
the same inputs at the clock edge. Cycle 0 is the first cycle after reset.

Stimulus
--------

Groups, checkpoints, completions, resolutions and recovery follow
:doc:`interface` (Completion and resolution, Recovery) and :doc:`design`
(Rename, Commit and recovery). The models add these choices:

* a completion comes two or more cycles after DS, and a load may get one miss
  mark and is then completed by a fill on late bus 0,
* a park keeps the thread out of R1 for up to 40 cycles,
* ``i_flush_pend`` is set in every flush cycle and at random without a flush,
  no group of the thread is presented while it is set, and ``i_seq_next`` is
  rewound at the flush as ``gw_acct`` does it,
* a DS slot of a thread flushed in that cycle is shown or dropped at random.

Reports that must be dropped are also sent on idle ports, naming a free entry
not claimed in that cycle, or a live entry under another thread or sequence
number, some with the exception bit set. A miss mark and a completion for one
entry in one cycle, a report naming an entry claimed in the same cycle, and a
DS write in the cycle of a completion of the same entry are never driven,
because the documents give no order for them.

Checks
------

================================  ===============================================================================
Output                            Check in every cycle after reset
================================  ===============================================================================
``o_pre_valid``, ``o_pre_row``    Free, distinct rows, row 1 only with row 0, independent of the inputs of the
                                  same cycle and refilled as :doc:`units/gw_rob` (Allocation and chains) gives.
                                  One refilled place may hold either end of the free rows, two hold both.
``o_commit``                      Equal to the model's apply register: thread, sequence number, entry, fetch tag
                                  and load and store flags while ``valid``, destination fields and ``old_preg``
                                  while ``dst_valid``.
``o_trap_req``, ``o_head_*``      Equal to the model as :doc:`units/gw_rob` (Commit, Recovery) defines them,
                                  with ``i_flush_pend`` and ``i_seq_next`` of the same cycle. ``o_head_seq`` is
                                  compared in every cycle and ``o_head_ftag`` while the head is valid.
================================  ===============================================================================

Every commit slot must be invalid in reset cycles after the first and in the
first cycle after reset. The first offer after reset is only checked for free,
distinct rows, and fields whose valid is low are not compared, because the
documents leave both open. Every directed case must reach its event, and every
event kind must be reached by the end of a run (the third eligible thread only
in the full build). A failed check or an assertion of the unit fails the run.

Directed cases
--------------

Every case except the two reset cases starts from a reset of one or two cycles,
holds each micro-op until the case releases it and ends by draining the window.

============================  ========================================================================================
Case                          Stimulus
============================  ========================================================================================
``append_on_commit``          The last entry of a chain is decided in the cycle its thread appends to that bank.
``dr01``                      DR-01. Seq 0 to 19 commit, another thread takes the freed rows, then branch 20
                              mispredicts and the thread appends again (8 instead of 20 in the small build).
``dr01_commit_in_flush``      As ``dr01``, with seq 16 to 19 on the commit port in the flush cycle.
``restore_partial``           A restore leaves one chain holding the branch and the others empty, then six appends.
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
``reset_idle_inputs``         Four resets of one to three cycles in traffic, each followed at once by a group.
``reset_active_inputs``       As above with random values on every input during reset.
============================  ========================================================================================

The random phases run 4,000 cycles times ``+scale`` (3,000 for the last) and
drain the window at the end. ``random_mixed`` uses the default mix,
``random_recovery`` raises mispredicts, traps, parks and blocked commits,
``random_full_window`` keeps the window full with long latencies and misses,
and ``random_stray_reset`` sends many reports that must be dropped and resets
about every 600 cycles.

Results
-------

``make test-rob-build`` builds both configurations into ``build/vrob``, and
``make test-rob`` (part of ``make test``) runs seeds 1 to 3 of the full build
and 4 and 5 of the small build at ``+scale=5``. A run also takes
``+test=directed`` or ``+test=random``.

=====  ====  ============  ======  =======  =========  ===================  =======
Build  Seed  Cases passed  Cycles  Commits  Checks     Make target          Commit
=====  ====  ============  ======  =======  =========  ===================  =======
full   1     17 of 17      78,414  72,147   1,997,565  ``make test-rob``    ebd4d67
full   2     17 of 17      78,634  72,903   2,003,110  ``make test-rob``    ebd4d67
full   3     17 of 17      78,431  71,953   1,997,353  ``make test-rob``    ebd4d67
small  4     17 of 17      78,177  26,549   1,220,769  ``make test-rob``    ebd4d67
small  5     17 of 17      78,227  26,629   1,221,684  ``make test-rob``    ebd4d67
=====  ====  ============  ======  =======  =========  ===================  =======

No check failed and no assertion of ``gw_rob`` fired. On one core of the loaded
machine, with an empty compiler cache and a clean ``build/vrob``, ``make
test-rob`` took 106 s (117 s with ``COVERAGE=1``), mostly in the two builds.

``make test-rob-faults`` (outside CI) applies the ``gw_rob`` rows of the mutant
and planted-fault tables to copies of the tree with ``dv/mutants/apply.sh``,
builds the small configuration and runs seed 1. A row passes when a check of
the testbench fails, whatever the assertions report.

===  =====================================================  ========================  =======
Row  First failed check                                     Make target               Commit
===  =====================================================  ========================  =======
M02  commit slot 3 invalid where seq 4 is due               ``make test-rob-faults``  ebd4d67
M04  head valid one cycle after reset with nothing renamed  ``make test-rob-faults``  ebd4d67
F1   no row offered in any bank                             ``make test-rob-faults``  ebd4d67
F2   head fetch tag of the wrong entry                      ``make test-rob-faults``  ebd4d67
===  =====================================================  ========================  =======
