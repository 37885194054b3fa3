module gw_rob_chain
  import gw_pkg::*;
(
    input logic i_clk,

    // rename group of two shares
    input logic      [  SLOT_CNT_W-1:0] i_share_first,
    input logic      [  SLOT_CNT_W-1:0] i_share_second,
    input thread_t                      i_thread_first,
    input logic      [RENAME_WIDTH-1:0] i_want_ckpt,
    input ckpt_idx_t [RENAME_WIDTH-1:0] i_ckpt,
    input logic      [RENAME_WIDTH-1:0] i_exc,

    // results and recovery
    input logic      [      NUM_PORTS-1:0] i_cmp_valid,
    input complete_t [      NUM_PORTS-1:0] i_cmp,
    input logic      [    NUM_THREADS-1:0] i_flush_pend,
    input logic      [    NUM_THREADS-1:0] i_full,
    input logic      [    NUM_THREADS-1:0] i_mispredict,
    input ckpt_idx_t [    NUM_THREADS-1:0] i_mispredict_ckpt,
    input logic      [NUM_CHECKPOINTS-1:0] i_resolve
);

  typedef logic [ROB_ROW_W-1:0] row_t;
  typedef logic [ROB_BANK_W-1:0] bank_t;

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  r1_slot_t   [   RENAME_WIDTH-1:0]                                        r1;
  r1_slot_t   [   RENAME_WIDTH-1:0]                                        r2_r;
  r1_slot_t   [   RENAME_WIDTH-1:0]                                        ds_r;
  ds_slot_t   [   RENAME_WIDTH-1:0]                                        ds;
  flush_ctl_t [    NUM_THREADS-1:0]                                        flush;
  seq_t       [    NUM_THREADS-1:0]                                        seq_next_r;
  logic       [      ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0]                pre_valid;
  logic       [      ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0] pre_row;
  commit_t    [   COMMIT_WIDTH-1:0]                                        commit;
  logic       [    NUM_THREADS-1:0]                                        flush_pend;

  // checkpoints of branches, freed by resolution or recovery
  logic       [NUM_CHECKPOINTS-1:0]                                        ckpt_valid_r;
  thread_t    [NUM_CHECKPOINTS-1:0]                                        ckpt_owner_r;
  seq_t       [NUM_CHECKPOINTS-1:0]                                        ckpt_seq_r;
  logic       [NUM_CHECKPOINTS-1:0]                                        ckpt_dispatched_r;

  gw_rob u_rob (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .o_pre_valid  (pre_valid),
      .o_pre_row    (pre_row),
      .i_r1         (r1),
      .i_seq_next   (seq_next_r),
      .i_ds         (ds),
      .i_cmp_valid  (i_cmp_valid),
      .i_cmp        (i_cmp),
      .i_late_valid ('0),
      .i_late       ('0),
      .i_miss       ('0),
      .o_commit     (commit),
      .o_trap_req   (),
      .o_head_missed(),
      .o_head_valid (),
      .o_head_seq   (),
      .o_head_ftag  (),
      .i_flush      (flush),
      .i_flush_pend (flush_pend)
  );

  function automatic seq_t span(seq_t from, seq_t to);
    return to - from;
  endfunction

  // a mispredict names a dispatched branch not yet committed
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ckpt_idx_t k;
      logic      branch_live;
      k = i_mispredict_ckpt[t];
      branch_live = ckpt_valid_r[k] && ckpt_dispatched_r[k] && ckpt_owner_r[k] == thread_t'(t) &&
          span(u_rob.head_seq_r[t], ckpt_seq_r[k]) < span(u_rob.head_seq_r[t], seq_next_r[t]);
      flush[t].valid = rst_n && (i_full[t] || (i_mispredict[t] && branch_live));
      flush[t].full = i_full[t];
      flush[t].seq = ckpt_seq_r[k];
      flush[t].ckpt = k;
    end
  end

  // a flush is always pending in its own cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) flush_pend[t] = i_flush_pend[t] || flush[t].valid;
  end

  // rename group on pre-selected rows, a thread's slots in consecutive sequence numbers
  always_comb begin
    logic [SLOT_CNT_W-1:0] first_n;
    logic [SLOT_CNT_W-1:0] second_n;
    logic [ROB_BANKS-1:0][1:0] offers_used;
    logic [NUM_CHECKPOINTS-1:0] ckpt_taken;
    logic stop;
    thread_t second_thread;

    second_thread = i_thread_first + 1'b1;
    first_n = (flush[i_thread_first].valid || i_share_first > SLOT_CNT_W'(RENAME_WIDTH)) ?
        '0 : i_share_first;
    second_n = (flush[second_thread].valid || i_share_second > SLOT_CNT_W'(RENAME_WIDTH) - first_n) ?
        '0 : i_share_second;
    offers_used = '0;
    ckpt_taken = '0;
    stop = !rst_n;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      thread_t t;
      seq_t seq;
      bank_t bank;
      logic [SLOT_CNT_W-1:0] rank;
      t = (SLOT_CNT_W'(s) < first_n) ? i_thread_first : second_thread;
      rank = (SLOT_CNT_W'(s) < first_n) ? SLOT_CNT_W'(s) : SLOT_CNT_W'(s) - first_n;
      seq = seq_next_r[t] + seq_t'(rank);
      bank = bank_t'(seq);
      r1[s] = '0;
      r1[s].thread = t;
      r1[s].second = SLOT_CNT_W'(s) >= first_n;
      r1[s].seq = seq;
      r1[s].uop.exc = i_exc[s];
      if (SLOT_CNT_W'(s) >= first_n + second_n || span(
              u_rob.head_seq_r[t], seq
          ) >= seq_t'(ROB_ENTRIES)) begin
        stop = 1'b1;
      end
      if (!stop && pre_valid[bank][0] && !offers_used[bank][0]) begin
        r1[s].valid = 1'b1;
        r1[s].rob = {pre_row[bank][0], bank};
        offers_used[bank][0] = 1'b1;
      end else if (!stop && pre_valid[bank][1] && !offers_used[bank][1]) begin
        r1[s].valid = 1'b1;
        r1[s].rob = {pre_row[bank][1], bank};
        offers_used[bank][1] = 1'b1;
      end else begin
        stop = 1'b1;
      end
      if (r1[s].valid && i_want_ckpt[s] && !ckpt_valid_r[i_ckpt[s]] && !ckpt_taken[i_ckpt[s]]) begin
        r1[s].takes_ckpt = 1'b1;
        r1[s].ckpt = i_ckpt[s];
        ckpt_taken[i_ckpt[s]] = 1'b1;
      end
    end
  end

  // R2 and DS, killed by a flush of their thread
  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      ds[s]        = '0;
      ds[s].valid  = ds_r[s].valid && !flush[ds_r[s].thread].valid;
      ds[s].thread = ds_r[s].thread;
      ds[s].seq    = ds_r[s].seq;
      ds[s].rob    = ds_r[s].rob;
      ds[s].exc    = ds_r[s].uop.exc;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      r2_r[s] <= r1[s];
      ds_r[s] <= r2_r[s];
    end
    if (!rst_n) begin
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        r2_r[s].valid <= 1'b0;
        ds_r[s].valid <= 1'b0;
      end
    end else begin
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        ds_r[s].valid <= r2_r[s].valid && !flush[r2_r[s].thread].valid;
      end
    end
  end

  // allocation pointers
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      seq_next_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        seq_t next;
        next = seq_next_r[t];
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          if (r1[s].valid && r1[s].thread == thread_t'(t)) next = next + 1'b1;
        end
        if (flush[t].valid && flush[t].full) next = u_rob.head_seq_nxt[t];
        else if (flush[t].valid) next = flush[t].seq + 1'b1;
        seq_next_r[t] <= next;
      end
    end
  end

  // checkpoint table
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ckpt_valid_r <= '0;
    end else begin
      for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
        thread_t t;
        t = ckpt_owner_r[k];
        if (i_resolve[k] || (flush[t].valid && (flush[t].full || flush[t].ckpt == ckpt_idx_t'(k) ||
                                                seq_younger(
                ckpt_seq_r[k], flush[t].seq
            )))) begin
          ckpt_valid_r[k] <= 1'b0;
        end
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          if (ds[s].valid && ds_r[s].takes_ckpt && ds_r[s].ckpt == ckpt_idx_t'(k)) begin
            ckpt_dispatched_r[k] <= 1'b1;
          end
          if (r1[s].valid && r1[s].takes_ckpt && r1[s].ckpt == ckpt_idx_t'(k)) begin
            ckpt_valid_r[k]      <= 1'b1;
            ckpt_owner_r[k]      <= r1[s].thread;
            ckpt_seq_r[k]        <= r1[s].seq;
            ckpt_dispatched_r[k] <= 1'b0;
          end
        end
      end
    end
  end

  // every row is free or on exactly one chain, each chain in age order ending at its tail
  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        seq_t live;
        live = span(u_rob.head_seq_r[t], seq_next_r[t]);
        assert (live <= seq_t'(ROB_ENTRIES));
        for (int b = 0; b < ROB_BANKS; b++) begin
          seq_t first;
          int length;
          int owned;
          row_t row;
          bank_t gap;
          gap    = bank_t'(b) - bank_t'(u_rob.head_seq_r[t]);
          first  = u_rob.head_seq_r[t] + seq_t'(gap);
          length = 0;
          for (int i = 0; i < ROB_ROWS; i++) begin
            if (span(u_rob.head_seq_r[t], first + seq_t'(ROB_BANKS * i)) < live) length = i + 1;
          end
          owned = 0;
          for (int r = 0; r < ROB_ROWS; r++) begin
            if (u_rob.valid_r[{row_t'(r), bank_t'(b)}] &&
                u_rob.entry_view[{row_t'(r), bank_t'(b)}].owner == thread_t'(t)) begin
              owned++;
            end
          end
          assert (owned == length);
          row = u_rob.head_r[t][b];
          for (int i = 0; i < ROB_ROWS; i++) begin
            if (i < length) begin
              assert (u_rob.valid_r[{row, bank_t'(b)}]);
              assert (u_rob.entry_view[{row, bank_t'(b)}].owner == thread_t'(t));
              assert (u_rob.entry_view[{row, bank_t'(b)}].seq == first + seq_t'(ROB_BANKS * i));
              if (i == length - 1) assert (row == u_rob.tail_r[t][b]);
              row = u_rob.entry_view[{row, bank_t'(b)}].link;
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (flush[0].valid && !flush[0].full && commit[0].valid && commit[0].thread == thread_t'(0));
      cover (u_rob.valid_r == '1);
      cover (flush[1].valid && flush[1].full && r1[0].valid);
    end
  end

endmodule
