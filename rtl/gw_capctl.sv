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
  function automatic logic [LEVEL_W:0] step_level(level_t level, cap_dir_e dir, level_t step,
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

  // climber state
  cap_mode_e                                 mode_r;
  cap_mode_e                                 mode_nxt;
  cap_mode_e                                 mode_req;
  level_t     [NUM_THREADS-1:0]              level_r;
  level_t     [NUM_THREADS-1:0]              level_nxt;
  cap_dir_e   [NUM_THREADS-1:0]              dir_r;
  cap_dir_e   [NUM_THREADS-1:0]              dir_nxt;
  logic       [NUM_THREADS-1:0][GRACE_W-1:0] grace_r;
  logic       [NUM_THREADS-1:0][GRACE_W-1:0] grace_nxt;
  logic       [NUM_THREADS-1:0]              reversed_r;
  logic       [NUM_THREADS-1:0]              reversed_nxt;
  logic       [  COUNTER_W-1:0]              stored_r;
  logic       [  COUNTER_W-1:0]              stored_nxt;
  logic                                      first_r;
  logic                                      first_nxt;
  cap_far_e                                  far_stage_r;
  cap_far_e                                  far_stage_nxt;
  logic                                      far_retry_r;
  logic                                      far_retry_nxt;
  logic       [NUM_THREADS-1:0]              far_held_r;
  logic       [NUM_THREADS-1:0]              far_held_nxt;
  cap_phase_e                                phase_r;
  cap_phase_e                                phase_nxt;
  cap_dir_e                                  joint_dir_r;
  cap_dir_e                                  joint_dir_nxt;
  logic                                      joint_reversed_r;
  logic                                      joint_reversed_nxt;
  logic       [ REFUSALS_W-1:0]              refusals_r;
  logic       [ REFUSALS_W-1:0]              refusals_nxt;
  logic       [      RUN_W-1:0]              run_count_r;
  logic       [      RUN_W-1:0]              run_count_nxt;
  cap_dir_e                                  run_dir_r;
  cap_dir_e                                  run_dir_nxt;
  thread_t                                   turn_r;
  thread_t                                   turn_nxt;
  cap_epoch_e                                kind_r;
  cap_epoch_e                                kind_nxt;

  // running trial
  logic                                      trial_running_r;
  logic                                      trial_running_nxt;
  cap_trial_e                                trial_kind_r;
  cap_trial_e                                trial_kind_nxt;
  thread_t                                   trial_thread_r;
  thread_t                                   trial_thread_nxt;
  logic       [NUM_THREADS-1:0]              trial_moved_r;
  logic       [NUM_THREADS-1:0]              trial_moved_nxt;
  level_t     [NUM_THREADS-1:0]              trial_level_r;
  level_t     [NUM_THREADS-1:0]              trial_level_nxt;
  logic       [NUM_THREADS-1:0]              guarded_r;
  logic       [NUM_THREADS-1:0]              guarded_nxt;
  logic       [    PAIRS_W-1:0]              pairs_r;
  logic       [    PAIRS_W-1:0]              pairs_nxt;
  logic       [    PAIRS_W-1:0]              pairs_begun_r;
  logic       [    PAIRS_W-1:0]              pairs_begun_nxt;
  logic                                      void_r;
  logic                                      void_nxt;

  // mode 3 is per-thread
  assign mode_req = (i_cfg.mode == CAP_MODE_FIXED || i_cfg.mode == CAP_MODE_GLOBAL) ?
                    i_cfg.mode : CAP_MODE_THREAD;

  // epoch timing, window sums and change records
  logic                                  adapt_on;
  logic                                  epoch_end;
  logic                                  mode_change;
  logic                                  clear_ref;
  logic                                  clear_trial;
  logic [  COUNTER_W-1:0]                epoch_total;
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] ref_sum;
  logic [  COUNTER_W-1:0]                ref_total;
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] trial_sum;
  logic [  COUNTER_W-1:0]                trial_total;
  logic                                  record;

  gw_capctl_epoch u_epoch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_commit     (i_commit),
      .i_park_active(i_park_active),
      .i_thread_mode(mode_r == CAP_MODE_THREAD),
      .i_trial_epoch(kind_r == CAP_EPOCH_TRIAL),
      .i_restart    (mode_change),
      .i_clear_ref  (clear_ref),
      .i_clear_trial(clear_trial),
      .o_adapt_on   (adapt_on),
      .o_epoch_end  (epoch_end),
      .o_epoch_total(epoch_total),
      .o_ref_sum    (ref_sum),
      .o_ref_total  (ref_total),
      .o_trial_sum  (trial_sum),
      .o_trial_total(trial_total),
      .o_record     (record)
  );

  // a mode change waits for the epoch end, or applies at once with adaptation off
  assign mode_change = (epoch_end || !adapt_on) && mode_req != mode_r;

  // per-thread evaluation, first stage: the records and settings of the last cycle
  logic                     eval_first_r;
  logic                     snap_record_r;
  logic   [NUM_THREADS-1:0] snap_park_r;
  level_t                   snap_low_r;
  level_t                   snap_high_r;
  level_t                   snap_step_r;
  logic   [    GRACE_W-1:0] snap_grace_r;
  logic   [    PAIRS_W-1:0] snap_pairs_r;
  logic                     thread_eval_start;

  assign thread_eval_start = epoch_end && mode_r == CAP_MODE_THREAD && !mode_change;

  always_ff @(posedge i_clk) begin
    if (thread_eval_start) begin
      snap_record_r <= record;
      snap_park_r   <= i_park_active;
      snap_low_r    <= bound_low;
      snap_high_r   <= bound_high;
      snap_step_r   <= i_cfg.step;
      snap_grace_r  <= i_cfg.grace;
      snap_pairs_r  <= i_cfg.pairs;
    end
  end

  // second stage: the bar and floor terms after a reference epoch, the compares after a trial
  // epoch, and the steps of every level
  logic                     eval_second_r;
  logic                     eval_apply;
  logic                     over_bar;
  logic   [NUM_THREADS-1:0] below_floor;
  logic                     trial_accept;
  logic   [NUM_THREADS-1:0] blocked_up_r;
  logic   [NUM_THREADS-1:0] blocked_down_r;
  level_t [NUM_THREADS-1:0] level_up_r;
  level_t [NUM_THREADS-1:0] level_down_r;

  assign eval_apply = eval_second_r && adapt_on && !mode_change;

  gw_capctl_judge u_judge (
      .i_clk        (i_clk),
      .i_cfg        (i_cfg),
      .i_snap       (thread_eval_start),
      .i_first      (eval_first_r),
      .i_ref_epoch  (kind_r == CAP_EPOCH_REF),
      .i_floor_load (eval_apply && kind_r == CAP_EPOCH_REF),
      .i_ref_sum    (ref_sum),
      .i_ref_total  (ref_total),
      .i_trial_sum  (trial_sum),
      .i_trial_total(trial_total),
      .i_guarded    (guarded_r),
      .o_over_bar   (over_bar),
      .o_below_floor(below_floor),
      .o_accept     (trial_accept)
  );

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

  // choice of the next trial after a reference epoch with none running
  logic                                      enough_unparked;
  logic                                      choice;
  logic                                      chosen;
  logic                                      trial_chosen;
  cap_dir_e   [NUM_THREADS-1:0]              choice_dir;
  logic       [NUM_THREADS-1:0]              choice_reversed;
  logic       [NUM_THREADS-1:0][GRACE_W-1:0] choice_grace;
  cap_far_e                                  choice_far_stage;
  logic                                      choice_far_retry;
  logic       [NUM_THREADS-1:0]              choice_far_held;
  cap_phase_e                                choice_phase;
  cap_dir_e                                  choice_joint_dir;
  logic                                      choice_joint_reversed;
  logic       [ REFUSALS_W-1:0]              choice_refusals;
  logic       [      RUN_W-1:0]              choice_run_count;
  thread_t                                   choice_turn;
  cap_trial_e                                choice_kind;
  thread_t                                   choice_thread;
  logic       [NUM_THREADS-1:0]              choice_moved;
  level_t     [NUM_THREADS-1:0]              choice_level;

  gw_capctl_choice u_choice (
      .i_park          (snap_park_r),
      .i_low           (snap_low_r),
      .i_high          (snap_high_r),
      .i_step          (snap_step_r),
      .i_grace         (snap_grace_r),
      .i_level         (level_r),
      .i_level_up      (level_up_r),
      .i_level_down    (level_down_r),
      .i_blocked_up    (blocked_up_r),
      .i_blocked_down  (blocked_down_r),
      .i_dir           (dir_r),
      .i_reversed      (reversed_r),
      .i_grace_count   (grace_r),
      .i_far_stage     (far_stage_r),
      .i_far_retry     (far_retry_r),
      .i_far_held      (far_held_r),
      .i_phase         (phase_r),
      .i_joint_dir     (joint_dir_r),
      .i_joint_reversed(joint_reversed_r),
      .i_refusals      (refusals_r),
      .i_run_count     (run_count_r),
      .i_run_dir       (run_dir_r),
      .i_turn          (turn_r),
      .o_enough        (enough_unparked),
      .o_chosen        (chosen),
      .o_dir           (choice_dir),
      .o_reversed      (choice_reversed),
      .o_grace_count   (choice_grace),
      .o_far_stage     (choice_far_stage),
      .o_far_retry     (choice_far_retry),
      .o_far_held      (choice_far_held),
      .o_phase         (choice_phase),
      .o_joint_dir     (choice_joint_dir),
      .o_joint_reversed(choice_joint_reversed),
      .o_refusals      (choice_refusals),
      .o_run_count     (choice_run_count),
      .o_turn          (choice_turn),
      .o_trial_kind    (choice_kind),
      .o_trial_thread  (choice_thread),
      .o_trial_moved   (choice_moved),
      .o_trial_level   (choice_level)
  );

  assign choice = eval_apply && kind_r == CAP_EPOCH_REF && !trial_running_r && enough_unparked;
  assign trial_chosen = choice && chosen;

  // global climber step
  logic [LEVEL_W:0] global_step;
  logic             improved;
  logic             more_pairs;

  assign global_step = step_level(level_r[0], dir_r[0], i_cfg.step, bound_low, bound_high);
  assign improved    = {1'b0, epoch_total} > ({1'b0, stored_r} + {1'b0, i_cfg.threshold});
  assign more_pairs  = pairs_begun_r < pairs_r;

  always_comb begin
    mode_nxt           = mode_r;
    level_nxt          = level_r;
    dir_nxt            = dir_r;
    grace_nxt          = grace_r;
    reversed_nxt       = reversed_r;
    stored_nxt         = stored_r;
    first_nxt          = first_r;
    far_stage_nxt      = far_stage_r;
    far_retry_nxt      = far_retry_r;
    far_held_nxt       = far_held_r;
    phase_nxt          = phase_r;
    joint_dir_nxt      = joint_dir_r;
    joint_reversed_nxt = joint_reversed_r;
    refusals_nxt       = refusals_r;
    run_count_nxt      = run_count_r;
    run_dir_nxt        = run_dir_r;
    turn_nxt           = turn_r;
    kind_nxt           = kind_r;
    trial_running_nxt  = trial_running_r;
    trial_kind_nxt     = trial_kind_r;
    trial_thread_nxt   = trial_thread_r;
    trial_moved_nxt    = trial_moved_r;
    trial_level_nxt    = trial_level_r;
    guarded_nxt        = guarded_r;
    pairs_nxt          = pairs_r;
    pairs_begun_nxt    = pairs_begun_r;

    if (mode_change) begin
      mode_nxt           = mode_req;
      first_nxt          = 1'b1;
      far_stage_nxt      = CAP_FAR_DOWN;
      far_retry_nxt      = 1'b0;
      far_held_nxt       = '0;
      phase_nxt          = CAP_PHASE_JOINT;
      joint_dir_nxt      = DIR_UP;
      joint_reversed_nxt = 1'b0;
      refusals_nxt       = '0;
      run_count_nxt      = '0;
      run_dir_nxt        = DIR_UP;
      turn_nxt           = '0;
      kind_nxt           = CAP_EPOCH_REF;
      trial_running_nxt  = 1'b0;
      trial_moved_nxt    = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        level_nxt[t]    = i_cfg.init_level;
        dir_nxt[t]      = DIR_UP;
        grace_nxt[t]    = '0;
        reversed_nxt[t] = 1'b0;
      end
    end else if (!adapt_on) begin
      // EPOCH 0 ends a running trial unjudged
      kind_nxt          = CAP_EPOCH_REF;
      trial_running_nxt = 1'b0;
    end else if (epoch_end && mode_r == CAP_MODE_GLOBAL) begin
      if (grace_r[0] != '0) begin
        grace_nxt[0] = grace_r[0] - 1'b1;
        first_nxt    = grace_r[0] == GRACE_W'(1);
      end else if (first_r || improved) begin
        stored_nxt = epoch_total;
        first_nxt  = 1'b0;
        for (int t = 0; t < NUM_THREADS; t++) begin
          level_nxt[t] = global_step[LEVEL_W-1:0];
          dir_nxt[t]   = cap_dir_e'(global_step[LEVEL_W]);
        end
      end else begin
        grace_nxt[0] = i_cfg.grace;
        first_nxt    = i_cfg.grace == '0;
      end
    end else if (eval_apply && kind_r == CAP_EPOCH_REF && trial_running_r) begin
      // the trial epoch of the next pair
      kind_nxt = CAP_EPOCH_TRIAL;
    end else if (eval_apply && kind_r == CAP_EPOCH_TRIAL && void_r) begin
      // a park or settings change voids the trial, which changes nothing else
      kind_nxt          = CAP_EPOCH_REF;
      trial_running_nxt = 1'b0;
    end else if (eval_apply && kind_r == CAP_EPOCH_TRIAL && more_pairs) begin
      kind_nxt        = CAP_EPOCH_REF;
      pairs_begun_nxt = pairs_begun_r + 1'b1;
    end else if (eval_apply && kind_r == CAP_EPOCH_TRIAL) begin
      // outcome of the trial, followed by a reference epoch
      kind_nxt          = CAP_EPOCH_REF;
      trial_running_nxt = 1'b0;
      if (trial_kind_r == CAP_TRIAL_FAR) begin
        if (trial_accept) begin
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (trial_moved_r[t]) begin
              level_nxt[t] = trial_level_r[t];
            end
          end
        end
        // a far trial refused on floors alone runs once more without the threads that lost
        if (!trial_accept && over_bar && !far_retry_r) begin
          far_retry_nxt = 1'b1;
          far_held_nxt  = below_floor;
        end else begin
          far_stage_nxt = (far_stage_r == CAP_FAR_DOWN) ? CAP_FAR_UP : CAP_FAR_NONE;
          far_retry_nxt = 1'b0;
          far_held_nxt  = '0;
        end
      end else if (trial_kind_r == CAP_TRIAL_JOINT) begin
        if (trial_accept) begin
          joint_reversed_nxt = 1'b0;
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (trial_moved_r[t]) begin
              level_nxt[t] = trial_level_r[t];
            end
          end
        end else begin
          joint_dir_nxt = flip_dir(joint_dir_r);
          if (joint_reversed_r) begin
            phase_nxt          = CAP_PHASE_THREAD;
            joint_reversed_nxt = 1'b0;
            refusals_nxt       = '0;
            run_count_nxt      = '0;
            for (int t = 0; t < NUM_THREADS; t++) begin
              dir_nxt[t]      = flip_dir(joint_dir_r);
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
        dir_nxt[trial_thread_r] = flip_dir(dir_r[trial_thread_r]);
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
    end else if (choice) begin
      dir_nxt            = choice_dir;
      reversed_nxt       = choice_reversed;
      grace_nxt          = choice_grace;
      far_stage_nxt      = choice_far_stage;
      far_retry_nxt      = choice_far_retry;
      far_held_nxt       = choice_far_held;
      phase_nxt          = choice_phase;
      joint_dir_nxt      = choice_joint_dir;
      joint_reversed_nxt = choice_joint_reversed;
      refusals_nxt       = choice_refusals;
      run_count_nxt      = choice_run_count;
      turn_nxt           = choice_turn;
      if (chosen) begin
        kind_nxt          = CAP_EPOCH_TRIAL;
        trial_running_nxt = 1'b1;
        trial_kind_nxt    = choice_kind;
        trial_thread_nxt  = choice_thread;
        trial_moved_nxt   = choice_moved;
        trial_level_nxt   = choice_level;
        guarded_nxt       = ~snap_park_r;
        pairs_nxt         = (snap_pairs_r == '0) ? PAIRS_W'(1) : snap_pairs_r;
        pairs_begun_nxt   = PAIRS_W'(1);
      end
    end
  end

  // The void record gathers the records of every epoch of a trial. It is set at the choice and
  // added to in the first stage of every later evaluation, so it is complete in the second stage
  // of the evaluation that judges the trial.
  always_comb begin
    void_nxt = void_r;
    if (mode_change || !adapt_on) begin
      void_nxt = 1'b0;
    end else if (eval_first_r && trial_running_r) begin
      void_nxt = void_r || snap_record_r;
    end else if (eval_apply) begin
      void_nxt = trial_chosen ? snap_record_r : void_r && trial_running_nxt;
    end
  end

  // sums restart when the next epoch begins a trial or has none
  assign clear_ref   = eval_apply && !trial_running_nxt;
  assign clear_trial = trial_chosen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eval_first_r     <= 1'b0;
      eval_second_r    <= 1'b0;
      mode_r           <= CAP_MODE_THREAD;
      stored_r         <= '0;
      first_r          <= 1'b1;
      far_stage_r      <= CAP_FAR_DOWN;
      far_retry_r      <= 1'b0;
      far_held_r       <= '0;
      phase_r          <= CAP_PHASE_JOINT;
      joint_dir_r      <= DIR_UP;
      joint_reversed_r <= 1'b0;
      refusals_r       <= '0;
      run_count_r      <= '0;
      run_dir_r        <= DIR_UP;
      turn_r           <= '0;
      kind_r           <= CAP_EPOCH_REF;
      trial_running_r  <= 1'b0;
      trial_kind_r     <= CAP_TRIAL_THREAD;
      trial_thread_r   <= '0;
      trial_moved_r    <= '0;
      guarded_r        <= '0;
      pairs_r          <= PAIRS_W'(1);
      pairs_begun_r    <= PAIRS_W'(1);
      void_r           <= 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        level_r[t]       <= CFG_RESET.init_level;
        dir_r[t]         <= DIR_UP;
        grace_r[t]       <= '0;
        reversed_r[t]    <= 1'b0;
        trial_level_r[t] <= CFG_RESET.init_level;
      end
    end else begin
      eval_first_r     <= thread_eval_start;
      eval_second_r    <= eval_first_r && adapt_on && !mode_change;
      mode_r           <= mode_nxt;
      level_r          <= level_nxt;
      dir_r            <= dir_nxt;
      grace_r          <= grace_nxt;
      reversed_r       <= reversed_nxt;
      stored_r         <= stored_nxt;
      first_r          <= first_nxt;
      far_stage_r      <= far_stage_nxt;
      far_retry_r      <= far_retry_nxt;
      far_held_r       <= far_held_nxt;
      phase_r          <= phase_nxt;
      joint_dir_r      <= joint_dir_nxt;
      joint_reversed_r <= joint_reversed_nxt;
      refusals_r       <= refusals_nxt;
      run_count_r      <= run_count_nxt;
      run_dir_r        <= run_dir_nxt;
      turn_r           <= turn_nxt;
      kind_r           <= kind_nxt;
      trial_running_r  <= trial_running_nxt;
      trial_kind_r     <= trial_kind_nxt;
      trial_thread_r   <= trial_thread_nxt;
      trial_moved_r    <= trial_moved_nxt;
      trial_level_r    <= trial_level_nxt;
      guarded_r        <= guarded_nxt;
      pairs_r          <= pairs_nxt;
      pairs_begun_r    <= pairs_begun_nxt;
      void_r           <= void_nxt;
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
          level_now[t] = (kind_r == CAP_EPOCH_TRIAL && trial_moved_r[t]) ? trial_level_r[t] : level_r[t];
        end
      endcase
    end
  end

  gw_capctl_caps u_caps (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cfg     (i_cfg),
      .i_level   (level_now),
      .o_level   (o_level),
      .o_cap     (o_cap),
      .o_miss_cap(o_miss_cap)
  );

`ifndef SYNTHESIS
  logic thread_trial;
  logic far_chosen;
  assign thread_trial = trial_running_r && trial_kind_r == CAP_TRIAL_THREAD;
  assign far_chosen   = trial_chosen && choice_kind == CAP_TRIAL_FAR;

  // a global step never leaves the bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (epoch_end && mode_r == CAP_MODE_GLOBAL && !mode_change && grace_r[0] == '0
     && (first_r || improved) && i_cfg.step != '0)
    |=> (level_r[0] >= $past(
      bound_low
  )) && (level_r[0] <= $past(
      bound_high
  )));

  // trials only in per-thread mode, and a trial epoch only within a trial
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trial_running_r |-> mode_r == CAP_MODE_THREAD);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kind_r == CAP_EPOCH_TRIAL |-> trial_running_r);

  // the evaluation pipeline is empty at every per-thread epoch end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    epoch_end && mode_r == CAP_MODE_THREAD |-> !eval_first_r && !eval_second_r);

  // a thread trial moves its own thread alone
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    thread_trial |-> trial_moved_r == NUM_THREADS'(1) << trial_thread_r);

  // a trial never moves a thread parked at its choice, and always moves one
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trial_chosen |=> (trial_moved_r & $past(
      snap_park_r
  )) == '0 && trial_moved_r != '0);

  // a void trial changes no level, direction, phase, count or far stage
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eval_apply && kind_r == CAP_EPOCH_TRIAL && void_r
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
  ) && far_stage_r == $past(
      far_stage_r
  ) && far_retry_r == $past(
      far_retry_r
  ) && kind_r == CAP_EPOCH_REF && !trial_running_r);

  // the thread of a thread trial is not in grace
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    thread_trial |-> grace_r[trial_thread_r] == '0);

  // threads are held only for a far retry
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !far_retry_r |-> far_held_r == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) refusals_r <= REFUSALS_W'(REFUSALS_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pairs_begun_r <= pairs_r);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    // the reversed flag and grace never both set
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reversed_r[t] |-> grace_r[t] == '0);

    // a trial level lies within the bounds of its choice or keeps the accepted level
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trial_chosen && choice_moved[t]
      |-> (choice_level[t] >= snap_low_r && choice_level[t] <= snap_high_r)
          || choice_level[t] == level_r[t]);

    // a far trial moves every thread it moves to the same bound
    for (genvar u = 0; u < NUM_THREADS; u++) begin : g_other
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        far_chosen && choice_moved[t] && choice_moved[u]
        |-> choice_level[t] == choice_level[u]
            && (choice_level[t] == snap_low_r || choice_level[t] == snap_high_r));
    end
  end
`endif

endmodule
