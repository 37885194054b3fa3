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
  localparam int UNPARKED_W = $clog2(NUM_THREADS + 1);
  localparam int REFUSALS_MAX = 2 * NUM_THREADS;
  localparam int REFUSALS_W = $clog2(REFUSALS_MAX + 1);
  localparam int BAR_W = COUNTER_W + 1;
  localparam int RUN_W = $clog2(NUM_THREADS + 1);
  localparam int SKIPPED_W = $clog2(NUM_THREADS + 1);

  // the per-thread evaluation needs three cycles before the next epoch end
  localparam logic [COUNTER_W-1:0] THREAD_EPOCH_MIN = COUNTER_W'(3);

  // new per-thread levels reach the caps in cycle 3 of the epoch
  localparam logic [COUNTER_W-1:0] THREAD_SETTLE_MIN = COUNTER_W'(3);

  typedef enum logic {
    DIR_DOWN = 1'b0,
    DIR_UP   = 1'b1
  } dir_e;

  typedef enum logic {
    EPOCH_REF   = 1'b0,
    EPOCH_TRIAL = 1'b1
  } epoch_kind_e;

  typedef enum logic {
    PHASE_THREAD = 1'b0,
    PHASE_JOINT  = 1'b1
  } phase_e;

  function automatic dir_e flip(dir_e dir);
    return (dir == DIR_UP) ? DIR_DOWN : DIR_UP;
  endfunction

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

  // global step, clamped to the bounds and turned at them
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

  // per-thread step, which never turns and keeps a blocked level
  function automatic level_t clamp_level(logic [LEVEL_W:0] target, level_t low, level_t high);
    if (target > {1'b0, high}) begin
      return high;
    end
    if (target < {1'b0, low}) begin
      return low;
    end
    return target[LEVEL_W-1:0];
  endfunction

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

  // climber state
  cap_mode_e                                  mode_r;
  cap_mode_e                                  mode_nxt;
  cap_mode_e                                  mode_req;
  level_t      [NUM_THREADS-1:0]              level_r;
  level_t      [NUM_THREADS-1:0]              level_nxt;
  dir_e        [NUM_THREADS-1:0]              dir_r;
  dir_e        [NUM_THREADS-1:0]              dir_nxt;
  logic        [NUM_THREADS-1:0][GRACE_W-1:0] grace_r;
  logic        [NUM_THREADS-1:0][GRACE_W-1:0] grace_nxt;
  logic        [NUM_THREADS-1:0]              reversed_r;
  logic        [NUM_THREADS-1:0]              reversed_nxt;
  logic        [  COUNTER_W-1:0]              stored_r;
  logic        [  COUNTER_W-1:0]              stored_nxt;
  logic                                       first_r;
  logic                                       first_nxt;
  phase_e                                     phase_r;
  phase_e                                     phase_nxt;
  dir_e                                       joint_dir_r;
  dir_e                                       joint_dir_nxt;
  logic                                       joint_reversed_r;
  logic                                       joint_reversed_nxt;
  logic        [ REFUSALS_W-1:0]              refusals_r;
  logic        [ REFUSALS_W-1:0]              refusals_nxt;
  logic        [      RUN_W-1:0]              run_count_r;
  logic        [      RUN_W-1:0]              run_count_nxt;
  dir_e                                       run_dir_r;
  dir_e                                       run_dir_nxt;
  thread_t                                    turn_r;
  thread_t                                    turn_nxt;
  epoch_kind_e                                kind_r;
  epoch_kind_e                                kind_nxt;
  logic                                       trial_joint_r;
  logic                                       trial_joint_nxt;
  thread_t                                    trial_thread_r;
  thread_t                                    trial_thread_nxt;
  logic        [NUM_THREADS-1:0]              trial_moved_r;
  logic        [NUM_THREADS-1:0]              trial_moved_nxt;
  level_t      [NUM_THREADS-1:0]              trial_level_r;
  level_t      [NUM_THREADS-1:0]              trial_level_nxt;

  // mode 3 is per-thread
  assign mode_req = (i_cfg.mode == CAP_MODE_FIXED || i_cfg.mode == CAP_MODE_GLOBAL) ?
                    i_cfg.mode : CAP_MODE_THREAD;

  // epoch timing
  logic [COUNTER_W-1:0] epoch_cycles_r;
  logic [COUNTER_W-1:0] epoch_cycles_nxt;
  logic [COUNTER_W-1:0] epoch_length;
  logic [COUNTER_W-1:0] settle_length;
  logic                 epoch_end;
  logic                 adapt_on;
  logic                 counting;

  always_comb begin
    epoch_length  = i_cfg.epoch;
    settle_length = i_cfg.settle;
    if (mode_r == CAP_MODE_THREAD && i_cfg.epoch < THREAD_EPOCH_MIN) begin
      epoch_length = THREAD_EPOCH_MIN;
    end
    if (mode_r == CAP_MODE_THREAD && i_cfg.settle < THREAD_SETTLE_MIN) begin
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

  // window counts, with this cycle's commits in the final values
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] count_r;
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] count_nxt;
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] count_final;
  logic [  COUNTER_W-1:0]                total_r;
  logic [  COUNTER_W-1:0]                total_nxt;
  logic [  COUNTER_W-1:0]                total_final;
  logic [NUM_THREADS-1:0]                park_prev_r;
  logic                                  park_record_r;
  logic                                  park_record_nxt;
  logic                                  park_record_final;

  // counts saturate rather than wrap
  function automatic logic [COUNTER_W-1:0] add_saturate(logic [COUNTER_W-1:0] count,
                                                        logic [COMMIT_CNT_W-1:0] add);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + (COUNTER_W + 1)'(add);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  always_comb begin
    total_final = total_r;
    if (counting) begin
      total_final = add_saturate(total_r, commit_count);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      count_final[t] = count_r[t];
      if (counting) begin
        count_final[t] = add_saturate(count_r[t], commit_thread_count[t]);
      end
    end
    park_record_final = park_record_r || (i_park_active != park_prev_r);

    total_nxt = total_final;
    count_nxt = count_final;
    park_record_nxt = park_record_final;
    if (!adapt_on || epoch_end) begin
      total_nxt       = '0;
      count_nxt       = '0;
      park_record_nxt = 1'b0;
    end
  end

  // a mode change waits for the epoch end, or applies at once with adaptation off
  logic mode_change;
  assign mode_change = (epoch_end || !adapt_on) && mode_req != mode_r;

  // per-thread evaluation, first stage: the ended epoch and the values of its last cycle
  logic                                           eval_first_r;
  epoch_kind_e                                    eval_kind_r;
  logic        [  NUM_THREADS-1:0][COUNTER_W-1:0] last_count_r;
  logic        [    COUNTER_W-1:0]                last_total_r;
  logic                                           last_record_r;
  logic        [  NUM_THREADS-1:0]                snap_park_r;
  level_t                                         snap_low_r;
  level_t                                         snap_high_r;
  level_t                                         snap_step_r;
  logic        [      GRACE_W-1:0]                snap_grace_r;
  logic        [    COUNTER_W-1:0]                snap_threshold_r;
  logic        [GUARD_SHIFT_W-1:0]                snap_shift_r;
  logic        [GUARD_SLACK_W-1:0]                snap_slack_r;
  logic                                           thread_eval_start;

  assign thread_eval_start = epoch_end && mode_r == CAP_MODE_THREAD && !mode_change;

  always_ff @(posedge i_clk) begin
    if (thread_eval_start) begin
      eval_kind_r      <= kind_r;
      last_count_r     <= count_final;
      last_total_r     <= total_final;
      last_record_r    <= park_record_final;
      snap_park_r      <= i_park_active;
      snap_low_r       <= bound_low;
      snap_high_r      <= bound_high;
      snap_step_r      <= i_cfg.step;
      snap_grace_r     <= i_cfg.grace;
      snap_threshold_r <= i_cfg.threshold;
      snap_shift_r     <= i_cfg.guard_shift;
      snap_slack_r     <= i_cfg.guard_slack;
    end
  end

  // second stage: the bar, the shifted counts and the slack subtraction of a reference
  // epoch, the compares of a trial epoch, and the steps of every level
  logic                                    eval_second_r;
  logic                                    eval_apply;
  logic   [      BAR_W-1:0]                bar_r;
  logic   [NUM_THREADS-1:0][COUNTER_W-1:0] shifted_r;
  logic   [NUM_THREADS-1:0][  COUNTER_W:0] less_slack_r;
  logic   [NUM_THREADS-1:0][COUNTER_W-1:0] floor_r;
  logic                                    ref_record_r;
  logic                                    over_bar_r;
  logic   [NUM_THREADS-1:0]                above_floor_r;
  logic                                    void_r;
  logic   [NUM_THREADS-1:0]                blocked_up_r;
  logic   [NUM_THREADS-1:0]                blocked_down_r;
  level_t [NUM_THREADS-1:0]                level_up_r;
  level_t [NUM_THREADS-1:0]                level_down_r;

  assign eval_apply = eval_second_r && adapt_on && !mode_change;

  always_ff @(posedge i_clk) begin
    if (eval_first_r) begin
      if (eval_kind_r == EPOCH_REF) begin
        bar_r        <= {1'b0, last_total_r} + {1'b0, snap_threshold_r};
        ref_record_r <= last_record_r;
        for (int t = 0; t < NUM_THREADS; t++) begin
          shifted_r[t]    <= last_count_r[t] >> snap_shift_r;
          less_slack_r[t] <= {1'b0, last_count_r[t]} - (COUNTER_W + 1)'(snap_slack_r);
        end
      end else begin
        over_bar_r <= {1'b0, last_total_r} > bar_r;
        void_r     <= ref_record_r || last_record_r;
        for (int t = 0; t < NUM_THREADS; t++) begin
          above_floor_r[t] <= last_count_r[t] >= floor_r[t];
        end
      end
    end
  end

  // per-thread steps, which never turn and keep a blocked level
  always_ff @(posedge i_clk) begin
    if (eval_first_r) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic [LEVEL_W:0] sum;
        logic [LEVEL_W:0] difference;
        sum = {1'b0, level_r[t]} + {1'b0, snap_step_r};
        difference = (level_r[t] > snap_step_r) ? {1'b0, level_r[t] - snap_step_r} : '0;
        blocked_up_r[t] <= level_r[t] >= snap_high_r;
        blocked_down_r[t] <= level_r[t] <= snap_low_r;
        level_up_r[t] <= clamp_level(sum, snap_low_r, snap_high_r);
        level_down_r[t] <= clamp_level(difference, snap_low_r, snap_high_r);
        if (level_r[t] >= snap_high_r || snap_step_r == '0) begin
          level_up_r[t] <= level_r[t];
        end
        if (level_r[t] <= snap_low_r || snap_step_r == '0) begin
          level_down_r[t] <= level_r[t];
        end
      end
    end
  end

  // third stage: floors of a reference epoch, saturating at zero
  always_ff @(posedge i_clk) begin
    if (eval_apply && eval_kind_r == EPOCH_REF) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (less_slack_r[t][COUNTER_W] || less_slack_r[t][COUNTER_W-1:0] < shifted_r[t]) begin
          floor_r[t] <= '0;
        end else begin
          floor_r[t] <= less_slack_r[t][COUNTER_W-1:0] - shifted_r[t];
        end
      end
    end
  end

  // judgement of a trial, every thread unparked at its choice guarded
  logic [NUM_THREADS-1:0] guarded;
  logic                   trial_accept;

  always_comb begin
    guarded = ~snap_park_r;
    trial_accept = over_bar_r && (&(above_floor_r | ~guarded));
  end

  // choice among the unparked threads
  logic [NUM_THREADS-1:0] unparked;
  logic [ UNPARKED_W-1:0] unparked_count;
  logic                   enough_unparked;
  logic                   refusal_entry;
  logic                   run_entry;
  logic                   enter_joint;
  dir_e                   entry_dir;
  logic                   choice_joint;

  always_comb begin
    unparked = ~snap_park_r;
    unparked_count = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      unparked_count += UNPARKED_W'(unparked[t]);
    end
    enough_unparked = unparked_count >= UNPARKED_W'(2);
    refusal_entry = phase_r == PHASE_THREAD
                    && {1'b0, refusals_r} >= ((REFUSALS_W + 1)'(unparked_count) << 1);
    run_entry = phase_r == PHASE_THREAD && !refusal_entry
                && (RUN_W + 1)'(run_count_r) >= (RUN_W + 1)'(unparked_count);
    enter_joint = refusal_entry || run_entry;
    entry_dir = run_entry ? run_dir_r : joint_dir_r;
    choice_joint = phase_r == PHASE_JOINT || enter_joint;
  end

  // joint trial, forced the other way when every unparked thread is blocked, and not
  // run when that move was just refused
  logic joint_forced;
  logic joint_skip;
  dir_e joint_trial_dir;

  always_comb begin
    joint_forced = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (unparked[t] && !(entry_dir == DIR_UP ? blocked_up_r[t] : blocked_down_r[t])) begin
        joint_forced = 1'b0;
      end
    end
    joint_skip = choice_joint && joint_forced && joint_reversed_r && !enter_joint;
    joint_trial_dir = joint_forced ? flip(entry_dir) : entry_dir;
  end

  // a skipped joint trial starts the thread phase within the same choice
  dir_e [NUM_THREADS-1:0] choice_dir;
  logic [NUM_THREADS-1:0] choice_reversed;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      choice_dir[t]      = joint_skip ? joint_dir_r : dir_r[t];
      choice_reversed[t] = joint_skip ? 1'b0 : reversed_r[t];
    end
  end

  // round-robin pick of a thread trial from the turn pointer, one lap
  logic    [NUM_THREADS-1:0] forced;
  logic    [NUM_THREADS-1:0] eligible;
  logic    [NUM_THREADS-1:0] skip;
  logic    [NUM_THREADS-1:0] runnable;
  logic    [NUM_THREADS-1:0] from_turn;
  logic    [NUM_THREADS-1:0] runnable_upper;
  logic    [NUM_THREADS-1:0] pick_onehot;
  logic    [NUM_THREADS-1:0] passed;
  logic    [NUM_THREADS-1:0] skipped;
  logic    [  SKIPPED_W-1:0] skipped_count;
  logic                      pick_valid;
  thread_t                   pick;
  logic                      pick_forced;
  dir_e                      pick_dir;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      forced[t]   = choice_dir[t] == DIR_UP ? blocked_up_r[t] : blocked_down_r[t];
      eligible[t] = unparked[t] && grace_r[t] == '0;
      skip[t]     = eligible[t] && forced[t] && choice_reversed[t];
    end
    runnable       = eligible & ~skip;
    from_turn      = ~((NUM_THREADS'(1) << turn_r) - 1'b1);
    runnable_upper = runnable & from_turn;
    pick_valid     = runnable != '0;
    if (runnable_upper != '0) begin
      pick_onehot = runnable_upper & (~runnable_upper + 1'b1);
      passed      = from_turn & (pick_onehot - 1'b1);
    end else begin
      pick_onehot = runnable & (~runnable + 1'b1);
      passed      = from_turn | (pick_onehot - 1'b1);
    end
    if (!pick_valid) begin
      passed = '1;
    end
    skipped = passed & skip;
    skipped_count = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      skipped_count += SKIPPED_W'(skipped[t]);
    end
    pick = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pick_onehot[t]) begin
        pick = pick | thread_t'(t);
      end
    end
    pick_forced = forced[pick];
    pick_dir = pick_forced ? flip(choice_dir[pick]) : choice_dir[pick];
  end

  // refusals after the skipped candidates, saturating
  logic [  REFUSALS_W:0] refusals_sum;
  logic [REFUSALS_W-1:0] refusals_after_skip;

  always_comb begin
    refusals_sum = joint_skip ? '0 : {1'b0, refusals_r};
    refusals_sum = refusals_sum + (REFUSALS_W + 1)'(skipped_count);
    refusals_after_skip = refusals_sum > (REFUSALS_W + 1)'(REFUSALS_MAX) ?
                          REFUSALS_W'(REFUSALS_MAX) : refusals_sum[REFUSALS_W-1:0];
  end

  // global climber step
  logic [LEVEL_W:0] global_step;
  logic             improved;

  assign global_step = step_level(level_r[0], dir_r[0], i_cfg.step, bound_low, bound_high);
  assign improved    = {1'b0, total_final} > ({1'b0, stored_r} + {1'b0, i_cfg.threshold});

  always_comb begin
    mode_nxt           = mode_r;
    level_nxt          = level_r;
    dir_nxt            = dir_r;
    grace_nxt          = grace_r;
    reversed_nxt       = reversed_r;
    stored_nxt         = stored_r;
    first_nxt          = first_r;
    phase_nxt          = phase_r;
    joint_dir_nxt      = joint_dir_r;
    joint_reversed_nxt = joint_reversed_r;
    refusals_nxt       = refusals_r;
    run_count_nxt      = run_count_r;
    run_dir_nxt        = run_dir_r;
    turn_nxt           = turn_r;
    kind_nxt           = kind_r;
    trial_joint_nxt    = trial_joint_r;
    trial_thread_nxt   = trial_thread_r;
    trial_moved_nxt    = trial_moved_r;
    trial_level_nxt    = trial_level_r;

    if (mode_change) begin
      mode_nxt           = mode_req;
      first_nxt          = 1'b1;
      phase_nxt          = PHASE_JOINT;
      joint_dir_nxt      = DIR_UP;
      joint_reversed_nxt = 1'b0;
      refusals_nxt       = '0;
      run_count_nxt      = '0;
      run_dir_nxt        = DIR_UP;
      turn_nxt           = '0;
      kind_nxt           = EPOCH_REF;
      trial_joint_nxt    = 1'b0;
      trial_moved_nxt    = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        level_nxt[t]    = i_cfg.init_level;
        dir_nxt[t]      = DIR_UP;
        grace_nxt[t]    = '0;
        reversed_nxt[t] = 1'b0;
      end
    end else if (!adapt_on) begin
      // EPOCH 0 drops a running trial unjudged
      kind_nxt = EPOCH_REF;
    end else if (epoch_end && mode_r == CAP_MODE_GLOBAL) begin
      if (grace_r[0] != '0) begin
        grace_nxt[0] = grace_r[0] - 1'b1;
        first_nxt    = grace_r[0] == GRACE_W'(1);
      end else if (first_r || improved) begin
        stored_nxt = total_final;
        first_nxt  = 1'b0;
        for (int t = 0; t < NUM_THREADS; t++) begin
          level_nxt[t] = global_step[LEVEL_W-1:0];
          dir_nxt[t]   = dir_e'(global_step[LEVEL_W]);
        end
      end else begin
        grace_nxt[0] = i_cfg.grace;
        first_nxt    = i_cfg.grace == '0;
      end
    end else if (eval_apply && eval_kind_r == EPOCH_TRIAL && void_r) begin
      // a park change voids the trial, which changes nothing else
      kind_nxt = EPOCH_REF;
    end else if (eval_apply && eval_kind_r == EPOCH_TRIAL) begin
      // outcome of the trial, followed by a reference epoch
      kind_nxt = EPOCH_REF;
      if (trial_joint_r) begin
        if (trial_accept) begin
          joint_reversed_nxt = 1'b0;
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (trial_moved_r[t]) begin
              level_nxt[t] = trial_level_r[t];
            end
          end
        end else begin
          joint_dir_nxt = flip(joint_dir_r);
          if (joint_reversed_r) begin
            phase_nxt          = PHASE_THREAD;
            joint_reversed_nxt = 1'b0;
            refusals_nxt       = '0;
            run_count_nxt      = '0;
            for (int t = 0; t < NUM_THREADS; t++) begin
              dir_nxt[t]      = flip(joint_dir_r);
              reversed_nxt[t] = 1'b0;
            end
          end else begin
            joint_reversed_nxt = 1'b1;
          end
        end
      end else if (trial_accept) begin
        level_nxt[trial_thread_r]    = trial_level_r[trial_thread_r];
        reversed_nxt[trial_thread_r] = 1'b0;
        refusals_nxt                 = '0;
        if (run_count_r != '0 && run_dir_r == dir_r[trial_thread_r]) begin
          if (run_count_r != RUN_W'(NUM_THREADS)) begin
            run_count_nxt = run_count_r + 1'b1;
          end
        end else begin
          run_count_nxt = RUN_W'(1);
          run_dir_nxt   = dir_r[trial_thread_r];
        end
      end else begin
        dir_nxt[trial_thread_r] = flip(dir_r[trial_thread_r]);
        run_count_nxt           = '0;
        if (reversed_r[trial_thread_r]) begin
          reversed_nxt[trial_thread_r] = 1'b0;
          grace_nxt[trial_thread_r]    = snap_grace_r;
        end else begin
          reversed_nxt[trial_thread_r] = 1'b1;
        end
        if (refusals_r != REFUSALS_W'(REFUSALS_MAX)) begin
          refusals_nxt = refusals_r + 1'b1;
        end
      end
    end else if (eval_apply && enough_unparked) begin
      // choice of the next trial after a reference epoch
      kind_nxt = EPOCH_TRIAL;
      if (enter_joint) begin
        phase_nxt     = PHASE_JOINT;
        refusals_nxt  = '0;
        run_count_nxt = '0;
      end
      if (choice_joint && !joint_skip) begin
        phase_nxt          = PHASE_JOINT;
        trial_joint_nxt    = 1'b1;
        trial_moved_nxt    = unparked;
        joint_dir_nxt      = joint_trial_dir;
        joint_reversed_nxt = (joint_reversed_r && !enter_joint) || joint_forced;
        for (int t = 0; t < NUM_THREADS; t++) begin
          trial_level_nxt[t] = (joint_trial_dir == DIR_UP) ? level_up_r[t] : level_down_r[t];
        end
      end else begin
        if (joint_skip) begin
          phase_nxt          = PHASE_THREAD;
          joint_reversed_nxt = 1'b0;
          run_count_nxt      = '0;
          for (int t = 0; t < NUM_THREADS; t++) begin
            dir_nxt[t]      = joint_dir_r;
            reversed_nxt[t] = 1'b0;
          end
        end
        refusals_nxt = refusals_after_skip;
        if (skipped != '0) begin
          run_count_nxt = '0;
        end
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (passed[t] && unparked[t] && grace_r[t] != '0) begin
            grace_nxt[t] = grace_r[t] - 1'b1;
          end
          if (skipped[t]) begin
            reversed_nxt[t] = 1'b0;
            grace_nxt[t]    = snap_grace_r;
          end
        end
        if (pick_valid) begin
          trial_joint_nxt       = 1'b0;
          trial_thread_nxt      = pick;
          trial_moved_nxt       = pick_onehot;
          turn_nxt              = pick + 1'b1;
          dir_nxt[pick]         = pick_dir;
          reversed_nxt[pick]    = choice_reversed[pick] || pick_forced;
          trial_level_nxt[pick] = (pick_dir == DIR_UP) ? level_up_r[pick] : level_down_r[pick];
        end else begin
          kind_nxt = EPOCH_REF;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_cycles_r   <= '0;
      count_r          <= '0;
      total_r          <= '0;
      park_prev_r      <= '0;
      park_record_r    <= 1'b0;
      eval_first_r     <= 1'b0;
      eval_second_r    <= 1'b0;
      mode_r           <= CAP_MODE_THREAD;
      stored_r         <= '0;
      first_r          <= 1'b1;
      phase_r          <= PHASE_JOINT;
      joint_dir_r      <= DIR_UP;
      joint_reversed_r <= 1'b0;
      refusals_r       <= '0;
      run_count_r      <= '0;
      run_dir_r        <= DIR_UP;
      turn_r           <= '0;
      kind_r           <= EPOCH_REF;
      trial_joint_r    <= 1'b0;
      trial_thread_r   <= '0;
      trial_moved_r    <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        level_r[t]       <= CFG_RESET.init_level;
        dir_r[t]         <= DIR_UP;
        grace_r[t]       <= '0;
        reversed_r[t]    <= 1'b0;
        trial_level_r[t] <= CFG_RESET.init_level;
      end
    end else begin
      epoch_cycles_r   <= epoch_cycles_nxt;
      count_r          <= count_nxt;
      total_r          <= total_nxt;
      park_prev_r      <= i_park_active;
      park_record_r    <= park_record_nxt;
      eval_first_r     <= thread_eval_start;
      eval_second_r    <= eval_first_r && adapt_on && !mode_change;
      mode_r           <= mode_nxt;
      level_r          <= level_nxt;
      dir_r            <= dir_nxt;
      grace_r          <= grace_nxt;
      reversed_r       <= reversed_nxt;
      stored_r         <= stored_nxt;
      first_r          <= first_nxt;
      phase_r          <= phase_nxt;
      joint_dir_r      <= joint_dir_nxt;
      joint_reversed_r <= joint_reversed_nxt;
      refusals_r       <= refusals_nxt;
      run_count_r      <= run_count_nxt;
      run_dir_r        <= run_dir_nxt;
      turn_r           <= turn_nxt;
      kind_r           <= kind_nxt;
      trial_joint_r    <= trial_joint_nxt;
      trial_thread_r   <= trial_thread_nxt;
      trial_moved_r    <= trial_moved_nxt;
      trial_level_r    <= trial_level_nxt;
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
          level_now[t] = (kind_r == EPOCH_TRIAL && trial_moved_r[t]) ? trial_level_r[t] : level_r[t];
        end
      endcase
    end
  end

  // caps are level times ratio in eighths, limited to the structure size and never 0
  function automatic cap_t scale(level_t level, logic [RATIO_W-1:0] ratio, cap_t size);
    logic [PRODUCT_W-1:0] product;
    logic [PRODUCT_W-1:0] scaled;
    product = PRODUCT_W'(level) * PRODUCT_W'(ratio);
    scaled  = product >> 3;
    if (scaled > PRODUCT_W'(size)) begin
      return size;
    end
    if (scaled == '0) begin
      return cap_t'(1);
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

  // a thread trial is on record
  logic trial_valid_r;
  assign trial_valid_r = kind_r == EPOCH_TRIAL && !trial_joint_r;

`ifndef SYNTHESIS
  // a global step never leaves the bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (epoch_end && mode_r == CAP_MODE_GLOBAL && !mode_change && grace_r[0] == '0
     && (first_r || improved) && i_cfg.step != '0)
    |=> (level_r[0] >= $past(
      bound_low
  )) && (level_r[0] <= $past(
      bound_high
  )));

  // trials only in per-thread mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kind_r == EPOCH_TRIAL |-> mode_r == CAP_MODE_THREAD);

  // the evaluation pipeline is empty at every per-thread epoch end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    epoch_end && mode_r == CAP_MODE_THREAD |-> !eval_first_r && !eval_second_r);

  // a thread trial moves its own thread alone
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trial_valid_r |-> trial_moved_r == NUM_THREADS'(1) << trial_thread_r);

  // a trial never moves a thread parked at its choice, and always moves one
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eval_apply && eval_kind_r == EPOCH_REF && kind_nxt == EPOCH_TRIAL
    |=> (trial_moved_r & $past(
      snap_park_r
  )) == '0 && trial_moved_r != '0);

  // a void trial changes no level, direction, phase or count
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eval_apply && eval_kind_r == EPOCH_TRIAL && void_r
    |=> level_r == $past(
      level_r
  ) && dir_r == $past(
      dir_r
  ) && reversed_r == $past(
      reversed_r
  ) && grace_r == $past(
      grace_r
  ) && phase_r == $past(
      phase_r
  ) && refusals_r == $past(
      refusals_r
  ) && kind_r == EPOCH_REF);

  // the thread of a thread trial is not in grace
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trial_valid_r |-> grace_r[trial_thread_r] == '0);

  // the reversed flag and grace never both set
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_reversed
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reversed_r[t] |-> grace_r[t] == '0);

    // a trial level lies within the bounds of its choice or keeps the accepted level
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eval_apply && eval_kind_r == EPOCH_REF && trial_moved_nxt[t]
      && kind_nxt == EPOCH_TRIAL
      |-> (trial_level_nxt[t] >= snap_low_r && trial_level_nxt[t] <= snap_high_r)
          || trial_level_nxt[t] == level_r[t]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) refusals_r <= REFUSALS_W'(REFUSALS_MAX));

  // caps lie between 1 and the structure size
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_cap_size
    for (genvar r = 0; r < NUM_RES; r++) begin : g_res
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cap[t][r] <= cap_t'(RES_SIZE[r]) && o_cap[t][r] != '0);
    end
  end
  for (genvar r = 0; r < NUM_RES; r++) begin : g_miss_cap
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_miss_cap[r] <= cap_t'(RES_SIZE[r]) && o_miss_cap[r] != '0);
  end
`endif

endmodule
