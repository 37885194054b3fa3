module gw_ckpt_hold
  import gw_pkg::*;
#(
    parameter int WINDOW = ROB_ENTRIES
) (
    input logic i_clk,

    // branches renamed this cycle, one free slot choice per checkpoint slot
    input logic    [MAX_CKPT_PER_CYCLE-1:0]      i_take,
    input thread_t [MAX_CKPT_PER_CYCLE-1:0]      i_take_thread,
    input logic    [MAX_CKPT_PER_CYCLE-1:0][1:0] i_take_gap,
    input logic    [       NUM_THREADS-1:0][2:0] i_rename_more,

    // resolution, recovery and commit
    input logic      [NUM_RESOLVE-1:0]      i_resolve,
    input ckpt_idx_t [NUM_RESOLVE-1:0]      i_resolve_ckpt,
    input logic      [NUM_RESOLVE-1:0]      i_resolve_mispredict,
    input logic      [NUM_THREADS-1:0]      i_full,
    input logic      [NUM_THREADS-1:0]      i_mispredict,
    input ckpt_idx_t [NUM_THREADS-1:0]      i_mispredict_ckpt,
    input logic      [NUM_THREADS-1:0][2:0] i_commit
);

  logic rst_n;

  gw_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  // in-flight branches as the harness sees them, indexed by the checkpoint they were given
  logic       [   NUM_CHECKPOINTS-1:0] live_r;
  thread_t    [   NUM_CHECKPOINTS-1:0] live_thread_r;
  seq_t       [   NUM_CHECKPOINTS-1:0] live_seq_r;
  seq_t       [       NUM_THREADS-1:0] head_r;
  seq_t       [       NUM_THREADS-1:0] next_r;

  logic       [MAX_CKPT_PER_CYCLE-1:0] wr_valid;
  thread_t    [MAX_CKPT_PER_CYCLE-1:0] wr_owner;
  seq_t       [MAX_CKPT_PER_CYCLE-1:0] wr_seq;
  logic       [       NUM_RESOLVE-1:0] res_valid;
  resolve_t   [       NUM_RESOLVE-1:0] res;
  flush_ctl_t [       NUM_THREADS-1:0] flush;
  logic       [   NUM_CHECKPOINTS-1:0] valid;
  thread_t    [   NUM_CHECKPOINTS-1:0] owner;
  seq_t       [   NUM_CHECKPOINTS-1:0] seq;
  logic       [MAX_CKPT_PER_CYCLE-1:0] pre_valid;
  ckpt_idx_t  [MAX_CKPT_PER_CYCLE-1:0] pre;
  seq_t       [       NUM_THREADS-1:0] head_nxt;
  seq_t       [       NUM_THREADS-1:0] next_nxt;

  gw_acct_ckpt u_ckpt (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_wr_valid        (wr_valid),
      .i_wr_owner        (wr_owner),
      .i_wr_seq          (wr_seq),
      .i_wr_ftag         ('0),
      .i_wr_int          ('0),
      .i_wr_fp           ('0),
      .i_wr_lq           ('0),
      .i_wr_sq           ('0),
      .i_resolve_valid   (res_valid),
      .i_resolve         (res),
      .i_flush           (flush),
      .o_valid           (valid),
      .o_owner           (owner),
      .o_seq             (seq),
      .o_ftag            (),
      .o_pre_valid       (pre_valid),
      .o_pre             (pre),
      .o_restore_seq_next(),
      .o_restore_int     (),
      .o_restore_fp      (),
      .o_restore_lq      (),
      .o_restore_sq      (),
      .o_live            ()
  );

  function automatic seq_t span(seq_t from, seq_t to);
    return to - from;
  endfunction

  // recovery of branches still in flight
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ckpt_idx_t k;
      k = i_mispredict_ckpt[t];
      flush[t].valid = rst_n && (i_full[t] ||
          (i_mispredict[t] && live_r[k] && live_thread_r[k] == thread_t'(t)));
      flush[t].full = i_full[t];
      flush[t].seq = live_seq_r[k];
      flush[t].ckpt = k;
    end
  end

  // correct resolutions name a live branch, mispredicts only report
  always_comb begin
    for (int p = 0; p < NUM_RESOLVE; p++) begin
      ckpt_idx_t k;
      k                 = i_resolve_ckpt[p];
      res_valid[p]      = rst_n && i_resolve[p] && live_r[k];
      res[p]            = '0;
      res[p].thread     = live_thread_r[k];
      res[p].seq        = live_seq_r[k];
      res[p].ckpt       = k;
      res[p].mispredict = i_resolve_mispredict[p];
    end
  end

  // commit stops at the oldest branch still in flight
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      seq_t limit;
      limit = span(head_r[t], next_r[t]);
      for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
        if (live_r[k] && live_thread_r[k] == thread_t'(t) && span(
                head_r[t], live_seq_r[k]
            ) < limit) begin
          limit = span(head_r[t], live_seq_r[k]);
        end
      end
      head_nxt[t] = head_r[t] + ((seq_t'(i_commit[t]) < limit) ? seq_t'(i_commit[t]) : limit);
    end
  end

  // branches taken at the end of R1, at most two threads and never a flushing one
  always_comb begin
    seq_t [NUM_THREADS-1:0] cursor;
    logic second;
    for (int t = 0; t < NUM_THREADS; t++) cursor[t] = next_r[t];
    second = 1'b0;
    for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
      thread_t t;
      seq_t    at;
      t = i_take_thread[j];
      at = cursor[t] + seq_t'(i_take_gap[j]);
      wr_valid[j] = rst_n && i_take[j] && pre_valid[j] && !flush[t].valid &&
          (j == 0 || wr_valid[j-1]) && span(head_r[t], at) < seq_t'(WINDOW);
      wr_owner[j] = t;
      wr_seq[j] = at;
      if (wr_valid[j]) cursor[t] = at + 1'b1;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      seq_t more;
      more = cursor[t] + seq_t'(i_rename_more[t]);
      if (span(head_r[t], more) > seq_t'(WINDOW)) more = cursor[t];
      if (flush[t].valid && flush[t].full) next_nxt[t] = head_nxt[t];
      else if (flush[t].valid) next_nxt[t] = flush[t].seq + 1'b1;
      else next_nxt[t] = more;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      live_r <= '0;
      head_r <= '0;
      next_r <= '0;
    end else begin
      head_r <= head_nxt;
      next_r <= next_nxt;
      for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
        thread_t t;
        t = live_thread_r[k];
        for (int p = 0; p < NUM_RESOLVE; p++) begin
          if (res_valid[p] && !res[p].mispredict && res[p].ckpt == ckpt_idx_t'(k))
            live_r[k] <= 1'b0;
        end
        if (flush[t].valid && (flush[t].full || flush[t].ckpt == ckpt_idx_t'(k) || seq_younger(
                live_seq_r[k], flush[t].seq
            ))) begin
          live_r[k] <= 1'b0;
        end
      end
      for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
        if (wr_valid[j]) begin
          live_r[pre[j]]        <= 1'b1;
          live_thread_r[pre[j]] <= wr_owner[j];
          live_seq_r[pre[j]]    <= wr_seq[j];
        end
      end
    end
  end

  // every checkpoint is free or held by the one branch in flight it was given to
  always_comb begin
    if (rst_n) begin
      for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
        assert (!wr_valid[j] || !live_r[pre[j]]);
      end
      for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
        assert (valid[k] == live_r[k]);
        assert (!live_r[k] || (owner[k] == live_thread_r[k] && seq[k] == live_seq_r[k]));
        assert (!live_r[k] || span(
            head_r[live_thread_r[k]], live_seq_r[k]
        ) < span(
            head_r[live_thread_r[k]], next_r[live_thread_r[k]]
        ));
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        assert (span(head_r[t], next_r[t]) <= seq_t'(WINDOW));
      end

      // offers are free, distinct and a prefix, and no two live branches share a number
      for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
        assert (!pre_valid[j] || (!valid[pre[j]] && (j == 0 || pre_valid[j-1])));
        for (int n = 0; n < j; n++) assert (!pre_valid[j] || pre[n] != pre[j]);
      end
      for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
        for (int m = 0; m < k; m++) begin
          assert (!live_r[k] || !live_r[m] || live_thread_r[k] != live_thread_r[m] ||
                  live_seq_r[k] != live_seq_r[m]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (valid == '1);
      cover (flush[0].valid && !flush[0].full && valid[0] && owner[0] == thread_t'(0));
      cover (res_valid == '1 && flush[1].valid);
    end
  end

endmodule
