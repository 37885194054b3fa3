gw_rat
======

``gw_rat`` holds the register maps of each thread and carries the rename group
through R2 into DS. Each thread has a speculative and a committed map of each
file. The speculative maps are read in R1, written at the end of R2 and restored
on recovery. The committed maps are written by the apply stage of commit and are
the restore point of a full flush. ``gw_rat_ckpt.sv`` holds the
``NUM_CHECKPOINTS`` snapshots, each one thread's speculative integer and FP
maps, with a write port per rename slot (``MAX_CKPT_PER_CYCLE``, four) and a
read port per restore (``RESTORES_PER_CYCLE``, two).

=================================  ==============================================================
Port                               Use
=================================  ==============================================================
``i_r1``                           the group in R1
``o_ds``                           the DS stage register (``ds_slot_t``)
``i_commit``                       committed map writes
``i_flush``, ``i_restore``         recovery commands and snapshot reads
``o_ds_kill[t]``                   ``needs_sched`` slots of t killed in R2 and DS, to ``gw_acct``
``o_int_mapped``, ``o_fp_mapped``  committed mappings, read by the ownership assertions only
=================================  ==============================================================

After reset both maps of thread t hold x0 at integer register 0, x1 to
x(``ARCH_REGS`` - 1) at integer registers from ``1 + (ARCH_REGS - 1) t`` up, and
f0 to f(``ARCH_REGS`` - 1) at FP registers from ``ARCH_REGS t`` up. The stage
payloads and the snapshots are not reset, because nothing reads them before they
are written.

Rename pipeline
---------------

In R1 the speculative map of each slot's thread is read for its three sources
and its destination, which gives the old register. The group in R2 writes the
maps at the end of the same cycle, so the R1 read is bypassed from every R2 slot
of the same thread that writes the same register, the youngest winning. In R2 an
older slot of the same thread in the group supplies the source and the old
destination instead of the R1 read. The maps are then written, the youngest slot
of a thread winning for each register. An integer destination of x0 is never
written, so x0 stays at integer register 0.

=========================  ==============================================================================
``ds_slot_t`` field        Value
=========================  ==============================================================================
``src_valid[i]``           the decode source valid
``src_tag[i]``             ``{fp, register}`` of the source, or 0 for a source that is not valid or is x0
``dst_valid``              ``int_dst`` or ``fp_dst`` of the R1 slot
``dst_tag``, ``old_preg``  ``{fp_dst, preg}`` and the previous mapping, both 0 without a destination
other fields               copied from the R1 slot
=========================  ==============================================================================

Every ``takes_ckpt`` slot in R2 writes checkpoint ``ckpt`` with its thread's
speculative maps plus the writes of each slot of that thread up to and including
the branch, so the branch's own destination is part of its snapshot. Slot s uses
write port s, so a group of four branches writes four snapshots in one cycle.
The snapshot write does not look at ``i_flush``, to keep the flush off the
four-way snapshot path. A slot killed in R2 still writes its snapshot, which is
never read, because the same flush frees that checkpoint and a new owner writes
it two cycles later at the earliest. A killed slot writes no map.

Commit and recovery
-------------------

Every valid ``i_commit`` slot with ``dst_valid`` writes ``dst_preg`` into the
committed map of its thread, the highest slot winning for one register.
``o_int_mapped`` and ``o_fp_mapped`` are the OR of the committed mappings of all
threads, with integer register 0 always set.

Recovery of thread t is applied at the end of the flush cycle. A mispredict
loads the speculative maps of t from checkpoint ``i_flush[t].ckpt``, read
through the ``i_restore`` port that names t. A full flush loads them from the
committed maps of t, including the commit writes of the same cycle. All slots of
t in R2 and DS are killed, and ``o_ds_kill[t]`` counts the killed
``needs_sched`` slots of both stages, up to eight. ``o_ds`` masks the valid of
each slot whose thread is flushed in the same cycle. ``gw_tsel`` blocks rename
of a thread in its flush cycle, so the R2 register takes every valid R1 slot
without looking at ``i_flush``.

Assertions
----------

The unit asserts that no two committed mappings name one register except the x0
mappings of integer register 0 (``a_cmt_unique``), that every speculative map
holds x0 at integer register 0, that no R1 slot belongs to a thread flushed in
the same cycle or writes x0, that every mispredict has its ``i_restore`` port,
and that two snapshot writes of a cycle never name one checkpoint.
