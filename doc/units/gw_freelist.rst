gw_freelist
===========

``gw_freelist`` keeps the free physical registers of both register files as bit
vectors, together with the registers each thread has allocated and not yet
committed (its in-flight mask) and the registers allocated after each live
checkpoint (its allocation mask). It offers up to four pre-selected free
registers per file to R1, takes the registers that R1 allocates, releases old
registers on commit and returns every register of a killed path in one cycle.
``gw_freelist.sv`` instantiates ``gw_freelist_file.sv`` once per file, with its
size and the destination flag it follows (``int_dst`` or ``fp_dst`` in R1,
``dst_fp`` on commit).

==========================  ===============  ======================================================
Register                    Per              Content
==========================  ===============  ======================================================
``free_r``                  file             free registers, driven on ``o_int_free`` and
                                             ``o_fp_free``
``inflight_r``              file and thread  registers allocated by the thread and not yet
                                             committed
``mask_r``                  file and         registers allocated by the owner after the
                            checkpoint       checkpoint's branch
``pre_valid_r``, ``pre_r``  file and entry   pre-selected registers, driven on ``o_*_pre_valid``
                                             and ``o_*_pre``
==========================  ===============  ======================================================

After reset the integer registers from 1 + ``NUM_THREADS`` (``ARCH_REGS`` - 1)
up and the FP registers from ``NUM_THREADS`` ``ARCH_REGS`` up are free, and the
in-flight and allocation masks are empty. Integer register 0 is never free,
allocated or released.

Pre-selection
-------------

Each file keeps a buffer of four pre-selected registers. The valid entries form
a prefix, and at the start of every cycle their number is the smaller of four
and the number of free registers of the file, however the free registers are
spread over the vector. ``gw_acct`` compares the demand of the group with this
count (DR-12). R1 can take any subset of the offered registers, in any slot
order. Pre-selected registers stay in ``free_r`` until R1 takes them.

At the end of every cycle the offered registers that R1 did not take stay in the
buffer and move to its front in their old order. The entries behind them are
filled from four picks made in the same cycle over the candidate vector, which
holds the registers that are free in the next cycle and not on offer now:

* ``free_r`` without the offered registers,
* the old registers released by commit,
* the registers returned by a restore or a full flush.

R1 can only take offered registers, so the candidates do not depend on the R1
group, and the late R1 signals reach only the merge into the buffer. Each slot
names the entry it took in ``offer``, so the taken entries are an OR of decoded
two-bit indices, with no compare of register numbers.

Two pickers take the lowest and second-lowest candidate, and two take the
highest and second-highest. Each pair comes from a binary tree over the
candidate vector padded to a power of two, in which every node keeps the two
lowest set positions of its span. The full build has eight levels of two-input
merges per tree and no priority chain across the vector. When fewer than four
candidates exist the two ends meet, so a high pick is used only if it differs
from both low picks. A pick that finds no free entry is dropped and found again
in the next cycle.

Every candidate and every untaken offer is free after the clock edge, and the
two sets are disjoint, so the buffer always holds four registers while four or
more are free. A register released at a clock edge can be offered from the
next cycle. Free registers that all share the low two bits of their number, as
after a restore of registers taken from one such set, are offered like any
others. The buffer is reset to the four lowest registers of the reset free
vector, so registers are offered from the first cycle after reset.

Allocation and commit
---------------------

Every valid ``i_r1`` slot with ``int_dst`` (or ``fp_dst``) takes the register of
its ``offer`` entry at the end of R1, which is also its ``preg``. The register
leaves the free vector and enters the in-flight mask of the slot's thread and
the allocation mask of every live checkpoint owned by that thread.

Every valid ``i_commit`` slot with ``dst_valid`` frees its ``old_preg`` and
removes its ``dst_preg`` from the in-flight mask of its thread at the end of the
apply cycle. The committed register is also removed from every allocation mask,
so a late restore can never free a register that is already mapped.

Checkpoint k is live when ``i_ckpt_valid[k]`` is set, and its owner is
``i_ckpt_owner[k]``. When slot j of a group takes checkpoint k, mask k is loaded
with the registers allocated by the later slots of the same thread in the same
group. From the next cycle, while the checkpoint is live, every allocation of
its owner is added. A mask whose checkpoint is not live and not being taken is
cleared.

Every offer entry is decoded into a register vector (``offer_vec``) from the
flops of the buffer, off the path from R1. The slots then only decide which
entries each vector takes: every entry taken (``pre_taken``), the entries taken
by each thread (``thread_taken``) and the entries added to each allocation mask
(``ckpt_taken``). The free vector and the masks are updated with whole-vector
AND and OR of the four entry vectors. A committed register is cleared from
every in-flight mask without a per-thread decode, because it can only be in the
mask of its own thread.

Recovery
--------

Recovery of thread t is applied at the end of the cycle in which
``i_flush[t].valid`` is set, for up to one event per thread in the same cycle.

==========================  =====================================  ==============  =====================
Event                       Free vector                            In-flight mask  Allocation masks
                                                                   of t
==========================  =====================================  ==============  =====================
mispredict of checkpoint k  mask k is freed                        mask k is       mask k is removed
                                                                   removed         from every mask,
                                                                                   including k
full flush                  the in-flight mask of t is freed,      cleared         the freed registers
                            except the registers committed in the                  are removed from
                            same cycle                                             every mask
==========================  =====================================  ==============  =====================

The restored registers must leave every other allocation mask, because they can
be allocated to another thread in the next cycle and an older restore must not
free them a second time. The union of all restored masks is removed from every
in-flight mask. The in-flight masks are disjoint, so only the owner of each
checkpoint is changed.

``gw_tsel`` blocks rename of a flushing thread, so R1 never holds a slot of a
thread flushed in the same cycle. The allocation and the checkpoint masks
therefore do not look at ``i_flush``, which keeps the recovery decision off the
path from the R1 grant to the pre-selection.

Assertions
----------

=======================  ===========================================================================
Name                     Property
=======================  ===========================================================================
``a_owner_unique``       every register is exactly one of free, committed-mapped (``i_int_mapped``
                         or ``i_fp_mapped``) or in the in-flight mask of one thread
``a_inflight_disjoint``  the in-flight masks of different threads are disjoint
``a_take_free``          every allocated register is free, within the file and taken by one slot
                         only, and the offer entry that its slot names is valid and holds it (so no
                         more registers are taken than are pre-selected, DR-12)
``a_release_once``       no released register is free, and no register is released twice in one
                         cycle by commit, restore or full flush
``a_pre_prefix``         the valid pre-selected registers form a prefix and are distinct and free
``a_pre_supply``         the number of valid pre-selected registers is the smaller of four and the
                         number of free registers
``a_r1_not_flushed``     no valid R1 slot belongs to a thread flushed in the same cycle
``a_start_free_ckpt``    a checkpoint taken in R1 is not live
``a_zero_fixed``         integer register 0 is never allocated or released
=======================  ===========================================================================

The ownership assertions of ``gw_rat`` and ``gw_freelist`` are also proved on
the small build by ``make formal`` (:doc:`../verification_formal`).
