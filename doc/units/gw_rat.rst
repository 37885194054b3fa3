gw_rat
======

``gw_rat`` holds the register maps of every thread and carries the rename group
through R2 into DS. Each thread has a speculative and a committed map for each
register file. The speculative maps are read in R1, written at the end of R2 and
restored on recovery. The committed maps are written by the apply stage of
commit and give the full-flush restore point. ``gw_rat.sv`` holds the maps, the
R2 and DS stage registers and the bypass. ``gw_rat_ckpt.sv`` holds the
checkpoint store of ``NUM_CHECKPOINTS`` entries, each one thread's speculative
integer and FP maps, with one write port per rename slot
(``MAX_CKPT_PER_CYCLE``, four) and one read port per restore
(``RESTORES_PER_CYCLE``, two).

====================================  ==========  ===================================================
Register                              Per         Content
====================================  ==========  ===================================================
``spec_r``                            thread      speculative integer and FP maps, ``ARCH_REGS``
                                                  entries each
``cmt_r``                             thread      committed integer and FP maps
``r2_valid_r``, ``r2_slot_r``         slot        R2 stage, the ``r1_slot_t`` of the slot (valid
                                                  reset to 0)
``r2_src_preg_r``, ``r2_old_preg_r``  slot        map read results of R1 for the three sources and
                                                  the destination
``ds_valid_r``, ``ds_slot_r``         slot        DS stage, driven on ``o_ds`` (valid reset to 0)
``snap_r``                            checkpoint  integer and FP maps of the owning thread after its
                                                  branch
====================================  ==========  ===================================================

After reset thread t maps x0 to integer register 0, x1 to x(``ARCH_REGS`` - 1)
to integer registers 1 + (``ARCH_REGS`` - 1) t upwards, and f0 to
f(``ARCH_REGS`` - 1) to FP registers ``ARCH_REGS`` t upwards, in both maps. The
stage payloads and the checkpoint store are not reset, because nothing reads
them before they are written.

Rename pipeline
---------------

In R1 the speculative map of each valid ``i_r1`` slot's thread is read for its
three sources and for its destination, which returns the old register. The
group in R2 writes the maps at the end of the same cycle, so the R1 read is
bypassed from every R2 slot of the same thread that writes the same file and
architectural register, the youngest such slot winning.

In R2 an older slot of the same thread in the same group that writes the
register supplies the source and the old destination instead of the R1 read.
The maps are then written at the end of R2, the youngest slot of a thread
winning for each register. An integer destination of x0 is never written, even
if a slot marks it, so the x0 entry of every map stays at integer register 0.

=========================  =========================================================================
``ds_slot_t`` field        Value
=========================  =========================================================================
``src_valid[i]``           the decode source valid
``src_tag[i]``             ``{fp, register}`` of the source, or 0 (integer register 0) for a source
                           that is not valid or is integer x0
``dst_valid``              ``int_dst`` or ``fp_dst`` of the R1 slot
``dst_tag``, ``old_preg``  ``{fp_dst, preg}`` and the previous mapping of the destination, both 0
                           without a destination
other fields               copied from the R1 slot and its decoded micro-op
=========================  =========================================================================

``o_ds`` is the DS stage register. Its ``valid`` is masked in any cycle in which
``i_flush[t].valid`` is set for the slot's thread.

Checkpoints
-----------

Every ``takes_ckpt`` slot in R2 writes checkpoint ``ckpt`` at the end of R2
with its thread's speculative maps plus the writes of every slot of that thread
up to and including the branch. Slot s uses write port s, so a group of four
branches writes four snapshots in one cycle, each the maps after its own slot.
A branch's own destination is therefore part of its snapshot.

The snapshot and its write enable do not look at ``i_flush``, which keeps the
flush off the four-way snapshot path. A slot killed in R2 still writes its
checkpoint, but the same flush frees that checkpoint, and a new owner writes it
two cycles later at the earliest, so the value is never read. A killed slot
writes no map.

Commit and recovery
-------------------

Every ``i_commit`` slot with ``valid`` and ``dst_valid`` writes ``dst_preg``
into the committed map of its thread at ``dst_fp`` and ``dst_areg``. Slots of
one thread are in program order, so the highest slot wins for one register.
``o_int_mapped`` and ``o_fp_mapped`` are the one-hot OR of every committed
mapping of every thread, with integer register 0 always set. They are decoded
from ``cmt_r`` and feed only the ownership assertion of ``gw_freelist``.

Recovery of thread t is applied at the end of the cycle in which
``i_flush[t].valid`` is set. A mispredict (``full`` clear) loads the
speculative maps of t from checkpoint ``i_flush[t].ckpt``, read through the
``i_restore`` port whose ``thread`` is t. A full flush loads them from the
committed maps of t including the commit writes of the same cycle. In both cases
every slot of t in R2 and DS is killed. An R2 slot of t writes no map and is not
moved into DS. ``o_ds_kill[t]`` reports, in the flush cycle, the number of slots
of t with ``needs_sched`` in R2 and DS together, so it can reach eight.

``gw_tsel`` blocks rename of t in its flush cycle, so an R1 slot of t cannot
occur in that cycle. The R2 register takes every valid R1 slot without looking
at ``i_flush``, which keeps the recovery decision off the R1 path.

Assertions
----------

====================  ==============================================================================
Name                  Property
====================  ==============================================================================
``a_cmt_unique``      no two committed mappings of any threads name the same register, except x0
                      mappings of integer register 0, and every FP mapping is below ``FP_PREGS``
``a_spec_x0``         every speculative map maps x0 to integer register 0
``a_r1_not_flushed``  no valid R1 slot belongs to a thread flushed in the same cycle
``a_r1_no_x0_dst``    no valid R1 slot sets ``int_dst`` for x0
``a_restore_port``    every mispredict has an ``i_restore`` port carrying its thread
``a_no_write_clash``  no two snapshot writes of a cycle name the same checkpoint (``gw_rat_ckpt``)
====================  ==============================================================================
