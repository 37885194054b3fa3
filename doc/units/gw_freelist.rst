gw_freelist
===========

``gw_freelist`` keeps the free physical registers of each register file as a bit
vector, with the registers each thread has allocated and not yet committed (its
in-flight mask) and the registers allocated after each live checkpoint (its
allocation mask). ``gw_freelist.sv`` instantiates ``gw_freelist_file.sv`` once
per file, with its size and the destination flag it follows (``int_dst`` or
``fp_dst`` in R1, ``dst_fp`` on commit).

=======================================================  =====================================================
Port                                                     Use
=======================================================  =====================================================
``o_int_pre_valid``, ``o_int_pre``, ``o_fp_pre_valid``,  four pre-selected registers per file
``o_fp_pre``
``i_r1``                                                 allocation, by ``int_dst``, ``fp_dst``, ``offer`` and
                                                         ``preg``
``i_commit``                                             release of ``old_preg``, commit of ``dst_preg``
``i_flush``                                              mispredict restores and full flushes
``i_ckpt_valid``, ``i_ckpt_owner``                       live checkpoints and their threads
``o_int_free``, ``o_fp_free``                            free vectors, pre-selected registers included
``i_int_mapped``, ``i_fp_mapped``                        committed mappings, read by the assertions only
=======================================================  =====================================================

After reset the integer registers from ``1 + NUM_THREADS * (ARCH_REGS - 1)`` up
and the FP registers from ``NUM_THREADS * ARCH_REGS`` up are free, and the masks
are empty. Integer register 0 is never free, allocated or released.

Pre-selection
-------------

Each file offers a buffer of four pre-selected registers. The valid entries form
a prefix, and at the start of each cycle their number is the smaller of four and
the number of free registers, however the free registers are spread. The R1 pool
check of ``gw_acct`` uses this number (DR-12). R1 can take any subset of the
offers in any slot order, and each slot names the entry it took in ``offer``.
Offered registers stay in the free vector until they are taken. The buffer is
reset to the four lowest free registers, so registers are offered from the first
cycle after reset.

At the end of each cycle the untaken offers move to the front of the buffer in
their old order, and the entries behind them are filled from four picks made in
the same cycle over the candidates: the free vector without the offers, the old
registers released by commit and the registers returned by recovery. The
candidates do not depend on the R1 group, so the late R1 signals reach only the
merge into the buffer.

The picks are the two lowest and the two highest candidates, a high pick being
used only if it differs from both low picks. Every candidate and every untaken
offer is free after the edge, so the buffer holds four registers while four or
more are free, and a register released at an edge is offered from the next
cycle.

Allocation and commit
---------------------

A valid ``i_r1`` slot with a destination of the file takes the register of its
``offer`` entry at the end of R1. The register leaves the free vector and enters
the in-flight mask of the slot's thread and the allocation mask of every live
checkpoint of that thread. When slot j takes checkpoint k, mask k is loaded with
the registers allocated by the later slots of the same thread in the group, and
from the next cycle every allocation of its owner is added while it is live. The
mask of a checkpoint that is neither live nor being taken is cleared.

A valid ``i_commit`` slot with ``dst_valid`` frees its ``old_preg`` and removes
its ``dst_preg`` from the in-flight mask of its thread and from every allocation
mask, so a late restore never frees a register that is already mapped. The
committed register is cleared from every in-flight mask with no per-thread
decode, because it can only be in the mask of its own thread.

Recovery
--------

Recovery of thread t is applied at the end of the flush cycle.

==========================  =================================  ===================  ==================================
Event                       Free vector                        In-flight mask of t  Allocation masks
==========================  =================================  ===================  ==================================
mispredict of checkpoint k  mask k is freed                    mask k is removed    mask k is removed from every mask,
                                                                                    including k
full flush                  the in-flight mask of t is freed,  cleared              the freed registers are removed
                            except the registers committed in                       from every mask
                            the same cycle
==========================  =================================  ===================  ==================================

The restored registers must leave every other allocation mask, because they can
be allocated to another thread in the next cycle and an older restore must not
free them again. ``gw_tsel`` blocks rename of a thread in its flush cycle, so
the allocation and the checkpoint masks do not look at ``i_flush``, which keeps
the recovery decision off the path from the R1 grant to the pre-selection.

Assertions
----------

``a_owner_unique`` checks that each register is exactly one of free,
committed-mapped or in the in-flight mask of one thread, and ``make formal``
proves it with the assertions of ``gw_rat`` on the small build
(:doc:`../verification_formal`). The unit also asserts that the in-flight masks
are disjoint, that each register taken is a valid offer (``a_take_free``,
DR-12), that no register is released while free or twice, that the offers keep
the rules above, that a checkpoint taken is not live, and that integer register
0 is never allocated or released.
