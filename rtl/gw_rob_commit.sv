module gw_rob_commit
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input seq_t [NUM_THREADS-1:0]                i_head_seq,
    input seq_t [NUM_THREADS-1:0]                i_seq_next,
    input logic [NUM_THREADS-1:0][ROB_BANKS-1:0] i_head_complete,
    input logic [NUM_THREADS-1:0][ROB_BANKS-1:0] i_head_exc,
    input logic [NUM_THREADS-1:0]                i_flush_pend,

    output logic    [COMMIT_WIDTH-1:0]                 o_take_valid,
    output thread_t [COMMIT_WIDTH-1:0]                 o_take_thread,
    output logic    [COMMIT_WIDTH-1:0][SLOT_IDX_W-1:0] o_take_offset,
    output logic    [ NUM_THREADS-1:0][SLOT_CNT_W-1:0] o_take_count,
    output logic    [ NUM_THREADS-1:0]                 o_trap
);

  typedef logic [SLOT_CNT_W-1:0] count_t;
  typedef logic [ROB_BANK_W-1:0] bank_t;

  seq_t    [NUM_THREADS-1:0]                   live;
  logic    [NUM_THREADS-1:0][COMMIT_WIDTH-1:0] ready;
  count_t  [NUM_THREADS-1:0]                   prefix;
  logic    [NUM_THREADS-1:0]                   eligible;

  thread_t                                     rr_r;
  thread_t                                     rr_nxt;
  logic                                        first_valid;
  thread_t                                     first;
  logic                                        second_valid;
  thread_t                                     second;
  count_t                                      first_take;
  count_t                                      second_take;
  count_t                                      second_room;

  // ready prefix per thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      live[t]   = i_seq_next[t] - i_head_seq[t];
      prefix[t] = '0;
      for (int i = 0; i < COMMIT_WIDTH; i++) begin
        bank_t bank;
        bank        = bank_t'(i_head_seq[t]) + bank_t'(i);
        ready[t][i] = (live[t] > seq_t'(i)) && i_head_complete[t][bank] && !i_head_exc[t][bank];
      end
      for (int i = COMMIT_WIDTH - 1; i >= 0; i--) begin
        if (!ready[t][i]) prefix[t] = count_t'(i);
      end
      if (&ready[t]) prefix[t] = count_t'(COMMIT_WIDTH);
      eligible[t] = ready[t][0] && !i_flush_pend[t];
    end
  end

  // precise trap at the head
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      bank_t bank;
      bank = bank_t'(i_head_seq[t]);
      o_trap[t] = (live[t] != '0) && i_head_complete[t][bank] && i_head_exc[t][bank] &&
          !i_flush_pend[t];
    end
  end

  // two threads round-robin
  always_comb begin
    first_valid  = 1'b0;
    first        = '0;
    second_valid = 1'b0;
    second       = '0;
    for (int k = 0; k < NUM_THREADS; k++) begin
      thread_t t;
      t = rr_r + thread_t'(k);
      if (eligible[t]) begin
        if (!first_valid) begin
          first_valid = 1'b1;
          first       = t;
        end else if (!second_valid) begin
          second_valid = 1'b1;
          second       = t;
        end
      end
    end

    first_take  = first_valid ? prefix[first] : '0;
    second_room = count_t'(COMMIT_WIDTH) - first_take;
    second_take = '0;
    if (second_valid) second_take = (prefix[second] < second_room) ? prefix[second] : second_room;

    rr_nxt = first_valid ? first + thread_t'(1) : rr_r;
  end

  // commit slots in program order per thread
  always_comb begin
    for (int j = 0; j < COMMIT_WIDTH; j++) begin
      o_take_valid[j]  = 1'b0;
      o_take_thread[j] = '0;
      o_take_offset[j] = '0;
      if (count_t'(j) < first_take) begin
        o_take_valid[j]  = 1'b1;
        o_take_thread[j] = first;
        o_take_offset[j] = SLOT_IDX_W'(j);
      end else if (count_t'(j) < first_take + second_take) begin
        o_take_valid[j]  = 1'b1;
        o_take_thread[j] = second;
        o_take_offset[j] = SLOT_IDX_W'(count_t'(j) - first_take);
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_take_count[t] = '0;
      if (first_valid && first == thread_t'(t)) o_take_count[t] = first_take;
      if (second_valid && second == thread_t'(t)) o_take_count[t] = second_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rr_r <= '0;
    else rr_r <= rr_nxt;
  end

`ifndef SYNTHESIS
  // rotation by wrap-around needs a power-of-two thread count
  initial assert (NUM_THREADS == (1 << THREAD_W));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    a_no_commit_in_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_pend[t] |-> o_take_count[t] == '0);
    a_trap_not_committed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trap[t] |-> o_take_count[t] == '0);
    a_take_within_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_t'(o_take_count[t]) <= live[t]);
  end

  for (genvar j = 1; j < COMMIT_WIDTH; j++) begin : g_slot_checks
    a_take_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take_valid[j] |-> o_take_valid[j-1]);
  end
  a_two_threads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(first_valid && second_valid && first == second));
`endif

endmodule
