gw_rob
======

``gw_rob`` is the reorder buffer. Its ``ROB_ENTRIES`` entries are shared by all
threads and split into ``ROB_BANKS`` (4) banks of ``ROB_ROWS`` rows. The entry
index is ``{row, bank}``, and a micro-op with sequence number s sits in bank
``s mod 4``. Within a bank the entries of one thread are linked in program
order, so each thread has a chain per bank and its next four micro-ops to commit
are the heads of its four chains. ``gw_rob_commit.sv`` holds the decide stage of
commit, and ``gw_rob.sv`` everything else.

==================================================  ======================================================
Port                                                Use
==================================================  ======================================================
``o_pre_valid``, ``o_pre_row``                      two free rows per bank on offer to R1
``i_r1``, ``i_seq_next``                            entries claimed in R1, and each thread's next sequence
                                                    number from ``gw_acct``
``i_ds``                                            old register and decode exception
``i_cmp*``, ``i_late*``, ``i_miss``                 completions, late reports and miss marks
``o_commit``                                        the apply stage register
``o_trap_req``                                      trap request of each thread, to ``gw_flush``
``o_head_valid``, ``o_head_seq``, ``o_head_ftag``,  oldest micro-op of each thread not yet decided
``o_head_missed``
``i_flush``, ``i_flush_pend``                       recovery commands, and threads blocked from commit
==================================================  ======================================================

Owner and sequence number are kept apart from the other entry fields, because
the flush reads them for each entry and Yosys merges such reads of one array
into a single wide port rounded up to a power of two.

======  ===========================================================================================================
Cycle   Work
======  ===========================================================================================================
R1      ``i_r1`` slots claim their entries at the end of the cycle. Owner, sequence number, fetch tag, destination
        fields and load and store flags are written, and the thread's chain in the bank is appended.
DS      ``i_ds`` writes the old register. A decode exception marks the entry complete with its exception and cause.
any     Completions, late reports and miss marks update the entry at the end of the cycle in which they arrive.
decide  Up to four micro-ops are chosen from flops. Their entries are freed and the heads advance at the end of the
        cycle.
apply   ``o_commit`` shows the micro-ops decided in the previous cycle.
======  ===========================================================================================================

A completion in cycle c can be decided in c+1 and appears on ``o_commit`` in
c+2. A row freed in cycle c can be offered in c+1 and claimed at the end of c+1.

Allocation and chains
---------------------

Row 1 of a bank's offer is valid only when row 0 is. ``gw_acct`` gives row 0 to
the first thread of the group that uses the bank and row 1 to the second. An
unclaimed offer stays on offer, moved to row 0 if row 0 was claimed, and free
places are filled from the lowest and the highest row that is free after the
cycle's commits and flushes and not on offer. The search does not depend on the
late R1 slots. The unit claims exactly the entries named in ``i_r1[i].rob`` and
checks them against the offer only in simulation.

A thread's chain in bank b is empty when no sequence number s with
``s mod 4 = b`` lies in ``[head_seq, seq_next)``. Emptiness is derived each
cycle and never stored, so it is right after every commit and restore without a
repair of the head or tail rows (DR-01). An append is decided against the chain
as it stands after the same cycle's commits. On an append to an empty chain the
new row becomes the head, and otherwise the link of the tail entry is written.
In both cases the new row becomes the tail, so a commit of a chain's last entry
in the cycle of an append hands the head straight to the new entry.

Completion
----------

Each completion port, late bus and miss mark names an entry, a thread and a
sequence number, and takes effect only if the entry is valid and holds both.
Reports for killed micro-ops, for reused entries and for micro-ops killed in the
flush cycle are dropped that way. A completion sets the complete bit, takes the
exception bit and cause, and clears the missed bit. A miss mark sets the missed
bit. A DS write is not matched, because the entry was claimed in R1, a micro-op
cannot commit before DS, and a flush of the thread in R2 or DS removes the slot
first (``a_ds_holds``).

Commit
------

The decide stage looks at each thread's next four sequence numbers from
``head_seq``. A micro-op is ready when it is live, complete and free of
exception, and a thread is eligible when its oldest micro-op is ready and its
``i_flush_pend`` is clear. From the round-robin pointer the first two eligible
threads are taken. The first takes its longest ready prefix in commit slots 0
upwards, the second the longest ready prefix that fits behind it, and the
pointer moves to the thread after the first one taken.

When a thread's oldest micro-op is complete with an exception, ``o_trap_req[t]``
is raised with its sequence number, fetch tag and cause, and nothing of the
thread is committed. The request comes from flops, is never raised while
``i_flush_pend[t]`` is set, and is registered by ``gw_flush``.

Every field of a commit slot is read when it is decided, so the entry can be
reused before the slot is applied.

Recovery
--------

Every ``takes_ckpt`` slot of ``i_r1`` stores its thread's four bank tails as
they stand right after the branch, including the appends of earlier slots of the
group and of the branch. All four slots can store tails in one cycle.

At the end of the flush cycle a mispredict of thread t at branch sequence number
s frees every valid entry of t younger than s and loads t's tails from the
checkpoint, and a full flush frees every valid entry of t. Heads are not
changed. Decide is blocked for t in the flush cycle, so no committed micro-op is
touched, and entries of other threads are never freed. ``gw_acct`` rewinds
``seq_next`` at the same edge, so a chain left non-empty keeps its head with the
youngest surviving entry as tail, and a chain left empty is rebuilt by the next
append.

``o_head_valid[t]`` is set when ``head_seq`` differs from ``seq_next``, and
``o_head_missed[t]`` when the oldest micro-op is a load marked missed and not
completed. Reset frees each entry and clears every pointer and the apply
register. ``o_commit`` is not gated with ``i_rst_n``, because each unit that
reads it is in reset in the same cycle, and ``gw_top`` gates the commit port.

Assertions
----------

Besides ``a_ds_holds``, the unit asserts that an R1 slot claims a free offered
entry of bank ``seq mod 4`` once, that the head of every non-empty chain holds
the oldest live sequence number of its bank (``a_head_holds_oldest``), that
every decided entry is valid, owned, complete and free of exception, and that
nothing is appended, trapped or committed for a thread in its flush cycle.
