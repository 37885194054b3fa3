module gw_acct
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // queue heads and thread order from gw_tsel
    input logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] i_head_valid,
    input dec_uop_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0] i_head_uop,
    input thread_t  [NUM_THREADS-1:0]                   i_prio_order,
    input logic     [NUM_THREADS-1:0]                   i_eligible,

    // rename group
    output logic     [ NUM_THREADS-1:0][SLOT_CNT_W-1:0] o_take,
    output r1_slot_t [RENAME_WIDTH-1:0]                 o_r1,

    // pre-selected resources
    input logic  [RENAME_WIDTH-1:0]                                        i_int_pre_valid,
    input preg_t [RENAME_WIDTH-1:0]                                        i_int_pre,
    input logic  [RENAME_WIDTH-1:0]                                        i_fp_pre_valid,
    input preg_t [RENAME_WIDTH-1:0]                                        i_fp_pre,
    input logic  [   ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0]                i_rob_pre_valid,
    input logic  [   ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0] i_rob_pre_row,

    // caps
    input cap_t     [NUM_THREADS-1:0][NUM_RES-1:0] i_cap,
    input cap_t     [    NUM_RES-1:0]              i_miss_cap,
    // only the miss hold fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t                                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_THREADS-1:0]              i_head_missed,
    input logic     [NUM_THREADS-1:0]              i_park_active,

    // returns
    // commit names and registers are of no use to the counters
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t [   COMMIT_WIDTH-1:0]                  i_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [    NUM_THREADS-1:0][SCHED_CNT_W-1:0] i_sched_release,
    input logic    [    NUM_THREADS-1:0][SCHED_CNT_W-1:0] i_sched_kill,
    input logic    [    NUM_THREADS-1:0][   SLOT_CNT_W:0] i_ds_kill,
    input logic                                           i_st_release_valid,
    input thread_t                                        i_st_release_thread,
    input logic    [STORE_RELEASE_W-1:0]                  i_st_release_count,

    // resolution and recovery
    input logic       [NUM_RESOLVE-1:0] i_resolve_valid,
    input resolve_t   [NUM_RESOLVE-1:0] i_resolve,
    input flush_ctl_t [NUM_THREADS-1:0] i_flush,

    // checkpoint table
    output logic    [NUM_CHECKPOINTS-1:0] o_ckpt_valid,
    output thread_t [NUM_CHECKPOINTS-1:0] o_ckpt_owner,
    output seq_t    [NUM_CHECKPOINTS-1:0] o_ckpt_seq,
    output ftag_t   [NUM_CHECKPOINTS-1:0] o_ckpt_ftag,

    // pointers and status
    output seq_t [NUM_THREADS-1:0]                            o_seq_next,
    output logic [NUM_THREADS-1:0][   NUM_RES-1:0][OCC_W-1:0] o_occ,
    output logic [NUM_THREADS-1:0]                            o_thread_empty,
    output logic [NUM_THREADS-1:0]                            o_cap_fail,
    output logic [NUM_THREADS-1:0][NUM_STALLS-1:0]            o_stall
);

  localparam int COMMIT_CNT_W = $clog2(COMMIT_WIDTH + 1);
  localparam int SUM_W = OCC_W + THREAD_W + 1;

  typedef logic [OCC_W-1:0] ptr_t;
  typedef logic [COMMIT_CNT_W-1:0] commit_cnt_t;

  // caps in force
  logic        [       NUM_THREADS-1:0]                                  unparked;
  logic                                                                  caps_on;
  logic                                                                  one_runner;
  logic        [       NUM_THREADS-1:0]                                  capped;
  cap_t        [       NUM_THREADS-1:0][    NUM_RES-1:0]                 cap_eff;

  // miss hold
  logic        [       NUM_THREADS-1:0][     HOLD_W-1:0]                 miss_run_r;
  logic        [       NUM_THREADS-1:0][     HOLD_W-1:0]                 miss_run_nxt;
  logic        [       NUM_THREADS-1:0][     HOLD_W-1:0]                 hold_left_r;
  logic        [       NUM_THREADS-1:0][     HOLD_W-1:0]                 hold_left_nxt;
  logic        [       NUM_THREADS-1:0]                                  held_r;
  logic        [       NUM_THREADS-1:0]                                  held_nxt;

  // allocation, commit and release pointers
  seq_t        [       NUM_THREADS-1:0]                                  seq_alloc_r;
  seq_t        [       NUM_THREADS-1:0]                                  seq_commit_r;
  ptr_t        [       NUM_THREADS-1:0]                                  int_alloc_r;
  ptr_t        [       NUM_THREADS-1:0]                                  int_commit_r;
  ptr_t        [       NUM_THREADS-1:0]                                  fp_alloc_r;
  ptr_t        [       NUM_THREADS-1:0]                                  fp_commit_r;
  ptr_t        [       NUM_THREADS-1:0]                                  lq_alloc_r;
  ptr_t        [       NUM_THREADS-1:0]                                  lq_commit_r;
  ptr_t        [       NUM_THREADS-1:0]                                  sq_alloc_r;
  ptr_t        [       NUM_THREADS-1:0]                                  sq_commit_r;
  ptr_t        [       NUM_THREADS-1:0]                                  sq_release_r;
  seq_t        [       NUM_THREADS-1:0]                                  seq_alloc_nxt;
  seq_t        [       NUM_THREADS-1:0]                                  seq_commit_nxt;
  ptr_t        [       NUM_THREADS-1:0]                                  int_alloc_nxt;
  ptr_t        [       NUM_THREADS-1:0]                                  int_commit_nxt;
  ptr_t        [       NUM_THREADS-1:0]                                  fp_alloc_nxt;
  ptr_t        [       NUM_THREADS-1:0]                                  fp_commit_nxt;
  ptr_t        [       NUM_THREADS-1:0]                                  lq_alloc_nxt;
  ptr_t        [       NUM_THREADS-1:0]                                  lq_commit_nxt;
  ptr_t        [       NUM_THREADS-1:0]                                  sq_alloc_nxt;
  ptr_t        [       NUM_THREADS-1:0]                                  sq_commit_nxt;
  ptr_t        [       NUM_THREADS-1:0]                                  sq_release_nxt;

  // occupancy kept in registers next to the pointers, so R1 never subtracts pointers
  ptr_t        [       NUM_THREADS-1:0][    NUM_RES-1:0]                 occ_r;
  ptr_t        [       NUM_THREADS-1:0][    NUM_RES-1:0]                 occ_nxt;
  logic        [       NUM_THREADS-1:0][SCHED_CNT_W-1:0]                 sched_occ_r;
  logic        [       NUM_THREADS-1:0][SCHED_CNT_W-1:0]                 sched_occ_nxt;
  ptr_t                                                                  sched_free_r;
  ptr_t                                                                  sched_free_nxt;
  ptr_t                                                                  lq_free_r;
  ptr_t                                                                  lq_free_nxt;
  ptr_t                                                                  sq_free_r;
  ptr_t                                                                  sq_free_nxt;
  ptr_t        [       NUM_THREADS-1:0][    NUM_RES-1:0]                 occ;

  // commit counts per thread
  commit_cnt_t [       NUM_THREADS-1:0]                                  commit_seq;
  commit_cnt_t [       NUM_THREADS-1:0]                                  commit_int;
  commit_cnt_t [       NUM_THREADS-1:0]                                  commit_fp;
  commit_cnt_t [       NUM_THREADS-1:0]                                  commit_load;
  commit_cnt_t [       NUM_THREADS-1:0]                                  commit_store;

  // share sizing and checkpoint table links
  logic        [       NUM_THREADS-1:0][    NUM_RES-1:0][SLOT_CNT_W-1:0] used;
  logic        [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_wr_valid;
  thread_t     [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_wr_owner;
  seq_t        [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_wr_seq;
  ftag_t       [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_wr_ftag;
  ptr_t        [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_wr_int;
  ptr_t        [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_wr_fp;
  ptr_t        [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_wr_lq;
  ptr_t        [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_wr_sq;
  logic        [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_pre_valid;
  ckpt_idx_t   [MAX_CKPT_PER_CYCLE-1:0]                                  ckpt_pre;
  seq_t        [       NUM_THREADS-1:0]                                  restore_seq_next;
  ptr_t        [       NUM_THREADS-1:0]                                  restore_int;
  ptr_t        [       NUM_THREADS-1:0]                                  restore_fp;
  ptr_t        [       NUM_THREADS-1:0]                                  restore_lq;
  ptr_t        [       NUM_THREADS-1:0]                                  restore_sq;
  logic        [       NUM_THREADS-1:0][ CKPT_CNT_W-1:0]                 ckpt_live;

  // caps in force
  always_comb begin
    int unparked_count;
    int running_count;
    unparked       = ~i_park_active;
    unparked_count = $countones(unparked);
    running_count  = $countones(unparked & ~held_r);
    caps_on        = unparked_count >= 2;
    one_runner     = running_count == 1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      capped[t]  = caps_on && !(one_runner && unparked[t] && !held_r[t]);
      cap_eff[t] = held_r[t] ? i_miss_cap : i_cap[t];
    end
  end

  // miss hold
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic over;
      if (!i_head_missed[t]) begin
        miss_run_nxt[t] = '0;
      end else if (miss_run_r[t] != '1) begin
        miss_run_nxt[t] = miss_run_r[t] + 1'b1;
      end else begin
        miss_run_nxt[t] = miss_run_r[t];
      end

      over = i_cfg.miss_hold_en && i_head_missed[t] && miss_run_nxt[t] > i_cfg.miss_delay;
      if (over) begin
        hold_left_nxt[t] = i_cfg.miss_hold;
      end else if (hold_left_r[t] != '0) begin
        hold_left_nxt[t] = hold_left_r[t] - 1'b1;
      end else begin
        hold_left_nxt[t] = '0;
      end
      held_nxt[t] = i_cfg.miss_hold_en && (over || hold_left_nxt[t] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_run_r  <= '0;
      hold_left_r <= '0;
      held_r      <= '0;
    end else begin
      miss_run_r  <= miss_run_nxt;
      hold_left_r <= hold_left_nxt;
      held_r      <= held_nxt;
    end
  end

  // occupancy view
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      occ[t]            = occ_r[t];
      occ[t][RES_SCHED] = ptr_t'(sched_occ_r[t]);
      occ[t][RES_CKPT]  = ptr_t'(ckpt_live[t]);
    end
  end

  // A thread with a flush pending is never eligible, and gw_flush raises the pending flag with every
  // flush, so the flush itself is kept off the grant path.
  gw_acct_share u_share (
      .i_head_valid    (i_head_valid),
      .i_head_uop      (i_head_uop),
      .i_prio_order    (i_prio_order),
      .i_eligible      (i_eligible),
      .i_seq_next      (seq_alloc_r),
      .i_int_alloc     (int_alloc_r),
      .i_fp_alloc      (fp_alloc_r),
      .i_lq_alloc      (lq_alloc_r),
      .i_sq_alloc      (sq_alloc_r),
      .i_occ           (occ),
      .i_cap           (cap_eff),
      .i_capped        (capped),
      .i_int_pre_valid (i_int_pre_valid),
      .i_int_pre       (i_int_pre),
      .i_fp_pre_valid  (i_fp_pre_valid),
      .i_fp_pre        (i_fp_pre),
      .i_rob_pre_valid (i_rob_pre_valid),
      .i_rob_pre_row   (i_rob_pre_row),
      .i_sched_free    (sched_free_r),
      .i_lq_free       (lq_free_r),
      .i_sq_free       (sq_free_r),
      .i_ckpt_pre_valid(ckpt_pre_valid),
      .i_ckpt_pre      (ckpt_pre),
      .o_take          (o_take),
      .o_r1            (o_r1),
      .o_used          (used),
      .o_ckpt_wr_valid (ckpt_wr_valid),
      .o_ckpt_wr_owner (ckpt_wr_owner),
      .o_ckpt_wr_seq   (ckpt_wr_seq),
      .o_ckpt_wr_ftag  (ckpt_wr_ftag),
      .o_ckpt_wr_int   (ckpt_wr_int),
      .o_ckpt_wr_fp    (ckpt_wr_fp),
      .o_ckpt_wr_lq    (ckpt_wr_lq),
      .o_ckpt_wr_sq    (ckpt_wr_sq),
      .o_cap_fail      (o_cap_fail),
      .o_stall         (o_stall)
  );

  gw_acct_ckpt u_ckpt (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_valid        (ckpt_wr_valid),
      .i_wr_owner        (ckpt_wr_owner),
      .i_wr_seq          (ckpt_wr_seq),
      .i_wr_ftag         (ckpt_wr_ftag),
      .i_wr_int          (ckpt_wr_int),
      .i_wr_fp           (ckpt_wr_fp),
      .i_wr_lq           (ckpt_wr_lq),
      .i_wr_sq           (ckpt_wr_sq),
      .i_resolve_valid   (i_resolve_valid),
      .i_resolve         (i_resolve),
      .i_flush           (i_flush),
      .o_valid           (o_ckpt_valid),
      .o_owner           (o_ckpt_owner),
      .o_seq             (o_ckpt_seq),
      .o_ftag            (o_ckpt_ftag),
      .o_pre_valid       (ckpt_pre_valid),
      .o_pre             (ckpt_pre),
      .o_restore_seq_next(restore_seq_next),
      .o_restore_int     (restore_int),
      .o_restore_fp      (restore_fp),
      .o_restore_lq      (restore_lq),
      .o_restore_sq      (restore_sq),
      .o_live            (ckpt_live)
  );

  // commit counts
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit_seq[t]   = '0;
      commit_int[t]   = '0;
      commit_fp[t]    = '0;
      commit_load[t]  = '0;
      commit_store[t] = '0;
      for (int c = 0; c < COMMIT_WIDTH; c++) begin
        if (i_commit[c].valid && i_commit[c].thread == thread_t'(t)) begin
          commit_seq[t] = commit_seq[t] + 1'b1;
          commit_int[t]   = commit_int[t] + commit_cnt_t'(i_commit[c].dst_valid && !i_commit[c].dst_fp);
          commit_fp[t] = commit_fp[t] + commit_cnt_t'(i_commit[c].dst_valid && i_commit[c].dst_fp);
          commit_load[t] = commit_load[t] + commit_cnt_t'(i_commit[c].is_load);
          commit_store[t] = commit_store[t] + commit_cnt_t'(i_commit[c].is_store);
        end
      end
    end
  end

  // pointer update
  // the recovery and commit terms come from flops and inputs, the group's counts are added last
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic mispredict;
      logic full;
      seq_t seq_base;
      ptr_t int_base;
      ptr_t fp_base;
      ptr_t lq_base;
      ptr_t sq_base;

      mispredict        = i_flush[t].valid && !i_flush[t].full;
      full              = i_flush[t].valid && i_flush[t].full;

      seq_commit_nxt[t] = seq_commit_r[t] + seq_t'(commit_seq[t]);
      int_commit_nxt[t] = int_commit_r[t] + ptr_t'(commit_int[t]);
      fp_commit_nxt[t]  = fp_commit_r[t] + ptr_t'(commit_fp[t]);
      lq_commit_nxt[t]  = lq_commit_r[t] + ptr_t'(commit_load[t]);
      sq_commit_nxt[t]  = sq_commit_r[t] + ptr_t'(commit_store[t]);
      sq_release_nxt[t] = sq_release_r[t];
      if (i_st_release_valid && i_st_release_thread == thread_t'(t)) begin
        sq_release_nxt[t] = sq_release_r[t] + ptr_t'(i_st_release_count);
      end

      if (full) begin
        seq_base = seq_commit_nxt[t];
        int_base = int_commit_nxt[t];
        fp_base  = fp_commit_nxt[t];
        lq_base  = lq_commit_nxt[t];
        sq_base  = sq_commit_nxt[t];
      end else if (mispredict) begin
        seq_base = restore_seq_next[t];
        int_base = restore_int[t];
        fp_base  = restore_fp[t];
        lq_base  = restore_lq[t];
        sq_base  = restore_sq[t];
      end else begin
        seq_base = seq_alloc_r[t];
        int_base = int_alloc_r[t];
        fp_base  = fp_alloc_r[t];
        lq_base  = lq_alloc_r[t];
        sq_base  = sq_alloc_r[t];
      end

      seq_alloc_nxt[t] = seq_base + seq_t'(used[t][RES_ROB]);
      int_alloc_nxt[t] = int_base + ptr_t'(used[t][RES_INT]);
      fp_alloc_nxt[t] = fp_base + ptr_t'(used[t][RES_FP]);
      lq_alloc_nxt[t] = lq_base + ptr_t'(used[t][RES_LQ]);
      sq_alloc_nxt[t] = sq_base + ptr_t'(used[t][RES_SQ]);

      occ_nxt[t] = '0;
      occ_nxt[t][RES_ROB] = ptr_t'(seq_t'(seq_base - seq_commit_nxt[t])) + ptr_t'(used[t][RES_ROB]);
      occ_nxt[t][RES_INT] = (int_base - int_commit_nxt[t]) + ptr_t'(used[t][RES_INT]);
      occ_nxt[t][RES_FP] = (fp_base - fp_commit_nxt[t]) + ptr_t'(used[t][RES_FP]);
      occ_nxt[t][RES_LQ] = (lq_base - lq_commit_nxt[t]) + ptr_t'(used[t][RES_LQ]);
      occ_nxt[t][RES_SQ] = (sq_base - sq_release_nxt[t]) + ptr_t'(used[t][RES_SQ]);

      sched_occ_nxt[t] = sched_occ_r[t] + SCHED_CNT_W'(used[t][RES_SCHED]) - i_sched_release[t]
          - i_sched_kill[t] - SCHED_CNT_W'(i_ds_kill[t]);
    end
  end

  // free pools for the next cycle
  always_comb begin
    logic [SUM_W-1:0] sched_held;
    logic [SUM_W-1:0] lq_held;
    logic [SUM_W-1:0] sq_held;
    sched_held = '0;
    lq_held    = '0;
    sq_held    = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      sched_held = sched_held + SUM_W'(sched_occ_nxt[t]);
      lq_held    = lq_held + SUM_W'(occ_nxt[t][RES_LQ]);
      sq_held    = sq_held + SUM_W'(occ_nxt[t][RES_SQ]);
    end
    sched_free_nxt = ptr_t'(SUM_W'(SCHED_ENTRIES) - sched_held);
    lq_free_nxt    = ptr_t'(SUM_W'(LQ_ENTRIES) - lq_held);
    sq_free_nxt    = ptr_t'(SUM_W'(SQ_ENTRIES) - sq_held);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_alloc_r  <= '0;
      seq_commit_r <= '0;
      int_alloc_r  <= '0;
      int_commit_r <= '0;
      fp_alloc_r   <= '0;
      fp_commit_r  <= '0;
      lq_alloc_r   <= '0;
      lq_commit_r  <= '0;
      sq_alloc_r   <= '0;
      sq_commit_r  <= '0;
      sq_release_r <= '0;
      occ_r        <= '0;
      sched_occ_r  <= '0;
      sched_free_r <= ptr_t'(SCHED_ENTRIES);
      lq_free_r    <= ptr_t'(LQ_ENTRIES);
      sq_free_r    <= ptr_t'(SQ_ENTRIES);
    end else begin
      seq_alloc_r  <= seq_alloc_nxt;
      seq_commit_r <= seq_commit_nxt;
      int_alloc_r  <= int_alloc_nxt;
      int_commit_r <= int_commit_nxt;
      fp_alloc_r   <= fp_alloc_nxt;
      fp_commit_r  <= fp_commit_nxt;
      lq_alloc_r   <= lq_alloc_nxt;
      lq_commit_r  <= lq_commit_nxt;
      sq_alloc_r   <= sq_alloc_nxt;
      sq_commit_r  <= sq_commit_nxt;
      sq_release_r <= sq_release_nxt;
      occ_r        <= occ_nxt;
      sched_occ_r  <= sched_occ_nxt;
      sched_free_r <= sched_free_nxt;
      lq_free_r    <= lq_free_nxt;
      sq_free_r    <= sq_free_nxt;
    end
  end

  // status
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_seq_next[t]     = seq_alloc_r[t];
      o_thread_empty[t] = occ[t] == '0;
      for (int r = 0; r < NUM_RES; r++) begin
        o_occ[t][r] = occ[t][r];
      end
    end
  end

`ifndef SYNTHESIS
  // group as seen by the other units
  logic [NUM_THREADS-1:0][SLOT_CNT_W-1:0] slot_count;
  logic [    NUM_RES-1:0][SLOT_CNT_W-1:0] group;
  logic [ SLOT_CNT_W-1:0]                 first_count;
  logic                                   group_rob_unique;
  logic                                   group_preg_unique;
  logic                                   group_offer_named;
  logic                                   group_seq_dense;
  logic [NUM_THREADS-1:0][     SUM_W-1:0] seq_held;
  logic [  ROB_BANKS-1:0][           1:0] bank_rows;
  logic [NUM_THREADS-1:0]                 taking;
  logic [      SUM_W-1:0]                 sched_sum;
  logic [      SUM_W-1:0]                 lq_sum;
  logic [      SUM_W-1:0]                 sq_sum;

  always_comb begin
    slot_count        = '0;
    group             = '0;
    first_count       = '0;
    group_rob_unique  = 1'b1;
    group_preg_unique = 1'b1;
    group_offer_named = 1'b1;
    group_seq_dense   = 1'b1;
    bank_rows         = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (o_r1[s].valid) begin
        // the k-th destination of a file takes offer k of that file
        if (o_r1[s].int_dst) begin
          group_offer_named &= o_r1[s].offer == SLOT_IDX_W'(group[RES_INT])
              && i_int_pre[o_r1[s].offer] == o_r1[s].preg;
        end
        if (o_r1[s].fp_dst) begin
          group_offer_named &= o_r1[s].offer == SLOT_IDX_W'(group[RES_FP])
              && i_fp_pre[o_r1[s].offer] == o_r1[s].preg;
        end
        slot_count[o_r1[s].thread] = slot_count[o_r1[s].thread] + 1'b1;
        first_count = first_count + SLOT_CNT_W'(!o_r1[s].second);
        group[RES_ROB]   = group[RES_ROB] + 1'b1;
        group[RES_INT]   = group[RES_INT] + SLOT_CNT_W'(o_r1[s].int_dst);
        group[RES_FP]    = group[RES_FP] + SLOT_CNT_W'(o_r1[s].fp_dst);
        group[RES_SCHED] = group[RES_SCHED] + SLOT_CNT_W'(o_r1[s].needs_sched);
        group[RES_LQ]    = group[RES_LQ] + SLOT_CNT_W'(o_r1[s].is_load);
        group[RES_SQ]    = group[RES_SQ] + SLOT_CNT_W'(o_r1[s].is_store);
        group[RES_CKPT]  = group[RES_CKPT] + SLOT_CNT_W'(o_r1[s].takes_ckpt);
        bank_rows[o_r1[s].rob[ROB_BANK_W-1:0]] += 1'b1;
        if (s == 0 || o_r1[s].second != o_r1[s-1].second) begin
          group_seq_dense &= o_r1[s].seq == seq_alloc_r[o_r1[s].thread];
        end else begin
          group_seq_dense &= o_r1[s].thread == o_r1[s-1].thread
              && o_r1[s].seq == o_r1[s-1].seq + 1'b1;
        end
        for (int u = 0; u < s; u++) begin
          if (o_r1[u].valid && o_r1[u].rob == o_r1[s].rob) begin
            group_rob_unique = 1'b0;
          end
          if (o_r1[u].valid && o_r1[u].preg == o_r1[s].preg
              && ((o_r1[u].int_dst && o_r1[s].int_dst) || (o_r1[u].fp_dst && o_r1[s].fp_dst))) begin
            group_preg_unique = 1'b0;
          end
        end
      end
    end
    sched_sum = '0;
    lq_sum    = '0;
    sq_sum    = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      taking[t]   = o_take[t] != '0;
      seq_held[t] = SUM_W'(seq_t'(seq_alloc_r[t] - seq_commit_r[t]));
      sched_sum   = sched_sum + SUM_W'(sched_occ_r[t]);
      lq_sum      = lq_sum + SUM_W'(occ_r[t][RES_LQ]);
      sq_sum      = sq_sum + SUM_W'(occ_r[t][RES_SQ]);
    end
  end

  for (genvar s = 1; s < RENAME_WIDTH; s++) begin : g_slot
    a_slots_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r1[s].valid |-> o_r1[s-1].valid);

    a_second_follows_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_r1[s].valid && !o_r1[s].second |-> !o_r1[s-1].second);
  end

  a_shares_dense :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_seq_dense);

  a_rob_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_rob_unique);

  a_preg_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_preg_unique);

  a_offer_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_offer_named);

  a_group_pools :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(group[RES_INT]) <= $countones(
      i_int_pre_valid
  ) && 32'(group[RES_FP]) <= $countones(
      i_fp_pre_valid
  ) && 32'(group[RES_CKPT]) <= $countones(
      ckpt_pre_valid
  ) && ptr_t'(group[RES_SCHED]) <= sched_free_r && ptr_t'(group[RES_LQ]) <= lq_free_r &&
      ptr_t'(group[RES_SQ]) <= sq_free_r);

  a_group_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(group[RES_ROB]) <= RENAME_WIDTH && $countones(
      taking
  ) <= MAX_SHARE_THREADS);

  a_int_pre_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_int_pre_valid + 1'b1) & i_int_pre_valid) == '0
    && ((i_fp_pre_valid + 1'b1) & i_fp_pre_valid) == '0);

  for (genvar b = 0; b < ROB_BANKS; b++) begin : g_bank
    a_rob_pre_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rob_pre_valid[b][1] |-> i_rob_pre_valid[b][0]);

    a_rob_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(bank_rows[b]) <= $countones(
        i_rob_pre_valid[b]
    ));
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_take_matches_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take[t] == slot_count[t]);

    a_take_within_heads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_take[t] != '0 |-> i_head_valid[t][SLOT_IDX_W'(o_take[t]-1'b1)] && i_eligible[t]);

    // no allocation takes a capped thread above a cap
    for (genvar r = 0; r < NUM_RES; r++) begin : g_res
      if (r != RES_CKPT) begin : g_plain
        a_within_cap :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_take[t] != '0 && capped[t] |=> occ[t][r] <= $past(
            cap_eff[t][r]
        ));
      end else begin : g_ckpt
        a_within_cap :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          used[t][r] != '0 && capped[t] |=> occ[t][r] <= $past(
            cap_eff[t][r]
        ));
      end

      a_within_size :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(occ[t][r]) <= RES_SIZE[r]);
    end

    // pointers never cross
    a_rob_occ :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SUM_W'(occ_r[t][RES_ROB]) == seq_held[t] && 32'(seq_held[t]) <= ROB_ENTRIES);

    a_ptr_occ :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      occ_r[t][RES_INT] == int_alloc_r[t] - int_commit_r[t]
      && occ_r[t][RES_FP] == fp_alloc_r[t] - fp_commit_r[t]
      && occ_r[t][RES_LQ] == lq_alloc_r[t] - lq_commit_r[t]
      && occ_r[t][RES_SQ] == sq_alloc_r[t] - sq_release_r[t]);

    a_store_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ptr_t'(sq_commit_r[t] - sq_release_r[t]) <= ptr_t'(sq_alloc_r[t] - sq_release_r[t]));

    a_sched_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(sched_occ_r[t]) + 32'(used[t][RES_SCHED])
      >= 32'(i_sched_release[t]) + 32'(i_sched_kill[t]) + 32'(i_ds_kill[t]));

    a_flush_takes_nothing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush[t].valid |-> o_take[t] == '0);
  end

  a_pool_registers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(sched_free_r) + 32'(sched_sum) == SCHED_ENTRIES && 32'(lq_free_r) + 32'(lq_sum) == LQ_ENTRIES
    && 32'(sq_free_r) + 32'(sq_sum) == SQ_ENTRIES);
`endif

endmodule
