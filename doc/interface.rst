Interface specification
=======================

This document specifies what is seen at the ports and registers of ``gw_top``.
Widths are those of the full build (four threads). The small build has the same
ports with the sizes of ``rtl/cfg/small/gw_cfg.svh``.

The engine has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. Every input is sampled at the rising edge. Every output except
``o_prdata``, ``o_pslverr`` and ``o_pready`` is driven from flops, or from flops
through logic that depends on no input of the same cycle other than ``i_rst_n``,
which forces the valid and ready outputs low.

Reset
-----

While ``i_rst_n`` is low every valid and ready output (``o_dec_ready``,
``o_iss_valid``, ``o_cmt_valid``, ``o_flush_valid``, ``o_trap_valid``,
``o_pready``) is low, ``o_parked``, ``o_fetch_gate``, ``o_spec_cancel`` and
``o_spec_clear`` are zero, and every input but ``i_park`` is ignored.
``i_park`` of the last reset cycle sets ``o_dec_ready`` of the first cycle
after reset as in any other cycle, so it must be driven then. Reset takes one
cycle. The first cycle after reset accepts decode transfers and APB accesses.

After reset thread t maps integer registers x1 to x31 to physical registers
``1+31t`` to ``31+31t`` and FP registers f0 to f31 to physical registers
``32t`` to ``32t+31``. Integer physical register 0 is x0 of every thread.
Every register holds the value of its architectural register (zero for a
testbench that starts from a clean state) and is ready. Every register of the
register block takes its reset value, every counter is zero and every cap
level is ``LEVEL_INIT``.

The whole engine is one reset domain. A reset in mid-traffic drops every
micro-op in the engine and in the rename queues. Neighbors must be reset with
the engine, because no flush is reported for the dropped micro-ops.

Packed types
------------

Every structured port is a packed struct of ``gw_pkg``. The first field listed
is the most significant. Arrays ``[N-1:0]`` of structs place element 0 at the
least significant end, and ``i_dec_uop[t][s]`` is element ``t * 4 + s`` of the
flattened vector.

.. table:: Field widths (full build)

   =======  =====  ===========================================================
   Name     Width  Meaning
   =======  =====  ===========================================================
   thread   2      hardware thread
   ftag     16     fetch tag, opaque to the engine
   class    3      ``uop_class_e``: ALU 0, BRANCH 1, MUL 2, DIV 3, LOAD 4,
                   STORE 5, FPU 6, FDIV 7
   areg     5      architectural register
   tag      9      physical register tag, FP file bit (bit 8) above an 8-bit
                   register number
   rob      8      reorder buffer entry, bank in bits 1:0 and row (0 to 47) in
                   bits 7:2
   seq      9      per-thread sequence number, compared modulo 512
   ckpt     4      checkpoint index
   poison   10     shadow slot bits
   cause    6      exception cause
   payload  32     opaque, carried from decode to issue
   target   64     resolved branch target
   =======  =====  ===========================================================

.. table:: ``dec_uop_t`` (87 bits)

   ================================  =====================  ==================================
   Field                             Bits                   Meaning
   ================================  =====================  ==================================
   ``ftag``                          86:71                  fetch tag
   ``uop_class``                     70:68                  class
   ``src[2]``, ``src[1]``,           67:61, 60:54, 53:47    each ``{valid, fp, areg[4:0]}``
   ``src[0]``
   ``dst``                           46:40                  ``{valid, fp, areg[4:0]}``, an
                                                            integer destination x0 is no
                                                            destination
   ``ckpt``                          39                     checkpoint request (a branch that
                                                            can mispredict)
   ``exc``                           38                     decode exception
   ``cause``                         37:32                  cause of the decode exception
   ``payload``                       31:0                   opaque
   ================================  =====================  ==================================

.. table:: Other port structs

   =================  =====  ====================================================================
   Type               Width  Fields, most significant first
   =================  =====  ====================================================================
   ``issue_t``        108    thread, rob, seq, uop_class, src_valid[2:0], src_tag[2:0],
                             dst_valid, dst_tag, ckpt, poison, payload
   ``complete_t``     26     thread, rob, seq, exc, cause
   ``resolve_t``      88     thread, rob, seq, ckpt, mispredict, target
   ``late_t``         36     thread, rob, seq, exc, cause, tag_valid, tag
   ``commit_port_t``  52     thread, rob, seq, ftag, dst_valid, dst_fp, dst_areg,
                             dst_preg[7:0], is_load, is_store
   ``flush_port_t``   92     kind[1:0], seq, ftag, redirect, target
   ``trap_port_t``    22     ftag, cause
   =================  =====  ====================================================================

Ports
-----

=================================================  =====  ==============  ==========================================
Port                                               Dir    Width           Description
=================================================  =====  ==============  ==========================================
``i_dec_valid[t][s]``                              in     4 x 4           slot s of thread t's decode lane holds a
                                                                          micro-op
``i_dec_uop[t][s]``                                in     4 x 4 x 87      the micro-op
``o_dec_ready[t][s]``                              out    4 x 4           slot s of thread t can transfer
``o_fetch_gate[t]``                                out    4               fetch-gating hint
``o_flush_valid[t]``, ``o_flush[t]``               out    4, 4 x 92       recovery of thread t
``o_trap_valid[t]``, ``o_trap[t]``                 out    4, 4 x 22       precise trap of thread t
``i_park[t]``                                      in     4               park request (level)
``o_parked[t]``                                    out    4               thread t is parked
``o_iss_valid[p]``, ``o_iss[p]``                   out    6, 6 x 108      issue port p
``i_div_busy``, ``i_fdiv_busy``                    in     1, 1            the DIV unit (P2) or FDIV unit (P5) cannot
                                                                          take a micro-op
``o_spec_cancel``, ``o_spec_clear``                out    10, 10          shadow slots cancelled or cleared
``i_cmp_valid[p]``, ``i_cmp[p]``                   in     6, 6 x 26       completion from port p's execution unit
``i_resolve_valid[b]``, ``i_resolve[b]``           in     2, 2 x 88       branch resolution
``i_lsu_valid[l]``, ``i_lsu_status[l]``            in     2, 2 x 2        load status for P3 (l = 0) and P4 (l = 1),
                                                                          hit 0, miss 1, conflict 2
``i_late_valid[k]``, ``i_late[k]``                 in     2, 2 x 36       late completion with wakeup, k = 0 fills,
                                                                          k = 1 DIV and FDIV
``o_cmt_valid[c]``, ``o_cmt[c]``                   out    4, 4 x 52       committed micro-ops
``i_st_release_valid``, ``i_st_release_thread``,   in     1, 2, 3         committed stores released by the LSU
``i_st_release_count``
``i_psel`` ... ``o_pslverr``                       APB4   12-bit address  register block
                                                          32-bit data
=================================================  =====  ==============  ==========================================

Decode lanes and rename queues
------------------------------

Each thread has its own lane of four slots and its own rename queue of eight
entries. Valid slots must form a prefix (slot s valid only if slot s-1 is
valid), and the engine's ready slots form a prefix. A slot transfers at the
rising edge when both its valid and ready are high. ``o_dec_ready[t][s]`` is a
register. It is high when the queue will have more than s free entries, the
thread's park input was low in the previous cycle, and reset is not asserted,
so it never depends on ``i_dec_valid`` of the same cycle.

Decode must present each thread's micro-ops in program order. A transferred
micro-op can enter rename in the next cycle at the earliest. A flush of thread
t empties t's rename queue, including the slots that transfer in the flush
cycle.

Every micro-op with ``ckpt`` set and no decode exception takes a checkpoint of
its own and must later be resolved exactly once on a branch resolution port.
Its ``ckpt`` field on the issue port names that checkpoint, and the resolution
must carry it back. A group renames up to four checkpoint-taking micro-ops in
one cycle, from one thread or two, while that many of the 16 checkpoints are
free and each thread's checkpoint cap allows. A checkpoint freed by a
resolution in cycle c can be taken in c+1. A micro-op with ``exc`` set is never
executed.

Each class has the operands that RV64GC gives it, and decode must keep to them:

* only a BRANCH micro-op sets ``ckpt``,
* only FPU and FDIV micro-ops have ``src[2]`` valid, and ``src[2]`` always
  names an FP register (the addend of a fused multiply-add),
* ALU, BRANCH, MUL and DIV micro-ops never have an FP destination.

The scheduler reads out and wakes only the fields that these rules leave in
use, so a micro-op that breaks them can be issued with wrong fields or never be
woken. Assertions in the engine check every micro-op that enters the scheduler.

Issue and execution
-------------------

A micro-op appears on an issue port for one cycle, the issue cycle I, with
``o_iss_valid[p]`` high.

======  ================  ==============================================
Port    Classes           Result latency L
======  ================  ==============================================
P0, P1  ALU, BRANCH       1
P2      ALU, MUL, DIV     1 for ALU, 3 for MUL, DIV by late bus 1
P3      LOAD              4
P4      LOAD, STORE       4 for a load, no result for a store
P5      FPU, FDIV         4 for FPU, FDIV by late bus 1
======  ================  ==============================================

The engine never issues two micro-ops on one port whose results fall due in the
same cycle I+L, counting a micro-op without a destination like one with and a
store like a load, so each execution unit can complete every fixed-latency
micro-op in a fixed cycle after its issue without a conflict on the port's
completion bus. DIV and FDIV are not counted, because they complete on late
bus 1. A micro-op cancelled or killed in its issue cycle is not counted.

The execution units must make a micro-op's result readable through its
destination tag by any micro-op that appears on an issue port in cycle I+L or
later, and by any micro-op that appears on an issue port two or more cycles
after a late-bus report that carries its tag. A micro-op reads its sources
through ``src_tag`` when it appears on the port. ``src_valid`` is the source's
valid bit from decode, and an integer source x0 is issued with tag 0. Source
tags with ``src_valid`` low are not used. Integer tag 0 reads zero.

A field that the micro-op does not use has no defined value. These are
``src_tag`` with ``src_valid`` low, ``dst_tag`` with ``dst_valid`` low, and
``ckpt`` of a micro-op that took no checkpoint. The engine drives ``ckpt`` as
zero on P2 to P5, and ``src_valid[2]`` and ``src_tag[2]`` as zero on P0 to P4.

``i_div_busy`` and ``i_fdiv_busy`` are registered inside the engine, away from
the one-cycle wakeup loop. When ``i_div_busy`` is high in cycle c, no DIV
appears on P2 in c+2, and no DIV appears on P2 in the two cycles after a DIV
issue there. The unit must therefore raise busy two cycles before the first
cycle in which no DIV may appear on P2. FDIV on P5 follows the same rules with
``i_fdiv_busy``.

Speculative issue and cancel
----------------------------

A load that appears on P3 or P4 in cycle I holds shadow slot
``5 l + ((I - 1) mod 5)`` (l = 0 for P3, 1 for P4) until I+3, where cycle 0 is
the first cycle with ``i_rst_n`` high. Its dependents can appear on an issue
port from I+4 with the slot's bit in their ``poison`` field, because the engine
wakes them before the load's status is known.

The LSU reports exactly one status for every load that appears on P3 or P4,
with ``i_lsu_valid[l]`` high in cycle I+3 and ``i_lsu_status[l]``. This holds
for a load that the engine has cancelled or that belongs to a flushed thread.

In cycle I+4 the engine announces the outcome of every status of cycle I+3.
The slot bit is set in ``o_spec_clear`` for a hit, or in ``o_spec_cancel`` for
a miss or a conflict, unless the load itself had been cancelled or killed, in
which case neither is set. ``o_spec_cancel`` and ``o_spec_clear`` in cycle C
apply to every micro-op that appeared on an issue port in cycle C or earlier
and is still in the execution units or the LSU:

* every micro-op whose ``poison`` has a bit in ``o_spec_cancel`` must be
  dropped. It will be issued again. It must report no completion, resolution,
  late report or LSU side effect, except the one status of a load, which is
  still reported.
* every bit of ``o_spec_clear`` must be removed from the poison of every
  micro-op that holds it. A slot is reused five cycles after its last load, so
  a micro-op that keeps a cleared bit could be dropped by a later cancel of
  another load.

The ``poison`` of an issue bundle holds only the bits of its sources, never the
load's own slot bit, so a cancel announced for a load that missed never drops
that load in the LSU. A bit whose load hit in the cycle the micro-op was
selected may already be removed from the bundle. A bit whose load missed or
conflicted in that cycle is always present, so the cancel drops the micro-op.

A load that conflicts is issued again. A load that misses is not issued again.
The LSU must complete it on late bus 0 with its destination tag when the data
returns (``tag_valid`` set if it has a destination), and never on a completion
port. A load that hits completes on the completion port of its issue port, no
earlier than its status cycle.

Loads are issued only after every older store of the same thread without a
decode exception has been issued and is out of reach of every cancel, whatever
their addresses, so the LSU can forward store data to every load from its store
queue.

Completion and resolution
-------------------------

``i_cmp_valid[p]`` and ``i_cmp[p]`` report the completion of a micro-op issued
on port p (ALU, BRANCH, MUL, FPU, STORE and loads that hit), at most one per
port per cycle, in or after its issue cycle. ``exc`` marks an exception with its
``cause``. DIV and FDIV complete on late bus 1, missed loads on late bus 0, at
most one report per late bus per cycle. A late report completes the micro-op
and, with ``tag_valid``, wakes the micro-ops that wait for ``tag``.

A branch resolution is reported in the cycle in which the branch completes, for
every micro-op issued with a checkpoint, with the ``ckpt`` field of its issue
bundle. ``mispredict`` set starts recovery. The engine ignores a report whose
micro-op has left its reorder buffer entry.

Commit
------

``o_cmt_valid[c]`` and ``o_cmt[c]`` report up to four committed micro-ops per
cycle from at most two threads. Within a cycle the micro-ops of one thread are
in program order in increasing slot numbers, and the micro-ops of a thread are
reported in program order over time. ``dst_preg`` is the physical register
mapped to ``dst_areg`` by the commit. A micro-op is committed only after its
completion and is never committed if it completed with an exception.

Every committed store stays counted in the store queue until the LSU releases
it with ``i_st_release_valid``, ``i_st_release_thread`` and
``i_st_release_count`` (1 to 4 stores, in commit order). The LSU must never
release more stores than the thread has committed and not released.

Recovery
--------

A resolution with ``mispredict`` in cycle c gives a flush of kind MISPREDICT in
cycle c+1, the flush cycle, unless an older event on the thread wins. A trap is
raised when the oldest uncommitted micro-op of a thread has completed with an
exception (or carries a decode exception). A park is requested by raising
``i_park[t]``.

.. table:: ``o_flush[t]`` fields

   ==============  =====================  ======================  ===================================
   Kind            ``seq`` and ``ftag``   Killed micro-ops        ``redirect`` and ``target``
   ==============  =====================  ======================  ===================================
   MISPREDICT (0)  the branch             younger than the        1, the resolved target
                                          branch
   TRAP (1)        the trapping micro-op  every uncommitted       1, 0 (the front end takes its
                                          micro-op, the trapping  handler address from the trap)
                                          one included
   PARK (2)        the oldest             every uncommitted       1 and target 0 to refetch from
                   uncommitted micro-op   micro-op                ``ftag``, or 0 when the thread held
                                                                  no uncommitted micro-op and its
                                                                  rename queue was empty, so the
                                                                  front end keeps its own fetch point
   ==============  =====================  ======================  ===================================

``o_trap_valid[t]`` and ``o_trap[t]`` (fetch tag and cause) are driven in the
cycle of the TRAP flush. A micro-op committed before the flush cycle or reported
on the commit port in the flush cycle is never killed.

After a flush of thread t in cycle F:

* decode presents only new-path micro-ops of t from F+1.
* the execution units, the branch units and the LSU must not report
  completion, resolution, late wakeup or fill for a killed micro-op of t from
  F+1 on. Reports for killed micro-ops that arrive in cycle F are dropped by the
  engine. LSU statuses are still reported for every load issue.
* micro-ops of t that are on an issue port in cycle F, or in an execution unit,
  and are killed must be dropped by the units.

Rename of the flushed thread is blocked in the flush cycle only. Other threads
keep renaming, issuing and committing. A completion in cycle c can appear on
the commit port in c+2. A micro-op that completes with an exception in cycle c
gives its TRAP flush in c+2 at the earliest. Flush and trap port fields are
zero while their valid is low.

Thread t is not selected for rename in a cycle when ``i_park[t]`` was high in
the cycle before. A group of t
selected in the cycle in which ``i_park[t]`` rises is killed by the park flush,
which comes in the cycle after ``i_park[t]`` is first seen high.
``o_parked[t]`` rises once every occupancy of the thread is zero, committed
stores included, and falls in the cycle after ``i_park[t]`` falls. An unparked
thread keeps its architectural state and resumes from decode.

Requests that meet
------------------

============================  ======================================================================================
Case                          Outcome
============================  ======================================================================================
Two mispredicts, one thread   Two resolutions of one thread in one cycle, both mispredicted. The older one is
                              applied. The younger one is dropped, because it is killed.
Mispredict and correct        A mispredict and a correct resolution of one thread in one cycle. The correct one
                              frees its checkpoint. The mispredict is applied in the next cycle, and kills the
                              correct one's branch if that is younger.
Mispredict, commit, trap      A mispredict with commits of older micro-ops of the same thread in the flush cycle,
                              and a trap on another thread. All three take effect. The commits are reported, the
                              restore keeps them, and the other thread is flushed in full in the same cycle.
Trap and park                 A trap and a park of one thread. The trap flush is applied first. The park flush
                              follows in the next cycle and finds the thread empty, so it goes out with ``redirect``
                              clear and the front end keeps the handler as its fetch point.
Park and commit               A park with commits of the same thread in the flush cycle. The commits are reported
                              and kept. The flush kills the rest, and its ``ftag`` names the oldest micro-op not
                              committed.
Park of a queued thread       A park while micro-ops of the thread sit only in its rename queue. The flush carries
                              ``redirect`` set and the ``ftag`` of the oldest queued micro-op. Slots that transfer
                              in the cycle in which ``i_park`` rises are in the queue by then, and no slot transfers
                              in the flush cycle.
Trap and mispredict           A trap and a mispredict of one thread. The trap is applied and the mispredict is
                              dropped.
Several threads               Mispredicts or full flushes on several threads in one cycle are all applied in that
                              cycle, up to two mispredicts (one per resolution port).
Cap lowered                   A cap lowered while a share is being checked. Every share in a cycle is checked
                              against the caps held at the start of that cycle. The thread is stopped until it
                              drains below the new cap. Nothing it holds is reclaimed.
APB write at an epoch end     The evaluation uses the register values from before the write. The new value is used
                              from the next cycle.
APB write to a counter        A write in a cycle in which the counter counts wins, and the counter reads zero
                              afterwards.
Status of a flushed load      A load status for a load killed by a flush in the same cycle is ignored. No cancel or
                              clear is announced for its slot.
============================  ======================================================================================

Neighbor contracts
------------------

==============================  ====================================================================================
Contract                        What the engine does if it is broken
==============================  ====================================================================================
One status per load, in I+3     A missing status leaves the load's scheduler entry held and its thread hangs. A
                                status without a load issue is ignored. Simulation assertions flag both.
No report after a flush         A report for a killed micro-op after the flush cycle that names a free entry or a
                                different sequence number is dropped. A report that matches a new micro-op with the
                                same entry and sequence number corrupts it. The testbench models check this
                                contract.
One fill per live missed load   A fill for a killed load is dropped as above. A missing fill hangs the thread.
Cancels and clears obeyed       A completion of a cancelled micro-op that was not dropped can complete a micro-op
                                early with wrong data. Cleared bits must be removed.
A resolution per checkpoint     A missing resolution of a checkpointed branch, due in its completion cycle, keeps
                                the checkpoint taken until the thread is flushed in full.
One report per bus per cycle    At most one report per completion port and late bus per cycle. A breach is not
                                detectable, and the engine takes every report it sees.
Releases within commits         Store releases that exceed committed stores wrap the thread's store queue occupancy.
                                A simulation assertion flags it.
==============================  ====================================================================================

Register block
--------------

The register block is an APB4 slave with zero wait states. ``o_pready`` is high
in every access phase outside reset. A write takes effect at the end of its
access phase. ``i_pstrb`` selects the bytes written and ``i_pprot`` is ignored.
An access to an unmapped address completes with ``o_pslverr`` high, reads zero
and writes nothing. An address with bits 1:0 not zero is unmapped. In a build
with fewer threads, FIXED_LEVEL[t] and the status block of a thread that the
build lacks are unmapped. A write to a read-only register is ignored without an
error. Bits not listed read as zero and ignore writes.

.. table:: Configuration registers

   ===========  ==============  ==============================================  ==========
   Offset       Name            Fields                                          Reset
   ===========  ==============  ==============================================  ==========
   0x000        CTRL            MODE[1:0] (0 fixed, 1 global, 2 and 3           0x32
                                per-thread), GATE_MISS_EN[4], MISS_HOLD_EN[5]
   0x004        LEVEL_LOW       LOW[8:0]                                        8
   0x008        LEVEL_HIGH      HIGH[8:0]                                       128
   0x00C        LEVEL_STEP      STEP[8:0]                                       8
   0x010        LEVEL_INIT      INIT[8:0]                                       40
   0x014        EPOCH           EPOCH[31:0], cycles                             4096
   0x018        THRESHOLD       THRESHOLD[31:0], committed micro-ops per        300
                                counted window
   0x01C        GRACE           GRACE[7:0], epochs or turns                     5
   0x020        MISS_LEVEL      MISS_LEVEL[8:0]                                 8
   0x024        MISS_HOLD       MISS_HOLD[15:0], cycles                         64
   0x028        MISS_DELAY      MISS_DELAY[15:0], cycles                        48
   0x02C        STARVE_LIMIT    STARVE_LIMIT[7:0], cycles                       16
   0x030        RATIO0          INT[7:0], FP[15:8], ROB[23:16], SCHED[31:24],   0x040C0408
                                in eighths
   0x034        RATIO1          LQ[7:0], SQ[15:8], CKPT[23:16], in eighths      0x00010304
   0x038        SETTLE          SETTLE[31:0], cycles                            1024
   0x03C        GUARD           SHIFT[4:0], SLACK[31:16], committed micro-ops   0x01800003
   0x040 + 4t   FIXED_LEVEL[t]  LEVEL[8:0]                                      40
   0x050        TRIAL           PAIRS[3:0], BAR_SHIFT[12:8]                     0x00000602
   0x0FC        ID              read-only identifier                            0x47570100
   ===========  ==============  ==============================================  ==========

.. table:: Per-thread status and counters (base 0x100 + 0x40 t)

   ============  ===================  ==================  =============================================
   Offset        Name                 Access              Content
   ============  ===================  ==================  =============================================
   0x00          LEVEL                RO                  current cap level of the thread
   0x04 to 0x1C  OCC_INT, OCC_FP,     RO                  current occupancy (OCC_CKPT counts the
                 OCC_ROB, OCC_SCHED,                      thread's live checkpoints, one per unresolved
                 OCC_LQ, OCC_SQ,                          checkpoint-taking micro-op). A scheduler
                 OCC_CKPT                                 entry leaves OCC_SCHED one cycle after it is
                                                          released, and two cycles after the flush cycle
                                                          that kills it.
   0x20          COMMITTED            RW, a write clears  committed micro-ops
   0x24          STALL_CAP            RW, a write clears  cycles in which the thread's share stopped at
                                                          a cap
   0x28          STALL_POOL           RW, a write clears  cycles in which it stopped at a free pool
   0x2C          STALL_CKPT           RW, a write clears  cycles in which it stopped at a branch with
                                                          no checkpoint available
   0x30          STALL_SLOT           RW, a write clears  cycles in which it could have taken more
                                                          slots than it got
   ============  ===================  ==================  =============================================

Counters are 32 bits and wrap. Any write clears the whole counter, whatever
``i_pstrb``. A stall cycle is a cycle in which the thread has a micro-op at the
head of its rename queue, is not blocked by recovery or park, and takes fewer
than its valid head entries (at most four). The cause is judged at the micro-op
where the thread's share ended, and at most one cause is counted per cycle, in
the order checkpoint, cap, free pool, slot.

Cap levels
----------

Each thread has a cap level in integer-register units. The cap of structure r
is ``max(1, min(level * RATIO_r / 8, size_r))``, with the sizes below. A cap is
never below 1, so a low level or ratio never stops a thread for good. Caps apply
only while two or more threads are unparked, that is had ``i_park`` low in the
previous cycle.

.. table:: Structures under a cap (``res_e``)

   =====  =================  =================================================  ==========
   Index  Structure          Size compared with the cap                         Full build
   =====  =================  =================================================  ==========
   0      integer registers  ``INT_PREGS - 1 - NUM_THREADS * (ARCH_REGS - 1)``  131
   1      FP registers       ``FP_PREGS - NUM_THREADS * ARCH_REGS``             64
   2      reorder buffer     ``ROB_ENTRIES``                                    192
   3      scheduler          ``SCHED_ENTRIES``                                  64
   4      load queue         ``LQ_ENTRIES``                                     64
   5      store queue        ``SQ_ENTRIES``                                     48
   6      checkpoints        ``NUM_CHECKPOINTS``                                16
   =====  =================  =================================================  ==========

.. table:: Invalid settings

   ==============================  =================================================================
   Setting                         Effect
   ==============================  =================================================================
   LOW above HIGH                  The two are swapped.
   STEP 0                          Every level holds in both adaptive modes, also outside the
                                   bounds.
   EPOCH 0                         Adaptation stops and the accepted levels are in force. The epoch
                                   that starts when EPOCH becomes non-zero is a reference epoch.
   EPOCH 1 or 2 in per-thread      Acts as 3.
   mode
   SETTLE below 3 in per-thread    Acts as 3, so the first counted cycle runs at the caps of the
   mode                            trial or of the reference.
   SETTLE at or above the EPOCH    No cycle of an epoch that runs its full length is counted, so
   in force                        every count is zero.
   THRESHOLD above every count     Global mode steps once every GRACE + 2 epochs, from bound to
                                   bound. Per-thread mode does not read THRESHOLD.
   TRIAL.PAIRS 0                   Acts as 1.
   TRIAL.BAR_SHIFT 0               The per-thread bar is the reference sum, with no margin.
   GUARD.SHIFT 0                   The per-thread guard is off.
   LEVEL_INIT or FIXED_LEVEL       Used as written. The derived caps are limited to the structure
   outside LOW to HIGH             sizes and are at least 1.
   MODE 3                          Per-thread mode.
   ==============================  =================================================================

Every epoch counts the micro-ops on the commit port per thread, in the cycles
from SETTLE to the end of the epoch. Counts saturate at ``2^32 - 1``. A change
of MODE takes effect at the end of the first epoch whose last cycle sees it in
CTRL, and while EPOCH is 0 as given under `Cap timing`_. The new mode starts
from ``LEVEL_INIT`` (FIXED_LEVEL in fixed mode) with a first epoch. The level
algorithms are specified in :doc:`units/gw_capctl`.

A thread whose head has been missed for more than MISS_DELAY cycles is held at
the caps of MISS_LEVEL, as given under `Cap timing`_. When every unparked
thread but one is held, that thread runs uncapped.

The fetch-gating hint of a thread is high in cycle c when the thread is parking
or parked, when it has a recovery event pending, when the cap check of its own
share failed in cycle c-1 (whether or not the thread was given slots in c-1),
and, when GATE_MISS_EN is set, when its head is missed in cycle c (`Cap
timing`_). It is low in every other cycle.

Cap timing
----------

The share of a thread in cycle c is checked against the caps in force in cycle
c. The scheduler cap compares the share's scheduler entries (its micro-ops
without a decode exception) plus OCC_SCHED of the thread as it reads in cycle
c, which counts the entries accepted in R1 up to cycle c-1, less those released
up to cycle c-1 and those killed up to cycle c-2 (up to c-1 for micro-ops killed
in R2 or DS). A value "as it reads in cycle c" is the value returned by a read
whose access phase is in cycle c. An entry that appeared on an issue port in
cycle I is released in the cycle in which the last bit of its ``poison`` is set
in ``o_spec_clear`` (in cycle I if it has none), and the entry of a load not
before cycle I+4, in which its own status is announced.

The head of a thread is missed in cycle c when its oldest micro-op not reported
on the commit port up to and including cycle c is a load whose miss was
reported before c and whose fill was not reported before c. Let n(c) be the
number of consecutive cycles up to and including c in which the head is missed,
and let L be the last cycle up to c in which MISS_HOLD_EN was set and n(L) was
above MISS_DELAY. The thread is held in cycle c+1 when MISS_HOLD_EN is set in
cycle c and c+1 is at most L + max(MISS_HOLD, 1), with MISS_HOLD as it read in
cycle L. The share of a held thread is checked against the caps of MISS_LEVEL.
With the reset values, a load that is the head when its miss is reported in
cycle m holds its thread from cycle m+50, and the hold ends with cycle f+64
when the fill is reported in cycle f.

While EPOCH is 0, a write that changes MODE takes effect without waiting for an
epoch end. For a write whose access phase is in cycle c, the controller
switches at the end of cycle c+1, and from cycle c+3 LEVEL reads the level of
the new mode (LEVEL_INIT, or FIXED_LEVEL of the thread in fixed mode) and the
shares are checked against the caps derived from it. A write of EPOCH 0 while a
mode change waits for its epoch end applies the change in the same way, with c
the access phase of that write. A write that leaves the mode unchanged has no
effect.
