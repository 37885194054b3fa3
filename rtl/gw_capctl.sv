module gw_capctl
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

    output level_t [NUM_THREADS-1:0]              o_level,
    output cap_t   [NUM_THREADS-1:0][NUM_RES-1:0] o_cap,
    output cap_t   [    NUM_RES-1:0]              o_miss_cap
);

  localparam int PRODUCT_W = LEVEL_W + RATIO_W;
  localparam int COMMIT_CNT_W = $clog2(COMMIT_WIDTH + 1);

  typedef enum logic {
    DIR_DOWN = 1'b0,
    DIR_UP   = 1'b1
  } dir_e;

  // bounds after the swap rule
  level_t bound_low;
  level_t bound_high;

  always_comb begin
    if (i_cfg.low > i_cfg.high) begin
      bound_low  = i_cfg.high;
      bound_high = i_cfg.low;
    end else begin
      bound_low  = i_cfg.low;
      bound_high = i_cfg.high;
    end
  end

  // one step of the climber, clamped to the bounds and turned at them
  function automatic logic [LEVEL_W:0] step_level(level_t level, dir_e dir, level_t step,
                                                  level_t low, level_t high);
    logic [LEVEL_W:0] target;
    if (step == '0) begin
      return {dir, level};
    end
    if (dir == DIR_UP) begin
      target = {1'b0, level} + {1'b0, step};
    end else if (level > step) begin
      target = {1'b0, level} - {1'b0, step};
    end else begin
      target = '0;
    end
    if (target >= {1'b0, high}) begin
      return {DIR_DOWN, high};
    end
    if (target <= {1'b0, low}) begin
      return {DIR_UP, low};
    end
    return {dir, target[LEVEL_W-1:0]};
  endfunction

  // committed micro-ops this cycle
  logic [COMMIT_CNT_W-1:0] commit_count;

  always_comb begin
    commit_count = '0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit_count += COMMIT_CNT_W'(i_commit[c].valid);
    end
  end

  // epoch timing
  logic [COUNTER_W-1:0] epoch_cycles_r;
  logic [COUNTER_W-1:0] epoch_cycles_nxt;
  logic [COUNTER_W-1:0] epoch_commits_r;
  logic [COUNTER_W-1:0] epoch_commits_nxt;
  logic                 epoch_end;
  logic                 adapt_on;

  assign adapt_on  = i_cfg.epoch != '0;
  assign epoch_end = adapt_on && (epoch_cycles_r >= i_cfg.epoch - 1'b1);

  always_comb begin
    epoch_cycles_nxt  = epoch_cycles_r + 1'b1;
    epoch_commits_nxt = epoch_commits_r + COUNTER_W'(commit_count);
    if (!adapt_on || epoch_end) begin
      epoch_cycles_nxt  = '0;
      epoch_commits_nxt = '0;
    end
  end

  // the epoch's total, including this cycle's commits
  logic [COUNTER_W-1:0] epoch_total;
  assign epoch_total = epoch_commits_r + COUNTER_W'(commit_count);

  // climber state
  cap_mode_e                                mode_r;
  cap_mode_e                                mode_nxt;
  cap_mode_e                                mode_req;
  level_t    [NUM_THREADS-1:0]              level_r;
  level_t    [NUM_THREADS-1:0]              level_nxt;
  dir_e      [NUM_THREADS-1:0]              dir_r;
  dir_e      [NUM_THREADS-1:0]              dir_nxt;
  logic      [NUM_THREADS-1:0][GRACE_W-1:0] grace_r;
  logic      [NUM_THREADS-1:0][GRACE_W-1:0] grace_nxt;
  logic      [  COUNTER_W-1:0]              stored_r;
  logic      [  COUNTER_W-1:0]              stored_nxt;
  logic                                     first_r;
  logic                                     first_nxt;
  logic                                     trial_valid_r;
  logic                                     trial_valid_nxt;
  thread_t                                  trial_thread_r;
  thread_t                                  trial_thread_nxt;
  level_t                                   trial_level_r;
  level_t                                   trial_level_nxt;
  dir_e                                     trial_dir_r;
  dir_e                                     trial_dir_nxt;
  thread_t                                  turn_r;
  thread_t                                  turn_nxt;

  // mode 3 is per-thread
  assign mode_req = (i_cfg.mode == CAP_MODE_FIXED || i_cfg.mode == CAP_MODE_GLOBAL) ?
                    i_cfg.mode : CAP_MODE_THREAD;

  logic improved;
  assign improved = {1'b0, epoch_total} > ({1'b0, stored_r} + {1'b0, i_cfg.threshold});

  // outcome of this epoch's trial
  logic    [NUM_THREADS-1:0][GRACE_W-1:0] grace_after_eval;
  dir_e    [NUM_THREADS-1:0]              dir_after_eval;
  level_t  [NUM_THREADS-1:0]              level_after_eval;
  logic                                   trial_accept;

  // next trial: first thread from the turn pointer that is unparked and out of grace
  logic    [NUM_THREADS-1:0]              candidate;
  logic                                   pick_valid;
  thread_t                                pick_thread;
  logic    [NUM_THREADS-1:0]              passed;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      candidate[t] = !i_park_active[t] && (grace_after_eval[t] == '0);
    end
    pick_valid  = 1'b0;
    pick_thread = '0;
    passed      = '0;
    for (int offset = 0; offset < NUM_THREADS; offset++) begin
      thread_t index;
      index = thread_t'((int'(turn_r) + offset) % NUM_THREADS);
      if (!pick_valid) begin
        if (candidate[index]) begin
          pick_valid  = 1'b1;
          pick_thread = index;
        end else begin
          passed[index] = 1'b1;
        end
      end
    end
  end


  assign trial_accept = trial_valid_r && (first_r || improved);

  always_comb begin
    grace_after_eval = grace_r;
    dir_after_eval   = dir_r;
    level_after_eval = level_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (trial_valid_r && trial_thread_r == thread_t'(t)) begin
        if (trial_accept) begin
          level_after_eval[t] = trial_level_r;
          dir_after_eval[t]   = trial_dir_r;
        end else begin
          dir_after_eval[t]   = (dir_r[t] == DIR_UP) ? DIR_DOWN : DIR_UP;
          grace_after_eval[t] = i_cfg.grace;
        end
      end
    end
  end

  // trial level of the picked thread
  logic [LEVEL_W:0] pick_step;
  assign pick_step = step_level(
      level_after_eval[pick_thread], dir_after_eval[pick_thread], i_cfg.step, bound_low, bound_high
  );

  // global climber step
  logic [LEVEL_W:0] global_step;
  assign global_step = step_level(level_r[0], dir_r[0], i_cfg.step, bound_low, bound_high);

  always_comb begin
    mode_nxt         = mode_r;
    level_nxt        = level_r;
    dir_nxt          = dir_r;
    grace_nxt        = grace_r;
    stored_nxt       = stored_r;
    first_nxt        = first_r;
    trial_valid_nxt  = trial_valid_r;
    trial_thread_nxt = trial_thread_r;
    trial_level_nxt  = trial_level_r;
    trial_dir_nxt    = trial_dir_r;
    turn_nxt         = turn_r;

    // a mode change waits for the epoch end, or applies at once with adaptation off
    if ((epoch_end || !adapt_on) && mode_req != mode_r) begin
      mode_nxt        = mode_req;
      first_nxt       = 1'b1;
      trial_valid_nxt = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        level_nxt[t] = i_cfg.init_level;
        dir_nxt[t]   = DIR_UP;
        grace_nxt[t] = '0;
      end
    end else if (epoch_end) begin
      case (mode_r)
        CAP_MODE_GLOBAL: begin
          if (grace_r[0] != '0) begin
            grace_nxt[0] = grace_r[0] - 1'b1;
            first_nxt    = grace_r[0] == GRACE_W'(1);
          end else if (first_r || improved) begin
            stored_nxt = epoch_total;
            first_nxt  = 1'b0;
            for (int t = 0; t < NUM_THREADS; t++) begin
              level_nxt[t] = global_step[LEVEL_W-1:0];
              dir_nxt[t]   = dir_e'(global_step[LEVEL_W]);
            end
          end else begin
            grace_nxt[0] = i_cfg.grace;
            first_nxt    = i_cfg.grace == '0;
          end
        end

        CAP_MODE_THREAD: begin
          level_nxt = level_after_eval;
          dir_nxt   = dir_after_eval;
          if (trial_accept || !trial_valid_r) begin
            stored_nxt = epoch_total;
            first_nxt  = 1'b0;
          end

          // every thread passed over in grace has sat out one turn
          for (int t = 0; t < NUM_THREADS; t++) begin
            grace_nxt[t] = grace_after_eval[t];
            if (passed[t] && !i_park_active[t] && grace_after_eval[t] != '0) begin
              grace_nxt[t] = grace_after_eval[t] - 1'b1;
            end
          end

          trial_valid_nxt  = pick_valid;
          trial_thread_nxt = pick_thread;
          trial_level_nxt  = pick_step[LEVEL_W-1:0];
          trial_dir_nxt    = dir_e'(pick_step[LEVEL_W]);
          if (pick_valid) begin
            turn_nxt = thread_t'((int'(pick_thread) + 1) % NUM_THREADS);
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_cycles_r  <= '0;
      epoch_commits_r <= '0;
      mode_r          <= CAP_MODE_THREAD;
      stored_r        <= '0;
      first_r         <= 1'b1;
      trial_valid_r   <= 1'b0;
      trial_thread_r  <= '0;
      trial_level_r   <= '0;
      trial_dir_r     <= DIR_UP;
      turn_r          <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        level_r[t] <= CFG_RESET.init_level;
        dir_r[t]   <= DIR_UP;
        grace_r[t] <= '0;
      end
    end else begin
      epoch_cycles_r  <= epoch_cycles_nxt;
      epoch_commits_r <= epoch_commits_nxt;
      mode_r          <= mode_nxt;
      level_r         <= level_nxt;
      dir_r           <= dir_nxt;
      grace_r         <= grace_nxt;
      stored_r        <= stored_nxt;
      first_r         <= first_nxt;
      trial_valid_r   <= trial_valid_nxt;
      trial_thread_r  <= trial_thread_nxt;
      trial_level_r   <= trial_level_nxt;
      trial_dir_r     <= trial_dir_nxt;
      turn_r          <= turn_nxt;
    end
  end

  // level in force per thread
  level_t [NUM_THREADS-1:0] level_now;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      case (mode_r)
        CAP_MODE_FIXED:  level_now[t] = i_cfg.fixed_level[t];
        CAP_MODE_GLOBAL: level_now[t] = level_r[0];
        default: begin
          level_now[t] = level_r[t];
          if (trial_valid_r && trial_thread_r == thread_t'(t)) begin
            level_now[t] = trial_level_r;
          end
        end
      endcase
    end
  end

  // caps are level times ratio in eighths, limited to the structure size
  function automatic cap_t scale(level_t level, logic [RATIO_W-1:0] ratio, cap_t size);
    logic [PRODUCT_W-1:0] product;
    logic [PRODUCT_W-1:0] scaled;
    product = PRODUCT_W'(level) * PRODUCT_W'(ratio);
    scaled  = product >> 3;
    if (scaled > PRODUCT_W'(size)) begin
      return size;
    end
    return cap_t'(scaled);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_level <= {NUM_THREADS{CFG_RESET.init_level}};
      for (int r = 0; r < NUM_RES; r++) begin
        o_miss_cap[r] <= scale(CFG_RESET.miss_level, CFG_RESET.ratio[r], cap_t'(RES_SIZE[r]));
        for (int t = 0; t < NUM_THREADS; t++) begin
          o_cap[t][r] <= scale(CFG_RESET.init_level, CFG_RESET.ratio[r], cap_t'(RES_SIZE[r]));
        end
      end
    end else begin
      o_level <= level_now;
      for (int r = 0; r < NUM_RES; r++) begin
        o_miss_cap[r] <= scale(i_cfg.miss_level, i_cfg.ratio[r], cap_t'(RES_SIZE[r]));
        for (int t = 0; t < NUM_THREADS; t++) begin
          o_cap[t][r] <= scale(level_now[t], i_cfg.ratio[r], cap_t'(RES_SIZE[r]));
        end
      end
    end
  end

`ifndef SYNTHESIS
  // a global step never leaves the bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (epoch_end && mode_r == CAP_MODE_GLOBAL && mode_req == mode_r && grace_r[0] == '0
     && (first_r || improved) && i_cfg.step != '0)
    |=> (level_r[0] >= $past(
      bound_low
  )) && (level_r[0] <= $past(
      bound_high
  )));

  // trials only in per-thread mode, on an unparked thread when picked
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trial_valid_r |-> mode_r == CAP_MODE_THREAD);

  // caps never exceed the structure size
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_cap_size
    for (genvar r = 0; r < NUM_RES; r++) begin : g_res
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap[t][r] <= cap_t'(RES_SIZE[r]));
    end
  end
`endif

endmodule
