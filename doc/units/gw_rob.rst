gw_rob
======

``gw_rob`` is the reorder buffer. Its ``ROB_ENTRIES`` entries are shared by
every thread and split into ``ROB_BANKS`` (4) banks of ``ROB_ROWS`` rows. The
entry index is ``{row, bank}`` with the bank in the low bits, and a micro-op
with sequence number s always sits in bank ``s mod 4``. Within a bank the
entries of one thread are linked in program order, so each thread has one chain
per bank and its next four micro-ops to commit are the heads of its four
chains. ``gw_rob.sv`` holds the entries, the chains, row pre-selection,
completion, the commit slot read-out, the apply register and recovery.
``gw_rob_commit.sv`` holds the decide stage, which chooses the threads and
commit counts and raises the trap requests.

=============================================  ==================  ==============================================
Register                                       Per                 Content
=============================================  ==================  ==============================================
``valid_r``, ``complete_r``, ``exc_r``,        entry               valid, complete, exception and missed bits, one
``missed_r``                                                       vector each (reset to 0)
``fields_r``                                   entry               fetch tag, cause, link row, destination fields,
                                                                   old register, load and store flags (not reset)
``owner_r``, ``seq_r``                         entry               owner thread and sequence number (not reset)
``head_seq_r``                                 thread              sequence number of the oldest micro-op not yet
                                                                   decided (reset to 0)
``head_r``, ``tail_r``                         thread and bank     rows of the chain's oldest and youngest entries
                                                                   (reset to 0)
``ckpt_tail_r``                                checkpoint and      bank tails of the checkpoint's thread right
                                               bank                after its branch (reset to 0)
``pre_valid_r``, ``pre_row_r``                 bank                two rows on offer to R1 (reset to rows 0 and
                                                                   ``ROB_ROWS - 1``, both valid)
``commit_r``                                   commit slot         apply stage, driven on ``o_commit`` (reset to 0)
``rr_r``                                       unit                round-robin pointer of the decide stage (reset
                                                                   to thread 0)
=============================================  ==================  ==============================================

``fields_r`` has exactly ``ROB_ENTRIES`` words. Owner and sequence number are
held outside it, because the flush reads them for every entry, and Yosys merges
such reads of one array into a single wide port rounded up to a power of two.
``data_r`` is not a register. It puts the owner, the sequence number and
``fields_r`` of every entry together for the bound checkers and the formal
harness, and synthesis removes it.

======  ============================================================================================
Cycle   Work
======  ============================================================================================
R1      ``i_r1`` slots claim their entries at the end of the cycle. Owner, sequence number, fetch
        tag, the destination fields and the load and store flags are written, the entry is valid and
        not complete, and the thread's chain in the bank is appended.
DS      ``i_ds`` writes the old register, the only field not known in R1. A decode exception marks
        the entry complete with its exception and cause.
any     Completions, late reports and miss marks update the entry at the end of the cycle in which
        they arrive.
decide  From flops, up to four micro-ops are chosen. Their entries are freed and the heads advance
        at the end of the cycle.
apply   ``o_commit`` shows the micro-ops decided in the previous cycle.
======  ============================================================================================

A completion that arrives in cycle c can be decided in c+1 and appears on
``o_commit`` in c+2. A row freed by a commit or a flush in cycle c can be
offered in c+1 and claimed at the end of c+1.

Allocation and chains
---------------------

Each bank offers two free rows on ``o_pre_row``, and row 1 is valid only when
row 0 is. ``gw_acct`` gives row 0 of a bank to the first thread of the group
that uses the bank, and row 1 to the second thread when both use it. An offer
that R1 does not claim stays on offer in the next cycle, moved to row 0 if row
0 was claimed. Free places are filled from the lowest and the highest row of the
bank that is free after the cycle's commits and flushes and not on offer, the
lowest first. This search does not depend on the R1 slots, which arrive late in
the cycle, so only the comparison of the two offers with the claimed rows lies
behind R1. The unit claims exactly the entries named in ``i_r1[i].rob`` and
does not check them against the pre-selection outside simulation.

A thread's chain in bank b is non-empty when some sequence number s with
``s mod 4 = b`` lies in ``[head_seq, seq_next)``, where ``seq_next`` is
``i_seq_next`` of ``gw_acct``. Emptiness is never stored. It is derived each
cycle from the two sequence numbers, so it is correct after every commit and
every restore without any repair of the head or tail rows.

An append to bank b of thread t is decided against the chain as it stands after
the same cycle's commits. If that chain is empty, the new row becomes the head,
and otherwise the link of the tail entry is written. In both cases the new row
becomes the tail. A commit of a chain's last entry in the cycle of an append
therefore hands the head to the new entry directly, which is the bypass of the
link written in that cycle. When a head entry commits and the chain keeps older
entries, the head moves to the entry's link.

Completion
----------

The six completion ports, the two late buses and the two miss marks each name
an entry, a thread and a sequence number. A report takes effect only if the
entry is valid and holds that thread and sequence number, and is dropped
otherwise. This covers reports for killed micro-ops, for an entry that has been
reused, and reports that arrive in the flush cycle for a micro-op being killed.
A completion sets the complete bit, takes the exception bit of the report and,
with an exception, the cause, and clears the missed bit. A miss mark sets the
missed bit.

A DS write is not matched. A valid DS slot always holds its entry, because the
entry was claimed in R1, a micro-op cannot commit before DS, and a flush of its
thread in R2 or DS removes the slot first (``a_ds_holds``).

Commit
------

The decide stage looks at each thread's next four sequence numbers from
``head_seq``. A micro-op is ready when it is live, complete and free of
exception. A thread is eligible when its oldest micro-op is ready and its
``i_flush_pend`` is clear. Starting from ``rr_r``, the first two eligible
threads are taken. The first takes its longest ready prefix (up to four) in
commit slots 0 upwards, and the second takes the longest ready prefix that fits
in the remaining slots. The pointer then moves to the thread after the first one
taken.

When a thread's oldest micro-op is complete with an exception,
``o_trap_req[t]`` is raised with its sequence number, fetch tag and cause, and
nothing of that thread is committed. The request is combinational from flops,
is never raised while ``i_flush_pend[t]`` is set, and is registered by
``gw_flush``.

``o_commit`` slots form a prefix, and a thread's micro-ops are in program order
in increasing slot numbers. Every field of a slot is read from the entry when it
is decided, so the entry can be reused before the slot is applied. The slots of
one thread have consecutive sequence numbers, so a thread reads each bank at
most once per cycle. Each bank therefore has two read ports, one for the thread
in commit slot 0 and one for the other committing thread, each a read over the
bank's ``ROB_ROWS`` rows at the thread's head row.

Recovery
--------

Every takes-checkpoint slot of ``i_r1`` stores its thread's four bank tails as
they stand right after the branch, which includes the appends of earlier slots
of the same group and of the branch itself. All four slots can store tails in
one cycle, each into its own checkpoint.

At the end of the flush cycle, for a mispredict of thread t at branch sequence
number s, every valid entry of t younger than s is freed and t's tails are
loaded from the checkpoint. For a full flush every valid entry of t is freed.
Heads are not changed. Decide is blocked for t in the flush cycle, and commits
decided earlier have already freed their entries, so no committed micro-op is
touched. Entries of other threads are never freed by a flush of t.

``gw_acct`` sets ``seq_next`` of t to the branch sequence number plus one, or
for a full flush to the oldest micro-op not committed, at the same edge, so the
emptiness derived in the next cycle is correct. A chain left non-empty by a
mispredict keeps its head, and its tail from the checkpoint is the youngest
surviving entry. A chain left empty is rebuilt by the next append, which writes
the head.

``o_head_valid[t]`` is set when ``head_seq != seq_next``. ``o_head_seq[t]`` and
``o_head_ftag[t]`` name the oldest micro-op of t not yet decided.
``o_head_missed[t]`` is set when that micro-op is a load that has been marked
missed and has not completed.

Reset makes every entry free, every pointer zero and clears the apply register.
``o_commit[j].valid`` is also gated with ``i_rst_n``, so it is low in every
cycle in which reset is asserted, including the first.

Assertions
----------

``a_claim_free``, ``a_claim_preselected``
   An R1 slot claims a free entry that is pre-selected in its bank.
``a_claim_bank``, ``a_claim_at_seq_next``
   The slot's bank is its sequence number mod 4, and its sequence number is
   within ``RENAME_WIDTH`` of ``seq_next``.
``a_claim_unique``, ``a_append_unique``
   Two slots never claim one entry, and two slots of one thread never use one
   bank.
``a_head_holds_oldest``
   The head entry of every non-empty chain is valid, owned by the thread, and
   holds the oldest live sequence number of its bank.
``a_ds_holds``
   Every valid DS slot names a valid entry of its thread and sequence number.
``a_commit_entry``
   Every decided entry is valid, owned, complete and free of exception, and
   holds the expected sequence number.
``a_live_bound``
   A thread never has more than ``ROB_ENTRIES`` live micro-ops.
``a_no_append_in_flush``, ``a_trap_not_pending``
   No append and no trap request for a thread in its flush cycle.
``a_full_flush_empties``
   After a full flush ``seq_next`` equals ``head_seq``.
``a_pre_distinct``, ``a_pre_free``
   Pre-selected rows are distinct and free.
``a_chain_rows``, ``a_ckpt_rows``, ``a_pre_rows``
   Head, tail, checkpoint tail and pre-selected rows are below ``ROB_ROWS``.
``a_no_commit_in_flush``, ``a_trap_not_committed``, ``a_take_within_live``, ``a_take_prefix``, ``a_two_threads``
   In ``gw_rob_commit``, no commit of a thread with ``flush_pend`` or a trap,
   no more than its live micro-ops, slots as a prefix, and two distinct
   threads.
