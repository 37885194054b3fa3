module gw_capctl_cover
  import gw_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input csr_cfg_t                   i_cfg,
    input logic     [NUM_THREADS-1:0] i_park_active,
    input level_t   [NUM_THREADS-1:0] o_level
);

  localparam int HISTORY = 3;

  cap_mode_e                 mode_cfg;
  cap_mode_e                 mode_r;
  logic      [COUNTER_W-1:0] counter_r;
  logic      [COUNTER_W-1:0] length;
  logic                      epoch_end;
  logic                      mode_change;
  level_t                    bound_low;
  level_t                    bound_high;

  // The points read only the ports. The mode in force and the epoch counter are followed from
  // i_cfg as the unit description gives them, and levels are taken from o_level.
  assign mode_cfg = (i_cfg.mode == cap_mode_e'(2'd3)) ? CAP_MODE_THREAD : i_cfg.mode;
  assign bound_low = (i_cfg.low > i_cfg.high) ? i_cfg.high : i_cfg.low;
  assign bound_high = (i_cfg.low > i_cfg.high) ? i_cfg.low : i_cfg.high;
  assign length = (mode_r == CAP_MODE_THREAD && i_cfg.epoch != '0 && i_cfg.epoch < 3) ?
      COUNTER_W'(3) : i_cfg.epoch;
  assign epoch_end = i_cfg.epoch != '0 && counter_r + 1 >= length;
  assign mode_change = (i_cfg.epoch == '0 || epoch_end) && mode_cfg != mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r    <= mode_cfg;
      counter_r <= '0;
    end else begin
      if (mode_change) mode_r <= mode_cfg;
      counter_r <= (epoch_end || i_cfg.epoch == '0) ? '0 : counter_r + 1;
    end
  end

  // global evaluations, seen on o_level two cycles later
  logic global_eval;
  logic global_eval_d1_r;
  logic global_eval_d2_r;
  level_t before_r;
  level_t low_d1_r;
  level_t low_d2_r;
  level_t high_d1_r;
  level_t high_d2_r;
  logic global_moved;
  logic [1:0] holds_r;

  assign global_eval  = epoch_end && !mode_change && mode_r == CAP_MODE_GLOBAL;
  assign global_moved = o_level[0] != before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || mode_change) begin
      global_eval_d1_r <= 1'b0;
      global_eval_d2_r <= 1'b0;
      holds_r          <= '0;
    end else begin
      global_eval_d1_r <= global_eval;
      global_eval_d2_r <= global_eval_d1_r;
      if (global_eval_d2_r)
        holds_r <= global_moved ? '0 : (holds_r == 2'd3) ? holds_r : holds_r + 1;
    end
    before_r  <= o_level[0];
    low_d1_r  <= bound_low;
    low_d2_r  <= low_d1_r;
    high_d1_r <= bound_high;
    high_d2_r <= high_d1_r;
  end

  c_dr15_global_at_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    global_eval_d2_r && o_level[0] == high_d2_r && before_r != high_d2_r);
  c_dr15_global_at_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    global_eval_d2_r && o_level[0] == low_d2_r && before_r != low_d2_r);
  // a hold at a refusal and at least one grace epoch, then the step of the first epoch
  c_dr15_grace_ends :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    global_eval_d2_r && global_moved && holds_r >= 2'd2);

  // Per-thread levels are sampled in the last cycle of every epoch of four cycles or more,
  // when o_level shows the levels of that epoch. Two trial epochs never follow each other, so
  // a level seen in two epochs in a row is an accepted level, and a trial that moved a level
  // shows as a change that returns (refused) or stays (kept). A trial of several pairs also
  // returns between its pairs, which c_trial_refused counts as well.
  level_t [      NUM_THREADS-1:0] history_r      [HISTORY];
  logic   [$clog2(HISTORY+1)-1:0] samples_r;
  level_t                         start_low_r;
  level_t                         start_high_r;
  level_t                         start_level_r;
  logic                           thread_sample;
  logic                           same_bounds;
  logic                           trial_kept;
  logic                           trial_refused;
  logic                           thread_at_high;
  logic                           thread_at_low;

  assign thread_sample = epoch_end && mode_r == CAP_MODE_THREAD && length >= 4;
  assign same_bounds = bound_low == start_low_r && bound_high == start_high_r;
  assign trial_refused = samples_r >= 2 && history_r[0] != history_r[1] && o_level == history_r[1];
  assign trial_kept = samples_r >= 3 && history_r[0] != history_r[1] && o_level == history_r[0] &&
      history_r[2] != history_r[0];

  always_comb begin
    thread_at_high = 1'b0;
    thread_at_low  = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (o_level[t] == bound_high && history_r[0][t] == bound_high && start_level_r != bound_high)
        thread_at_high = 1'b1;
      if (o_level[t] == bound_low && history_r[0][t] == bound_low && start_level_r != bound_low)
        thread_at_low = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || mode_change) begin
      samples_r     <= '0;
      start_low_r   <= bound_low;
      start_high_r  <= bound_high;
      start_level_r <= i_cfg.init_level;
    end else if (epoch_end && !thread_sample) begin
      samples_r <= '0;
    end else if (thread_sample) begin
      samples_r <= (int'(samples_r) == HISTORY) ? samples_r : samples_r + 1;
      history_r[0] <= o_level;
      for (int h = 1; h < HISTORY; h++) history_r[h] <= history_r[h-1];
    end
  end

  // per-thread special cases
  logic [NUM_THREADS-1:0] park_r;
  logic                   cap_floor;
  logic                   level_outside;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) park_r <= '0;
    else park_r <= i_park_active;
  end

  always_comb begin
    cap_floor = 1'b0;
    level_outside = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++)
      if (int'(o_level[t]) * int'(i_cfg.ratio[r]) < 8) cap_floor = 1'b1;
      if (o_level[t] < bound_low || o_level[t] > bound_high) level_outside = 1'b1;
    end
  end

  c_cap_floor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cap_floor);
  c_park_change_thread_epoch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_r == CAP_MODE_THREAD && i_cfg.epoch != '0 && i_park_active != park_r);
  c_settle_raised :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) thread_sample && i_cfg.settle < 3);
  c_step_zero_outside :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    epoch_end && mode_r != CAP_MODE_FIXED && i_cfg.step == '0 && level_outside);

  c_trial_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) thread_sample && trial_kept);
  c_trial_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) thread_sample && trial_refused);
  c_dr15_thread_at_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    thread_sample && samples_r >= 1 && same_bounds && thread_at_high);
  c_dr15_thread_at_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    thread_sample && samples_r >= 1 && same_bounds && thread_at_low);

endmodule

bind gw_capctl gw_capctl_cover u_capctl_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_cfg),
    .i_park_active(i_park_active),
    .o_level      (o_level)
);
