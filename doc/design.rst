Glowworm-SMT microarchitecture
==============================

Glowworm-SMT renames up to four micro-ops per cycle from any two of four
threads, writes them into a shared reorder buffer and a unified scheduler,
issues them to six ports, replays the dependents of loads that miss or lose a
bank conflict, commits up to four per cycle and recovers each thread on its own.
The behavior at the ports is specified in :doc:`interface`, and each unit has a
document of its own.

Every size is a parameter of ``gw_pkg``, which reads the configuration header
``rtl/cfg/full/gw_cfg.svh`` or ``rtl/cfg/small/gw_cfg.svh`` chosen by the file
list (``rtl/gw_full.f`` or ``rtl/gw_small.f``).

.. table:: Build sizes

   ===============================  ==========  ===========
   Parameter                        Full build  Small build
   ===============================  ==========  ===========
   ``NUM_THREADS``                  4           2
   ``ARCH_REGS`` (per file)         32          8
   ``INT_PREGS`` / ``FP_PREGS``     256 / 192   24 / 24
   ``ROB_ENTRIES`` (4 banks)        192         16
   ``SCHED_ENTRIES``                64          8
   ``NUM_CHECKPOINTS``              16          4
   ``LQ_ENTRIES`` / ``SQ_ENTRIES``  64 / 48     8 / 8
   ``SEQ_W``                        9           6
   ===============================  ==========  ===========

Pipeline
--------

======  =====================================================  ======================================================
Stage   Units                                                  Work
======  =====================================================  ======================================================
queue   ``gw_tsel``                                            Decode writes each thread's rename queue of 8 entries.
                                                               Ready is a register computed from the free count and
                                                               the park input.
R1      ``gw_tsel``, ``gw_acct``, ``gw_freelist``, ``gw_rob``  Thread order from flops, share sizing against caps and
                                                               pools, group assembly, allocation of every resource at
                                                               the end of the cycle.
R2      ``gw_rat``                                             Map reads with bypass, map writes, checkpoint
                                                               snapshots.
DS      ``gw_rat``, ``gw_rob``, ``gw_sched``, ``gw_busy``      Reorder buffer write of the old register, scheduler
                                                               entry write, ready lookup.
select  ``gw_sched``                                           One picker per port, issue register, wakeup broadcast.
======  =====================================================  ======================================================

A micro-op in R1 in cycle c is in R2 in c+1 and in DS in c+2, can be selected in
c+3 and appears on its issue port in the cycle after it is selected.

Rename
------

``gw_tsel`` presents from flops the first four queue entries of each thread, a
priority order of the threads and an eligible bit per thread. ``gw_acct`` gives
the first eligible thread the longest share that fits its caps and the free
pools, and the next thread the rest of the four slots as far as both shares fit
the pools together. The group ``r1_slot[0..3]`` holds the first share in slots
``0..n1-1`` and the second in ``n1..n1+n2-1`` (``second`` set). Each valid slot
carries the decoded fields and the resources allocated to it.

==========================================================  ==========================================================
Field                                                       Source
==========================================================  ==========================================================
``seq``                                                     ``seq_next`` of the thread plus the position within its
                                                            share
``int_dst``, ``fp_dst``                                     destination valid, no decode exception, and for integer
                                                            not ``x0``
``is_load``, ``is_store``, ``needs_sched``, ``takes_ckpt``  class and checkpoint request, all cleared by a decode
                                                            exception (``needs_sched`` is set for each micro-op
                                                            without one)
``preg``, ``offer``                                         the k-th integer (or FP) destination of the group takes
                                                            pre-selected register k of ``gw_freelist``, and ``offer``
                                                            is k
``rob``                                                     bank ``seq mod 4``, row from ``gw_rob``'s offered row 0 of
                                                            that bank, or row 1 when the first thread of the group
                                                            already uses the bank
``ckpt``                                                    the k-th checkpoint request of the group takes
                                                            pre-selected checkpoint k of ``gw_acct``
==========================================================  ==========================================================

Commit and recovery
-------------------

``gw_rob`` commits in two stages. The decide stage takes up to four completed
micro-ops from at most two threads from flops and frees their entries. In the
next cycle the apply stage register ``commit[0..3]`` drives the committed map
writes of ``gw_rat``, the register release of ``gw_freelist``, the commit
pointers of ``gw_acct``, the committed-micro-op counts of ``gw_capctl`` and
``gw_csr``, and the commit port. A head that completed with an exception raises
a trap request instead.

``gw_flush`` registers the branch resolutions, trap requests and park inputs,
and in the next cycle, the flush cycle, applies at most one event per thread.
Each unit acts on ``flush[t]`` and the ``restore`` ports at the end of the flush
cycle. A full flush is computed from the state after that cycle's commits. A
mispredict kills all micro-ops of its thread in R2 and DS, because they are
younger than any branch that can resolve.

Load dependents are woken speculatively as given in :doc:`replay_protocol`.
``gw_acct`` checks each share against the caps that ``gw_capctl`` derives from
each thread's level. The units are connected only through the instance ports of
``gw_top``, with the types ``r1_slot_t``, ``ds_slot_t``, ``commit_t``,
``flush_ctl_t``, ``restore_t``, ``trap_req_t``, ``miss_mark_t`` and
``csr_cfg_t`` of ``gw_pkg``.

.. toctree::
   :maxdepth: 1
   :glob:

   interface
   replay_protocol
   design_review
   units/*
   verification*
   implementation
   known_issues
