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
  ckpt_idx_t                                          low;
  ckpt_idx_t                                          high;
  logic                                               low_valid;
  logic                                               high_valid;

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
  // unused pre-selected entries stay in front, and the rest come from the lowest and highest free
  // entries outside the current pair, so the search never waits for the group
  always_comb begin
    logic      used_one;
    logic      used_two;
    logic      keep0_valid;
    logic      keep1_valid;
    ckpt_idx_t keep0;
    ckpt_idx_t keep1;

    candidate = ~kept;
    for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
      if (pre_valid_r[j]) begin
        candidate[pre_r[j]] = 1'b0;
      end
    end

    low       = '0;
    low_valid = 1'b0;
    for (int i = NUM_CHECKPOINTS - 1; i >= 0; i--) begin
      if (candidate[i]) begin
        low       = ckpt_idx_t'(i);
        low_valid = 1'b1;
      end
    end
    high = '0;
    for (int i = 0; i < NUM_CHECKPOINTS; i++) begin
      if (candidate[i]) begin
        high = ckpt_idx_t'(i);
      end
    end
    high_valid = low_valid && high != low;

    used_one   = i_wr_valid[0] && !i_wr_valid[1];
    used_two   = i_wr_valid[1];
    if (used_two) begin
      keep0_valid = 1'b0;
      keep0       = pre_r[0];
      keep1_valid = 1'b0;
      keep1       = pre_r[1];
    end else if (used_one) begin
      keep0_valid = pre_valid_r[1];
      keep0       = pre_r[1];
      keep1_valid = 1'b0;
      keep1       = pre_r[1];
    end else begin
      keep0_valid = pre_valid_r[0];
      keep0       = pre_r[0];
      keep1_valid = pre_valid_r[1];
      keep1       = pre_r[1];
    end

    if (keep0_valid) begin
      pre_valid_nxt[0] = 1'b1;
      pre_nxt[0]       = keep0;
    end else begin
      pre_valid_nxt[0] = low_valid;
      pre_nxt[0]       = low;
    end
    if (keep1_valid) begin
      pre_valid_nxt[1] = 1'b1;
      pre_nxt[1]       = keep1;
    end else if (keep0_valid) begin
      pre_valid_nxt[1] = low_valid;
      pre_nxt[1]       = low;
    end else begin
      pre_valid_nxt[1] = high_valid;
      pre_nxt[1]       = high;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      owner_r     <= '0;
      live_r      <= '0;
      pre_valid_r <= '1;
      pre_r[0]    <= '0;
      pre_r[1]    <= ckpt_idx_t'(NUM_CHECKPOINTS - 1);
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
    pre_valid_r[1] |-> pre_valid_r[0] && pre_r[0] != pre_r[1]);

  a_write_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[1] |-> i_wr_valid[0]);

  a_pre_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pre_valid_r[1] |-> $countones(
      ~valid_r
  ) == 32'(pre_valid_r[0]));
`endif

endmodule
