module gw_rat
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  r1_slot_t [RENAME_WIDTH-1:0] i_r1,
    output ds_slot_t [RENAME_WIDTH-1:0] o_ds,

    input commit_t    [COMMIT_WIDTH-1:0] i_commit,
    input flush_ctl_t [ NUM_THREADS-1:0] i_flush,
    input restore_t   [ RESTORES_PER_CYCLE-1:0] i_restore,

    output logic [NUM_THREADS-1:0][SLOT_CNT_W:0] o_ds_kill,
    output logic [  INT_PREGS-1:0]               o_int_mapped,
    output logic [   FP_PREGS-1:0]               o_fp_mapped
);

  typedef preg_t [ARCH_REGS-1:0] map_t;

  typedef struct packed {
    map_t int_map;
    map_t fp_map;
  } maps_t;

  localparam int MAPS_W = $bits(maps_t);

  function automatic maps_t reset_maps(int thread);
    maps_t maps;
    for (int a = 0; a < ARCH_REGS; a++) begin
      maps.int_map[a] = (a == 0) ? preg_t'(ZERO_PREG) : preg_t'(1 + (ARCH_REGS - 1) * thread + a - 1);
      maps.fp_map[a] = preg_t'(ARCH_REGS * thread + a);
    end
    return maps;
  endfunction

  function automatic preg_t map_read(maps_t maps, logic fp, areg_t areg);
    return fp ? maps.fp_map[areg] : maps.int_map[areg];
  endfunction

  typedef struct packed {
    logic  int_dst;
    logic  fp_dst;
    areg_t areg;
  } dst_t;

  // integer x0 is never a destination, whatever the slot says
  function automatic logic dst_writes(dst_t dst, logic fp, areg_t areg);
    return (dst.areg == areg) && ((fp && dst.fp_dst) || (!fp && dst.int_dst && areg != '0));
  endfunction

  maps_t     [       NUM_THREADS-1:0]                spec_r;
  maps_t     [       NUM_THREADS-1:0]                spec_nxt;
  maps_t     [       NUM_THREADS-1:0]                cmt_r;
  maps_t     [       NUM_THREADS-1:0]                cmt_nxt;

  // the decode payload and the share bookkeeping ride along unused here
  /* verilator lint_off UNUSEDSIGNAL */
  r1_slot_t  [      RENAME_WIDTH-1:0]                r2_slot_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      RENAME_WIDTH-1:0]                r2_valid_r;
  dst_t      [      RENAME_WIDTH-1:0]                r2_dst;
  preg_t     [      RENAME_WIDTH-1:0][ NUM_SRCS-1:0] r2_src_preg_r;
  preg_t     [      RENAME_WIDTH-1:0]                r2_old_preg_r;
  logic      [      RENAME_WIDTH-1:0][ARCH_REGS-1:0] r2_int_writes;
  logic      [      RENAME_WIDTH-1:0][ARCH_REGS-1:0] r2_fp_writes;
  logic      [      COMMIT_WIDTH-1:0][ARCH_REGS-1:0] cmt_int_writes;
  logic      [      COMMIT_WIDTH-1:0][ARCH_REGS-1:0] cmt_fp_writes;
  logic      [      RENAME_WIDTH-1:0]                r2_kill;
  logic      [      RENAME_WIDTH-1:0]                r2_live;

  preg_t     [      RENAME_WIDTH-1:0][ NUM_SRCS-1:0] r1_src_preg;
  preg_t     [      RENAME_WIDTH-1:0]                r1_old_preg;

  ds_slot_t  [      RENAME_WIDTH-1:0]                ds_nxt;
  ds_slot_t  [      RENAME_WIDTH-1:0]                ds_slot_r;
  logic      [      RENAME_WIDTH-1:0]                ds_valid_r;

  logic      [      RENAME_WIDTH-1:0]                snap_en;
  ckpt_idx_t [      RENAME_WIDTH-1:0]                snap_idx;
  maps_t     [      RENAME_WIDTH-1:0]                snap_maps;
  ckpt_idx_t [RESTORES_PER_CYCLE-1:0]                restore_idx;
  maps_t     [RESTORES_PER_CYCLE-1:0]                restore_maps;
  maps_t     [       NUM_THREADS-1:0]                thread_restore;
  logic      [       NUM_THREADS-1:0]                thread_restore_hit;

  // map read in R1
  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRCS; i++) begin
        r1_src_preg[s][i] =
            map_read(spec_r[i_r1[s].thread], i_r1[s].uop.src[i].fp, i_r1[s].uop.src[i].areg);
        for (int r = 0; r < RENAME_WIDTH; r++) begin
          if (r2_valid_r[r] && r2_slot_r[r].thread == i_r1[s].thread && dst_writes(
                  r2_dst[r], i_r1[s].uop.src[i].fp, i_r1[s].uop.src[i].areg
              )) begin
            r1_src_preg[s][i] = r2_slot_r[r].preg;
          end
        end
      end

      r1_old_preg[s] = map_read(spec_r[i_r1[s].thread], i_r1[s].fp_dst, i_r1[s].uop.dst.areg);
      for (int r = 0; r < RENAME_WIDTH; r++) begin
        if (r2_valid_r[r] && r2_slot_r[r].thread == i_r1[s].thread && dst_writes(
                r2_dst[r], i_r1[s].fp_dst, i_r1[s].uop.dst.areg
            )) begin
          r1_old_preg[s] = r2_slot_r[r].preg;
        end
      end
    end
  end

  // R2 stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= '0;
    end else begin
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        r2_valid_r[s] <= i_r1[s].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    r2_slot_r     <= i_r1;
    r2_src_preg_r <= r1_src_preg;
    r2_old_preg_r <= r1_old_preg;
  end

  // kill by flush
  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      r2_dst[s].int_dst = r2_slot_r[s].int_dst;
      r2_dst[s].fp_dst  = r2_slot_r[s].fp_dst;
      r2_dst[s].areg    = r2_slot_r[s].uop.dst.areg;
      for (int a = 0; a < ARCH_REGS; a++) begin
        r2_int_writes[s][a] = dst_writes(r2_dst[s], 1'b0, areg_t'(a));
        r2_fp_writes[s][a]  = dst_writes(r2_dst[s], 1'b1, areg_t'(a));
      end
      r2_kill[s] = r2_valid_r[s] && i_flush[r2_slot_r[s].thread].valid;
      r2_live[s] = r2_valid_r[s] && !r2_kill[s];
    end
  end

  // intra-group bypass and DS slot
  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      ds_nxt[s]             = '0;
      ds_nxt[s].valid       = r2_live[s];
      ds_nxt[s].thread      = r2_slot_r[s].thread;
      ds_nxt[s].seq         = r2_slot_r[s].seq;
      ds_nxt[s].rob         = r2_slot_r[s].rob;
      ds_nxt[s].ftag        = r2_slot_r[s].uop.ftag;
      ds_nxt[s].uop_class   = r2_slot_r[s].uop.uop_class;
      ds_nxt[s].is_load     = r2_slot_r[s].is_load;
      ds_nxt[s].is_store    = r2_slot_r[s].is_store;
      ds_nxt[s].needs_sched = r2_slot_r[s].needs_sched;
      ds_nxt[s].takes_ckpt  = r2_slot_r[s].takes_ckpt;
      ds_nxt[s].ckpt        = r2_slot_r[s].ckpt;
      ds_nxt[s].exc         = r2_slot_r[s].uop.exc;
      ds_nxt[s].cause       = r2_slot_r[s].uop.cause;
      ds_nxt[s].payload     = r2_slot_r[s].uop.payload;

      for (int i = 0; i < NUM_SRCS; i++) begin
        preg_t src_preg;
        src_preg = r2_src_preg_r[s][i];
        for (int j = 0; j < s; j++) begin
          if (r2_valid_r[j] && r2_slot_r[j].thread == r2_slot_r[s].thread && dst_writes(
                  r2_dst[j], r2_slot_r[s].uop.src[i].fp, r2_slot_r[s].uop.src[i].areg
              )) begin
            src_preg = r2_slot_r[j].preg;
          end
        end
        ds_nxt[s].src_valid[i] = r2_slot_r[s].uop.src[i].valid;
        if (r2_slot_r[s].uop.src[i].valid &&
            (r2_slot_r[s].uop.src[i].fp || r2_slot_r[s].uop.src[i].areg != '0)) begin
          ds_nxt[s].src_tag[i].fp   = r2_slot_r[s].uop.src[i].fp;
          ds_nxt[s].src_tag[i].preg = src_preg;
        end
      end

      if (r2_slot_r[s].int_dst || r2_slot_r[s].fp_dst) begin
        ds_nxt[s].dst_valid    = 1'b1;
        ds_nxt[s].dst_areg     = r2_slot_r[s].uop.dst.areg;
        ds_nxt[s].dst_tag.fp   = r2_slot_r[s].fp_dst;
        ds_nxt[s].dst_tag.preg = r2_slot_r[s].preg;
        ds_nxt[s].old_preg     = r2_old_preg_r[s];
        for (int j = 0; j < s; j++) begin
          if (r2_valid_r[j] && r2_slot_r[j].thread == r2_slot_r[s].thread && dst_writes(
                  r2_dst[j], r2_slot_r[s].fp_dst, r2_slot_r[s].uop.dst.areg
              )) begin
            ds_nxt[s].old_preg = r2_slot_r[j].preg;
          end
        end
      end
    end
  end

  // DS stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_valid_r <= '0;
    end else begin
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        ds_valid_r[s] <= ds_nxt[s].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ds_slot_r <= ds_nxt;
  end

  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      o_ds[s]       = ds_slot_r[s];
      o_ds[s].valid = ds_valid_r[s] && !i_flush[ds_slot_r[s].thread].valid;
    end
  end

  // killed scheduler credits
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_ds_kill[t] = '0;
      if (i_flush[t].valid) begin
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          if (r2_valid_r[s] && r2_slot_r[s].thread == thread_t'(t) && r2_slot_r[s].needs_sched) begin
            o_ds_kill[t] = o_ds_kill[t] + 1'b1;
          end
          if (ds_valid_r[s] && ds_slot_r[s].thread == thread_t'(t) && ds_slot_r[s].needs_sched) begin
            o_ds_kill[t] = o_ds_kill[t] + 1'b1;
          end
        end
      end
    end
  end

  // snapshot chain, the maps after each slot
  // A group is at most two shares of consecutive slots, so each slot starts from the previous
  // slot's maps or, at the start of a share, from its thread's maps. Only two thread reads are
  // needed. The chain ignores the flush to keep it off this path: a killed slot still writes its
  // checkpoint, but the same flush frees that checkpoint, so the value is never read.
  always_comb begin
    thread_t second_thread;
    maps_t   first_base;
    maps_t   second_base;

    second_thread = r2_slot_r[0].thread;
    for (int s = RENAME_WIDTH - 1; s > 0; s--) begin
      if (r2_slot_r[s].second) second_thread = r2_slot_r[s].thread;
    end
    first_base  = spec_r[r2_slot_r[0].thread];
    second_base = spec_r[second_thread];

    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (s == 0) begin
        snap_maps[s] = first_base;
      end else if (r2_slot_r[s].second && !r2_slot_r[s-1].second) begin
        snap_maps[s] = second_base;
      end else begin
        snap_maps[s] = snap_maps[s-1];
      end

      for (int a = 0; a < ARCH_REGS; a++) begin
        if (r2_valid_r[s] && r2_int_writes[s][a]) snap_maps[s].int_map[a] = r2_slot_r[s].preg;
        if (r2_valid_r[s] && r2_fp_writes[s][a]) snap_maps[s].fp_map[a] = r2_slot_r[s].preg;
      end

      snap_en[s]  = r2_valid_r[s] && r2_slot_r[s].takes_ckpt;
      snap_idx[s] = r2_slot_r[s].ckpt;
    end
  end

  always_comb begin
    for (int p = 0; p < RESTORES_PER_CYCLE; p++) begin
      restore_idx[p] = i_restore[p].ckpt;
    end
  end

  gw_rat_ckpt #(
      .WIDTH (MAPS_W),
      .WRITES(RENAME_WIDTH),
      .READS (RESTORES_PER_CYCLE)
  ) u_ckpt (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (snap_en),
      .i_wr_idx (snap_idx),
      .i_wr_data(snap_maps),
      .i_rd_idx (restore_idx),
      .o_rd_data(restore_maps)
  );

  // restore port of each thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_restore[t]     = restore_maps[0];
      thread_restore_hit[t] = 1'b0;
      for (int p = 0; p < RESTORES_PER_CYCLE; p++) begin
        if (i_restore[p].valid && i_restore[p].thread == thread_t'(t)) begin
          thread_restore[t]     = restore_maps[p];
          thread_restore_hit[t] = 1'b1;
        end
      end
    end
  end

  // committed maps, youngest commit wins
  always_comb begin
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        cmt_fp_writes[c][a]  = i_commit[c].dst_fp && i_commit[c].dst_areg == areg_t'(a);
        cmt_int_writes[c][a] = !i_commit[c].dst_fp && a != 0 && i_commit[c].dst_areg == areg_t'(a);
      end
    end

    cmt_nxt = cmt_r;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_commit[c].valid && i_commit[c].dst_valid && i_commit[c].thread == thread_t'(t)) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            if (cmt_fp_writes[c][a]) cmt_nxt[t].fp_map[a] = i_commit[c].dst_preg;
            if (cmt_int_writes[c][a]) cmt_nxt[t].int_map[a] = i_commit[c].dst_preg;
          end
        end
      end
    end
  end

  // speculative maps, youngest slot wins, recovery last
  always_comb begin
    spec_nxt = spec_r;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (r2_live[s] && r2_slot_r[s].thread == thread_t'(t)) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            if (r2_int_writes[s][a]) spec_nxt[t].int_map[a] = r2_slot_r[s].preg;
            if (r2_fp_writes[s][a]) spec_nxt[t].fp_map[a] = r2_slot_r[s].preg;
          end
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_flush[t].valid) begin
        spec_nxt[t] = i_flush[t].full ? cmt_nxt[t] : thread_restore[t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        spec_r[t] <= reset_maps(t);
        cmt_r[t]  <= reset_maps(t);
      end
    end else begin
      spec_r <= spec_nxt;
      cmt_r  <= cmt_nxt;
    end
  end

  // committed ownership seen by the free list
  // Only the ownership assertions of gw_freelist read these vectors, so synthesis ties them off
  // instead of building a decoder per committed mapping.
`ifndef SYNTHESIS
  always_comb begin
    o_int_mapped            = '0;
    o_fp_mapped             = '0;
    o_int_mapped[ZERO_PREG] = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        if (a != 0) begin
          o_int_mapped[cmt_r[t].int_map[a]] = 1'b1;
        end
        o_fp_mapped[cmt_r[t].fp_map[a]] = 1'b1;
      end
    end
  end
`else
  assign o_int_mapped = '0;
  assign o_fp_mapped  = '0;
`endif

`ifndef SYNTHESIS
  logic                 r1_flushed;
  logic                 r2_shares_ok;
  logic                 r1_x0_dst;
  logic                 restore_missing;
  logic                 spec_x0_bad;
  logic                 cmt_dup;
  logic [INT_PREGS-1:0] int_seen;
  logic [ FP_PREGS-1:0] fp_seen;

  always_comb begin
    r1_flushed = 1'b0;
    r1_x0_dst  = 1'b0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      r1_flushed = r1_flushed || (i_r1[s].valid && i_flush[i_r1[s].thread].valid);
      r1_x0_dst  = r1_x0_dst || (i_r1[s].valid && i_r1[s].int_dst && i_r1[s].uop.dst.areg == '0);
    end

    // valid slots are a prefix, the second share follows the first on another thread
    r2_shares_ok = 1'b1;
    for (int s = 1; s < RENAME_WIDTH; s++) begin
      if (r2_valid_r[s]) begin
        r2_shares_ok = r2_shares_ok && r2_valid_r[s-1] && (r2_slot_r[s].second ?
            (r2_slot_r[s-1].second ? r2_slot_r[s].thread == r2_slot_r[s-1].thread :
                                     r2_slot_r[s].thread != r2_slot_r[s-1].thread) :
            (!r2_slot_r[s-1].second && r2_slot_r[s].thread == r2_slot_r[s-1].thread));
      end
    end

    restore_missing = 1'b0;
    spec_x0_bad     = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      restore_missing = restore_missing ||
          (i_flush[t].valid && !i_flush[t].full && !thread_restore_hit[t]);
      spec_x0_bad = spec_x0_bad || spec_r[t].int_map[0] != preg_t'(ZERO_PREG);
    end

    // every committed mapping but x0 names its own register
    cmt_dup = 1'b0;
    int_seen = '0;
    fp_seen = '0;
    int_seen[ZERO_PREG] = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        if (a != 0) begin
          cmt_dup = cmt_dup || int_seen[cmt_r[t].int_map[a]];
          int_seen[cmt_r[t].int_map[a]] = 1'b1;
        end
        cmt_dup = cmt_dup || fp_seen[cmt_r[t].fp_map[a]] ||
            (cmt_r[t].fp_map[a] >= preg_t'(FP_PREGS));
        fp_seen[cmt_r[t].fp_map[a]] = 1'b1;
      end
    end
  end

  a_r1_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !r1_flushed);

  a_r1_no_x0_dst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !r1_x0_dst);

  a_r2_shares :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r2_shares_ok);

  a_restore_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !restore_missing);

  a_spec_x0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !spec_x0_bad);

  a_cmt_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cmt_dup);
`endif

endmodule
