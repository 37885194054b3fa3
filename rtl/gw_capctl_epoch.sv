module gw_capctl_epoch
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // the shared configuration also carries fields of other units
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input commit_t  [COMMIT_WIDTH-1:0] i_commit,
    input logic     [ NUM_THREADS-1:0] i_park_active,
    input logic                        i_thread_mode,
    input logic                        i_trial_epoch,
    input logic                        i_restart,
    input logic                        i_clear_ref,
    input logic                        i_clear_trial,

    output logic                                  o_adapt_on,
    output logic                                  o_epoch_end,
    output logic [  COUNTER_W-1:0]                o_epoch_total,
    output logic [NUM_THREADS-1:0][COUNTER_W-1:0] o_ref_sum,
    output logic [  COUNTER_W-1:0]                o_ref_total,
    output logic [NUM_THREADS-1:0][COUNTER_W-1:0] o_trial_sum,
    output logic [  COUNTER_W-1:0]                o_trial_total,
    output logic                                  o_record
);

  localparam int COMMIT_CNT_W = $clog2(COMMIT_WIDTH + 1);

  // the per-thread evaluation needs three cycles before the next epoch end
  localparam logic [COUNTER_W-1:0] THREAD_EPOCH_MIN = COUNTER_W'(3);

  // new per-thread levels reach the caps in cycle 3 of the epoch
  localparam logic [COUNTER_W-1:0] THREAD_SETTLE_MIN = COUNTER_W'(3);

  // committed micro-ops this cycle
  logic [COMMIT_CNT_W-1:0]                   commit_count;
  logic [ NUM_THREADS-1:0][COMMIT_CNT_W-1:0] commit_thread_count;

  always_comb begin
    commit_count = '0;
    commit_thread_count = '0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit_count += COMMIT_CNT_W'(i_commit[c].valid);
      for (int t = 0; t < NUM_THREADS; t++) begin
        commit_thread_count[t] += COMMIT_CNT_W'(i_commit[c].valid && i_commit[c].thread == thread_t'(t));
      end
    end
  end

  // epoch timing
  logic [COUNTER_W-1:0] epoch_cycles_r;
  logic [COUNTER_W-1:0] epoch_cycles_nxt;
  logic [COUNTER_W-1:0] epoch_length;
  logic [COUNTER_W-1:0] settle_length;
  logic                 adapt_on;
  logic                 epoch_end;
  logic                 counting;

  always_comb begin
    epoch_length  = i_cfg.epoch;
    settle_length = i_cfg.settle;
    if (i_thread_mode && i_cfg.epoch < THREAD_EPOCH_MIN) begin
      epoch_length = THREAD_EPOCH_MIN;
    end
    if (i_thread_mode && i_cfg.settle < THREAD_SETTLE_MIN) begin
      settle_length = THREAD_SETTLE_MIN;
    end
  end

  assign adapt_on  = i_cfg.epoch != '0;
  assign epoch_end = adapt_on && (epoch_cycles_r >= epoch_length - 1'b1);
  assign counting  = epoch_cycles_r >= settle_length;

  always_comb begin
    epoch_cycles_nxt = epoch_cycles_r + 1'b1;
    if (!adapt_on || epoch_end) begin
      epoch_cycles_nxt = '0;
    end
  end

  // sums saturate rather than wrap
  function automatic logic [COUNTER_W-1:0] add_saturate(logic [COUNTER_W-1:0] count,
                                                        logic [COMMIT_CNT_W-1:0] add);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + (COUNTER_W + 1)'(add);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  // Sums run on across the epochs of a trial, so the per-thread evaluation finds them complete in
  // the last cycle of an epoch with no adder after it. Per-thread mode keeps the final values for
  // its evaluation, which clears them, and the other modes restart them every epoch.
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] ref_sum_r;
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] ref_sum_nxt;
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] trial_sum_r;
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] trial_sum_nxt;
  logic [  COUNTER_W-1:0]                ref_total_r;
  logic [  COUNTER_W-1:0]                ref_total_nxt;
  logic [  COUNTER_W-1:0]                ref_total_final;
  logic [  COUNTER_W-1:0]                trial_total_r;
  logic [  COUNTER_W-1:0]                trial_total_nxt;
  logic                                  count_ref;
  logic                                  count_trial;
  logic                                  clear_window;

  assign count_ref    = counting && !i_trial_epoch;
  assign count_trial  = counting && i_trial_epoch;
  assign clear_window = !adapt_on || i_restart || (epoch_end && !i_thread_mode);

  always_comb begin
    ref_total_final = count_ref ? add_saturate(ref_total_r, commit_count) : ref_total_r;
    ref_total_nxt   = ref_total_final;
    trial_total_nxt = count_trial ? add_saturate(trial_total_r, commit_count) : trial_total_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      ref_sum_nxt[t] = count_ref ? add_saturate(ref_sum_r[t], commit_thread_count[t]) :
          ref_sum_r[t];
      trial_sum_nxt[t] = count_trial ? add_saturate(trial_sum_r[t], commit_thread_count[t]) :
          trial_sum_r[t];
    end
    if (clear_window || i_clear_ref) begin
      ref_sum_nxt   = '0;
      ref_total_nxt = '0;
    end
    if (clear_window || i_clear_trial) begin
      trial_sum_nxt   = '0;
      trial_total_nxt = '0;
    end
  end

  // park and settings changes of the epoch, this cycle included
  logic   [NUM_THREADS-1:0] park_prev_r;
  logic   [  COUNTER_W-1:0] epoch_prev_r;
  logic   [  COUNTER_W-1:0] settle_prev_r;
  level_t                   low_prev_r;
  level_t                   high_prev_r;
  logic                     settings_changed;
  logic                     record_r;
  logic                     record_nxt;
  logic                     record_final;

  // Settings are compared only while EPOCH was non-zero in the cycle before, so the first cycle
  // after reset or after EPOCH 0 sets no record. The epoch that starts there runs wholly at the
  // new values.
  assign settings_changed = epoch_prev_r != '0 && (i_cfg.epoch != epoch_prev_r
                            || i_cfg.settle != settle_prev_r || i_cfg.low != low_prev_r
                            || i_cfg.high != high_prev_r);

  always_comb begin
    record_final = record_r || settings_changed || i_park_active != park_prev_r;
    record_nxt   = record_final;
    if (!adapt_on || epoch_end) begin
      record_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    settle_prev_r <= i_cfg.settle;
    low_prev_r    <= i_cfg.low;
    high_prev_r   <= i_cfg.high;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_cycles_r <= '0;
      ref_sum_r      <= '0;
      ref_total_r    <= '0;
      trial_sum_r    <= '0;
      trial_total_r  <= '0;
      park_prev_r    <= '0;
      epoch_prev_r   <= '0;
      record_r       <= 1'b0;
    end else begin
      epoch_cycles_r <= epoch_cycles_nxt;
      ref_sum_r      <= ref_sum_nxt;
      ref_total_r    <= ref_total_nxt;
      trial_sum_r    <= trial_sum_nxt;
      trial_total_r  <= trial_total_nxt;
      park_prev_r    <= i_park_active;
      epoch_prev_r   <= i_cfg.epoch;
      record_r       <= record_nxt;
    end
  end

  assign o_adapt_on    = adapt_on;
  assign o_epoch_end   = epoch_end;
  assign o_epoch_total = ref_total_final;
  assign o_ref_sum     = ref_sum_r;
  assign o_ref_total   = ref_total_r;
  assign o_trial_sum   = trial_sum_r;
  assign o_trial_total = trial_total_r;
  assign o_record      = record_final;

`ifndef SYNTHESIS
  // per-thread mode never counts in the cycles its evaluation clears the sums
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_clear_ref || i_clear_trial) |-> !counting);
`endif

endmodule
