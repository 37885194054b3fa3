// the window limit of the proof sizes comes from the configuration header, which slang reads
// into each file's own compilation unit
`include "gw_cfg.svh"

module gw_owner
  import gw_pkg::*;
#(
`ifdef GW_OWNER_WINDOW
    parameter  int LIMIT    = `GW_OWNER_WINDOW,
`else
    parameter  int LIMIT    = ROB_ENTRIES + COMMIT_WIDTH,
`endif
    localparam int WINDOW   = LIMIT,
    localparam int WINDOW_W = $clog2(WINDOW)
) (
    input logic i_clk,

    // rename group
    input r1_slot_t [RENAME_WIDTH-1:0] i_r1_any,
    input logic     [  SLOT_CNT_W-1:0] i_share_first,
    input logic     [  SLOT_CNT_W-1:0] i_share_second,
    input thread_t                     i_thread_first,
    input logic     [RENAME_WIDTH-1:0] i_want_int,
    input logic     [RENAME_WIDTH-1:0] i_want_fp,
    input logic     [RENAME_WIDTH-1:0] i_want_ckpt,

    // commit
    input logic    [MAX_SHARE_THREADS-1:0][SLOT_CNT_W-1:0] i_commit_count,
    input thread_t                                         i_commit_first,

    // recovery
    input logic [NUM_THREADS-1:0]               i_full,
    input logic [NUM_THREADS-1:0]               i_mispredict,
    input logic [NUM_THREADS-1:0][WINDOW_W-1:0] i_mispredict_pos,
    input logic [NUM_THREADS-1:0]               i_resolve,
    input logic [NUM_THREADS-1:0][WINDOW_W-1:0] i_resolve_pos
);

  localparam int COUNT_W = $clog2(WINDOW + 1);
  localparam int OCC_SUM_W = COUNT_W + 2;

  typedef logic [WINDOW_W-1:0] window_idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic      dst_valid;
    logic      fp;
    areg_t     areg;
    preg_t     preg;
    preg_t     old_preg;
    logic      branch;
    ckpt_idx_t ckpt;
  } entry_t;

  logic rst_n;

  gw_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  r1_slot_t   [      RENAME_WIDTH-1:0]                 r1;
  ds_slot_t   [      RENAME_WIDTH-1:0]                 ds;
  commit_t    [      COMMIT_WIDTH-1:0]                 commit;
  flush_ctl_t [       NUM_THREADS-1:0]                 flush;
  restore_t   [RESTORES_PER_CYCLE-1:0]                 restore;
  logic       [       NUM_THREADS-1:0][  SLOT_CNT_W:0] ds_kill;
  logic       [         INT_PREGS-1:0]                 int_mapped;
  logic       [          FP_PREGS-1:0]                 fp_mapped;
  logic       [         INT_PREGS-1:0]                 int_free;
  logic       [          FP_PREGS-1:0]                 fp_free;
  logic       [      RENAME_WIDTH-1:0]                 int_pre_valid;
  preg_t      [      RENAME_WIDTH-1:0]                 int_pre;
  logic       [      RENAME_WIDTH-1:0]                 fp_pre_valid;
  preg_t      [      RENAME_WIDTH-1:0]                 fp_pre;

  // per-thread window of dispatched micro-ops in place of the reorder buffer
  entry_t     [       NUM_THREADS-1:0][    WINDOW-1:0] window_r;
  logic       [       NUM_THREADS-1:0][ OCC_SUM_W-1:0] occupancy;
  logic       [       NUM_THREADS-1:0][   COUNT_W-1:0] count_r;
  logic       [       NUM_THREADS-1:0][SLOT_CNT_W-1:0] in_r2_r;
  logic       [       NUM_THREADS-1:0][SLOT_CNT_W-1:0] in_ds_r;
  logic       [   NUM_CHECKPOINTS-1:0]                 ckpt_valid_r;
  thread_t    [   NUM_CHECKPOINTS-1:0]                 ckpt_owner_r;

  logic       [       NUM_THREADS-1:0]                 mispredict;
  ckpt_idx_t  [       NUM_THREADS-1:0]                 mispredict_ckpt;
  logic       [       NUM_THREADS-1:0]                 resolve;
  logic       [       NUM_THREADS-1:0][   COUNT_W-1:0] pops;
  logic       [       NUM_THREADS-1:0][SLOT_CNT_W-1:0] r1_count;

  gw_rat u_rat (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_r1        (r1),
      .o_ds        (ds),
      .i_commit    (commit),
      .i_flush     (flush),
      .i_restore   (restore),
      .o_ds_kill   (ds_kill),
      .o_int_mapped(int_mapped),
      .o_fp_mapped (fp_mapped)
  );

  gw_freelist u_freelist (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .o_int_pre_valid(int_pre_valid),
      .o_int_pre      (int_pre),
      .o_fp_pre_valid (fp_pre_valid),
      .o_fp_pre       (fp_pre),
      .i_r1           (r1),
      .i_commit       (commit),
      .i_flush        (flush),
      .i_ckpt_valid   (ckpt_valid_r),
      .i_ckpt_owner   (ckpt_owner_r),
      .i_int_mapped   (int_mapped),
      .i_fp_mapped    (fp_mapped),
      .o_int_free     (int_free),
      .o_fp_free      (fp_free)
  );

  // the window is a shift register with its oldest micro-op at 0
  function automatic entry_t window_entry(entry_t [WINDOW-1:0] entries, window_idx_t pos);
    entry_t entry;
    entry = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (pos == window_idx_t'(i)) entry = entries[i];
    end
    return entry;
  endfunction

  // recovery events, legal by construction
  always_comb begin
    flush      = '0;
    restore    = '0;
    mispredict = '0;
    resolve    = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      entry_t mispredicted;
      entry_t resolved;
      mispredicted = window_entry(window_r[t], i_mispredict_pos[t]);
      resolved = window_entry(window_r[t], i_resolve_pos[t]);
      mispredict_ckpt[t] = mispredicted.ckpt;
      mispredict[t] = rst_n && !i_full[t] && i_mispredict[t] &&
          count_t'(i_mispredict_pos[t]) < count_r[t] && mispredicted.branch;
      resolve[t] = rst_n && !i_full[t] && i_resolve[t] &&
          count_t'(i_resolve_pos[t]) < count_r[t] && resolved.branch;
      flush[t].valid = rst_n && (i_full[t] || mispredict[t]);
      flush[t].full = i_full[t];
      flush[t].ckpt = mispredict_ckpt[t];
      restore[t].valid = mispredict[t];
      restore[t].thread = thread_t'(t);
      restore[t].ckpt = mispredict_ckpt[t];
    end
  end

  // commit prefixes of two threads, stopped by a branch holding its checkpoint
  always_comb begin
    logic [SLOT_CNT_W-1:0] slot;
    commit = '0;
    pops   = '0;
    slot   = '0;
    for (int n = 0; n < MAX_SHARE_THREADS; n++) begin
      thread_t t;
      logic    blocked;
      t       = i_commit_first + thread_t'(n);
      blocked = !rst_n;
      for (int i = 0; i < COMMIT_WIDTH; i++) begin
        window_idx_t idx;
        idx = window_idx_t'(i);
        if (!blocked && count_t'(i) < count_r[t] && SLOT_CNT_W'(i) < i_commit_count[n] &&
            !window_r[t][idx].branch && slot < SLOT_CNT_W'(COMMIT_WIDTH)) begin
          commit[slot[SLOT_IDX_W-1:0]].valid     = 1'b1;
          commit[slot[SLOT_IDX_W-1:0]].thread    = t;
          commit[slot[SLOT_IDX_W-1:0]].dst_valid = window_r[t][idx].dst_valid;
          commit[slot[SLOT_IDX_W-1:0]].dst_fp    = window_r[t][idx].fp;
          commit[slot[SLOT_IDX_W-1:0]].dst_areg  = window_r[t][idx].areg;
          commit[slot[SLOT_IDX_W-1:0]].dst_preg  = window_r[t][idx].preg;
          commit[slot[SLOT_IDX_W-1:0]].old_preg  = window_r[t][idx].old_preg;
          pops[t]                                = pops[t] + 1'b1;
          slot                                   = slot + 1'b1;
        end else begin
          blocked = 1'b1;
        end
      end
    end
  end

  // rename group of two shares, registers from the pre-selected lists
  always_comb begin
    logic    [     SLOT_CNT_W-1:0] first_n;
    logic    [     SLOT_CNT_W-1:0] second_n;
    logic    [     SLOT_CNT_W-1:0] int_used;
    logic    [     SLOT_CNT_W-1:0] fp_used;
    logic    [     SLOT_CNT_W-1:0] ckpt_used;
    logic    [NUM_CHECKPOINTS-1:0] ckpt_taken;
    thread_t                       second_thread;

    second_thread = i_thread_first + 1'b1;
    first_n       = i_share_first;
    second_n      = i_share_second;
    if (!rst_n || flush[i_thread_first].valid || first_n > SLOT_CNT_W'(RENAME_WIDTH) ||
        occupancy[i_thread_first] + OCC_SUM_W'(first_n) > OCC_SUM_W'(LIMIT)) begin
      first_n = '0;
    end
    if (!rst_n || flush[second_thread].valid || NUM_THREADS < 2 ||
        second_n > SLOT_CNT_W'(RENAME_WIDTH) - first_n ||
        occupancy[second_thread] + OCC_SUM_W'(second_n) > OCC_SUM_W'(LIMIT)) begin
      second_n = '0;
    end

    int_used   = '0;
    fp_used    = '0;
    ckpt_used  = '0;
    ckpt_taken = '0;
    r1_count   = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      r1[s]            = i_r1_any[s];
      r1[s].valid      = SLOT_CNT_W'(s) < first_n + second_n;
      r1[s].thread     = (SLOT_CNT_W'(s) < first_n) ? i_thread_first : second_thread;
      r1[s].second     = SLOT_CNT_W'(s) >= first_n;
      r1[s].int_dst    = 1'b0;
      r1[s].fp_dst     = 1'b0;
      r1[s].takes_ckpt = 1'b0;
      if (r1[s].valid) begin
        r1_count[r1[s].thread] = r1_count[r1[s].thread] + 1'b1;
        if (i_want_int[s] && int_used < SLOT_CNT_W'(RENAME_WIDTH) &&
            int_pre_valid[int_used[SLOT_IDX_W-1:0]] && i_r1_any[s].uop.dst.areg != '0) begin
          r1[s].int_dst    = 1'b1;
          r1[s].uop.dst.fp = 1'b0;
          r1[s].preg       = int_pre[int_used[SLOT_IDX_W-1:0]];
          r1[s].offer      = int_used[SLOT_IDX_W-1:0];
          int_used         = int_used + 1'b1;
        end else if (i_want_fp[s] && fp_used < SLOT_CNT_W'(RENAME_WIDTH) &&
                     fp_pre_valid[fp_used[SLOT_IDX_W-1:0]]) begin
          r1[s].fp_dst     = 1'b1;
          r1[s].uop.dst.fp = 1'b1;
          r1[s].preg       = fp_pre[fp_used[SLOT_IDX_W-1:0]];
          r1[s].offer      = fp_used[SLOT_IDX_W-1:0];
          fp_used          = fp_used + 1'b1;
        end
        if (i_want_ckpt[s] && ckpt_used < SLOT_CNT_W'(MAX_CKPT_PER_CYCLE) &&
            !ckpt_valid_r[i_r1_any[s].ckpt] && !ckpt_taken[i_r1_any[s].ckpt]) begin
          r1[s].takes_ckpt = 1'b1;
          ckpt_taken[i_r1_any[s].ckpt] = 1'b1;
          ckpt_used = ckpt_used + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      occupancy[t] = OCC_SUM_W'(count_r[t]) + OCC_SUM_W'(in_r2_r[t]) + OCC_SUM_W'(in_ds_r[t]);
    end
  end

  // window and checkpoint table
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_r      <= '0;
      in_r2_r      <= '0;
      in_ds_r      <= '0;
      ckpt_valid_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        entry_t [WINDOW-1:0] entries;
        entry_t [WINDOW-1:0] shifted;
        count_t              count;
        logic                keep;

        // resolved and mispredicted branches give up their checkpoints
        entries = window_r[t];
        for (int i = 0; i < WINDOW; i++) begin
          if ((mispredict[t] && i_mispredict_pos[t] == window_idx_t'(i)) ||
              (resolve[t] && i_resolve_pos[t] == window_idx_t'(i))) begin
            entries[i].branch = 1'b0;
          end
        end

        // commit from the head
        for (int i = 0; i < WINDOW; i++) begin
          shifted[i] = '0;
          for (int n = 0; n <= COMMIT_WIDTH; n++) begin
            if (i + n < WINDOW && pops[t] == count_t'(n)) shifted[i] = entries[i+n];
          end
        end
        count = count_r[t] - pops[t];

        // a mispredict keeps the branch and everything older
        if (flush[t].valid && flush[t].full) begin
          count = '0;
        end else if (mispredict[t]) begin
          count = count_t'(i_mispredict_pos[t]) + 1'b1 - pops[t];
        end

        // dispatch appends
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          if (ds[s].valid && ds[s].thread == thread_t'(t)) begin
            for (int i = 0; i < WINDOW; i++) begin
              if (count == count_t'(i)) begin
                shifted[i].dst_valid = ds[s].dst_valid;
                shifted[i].fp        = ds[s].dst_tag.fp;
                shifted[i].areg      = ds[s].dst_areg;
                shifted[i].preg      = ds[s].dst_tag.preg;
                shifted[i].old_preg  = ds[s].old_preg;
                shifted[i].branch    = ds[s].takes_ckpt;
                shifted[i].ckpt      = ds[s].ckpt;
              end
            end
            count = count + 1'b1;
          end
        end

        window_r[t] <= shifted;
        count_r[t]  <= count;
        in_r2_r[t]  <= flush[t].valid ? '0 : r1_count[t];
        in_ds_r[t]  <= flush[t].valid ? '0 : in_r2_r[t];

        // checkpoints freed by recovery and resolution
        for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
          if (ckpt_valid_r[k] && ckpt_owner_r[k] == thread_t'(t)) begin
            if (flush[t].valid && flush[t].full) begin
              ckpt_valid_r[k] <= 1'b0;
            end else if (resolve[t] && window_entry(
                    window_r[t], i_resolve_pos[t]
                ).ckpt == ckpt_idx_t'(k)) begin
              ckpt_valid_r[k] <= 1'b0;
            end else if (mispredict[t]) begin
              keep = 1'b0;
              for (int i = 0; i < WINDOW; i++) begin
                if (window_idx_t'(i) < i_mispredict_pos[t] && window_r[t][i].branch &&
                    window_r[t][i].ckpt == ckpt_idx_t'(k)) begin
                  keep = 1'b1;
                end
              end
              if (!keep) begin
                ckpt_valid_r[k] <= 1'b0;
              end
            end
          end
        end
      end

      // new checkpoints
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        if (r1[s].valid && r1[s].takes_ckpt) begin
          ckpt_valid_r[r1[s].ckpt] <= 1'b1;
          ckpt_owner_r[r1[s].ckpt] <= r1[s].thread;
        end
      end
    end
  end

  // the window never overflows and dispatch follows rename
  logic [NUM_THREADS-1:0][SLOT_CNT_W-1:0] dispatched;

  always_comb begin
    dispatched = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (ds[s].valid) dispatched[ds[s].thread] = dispatched[ds[s].thread] + 1'b1;
    end
  end

  // Assertions sit in named generate blocks so that the induction script can group them by name.
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_window
    always_comb begin
      if (rst_n) begin
        a_limit : assert (occupancy[t] <= OCC_SUM_W'(LIMIT));
        a_dispatch : assert (flush[t].valid || dispatched[t] == in_ds_r[t]);
      end
    end
  end

`ifdef GW_OWNER_INVARIANTS
  // strengthening invariants
  // Every micro-op of a thread is listed in age order: the window, then DS, then R2. Each list
  // position carries the maps as they stand after it, starting from the committed maps.
  localparam int ENTRIES = WINDOW + 2 * RENAME_WIDTH;
  localparam int DS_BASE = WINDOW;
  localparam int R2_BASE = WINDOW + RENAME_WIDTH;

  typedef preg_t [ARCH_REGS-1:0] map_t;

  typedef struct packed {
    map_t int_map;
    map_t fp_map;
  } maps_t;

  typedef struct packed {
    logic      valid;
    logic      int_dst;
    logic      fp_dst;
    areg_t     areg;
    preg_t     preg;
    preg_t     old_preg;
    logic      branch;
    ckpt_idx_t ckpt;
  } item_t;

  item_t [    NUM_THREADS-1:0][ENTRIES-1:0] item;
  maps_t [    NUM_THREADS-1:0][ENTRIES-1:0] maps_after;
  maps_t [    NUM_THREADS-1:0]              maps_spec;
  maps_t [    NUM_THREADS-1:0]              cmt_maps;
  maps_t [    NUM_THREADS-1:0]              spec_maps;
  maps_t [NUM_CHECKPOINTS-1:0]              snap_maps;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        cmt_maps[t].int_map[a]  = u_rat.cmt_r[t].int_map[a];
        cmt_maps[t].fp_map[a]   = u_rat.cmt_r[t].fp_map[a];
        spec_maps[t].int_map[a] = u_rat.spec_r[t].int_map[a];
        spec_maps[t].fp_map[a]  = u_rat.spec_r[t].fp_map[a];
      end
    end
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      snap_maps[k] = u_rat.u_ckpt.snap_r[k];
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < WINDOW; i++) begin
        window_idx_t idx;
        idx                 = window_idx_t'(i);
        item[t][i].valid    = count_t'(i) < count_r[t];
        item[t][i].int_dst  = window_r[t][idx].dst_valid && !window_r[t][idx].fp;
        item[t][i].fp_dst   = window_r[t][idx].dst_valid && window_r[t][idx].fp;
        item[t][i].areg     = window_r[t][idx].areg;
        item[t][i].preg     = window_r[t][idx].preg;
        item[t][i].old_preg = window_r[t][idx].old_preg;
        item[t][i].branch   = window_r[t][idx].branch;
        item[t][i].ckpt     = window_r[t][idx].ckpt;
      end
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        item[t][DS_BASE+s].valid = u_rat.ds_valid_r[s] && u_rat.ds_slot_r[s].thread == thread_t'(t);
        item[t][DS_BASE+s].int_dst = u_rat.ds_slot_r[s].dst_valid && !u_rat.ds_slot_r[s].dst_tag.fp;
        item[t][DS_BASE+s].fp_dst = u_rat.ds_slot_r[s].dst_valid && u_rat.ds_slot_r[s].dst_tag.fp;
        item[t][DS_BASE+s].areg = u_rat.ds_slot_r[s].dst_areg;
        item[t][DS_BASE+s].preg = u_rat.ds_slot_r[s].dst_tag.preg;
        item[t][DS_BASE+s].old_preg = u_rat.ds_slot_r[s].old_preg;
        item[t][DS_BASE+s].branch = u_rat.ds_slot_r[s].takes_ckpt;
        item[t][DS_BASE+s].ckpt = u_rat.ds_slot_r[s].ckpt;

        item[t][R2_BASE+s].valid = u_rat.r2_valid_r[s] && u_rat.r2_slot_r[s].thread == thread_t'(t);
        item[t][R2_BASE+s].int_dst = u_rat.r2_slot_r[s].int_dst;
        item[t][R2_BASE+s].fp_dst = u_rat.r2_slot_r[s].fp_dst;
        item[t][R2_BASE+s].areg = u_rat.r2_slot_r[s].uop.dst.areg;
        item[t][R2_BASE+s].preg = u_rat.r2_slot_r[s].preg;
        item[t][R2_BASE+s].old_preg = u_rat.r2_old_preg_r[s];
        item[t][R2_BASE+s].branch = u_rat.r2_slot_r[s].takes_ckpt;
        item[t][R2_BASE+s].ckpt = u_rat.r2_slot_r[s].ckpt;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      maps_t maps;
      maps = cmt_maps[t];
      for (int i = 0; i < ENTRIES; i++) begin
        if (i == R2_BASE) maps_spec[t] = maps;
        if (item[t][i].valid && item[t][i].int_dst) maps.int_map[item[t][i].areg] = item[t][i].preg;
        if (item[t][i].valid && item[t][i].fp_dst) maps.fp_map[item[t][i].areg] = item[t][i].preg;
        maps_after[t][i] = maps;
      end
    end
  end

  logic [NUM_THREADS-1:0] count_bad;
  logic [NUM_THREADS-1:0] item_bad;
  logic [NUM_THREADS-1:0][ENTRIES-1:0] old_bad;
  logic [NUM_THREADS-1:0] spec_bad;
  logic [NUM_CHECKPOINTS-1:0] claim_bad;
  logic [NUM_CHECKPOINTS-1:0][1:0][ARCH_REGS-1:0] snap_bad;
  logic [NUM_CHECKPOINTS-1:0][INT_PREGS-1:0] ckpt_int_younger;
  logic [NUM_CHECKPOINTS-1:0][FP_PREGS-1:0] ckpt_fp_younger;
  logic cmt_range_bad;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      int r2_items;
      int ds_items;

      // stage counts
      r2_items = 0;
      ds_items = 0;
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        r2_items += int'(item[t][R2_BASE+s].valid);
        ds_items += int'(item[t][DS_BASE+s].valid);
      end
      count_bad[t] = count_r[t] > count_t'(LIMIT) || int'(in_r2_r[t]) != r2_items ||
          int'(in_ds_r[t]) != ds_items;

      // destinations in range, owned once, old registers from the maps before
      item_bad[t] = 1'b0;
      old_bad[t] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (item[t][i].valid) begin
          maps_t prior;
          prior = (i == 0) ? cmt_maps[t] : (i >= R2_BASE) ? maps_spec[t] : maps_after[t][i-1];
          item_bad[t] = item_bad[t] || (item[t][i].int_dst && item[t][i].fp_dst) ||
              (item[t][i].int_dst && (item[t][i].areg == '0 || item[t][i].preg == '0 ||
              int'(item[t][i].preg) >= INT_PREGS)) ||
              (item[t][i].fp_dst && int'(item[t][i].preg) >= FP_PREGS);
          if (item[t][i].int_dst) begin
            old_bad[t][i] = item[t][i].old_preg != prior.int_map[item[t][i].areg];
          end
          if (item[t][i].fp_dst) begin
            old_bad[t][i] = item[t][i].old_preg != prior.fp_map[item[t][i].areg];
          end
          if (item[t][i].branch) begin
            item_bad[t] = item_bad[t] || !ckpt_valid_r[item[t][i].ckpt] ||
                ckpt_owner_r[item[t][i].ckpt] != thread_t'(t);
          end
        end
      end
      spec_bad[t] = spec_maps[t] != maps_spec[t];
    end

    // one holder per live checkpoint, whose snapshot and masks match the list
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      int claims;
      logic [INT_PREGS-1:0] int_younger;
      logic [FP_PREGS-1:0] fp_younger;
      logic held;
      claims = 0;
      snap_bad[k] = '0;
      int_younger = '0;
      fp_younger = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        held = 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          if (item[t][i].valid) begin
            if (held && item[t][i].int_dst) int_younger[item[t][i].preg] = 1'b1;
            if (held && item[t][i].fp_dst) fp_younger[item[t][i].preg] = 1'b1;
            if (item[t][i].branch && item[t][i].ckpt == ckpt_idx_t'(k)) begin
              claims++;
              held = 1'b1;
              if (i < R2_BASE) begin
                for (int a = 0; a < ARCH_REGS; a++) begin
                  snap_bad[k][0][a] = snap_maps[k].int_map[a] != maps_after[t][i].int_map[a];
                  snap_bad[k][1][a] = snap_maps[k].fp_map[a] != maps_after[t][i].fp_map[a];
                end
              end
            end
          end
        end
      end
      claim_bad[k] = claims != (ckpt_valid_r[k] ? 1 : 0);
      ckpt_int_younger[k] = int_younger;
      ckpt_fp_younger[k] = fp_younger;
    end

    cmt_range_bad = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 1; a < ARCH_REGS; a++) begin
        cmt_range_bad = cmt_range_bad || int'(cmt_maps[t].int_map[a]) >= INT_PREGS ||
            cmt_maps[t].int_map[a] == '0;
      end
      cmt_range_bad = cmt_range_bad || cmt_maps[t].int_map[0] != '0;
    end
  end

  // engine-level consequences, also checked in simulation by gw_rename_sva
  logic spec_range_bad;
  logic spec_owned_bad;
  logic mask_inflight_bad;

  always_comb begin
    spec_range_bad = 1'b0;
    spec_owned_bad = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      spec_range_bad = spec_range_bad || spec_maps[t].int_map[0] != preg_t'(ZERO_PREG);
      for (int a = 0; a < ARCH_REGS; a++) begin
        spec_range_bad = spec_range_bad || int'(spec_maps[t].fp_map[a]) >= FP_PREGS;
        if (spec_maps[t].fp_map[a] != cmt_maps[t].fp_map[a]) begin
          spec_owned_bad = spec_owned_bad || !u_freelist.u_fp.inflight_r[t][spec_maps[t].fp_map[a]];
        end
        if (a != 0) begin
          spec_range_bad = spec_range_bad || int'(spec_maps[t].int_map[a]) >= INT_PREGS ||
              spec_maps[t].int_map[a] == preg_t'(ZERO_PREG);
          if (spec_maps[t].int_map[a] != cmt_maps[t].int_map[a]) begin
            spec_owned_bad = spec_owned_bad ||
                !u_freelist.u_int.inflight_r[t][spec_maps[t].int_map[a]];
          end
        end
      end
    end

    mask_inflight_bad = 1'b0;
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      if (ckpt_valid_r[k]) begin
        mask_inflight_bad = mask_inflight_bad ||
            (u_freelist.u_int.mask_r[k] & ~u_freelist.u_int.inflight_r[ckpt_owner_r[k]]) != '0 ||
            (u_freelist.u_fp.mask_r[k] & ~u_freelist.u_fp.inflight_r[ckpt_owner_r[k]]) != '0;
      end
    end
  end

  // pre-selection in range
  // The other pre-selection and ownership checks are those of gw_freelist_file, read in the same
  // cycle, because its clocked assertions see the state a cycle late.
  logic [1:0] pre_range_bad;

  always_comb begin
    pre_range_bad = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      pre_range_bad[0] = pre_range_bad[0] ||
          (u_freelist.u_int.pre_valid_r[k] && int'(u_freelist.u_int.pre_r[k]) >= INT_PREGS);
      pre_range_bad[1] = pre_range_bad[1] ||
          (u_freelist.u_fp.pre_valid_r[k] && int'(u_freelist.u_fp.pre_r[k]) >= FP_PREGS);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_r2_shares : assert (u_rat.r2_shares_ok);
      a_cmt_unique : assert (!u_rat.cmt_dup);
      a_int_owner : assert (!u_freelist.u_int.owner_bad);
      a_fp_owner : assert (!u_freelist.u_fp.owner_bad);
      a_pre_range : assert (pre_range_bad == '0);
      a_int_pre : assert (!u_freelist.u_int.pre_bad && !u_freelist.u_int.supply_short);
      a_fp_pre : assert (!u_freelist.u_fp.pre_bad && !u_freelist.u_fp.supply_short);
      a_count : assert (count_bad == '0);
      a_item : assert (item_bad == '0);
      a_spec : assert (spec_bad == '0);
      a_claim : assert (claim_bad == '0);
      a_cmt_range : assert (!cmt_range_bad);
      a_spec_range : assert (!spec_range_bad);
      a_spec_owned : assert (!spec_owned_bad);
      a_mask_inflight : assert (!mask_inflight_bad);
    end
  end

  // old registers per entry and snapshots per mapping
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_old
    for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
      always_comb if (rst_n) a_old : assert (!old_bad[t][i]);
    end
  end

  for (genvar k = 0; k < NUM_CHECKPOINTS; k++) begin : g_snap
    for (genvar a = 0; a < ARCH_REGS; a++) begin : g_areg
      always_comb begin
        if (rst_n) begin
          a_int : assert (!snap_bad[k][0][a]);
          a_fp : assert (!snap_bad[k][1][a]);
        end
      end
    end
  end

  // split invariants
  // The in-flight and allocation mask invariants are stated per register and per list entry, and
  // ownership, committed maps and the maps after each entry get their own per-register and
  // per-entry forms. Solvers do not decide the vector forms in one query, and the popcount form of
  // distinct destinations gives them nothing to reason from.
  logic [NUM_THREADS-1:0][INT_PREGS-1:0] int_member_bad;
  logic [NUM_THREADS-1:0][FP_PREGS-1:0] fp_member_bad;
  logic [NUM_THREADS-1:0][ENTRIES-1:0] repeat_bad;
  logic [NUM_CHECKPOINTS-1:0][INT_PREGS-1:0] int_mask_bad;
  logic [NUM_CHECKPOINTS-1:0][FP_PREGS-1:0] fp_mask_bad;
  logic [INT_PREGS-1:0] int_owner_bad;
  logic [FP_PREGS-1:0] fp_owner_bad;
  logic [INT_PREGS-1:0] int_cmt_bad;
  logic [FP_PREGS-1:0] fp_cmt_bad;
  logic [NUM_THREADS-1:0][ENTRIES-1:0] map_owned_bad;
  logic [NUM_THREADS-1:0][ENTRIES-1:0] map_inject_bad;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < INT_PREGS; r++) begin
        logic member;
        member = 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          member = member || (item[t][i].valid && item[t][i].int_dst && int'(item[t][i].preg) == r);
        end
        int_member_bad[t][r] = u_freelist.u_int.inflight_r[t][r] != member;
      end
      for (int r = 0; r < FP_PREGS; r++) begin
        logic member;
        member = 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          member = member || (item[t][i].valid && item[t][i].fp_dst && int'(item[t][i].preg) == r);
        end
        fp_member_bad[t][r] = u_freelist.u_fp.inflight_r[t][r] != member;
      end

      for (int j = 0; j < ENTRIES; j++) begin
        repeat_bad[t][j] = 1'b0;
        for (int i = 0; i < j; i++) begin
          repeat_bad[t][j] = repeat_bad[t][j] || (item[t][i].valid && item[t][j].valid &&
              ((item[t][i].int_dst && item[t][j].int_dst) ||
               (item[t][i].fp_dst && item[t][j].fp_dst)) && item[t][i].preg == item[t][j].preg);
        end
      end

      for (int i = 0; i < ENTRIES; i++) begin
        map_owned_bad[t][i] = 1'b0;
        map_inject_bad[t][i] = 1'b0;
        for (int a = 0; a < ARCH_REGS; a++) begin
          map_owned_bad[t][i] = map_owned_bad[t][i] ||
              (maps_after[t][i].int_map[a] != cmt_maps[t].int_map[a] &&
               !u_freelist.u_int.inflight_r[t][maps_after[t][i].int_map[a]]) ||
              (maps_after[t][i].fp_map[a] != cmt_maps[t].fp_map[a] &&
               !u_freelist.u_fp.inflight_r[t][maps_after[t][i].fp_map[a]]);
          for (int b = 0; b < a; b++) begin
            map_inject_bad[t][i] = map_inject_bad[t][i] ||
                maps_after[t][i].int_map[a] == maps_after[t][i].int_map[b] ||
                maps_after[t][i].fp_map[a] == maps_after[t][i].fp_map[b];
          end
        end
      end
    end

    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      int_mask_bad[k] = ckpt_valid_r[k] ? u_freelist.u_int.mask_r[k] ^ ckpt_int_younger[k] : '0;
      fp_mask_bad[k] = ckpt_valid_r[k] ? u_freelist.u_fp.mask_r[k] ^ ckpt_fp_younger[k] : '0;
    end

    for (int r = 0; r < INT_PREGS; r++) begin
      int holders;
      int names;
      holders = int'(int_free[r]) + int'(int_mapped[r]);
      names = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        holders += int'(u_freelist.u_int.inflight_r[t][r]);
        for (int a = 1; a < ARCH_REGS; a++) begin
          names += int'(int'(cmt_maps[t].int_map[a]) == r);
        end
      end
      int_owner_bad[r] = holders != 1;
      int_cmt_bad[r] = names > ((r == ZERO_PREG) ? 0 : 1);
    end
    for (int r = 0; r < FP_PREGS; r++) begin
      int holders;
      int names;
      holders = int'(fp_free[r]) + int'(fp_mapped[r]);
      names = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        holders += int'(u_freelist.u_fp.inflight_r[t][r]);
        for (int a = 0; a < ARCH_REGS; a++) begin
          names += int'(int'(cmt_maps[t].fp_map[a]) == r);
        end
      end
      fp_owner_bad[r] = holders != 1;
      fp_cmt_bad[r] = names > 1;
    end
  end

  logic cmt_fp_range_bad;

  always_comb begin
    cmt_fp_range_bad = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        cmt_fp_range_bad = cmt_fp_range_bad || int'(cmt_maps[t].fp_map[a]) >= FP_PREGS;
      end
    end
  end

  always_comb if (rst_n) a_cmt_fp_range : assert (!cmt_fp_range_bad);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar r = 0; r < INT_PREGS; r++) begin : g_int
      always_comb if (rst_n) a_member : assert (!int_member_bad[t][r]);
    end
    for (genvar r = 0; r < FP_PREGS; r++) begin : g_fp
      always_comb if (rst_n) a_member : assert (!fp_member_bad[t][r]);
    end
    for (genvar i = 1; i < ENTRIES; i++) begin : g_entry
      always_comb begin
        if (rst_n) begin
          a_repeat : assert (!repeat_bad[t][i]);
          a_map_owned : assert (!map_owned_bad[t][i]);
          a_map_inject : assert (!map_inject_bad[t][i]);
        end
      end
    end
    always_comb begin
      if (rst_n) begin
        a_map_owned : assert (!map_owned_bad[t][0]);
        a_map_inject : assert (!map_inject_bad[t][0]);
      end
    end
  end

  for (genvar k = 0; k < NUM_CHECKPOINTS; k++) begin : g_mask
    for (genvar r = 0; r < INT_PREGS; r++) begin : g_int
      always_comb if (rst_n) a_younger : assert (!int_mask_bad[k][r]);
    end
    for (genvar r = 0; r < FP_PREGS; r++) begin : g_fp
      always_comb if (rst_n) a_younger : assert (!fp_mask_bad[k][r]);
    end
  end

  for (genvar r = 0; r < INT_PREGS; r++) begin : g_int_reg
    always_comb begin
      if (rst_n) begin
        a_owner : assert (!int_owner_bad[r]);
        a_cmt : assert (!int_cmt_bad[r]);
      end
    end
  end

  for (genvar r = 0; r < FP_PREGS; r++) begin : g_fp_reg
    always_comb begin
      if (rst_n) begin
        a_owner : assert (!fp_owner_bad[r]);
        a_cmt : assert (!fp_cmt_bad[r]);
      end
    end
  end

`endif

`ifdef GW_OWNER_LIFE
  // lifetime of one integer register
  typedef enum logic [2:0] {
    LIFE_IDLE,
    LIFE_ALLOCATED,
    LIFE_DISPATCHED,
    LIFE_COMMITTED,
    LIFE_FREED,
    LIFE_AGAIN
  } life_e;

  life_e   life_r;
  preg_t   watch_r;
  thread_t watch_thread_r;
  logic    life_ckpt_r;
  logic    life_restore_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      life_r         <= LIFE_IDLE;
      life_ckpt_r    <= 1'b0;
      life_restore_r <= 1'b0;
    end else begin
      case (life_r)
        LIFE_IDLE: begin
          if (r1[0].valid && r1[0].int_dst) begin
            life_r         <= LIFE_ALLOCATED;
            watch_r        <= r1[0].preg;
            watch_thread_r <= r1[0].thread;
          end
        end
        LIFE_ALLOCATED: begin
          for (int s = 0; s < RENAME_WIDTH; s++) begin
            if (ds[s].valid && ds[s].dst_valid && !ds[s].dst_tag.fp &&
                ds[s].dst_tag.preg == watch_r) begin
              life_r <= LIFE_DISPATCHED;
            end
          end
        end
        LIFE_DISPATCHED: begin
          if (int_mapped[watch_r]) life_r <= LIFE_COMMITTED;
        end
        LIFE_COMMITTED: begin
          if (int_free[watch_r]) life_r <= LIFE_FREED;
        end
        LIFE_FREED: begin
          for (int s = 0; s < RENAME_WIDTH; s++) begin
            if (r1[s].valid && r1[s].int_dst && r1[s].preg == watch_r) life_r <= LIFE_AGAIN;
          end
        end
        default: ;
      endcase

      // a checkpoint of the same thread taken and restored within the lifetime
      if (life_r inside {LIFE_ALLOCATED, LIFE_DISPATCHED, LIFE_COMMITTED}) begin
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          if (r1[s].valid && r1[s].takes_ckpt && r1[s].thread == watch_thread_r) begin
            life_ckpt_r <= 1'b1;
          end
        end
      end
      if (life_r != LIFE_IDLE && life_r != LIFE_AGAIN && life_ckpt_r &&
          mispredict[watch_thread_r]) begin
        life_restore_r <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (life_r == LIFE_AGAIN);
      cover (life_r == LIFE_AGAIN && life_restore_r);
    end
  end
`endif

  // reachability of the interesting cases
  always_comb begin
    if (rst_n) begin
      cover (mispredict[0] && commit[0].valid && commit[0].thread == thread_t'(0));
      cover (flush[1].valid && flush[1].full && commit[0].valid && commit[0].thread == thread_t'(1));
      cover (mispredict[0] && mispredict[1]);
      cover (&ckpt_valid_r);
      cover (int_pre_valid == '0);
      cover (int_pre_valid != '0 && !int_pre_valid[RENAME_WIDTH-1]);
    end
  end

endmodule
