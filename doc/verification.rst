Verification
============

The engine is verified at two levels from the specification alone. The top
level runs ``gw_top`` against models of every neighbor and one transaction-level
reference model (:doc:`verification_top`). Unit testbenches are kept for the
hardest units: ``gw_rat`` with ``gw_freelist`` (:doc:`verification_rename`),
``gw_sched`` with ``gw_busy`` and ``gw_replay`` (:doc:`verification_sched`),
and the cap controller and register block (:doc:`verification_caps`). The
load replay protocol is model-checked in Murphi (:doc:`replay_protocol`). Every
testbench was written without reading the RTL bodies of the units it tests,
and its expected values come from its own model.

.. list-table:: Make targets
   :header-rows: 1

   * - Target
     - Content
     - In CI
   * - ``lint``
     - Verilator ``-Wall`` and slang on the full and small builds
     - yes
   * - ``elab``
     - Yosys reads both builds, fails on latches, loops, undriven or
       multiply driven nets
     - yes
   * - ``iss-check``
     - FP results of the ISS against an independent model, decoder table
     - yes
   * - ``test-rename``, ``test-sched``, ``test-capctl``, ``test-csr``
     - unit testbenches, full and small builds, fixed seeds, random initial
       state
     - yes
   * - ``test-top-smoke``, ``test-top-random``, ``test-top-iss``
     - top-level runs, fixed seeds, random initial state, reset under traffic
     - yes
   * - ``test-top-measure``
     - the four measured targets of the specification
     - yes, a missed target is reported as a known issue
   * - ``test-top-caps``
     - cap level trace against the reference climber, miss hold, the
       uncapped thread, isolation variants on seed 1
     - yes, a run in ``dv/caps/known_failing.txt`` or a missed isolation
       target in ``dv/harness/known_missed.txt`` is reported as a known issue
   * - ``measure-caps``, ``measure-isolation``
     - level sweep of the ten mixes, isolation variants on three seeds
     - no
   * - ``model``
     - Murphi models of the replay protocol
     - no
   * - ``formal``
     - SymbiYosys bounded proof of register ownership (small build, depth 6)
       and its cover points
     - no
   * - ``mutants``
     - deliberate one-line faults against their catching tests
     - no
   * - ``synth``, ``pnr``
     - synthesis and timing of the full build, layout of the small build
     - no

Formal
------

``formal/gw_owner.sby`` proves, on the small build (two threads, 24 registers
per file), that every register is exactly one of free, committed-mapped or
in flight. The wrapper ``formal/gw_owner.sv`` drives ``gw_rat`` and
``gw_freelist`` from free inputs shaped into legal rename, commit and recovery
traffic. The proof is bounded at depth 6, which covers allocation,
pre-selection, the R2 and DS stages and the start of checkpoint masks, but
does not reach a commit or a restore. Depth 7 did not finish in eleven
minutes and PDR did not converge in six, so no unbounded proof exists. The
same invariant is a concurrent assertion in ``gw_freelist_file`` and runs in
every simulation. ``make formal`` also reaches the six cover points
(mispredict and full flush with a commit of the same thread, two mispredicts
in one cycle, every checkpoint held, pre-select lists partly and fully empty).

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 30 one-line faults. These are
deliberate test bugs. Each is applied to a copy of the tree by
``dv/mutants/run.sh`` and run against the test named in its row, and never
touches the product. The lines were drawn once by ``dv/mutants/draw.py``
with ``shuf`` and a fixed random source, 15 from control logic and 15 from
data paths, across the unit files, and each fault was picked from the fixed
operator list of that script. The table was committed before any run. A row
is dropped only when its fault does not build or its text is gone from the
file. A failure of the named test is a kill. A build error is not, and the
top-level tests end on their own cycle watchdog.

.. list-table:: Mutant table (deliberate test bugs)
   :header-rows: 1
   :widths: 6 22 8 25 25 14 12

   * - Id
     - Line
     - Kind
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - ``gw_tsel.sv`` 89
     - control
     - ``if (i + n < RQ_DEPTH && i_take[t] == SLOT_CNT_W'(n)) begin``
     - ``if (i + n <= RQ_DEPTH && i_take[t] == SLOT_CNT_W'(n)) begin``
     - ``make test-top-smoke``
     - survived, waived as equivalent
   * - M02
     - ``gw_rob.sv`` 283
     - control
     - ``if (append[t][b] && !live_after[t][b]) head_nxt[t][b] = append_row[t][b];``
     - ``if (append[t][b] && live_after[t][b]) head_nxt[t][b] = append_row[t][b];``
     - ``make test-top-smoke``
     - killed
   * - M03
     - ``gw_acct_share.sv`` 188
     - control
     - ``if (share_max[t] == count_t'(n)) begin``
     - ``if (share_max[t] != count_t'(n)) begin``
     - ``make test-top-smoke``
     - not run
   * - M04
     - ``gw_rob.sv`` 200
     - control
     - ``o_head_valid[t] = live[t] != '0;``
     - ``o_head_valid[t] = live[t] == '0;``
     - ``make test-top-smoke``
     - not run
   * - M05
     - ``gw_acct.sv`` 290
     - control
     - ``commit_int[t]   = commit_int[t] + commit_cnt_t'(i_commit[c].dst_valid && !i_commit[c].dst_fp);``
     - ``commit_int[t]   = commit_int[t] + commit_cnt_t'(i_commit[c].dst_valid || !i_commit[c].dst_fp);``
     - ``make test-top-smoke``
     - not run
   * - M06
     - ``gw_acct.sv`` 355
     - control
     - ``occ_nxt[t][RES_SQ] = (sq_base - sq_release_nxt[t]) + ptr_t'(used[t][RES_SQ]);``
     - ``occ_nxt[t][RES_SQ] = (sq_base - sq_release_nxt[t]) - ptr_t'(used[t][RES_SQ]);``
     - ``make test-top-smoke``
     - not run
   * - M07
     - ``gw_acct.sv`` 422
     - control
     - ``o_thread_empty[t] = occ[t] == '0;``
     - ``o_thread_empty[t] = occ[t] != '0;``
     - ``make test-top-smoke``
     - not run
   * - M08
     - ``gw_acct_share.sv`` 367
     - control
     - ``if (in_second && first_banks[slot_bank]) begin``
     - ``if (in_second || first_banks[slot_bank]) begin``
     - ``make test-top-smoke``
     - not run
   * - M09
     - ``gw_sched.sv`` 559
     - control
     - ``o_release[t] = count_ones(release_entry & of_thread);``
     - ``o_release[t] = count_ones(release_entry | of_thread);``
     - ``make test-sched``
     - killed
   * - M10
     - ``gw_capctl.sv`` 178
     - control
     - ``if (trial_valid_r && trial_thread_r == thread_t'(t)) begin``
     - ``if (trial_valid_r && trial_thread_r != thread_t'(t)) begin``
     - ``make test-capctl``
     - killed
   * - M11
     - ``gw_acct_share.sv`` 121
     - control
     - ``&& i_head_uop[t][k].dst.areg != '0;``
     - ``|| i_head_uop[t][k].dst.areg != '0;``
     - ``make test-top-smoke``
     - not run
   * - M12
     - ``gw_capctl.sv`` 48
     - control
     - ``if (dir == DIR_UP) begin``
     - ``if (dir != DIR_UP) begin``
     - ``make test-capctl``
     - killed
   * - M13
     - ``gw_sched_wakeup.sv`` 83
     - control
     - ``if (!i_rst_n) begin``
     - ``if (i_rst_n) begin``
     - ``make test-sched``
     - killed
   * - M14
     - ``gw_acct_ckpt.sv`` 227
     - control
     - ``o_restore_seq_next[t] = seq_r[i_flush[t].ckpt] + 1'b1;``
     - ``o_restore_seq_next[t] = seq_r[i_flush[t].ckpt] - 1'b1;``
     - ``make test-top-smoke``
     - not run
   * - M15
     - ``gw_acct.sv`` 163
     - control
     - ``eligible[t] = i_eligible[t] && !i_flush[t].valid;``
     - ``eligible[t] = i_eligible[t] && i_flush[t].valid;``
     - ``make test-top-smoke``
     - killed
   * - M16
     - ``gw_acct_share.sv`` 319
     - data
     - ``in_first    = count_t'(s) < n1;``
     - ``in_first    = count_t'(s) <= n1;``
     - ``make test-top-smoke``
     - not run
   * - M17
     - ``gw_acct_share.sv`` 137
     - data
     - ``demand[t][n][RES_LQ]    = demand[t][n-1][RES_LQ] + count_t'(need_load[t][n-1]);``
     - ``demand[t][n][RES_LQ]    = demand[t][n-1][RES_LQ] - count_t'(need_load[t][n-1]);``
     - ``make test-top-smoke``
     - not run
   * - M18
     - ``gw_acct.sv`` 371
     - data
     - ``sched_held = sched_held + SUM_W'(sched_occ_nxt[t]);``
     - ``sched_held = sched_held - SUM_W'(sched_occ_nxt[t]);``
     - ``make test-top-smoke``
     - not run
   * - M19
     - ``gw_acct_share.sv`` 407
     - data
     - ``ckpt_hit    = 1'b0;``
     - ``ckpt_hit    = 1'b1;``
     - ``make test-top-smoke``
     - not run
   * - M20
     - ``gw_freelist_file.sv`` 38
     - data
     - ``free[r] = (r >= FIRST_FREE);``
     - ``free[r] = (r > FIRST_FREE);``
     - ``make test-rename``
     - killed
   * - M21
     - ``gw_flush.sv`` 98
     - data
     - ``mispredict_win[r] = 1'b0;``
     - ``mispredict_win[r] = 1'b1;``
     - ``make test-top-smoke``
     - not run
   * - M22
     - ``gw_capctl.sv`` 23
     - data
     - ``DIR_DOWN = 1'b0,``
     - ``DIR_DOWN = 1'b1,``
     - ``make test-capctl``
     - no build, row dropped
   * - M23
     - ``gw_acct.sv`` 314
     - data
     - ``seq_commit_nxt[t] = seq_commit_r[t] + seq_t'(commit_seq[t]);``
     - ``seq_commit_nxt[t] = seq_commit_r[t] - seq_t'(commit_seq[t]);``
     - ``make test-top-smoke``
     - not run
   * - M24
     - ``gw_acct_share.sv`` 139
     - data
     - ``demand[t][n][RES_CKPT]  = demand[t][n-1][RES_CKPT] + count_t'(need_ckpt[t][n-1]);``
     - ``demand[t][n][RES_CKPT]  = demand[t][n-1][RES_CKPT] - count_t'(need_ckpt[t][n-1]);``
     - ``make test-top-smoke``
     - not run
   * - M25
     - ``gw_sched_wakeup.sv`` 99
     - data
     - ``o_poison[e] = o_poison[e] | poison_r[e][s];``
     - ``o_poison[e] = o_poison[e] & poison_r[e][s];``
     - ``make test-sched``
     - killed
   * - M26
     - ``gw_acct_share.sv`` 212
     - data
     - ``first_oh[t] = 1'b1;``
     - ``first_oh[t] = 1'b0;``
     - ``make test-top-smoke``
     - not run
   * - M27
     - ``gw_acct.sv`` 345
     - data
     - ``int_alloc_nxt[t] = int_base + ptr_t'(used[t][RES_INT]);``
     - ``int_alloc_nxt[t] = int_base - ptr_t'(used[t][RES_INT]);``
     - ``make test-top-smoke``
     - not run
   * - M28
     - ``gw_acct.sv`` 348
     - data
     - ``sq_alloc_nxt[t] = sq_base + ptr_t'(used[t][RES_SQ]);``
     - ``sq_alloc_nxt[t] = sq_base - ptr_t'(used[t][RES_SQ]);``
     - ``make test-top-smoke``
     - not run
   * - M29
     - ``gw_acct.sv`` 158
     - data
     - ``caps_on        = unparked_count >= 2;``
     - ``caps_on        = unparked_count > 2;``
     - ``make test-top-smoke``
     - not run
   * - M30
     - ``gw_freelist_file.sv`` 130
     - data
     - ``commit_dst_thread[i_commit[c].thread] = commit_dst_thread[i_commit[c].thread] | commit_dst[c];``
     - ``commit_dst_thread[i_commit[c].thread] = commit_dst_thread[i_commit[c].thread] & commit_dst[c];``
     - ``make test-rename``
     - killed

Rows M09, M10, M12, M13, M20 and M25, whose tests are unit testbenches, run in
CI as ``make mutants-ci``. The rows that name ``test-top-smoke`` need a full
Verilator build of the top level each, about eight minutes, so they run only
under ``make mutants`` and most have not been run yet. M01 survived and is
waived in ``dv/mutants/waived.tsv`` with its reason: the shift reads entry
``i + n`` only while ``i`` is below the count left after the take, so
``i + n < RQ_DEPTH`` always holds and the two comparisons select the same
entries. It has not been proved equivalent by eqy. M22 gives two enumeration
values the same encoding and does not build, so it leaves the table.


Coverage
--------

Line and branch coverage of the RTL has not been measured. The coverage
target of the specification (90% of lines and branches) is open and listed in
:doc:`known_issues`.
