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

  // candidates of per-thread mode, the threads and then the joint candidate
  localparam int NUM_CAND = NUM_THREADS + 1;
  localparam int JOINT = NUM_THREADS;
  localparam int CAND_W = $clog2(NUM_CAND);

  typedef logic [CAND_W-1:0] cand_t;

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
  logic      [NUM_THREADS-1:0]              reversed_r;
  logic      [NUM_THREADS-1:0]              reversed_nxt;
  dir_e                                     joint_dir_r;
  dir_e                                     joint_dir_nxt;
  logic      [    GRACE_W-1:0]              joint_grace_r;
  logic      [    GRACE_W-1:0]              joint_grace_nxt;
  logic                                     joint_reversed_r;
  logic                                     joint_reversed_nxt;
  logic      [  COUNTER_W-1:0]              stored_r;
  logic      [  COUNTER_W-1:0]              stored_nxt;
  logic                                     first_r;
  logic                                     first_nxt;
  logic                                     trial_valid_r;
  logic                                     trial_valid_nxt;
  thread_t                                  trial_thread_r;
  thread_t                                  trial_thread_nxt;
  logic                                     joint_valid_r;
  logic                                     joint_valid_nxt;
  logic      [NUM_THREADS-1:0]              trial_moved_r;
  logic      [NUM_THREADS-1:0]              trial_moved_nxt;
  level_t    [NUM_THREADS-1:0]              trial_level_r;
  level_t    [NUM_THREADS-1:0]              trial_level_nxt;
  dir_e      [NUM_THREADS-1:0]              trial_dir_r;
  dir_e      [NUM_THREADS-1:0]              trial_dir_nxt;
  cand_t                                    turn_r;
  cand_t                                    turn_nxt;

  // mode 3 is per-thread
  assign mode_req = (i_cfg.mode == CAP_MODE_FIXED || i_cfg.mode == CAP_MODE_GLOBAL) ?
                    i_cfg.mode : CAP_MODE_THREAD;

  logic improved;
  assign improved = {1'b0, epoch_total} > ({1'b0, stored_r} + {1'b0, i_cfg.threshold});

  logic all_parked;
  assign all_parked = &i_park_active;

  // outcome of this epoch's trial
  logic   [NUM_THREADS-1:0][GRACE_W-1:0] grace_after_eval;
  dir_e   [NUM_THREADS-1:0]              dir_after_eval;
  level_t [NUM_THREADS-1:0]              level_after_eval;
  logic   [NUM_THREADS-1:0]              reversed_after_eval;
  logic   [    GRACE_W-1:0]              joint_grace_after_eval;
  dir_e                                  joint_dir_after_eval;
  logic                                  joint_reversed_after_eval;
  logic                                  joint_turned;
  logic                                  trial_ran;
  logic                                  trial_accept;

  assign trial_ran    = trial_valid_r || joint_valid_r;
  assign trial_accept = trial_ran && (first_r || improved);

  // a joint step turned a thread at a bound
  always_comb begin
    joint_turned = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (trial_moved_r[t] && trial_dir_r[t] != joint_dir_r) begin
        joint_turned = 1'b1;
      end
    end
  end

  always_comb begin
    grace_after_eval          = grace_r;
    dir_after_eval            = dir_r;
    level_after_eval          = level_r;
    reversed_after_eval       = reversed_r;
    joint_grace_after_eval    = joint_grace_r;
    joint_dir_after_eval      = joint_dir_r;
    joint_reversed_after_eval = joint_reversed_r;

    // accepted levels and thread trial
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (trial_accept && trial_moved_r[t]) begin
        level_after_eval[t] = trial_level_r[t];
      end
      if (trial_valid_r && trial_thread_r == thread_t'(t)) begin
        reversed_after_eval[t] = !trial_accept && !reversed_r[t];
        if (trial_accept) begin
          dir_after_eval[t] = trial_dir_r[t];
        end else begin
          dir_after_eval[t]   = (dir_r[t] == DIR_UP) ? DIR_DOWN : DIR_UP;
          grace_after_eval[t] = reversed_r[t] ? i_cfg.grace : grace_r[t];
        end
      end
    end

    // joint trial, the threads keep their own directions
    if (joint_valid_r) begin
      joint_reversed_after_eval = !trial_accept && !joint_reversed_r;
      if (!trial_accept || joint_turned) begin
        joint_dir_after_eval = (joint_dir_r == DIR_UP) ? DIR_DOWN : DIR_UP;
      end
      if (!trial_accept && joint_reversed_r) begin
        joint_grace_after_eval = i_cfg.grace;
      end
    end
  end

  // next trial: first candidate from the turn pointer that is out of grace and has a thread to move
  logic  [NUM_CAND-1:0] candidate;
  logic                 pick_valid;
  cand_t                pick;
  logic                 pick_joint;
  logic  [NUM_CAND-1:0] passed;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      candidate[t] = !i_park_active[t] && (grace_after_eval[t] == '0);
    end
    candidate[JOINT] = !all_parked && (joint_grace_after_eval == '0);
    pick_valid       = 1'b0;
    pick             = '0;
    passed           = '0;
    for (int offset = 0; offset < NUM_CAND; offset++) begin
      logic  [CAND_W:0] position;
      cand_t            index;
      position = {1'b0, turn_r} + (CAND_W + 1)'(offset);
      if (position >= (CAND_W + 1)'(NUM_CAND)) begin
        position = position - (CAND_W + 1)'(NUM_CAND);
      end
      index = cand_t'(position);
      if (!pick_valid) begin
        if (candidate[index]) begin
          pick_valid = 1'b1;
          pick       = index;
        end else begin
          passed[index] = 1'b1;
        end
      end
    end
    pick_joint = pick_valid && pick == cand_t'(JOINT);
  end

  // Every thread has its own trial step, so no level mux by the picked candidate sits in front of
  // the adder on the epoch-end path, which is the unit's longest.
  logic [NUM_THREADS-1:0][LEVEL_W:0] trial_step;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      trial_step[t] = step_level(
        level_after_eval[t],
        pick_joint ? joint_dir_after_eval : dir_after_eval[t],
        i_cfg.step,
        bound_low,
        bound_high
      );
    end
  end

  // global climber step
  logic [LEVEL_W:0] global_step;
  assign global_step = step_level(level_r[0], dir_r[0], i_cfg.step, bound_low, bound_high);

  always_comb begin
    mode_nxt           = mode_r;
    level_nxt          = level_r;
    dir_nxt            = dir_r;
    grace_nxt          = grace_r;
    reversed_nxt       = reversed_r;
    joint_dir_nxt      = joint_dir_r;
    joint_grace_nxt    = joint_grace_r;
    joint_reversed_nxt = joint_reversed_r;
    stored_nxt         = stored_r;
    first_nxt          = first_r;
    trial_valid_nxt    = trial_valid_r;
    trial_thread_nxt   = trial_thread_r;
    joint_valid_nxt    = joint_valid_r;
    trial_moved_nxt    = trial_moved_r;
    trial_level_nxt    = trial_level_r;
    trial_dir_nxt      = trial_dir_r;
    turn_nxt           = turn_r;

    // a mode change waits for the epoch end, or applies at once with adaptation off
    if ((epoch_end || !adapt_on) && mode_req != mode_r) begin
      mode_nxt           = mode_req;
      first_nxt          = 1'b1;
      trial_valid_nxt    = 1'b0;
      joint_valid_nxt    = 1'b0;
      trial_moved_nxt    = '0;
      joint_dir_nxt      = DIR_UP;
      joint_grace_nxt    = '0;
      joint_reversed_nxt = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        level_nxt[t]    = i_cfg.init_level;
        dir_nxt[t]      = DIR_UP;
        grace_nxt[t]    = '0;
        reversed_nxt[t] = 1'b0;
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
          level_nxt          = level_after_eval;
          dir_nxt            = dir_after_eval;
          reversed_nxt       = reversed_after_eval;
          joint_dir_nxt      = joint_dir_after_eval;
          joint_reversed_nxt = joint_reversed_after_eval;
          if (trial_accept || !trial_ran) begin
            stored_nxt = epoch_total;
            first_nxt  = 1'b0;
          end

          // every candidate passed over in grace has sat out one turn
          for (int t = 0; t < NUM_THREADS; t++) begin
            grace_nxt[t] = grace_after_eval[t];
            if (passed[t] && !i_park_active[t] && grace_after_eval[t] != '0) begin
              grace_nxt[t] = grace_after_eval[t] - 1'b1;
            end
          end
          joint_grace_nxt = joint_grace_after_eval;
          if (passed[JOINT] && !all_parked && joint_grace_after_eval != '0) begin
            joint_grace_nxt = joint_grace_after_eval - 1'b1;
          end

          trial_valid_nxt  = pick_valid && !pick_joint;
          trial_thread_nxt = thread_t'(pick);
          joint_valid_nxt  = pick_joint;
          for (int t = 0; t < NUM_THREADS; t++) begin
            trial_moved_nxt[t] = pick_joint ? !i_park_active[t] : trial_valid_nxt && pick == cand_t'(t);
            trial_level_nxt[t] = trial_step[t][LEVEL_W-1:0];
            trial_dir_nxt[t] = dir_e'(trial_step[t][LEVEL_W]);
          end
          if (pick_valid) begin
            turn_nxt = pick_joint ? '0 : pick + 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_cycles_r   <= '0;
      epoch_commits_r  <= '0;
      mode_r           <= CAP_MODE_THREAD;
      joint_dir_r      <= DIR_UP;
      joint_grace_r    <= '0;
      joint_reversed_r <= 1'b0;
      stored_r         <= '0;
      first_r          <= 1'b1;
      trial_valid_r    <= 1'b0;
      trial_thread_r   <= '0;
      joint_valid_r    <= 1'b0;
      trial_moved_r    <= '0;
      turn_r           <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        level_r[t]       <= CFG_RESET.init_level;
        dir_r[t]         <= DIR_UP;
        grace_r[t]       <= '0;
        reversed_r[t]    <= 1'b0;
        trial_level_r[t] <= '0;
        trial_dir_r[t]   <= DIR_UP;
      end
    end else begin
      epoch_cycles_r   <= epoch_cycles_nxt;
      epoch_commits_r  <= epoch_commits_nxt;
      mode_r           <= mode_nxt;
      level_r          <= level_nxt;
      dir_r            <= dir_nxt;
      grace_r          <= grace_nxt;
      reversed_r       <= reversed_nxt;
      joint_dir_r      <= joint_dir_nxt;
      joint_grace_r    <= joint_grace_nxt;
      joint_reversed_r <= joint_reversed_nxt;
      stored_r         <= stored_nxt;
      first_r          <= first_nxt;
      trial_valid_r    <= trial_valid_nxt;
      trial_thread_r   <= trial_thread_nxt;
      joint_valid_r    <= joint_valid_nxt;
      trial_moved_r    <= trial_moved_nxt;
      trial_level_r    <= trial_level_nxt;
      trial_dir_r      <= trial_dir_nxt;
      turn_r           <= turn_nxt;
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
          level_now[t] = trial_moved_r[t] ? trial_level_r[t] : level_r[t];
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

  // trials only in per-thread mode, one at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trial_ran |-> mode_r == CAP_MODE_THREAD);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(trial_valid_r && joint_valid_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_r < cand_t'(NUM_CAND));

  // a thread trial moves its own thread alone
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trial_valid_r |-> trial_moved_r == NUM_THREADS'(1) << trial_thread_r);

  // a joint trial moves some thread, and a trial never moves a thread parked when it was picked
  assert property (@(posedge i_clk) disable iff (!i_rst_n) joint_valid_r |-> trial_moved_r != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_end |=> (trial_moved_r & $past(
      i_park_active
  )) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !trial_ran |-> trial_moved_r == '0);

  // a candidate in grace is never on trial
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trial_valid_r |-> grace_r[trial_thread_r] == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) joint_valid_r |-> joint_grace_r == '0);

  // the reversed flag and grace never both set
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_reversed
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reversed_r[t] |-> grace_r[t] == '0);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    joint_reversed_r |-> joint_grace_r == '0);

  // caps never exceed the structure size
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_cap_size
    for (genvar r = 0; r < NUM_RES; r++) begin : g_res
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap[t][r] <= cap_t'(RES_SIZE[r]));
    end
  end
`endif

endmodule
