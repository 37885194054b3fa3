module gw_acct_ckpt
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // allocation at the end of R1
    input logic    [MAX_CKPT_PER_CYCLE-1:0]            i_wr_valid,
    input thread_t [MAX_CKPT_PER_CYCLE-1:0]            i_wr_owner,
    input seq_t    [MAX_CKPT_PER_CYCLE-1:0]            i_wr_seq,
    input ftag_t   [MAX_CKPT_PER_CYCLE-1:0]            i_wr_ftag,
    input logic    [MAX_CKPT_PER_CYCLE-1:0][OCC_W-1:0] i_wr_int,
    input logic    [MAX_CKPT_PER_CYCLE-1:0][OCC_W-1:0] i_wr_fp,
    input logic    [MAX_CKPT_PER_CYCLE-1:0][OCC_W-1:0] i_wr_lq,
    input logic    [MAX_CKPT_PER_CYCLE-1:0][OCC_W-1:0] i_wr_sq,

    // frees
    input logic       [NUM_RESOLVE-1:0] i_resolve_valid,
    // the target is of no use to the table
    /* verilator lint_off UNUSEDSIGNAL */
    input resolve_t   [NUM_RESOLVE-1:0] i_resolve,
    /* verilator lint_on UNUSEDSIGNAL */
    input flush_ctl_t [NUM_THREADS-1:0] i_flush,

    // table
    output logic    [NUM_CHECKPOINTS-1:0] o_valid,
    output thread_t [NUM_CHECKPOINTS-1:0] o_owner,
    output seq_t    [NUM_CHECKPOINTS-1:0] o_seq,
    output ftag_t   [NUM_CHECKPOINTS-1:0] o_ftag,

    // next free entries
    output logic      [MAX_CKPT_PER_CYCLE-1:0] o_pre_valid,
    output ckpt_idx_t [MAX_CKPT_PER_CYCLE-1:0] o_pre,

    // pointers for a mispredict restore, read at i_flush[t].ckpt
    output seq_t [NUM_THREADS-1:0]            o_restore_seq_next,
    output logic [NUM_THREADS-1:0][OCC_W-1:0] o_restore_int,
    output logic [NUM_THREADS-1:0][OCC_W-1:0] o_restore_fp,
    output logic [NUM_THREADS-1:0][OCC_W-1:0] o_restore_lq,
    output logic [NUM_THREADS-1:0][OCC_W-1:0] o_restore_sq,

    // live checkpoints per thread
    output logic [NUM_THREADS-1:0][CKPT_CNT_W-1:0] o_live
);

  logic      [   NUM_CHECKPOINTS-1:0]                 valid_r;
  thread_t   [   NUM_CHECKPOINTS-1:0]                 owner_r;
  seq_t      [   NUM_CHECKPOINTS-1:0]                 seq_r;
  ftag_t     [   NUM_CHECKPOINTS-1:0]                 ftag_r;
  logic      [   NUM_CHECKPOINTS-1:0][     OCC_W-1:0] int_r;
  logic      [   NUM_CHECKPOINTS-1:0][     OCC_W-1:0] fp_r;
  logic      [   NUM_CHECKPOINTS-1:0][     OCC_W-1:0] lq_r;
  logic      [   NUM_CHECKPOINTS-1:0][     OCC_W-1:0] sq_r;
  logic      [       NUM_THREADS-1:0][CKPT_CNT_W-1:0] live_r;
  logic      [MAX_CKPT_PER_CYCLE-1:0]                 pre_valid_r;
  ckpt_idx_t [MAX_CKPT_PER_CYCLE-1:0]                 pre_r;

  logic      [   NUM_CHECKPOINTS-1:0]                 resolved;
  logic      [   NUM_CHECKPOINTS-1:0]                 squashed;
  logic      [   NUM_CHECKPOINTS-1:0]                 kept;
  logic      [   NUM_CHECKPOINTS-1:0]                 written;
  logic      [   NUM_CHECKPOINTS-1:0]                 candidate;
  logic      [       NUM_THREADS-1:0][CKPT_CNT_W-1:0] live_nxt;
  logic      [MAX_CKPT_PER_CYCLE-1:0]                 pre_valid_nxt;
  ckpt_idx_t [MAX_CKPT_PER_CYCLE-1:0]                 pre_nxt;
  logic      [MAX_CKPT_PER_CYCLE-1:0]                 fill_valid;
  ckpt_idx_t [MAX_CKPT_PER_CYCLE-1:0]                 fill;

  // frees
  always_comb begin
    for (int i = 0; i < NUM_CHECKPOINTS; i++) begin
      resolved[i] = 1'b0;
      for (int p = 0; p < NUM_RESOLVE; p++) begin
        if (i_resolve_valid[p] && !i_resolve[p].mispredict
            && i_resolve[p].ckpt == ckpt_idx_t'(i) && i_resolve[p].thread == owner_r[i]
            && i_resolve[p].seq == seq_r[i]) begin
          resolved[i] = 1'b1;
        end
      end

      squashed[i] = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_flush[t].valid && owner_r[i] == thread_t'(t)
            && (i_flush[t].full || i_flush[t].ckpt == ckpt_idx_t'(i)
                || seq_younger(
                seq_r[i], i_flush[t].seq
            ))) begin
          squashed[i] = 1'b1;
        end
      end

      kept[i]    = valid_r[i] && !resolved[i] && !squashed[i];
      written[i] = 1'b0;
      for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
        if (i_wr_valid[j] && pre_r[j] == ckpt_idx_t'(i)) begin
          written[i] = 1'b1;
        end
      end
    end
  end

  // live count, with the late writes added last
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      live_nxt[t] = '0;
      for (int i = 0; i < NUM_CHECKPOINTS; i++) begin
        live_nxt[t] = live_nxt[t] + CKPT_CNT_W'(kept[i] && owner_r[i] == thread_t'(t));
      end
      for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
        live_nxt[t] = live_nxt[t] + CKPT_CNT_W'(i_wr_valid[j] && i_wr_owner[j] == thread_t'(t));
      end
    end
  end

  // next pre-selection
  // Unused entries move to the front, and the rest are filled from the two lowest and the two
  // highest free entries outside the current set. The search never waits for this cycle's group.
  always_comb begin
    logic      [NUM_CHECKPOINTS-1:0] rest;
    logic      [     SLOT_CNT_W-1:0] used;
    logic      [     SLOT_CNT_W-1:0] kept_count;
    ckpt_idx_t [                1:0] low;
    ckpt_idx_t [                1:0] high;
    logic      [                1:0] low_valid;
    logic      [                1:0] high_valid;

    candidate = ~kept;
    for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
      if (pre_valid_r[j]) begin
        candidate[pre_r[j]] = 1'b0;
      end
    end

    // lowest two and highest two candidates
    rest = candidate;
    for (int n = 0; n < 2; n++) begin
      low[n]       = '0;
      low_valid[n] = 1'b0;
      for (int i = NUM_CHECKPOINTS - 1; i >= 0; i--) begin
        if (rest[i]) begin
          low[n]       = ckpt_idx_t'(i);
          low_valid[n] = 1'b1;
        end
      end
      if (low_valid[n]) rest[low[n]] = 1'b0;
    end
    rest = candidate;
    for (int n = 0; n < 2; n++) begin
      high[n]       = '0;
      high_valid[n] = 1'b0;
      for (int i = 0; i < NUM_CHECKPOINTS; i++) begin
        if (rest[i]) begin
          high[n]       = ckpt_idx_t'(i);
          high_valid[n] = 1'b1;
        end
      end
      if (high_valid[n]) rest[high[n]] = 1'b0;
    end

    // distinct fill order, valid up to the number of candidates
    fill[0]       = low[0];
    fill_valid[0] = low_valid[0];
    fill[1]       = high[0];
    fill_valid[1] = low_valid[1];
    fill[2]       = low[1];
    fill_valid[2] = low_valid[1] && high[0] != low[1];
    fill[3]       = high[1];
    fill_valid[3] = fill_valid[2] && high[1] != low[0] && high[1] != low[1];

    used          = '0;
    for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
      used = used + SLOT_CNT_W'(i_wr_valid[j]);
    end
    kept_count = '0;
    for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
      if (32'(used) + j < MAX_CKPT_PER_CYCLE && pre_valid_r[32'(used)+j]) begin
        kept_count = kept_count + 1'b1;
      end
    end

    for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
      pre_valid_nxt[j] = 1'b0;
      pre_nxt[j]       = '0;
      if (32'(used) + j < MAX_CKPT_PER_CYCLE && pre_valid_r[32'(used)+j]) begin
        pre_valid_nxt[j] = 1'b1;
        pre_nxt[j]       = pre_r[32'(used)+j];
      end else begin
        for (int n = 0; n < MAX_CKPT_PER_CYCLE; n++) begin
          if (32'(kept_count) + n == j) begin
            pre_valid_nxt[j] = fill_valid[n];
            pre_nxt[j]       = fill[n];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      owner_r <= '0;
      live_r  <= '0;
      for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
        pre_valid_r[j] <= j < NUM_CHECKPOINTS;
        pre_r[j]       <= ckpt_idx_t'(j);
      end
    end else begin
      valid_r     <= kept | written;
      live_r      <= live_nxt;
      pre_valid_r <= pre_valid_nxt;
      pre_r       <= pre_nxt;
      for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
        if (i_wr_valid[j]) begin
          owner_r[pre_r[j]] <= i_wr_owner[j];
        end
      end
    end
  end

  // checkpoint payload
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
      if (i_wr_valid[j]) begin
        seq_r[pre_r[j]]  <= i_wr_seq[j];
        ftag_r[pre_r[j]] <= i_wr_ftag[j];
        int_r[pre_r[j]]  <= i_wr_int[j];
        fp_r[pre_r[j]]   <= i_wr_fp[j];
        lq_r[pre_r[j]]   <= i_wr_lq[j];
        sq_r[pre_r[j]]   <= i_wr_sq[j];
      end
    end
  end

  // restore reads
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_restore_seq_next[t] = seq_r[i_flush[t].ckpt] + 1'b1;
      o_restore_int[t]      = int_r[i_flush[t].ckpt];
      o_restore_fp[t]       = fp_r[i_flush[t].ckpt];
      o_restore_lq[t]       = lq_r[i_flush[t].ckpt];
      o_restore_sq[t]       = sq_r[i_flush[t].ckpt];
    end
  end

  assign o_valid     = valid_r;
  assign o_owner     = owner_r;
  assign o_seq       = seq_r;
  assign o_ftag      = ftag_r;
  assign o_pre_valid = pre_valid_r;
  assign o_pre       = pre_r;
  assign o_live      = live_r;

`ifndef SYNTHESIS
  logic [NUM_THREADS-1:0][CKPT_CNT_W-1:0] owned;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      owned[t] = '0;
      for (int i = 0; i < NUM_CHECKPOINTS; i++) begin
        owned[t] = owned[t] + CKPT_CNT_W'(valid_r[i] && owner_r[i] == thread_t'(t));
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_live_is_owner_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[t] == owned[t]);
  end

  for (genvar j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin : g_pre
    a_pre_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_valid_r[j] |-> !valid_r[pre_r[j]]);

    a_write_pre_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[j] |-> pre_valid_r[j]);
  end

  a_pre_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pre_valid_r + 1'b1) & pre_valid_r) == '0);

  a_write_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_wr_valid + 1'b1) & i_wr_valid) == '0);

  // every free entry is offered, up to one per slot
  a_pre_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      pre_valid_r
  ) == (($countones(
      ~valid_r
  ) < MAX_CKPT_PER_CYCLE) ? $countones(
      ~valid_r
  ) : MAX_CKPT_PER_CYCLE));

  for (genvar j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin : g_pre_pair
    for (genvar n = j + 1; n < MAX_CKPT_PER_CYCLE; n++) begin : g_other
      a_pre_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pre_valid_r[n] |-> pre_r[j] != pre_r[n]);
    end
  end
`endif

endmodule
