module gw_capctl_choice
  import gw_pkg::*;
(
    // settings and park state of the last cycle of the reference epoch
    input logic   [NUM_THREADS-1:0] i_park,
    input level_t                   i_low,
    input level_t                   i_high,
    input level_t                   i_step,
    input logic   [    GRACE_W-1:0] i_grace,

    // accepted levels and their steps
    input level_t [NUM_THREADS-1:0] i_level,
    input level_t [NUM_THREADS-1:0] i_level_up,
    input level_t [NUM_THREADS-1:0] i_level_down,
    input logic   [NUM_THREADS-1:0] i_blocked_up,
    input logic   [NUM_THREADS-1:0] i_blocked_down,

    // search state
    input cap_dir_e   [NUM_THREADS-1:0]              i_dir,
    input logic       [NUM_THREADS-1:0]              i_reversed,
    input logic       [NUM_THREADS-1:0][GRACE_W-1:0] i_grace_count,
    input cap_far_e                                  i_far_stage,
    input logic                                      i_far_retry,
    input logic       [NUM_THREADS-1:0]              i_far_held,
    input cap_phase_e                                i_phase,
    input cap_dir_e                                  i_joint_dir,
    input logic                                      i_joint_reversed,
    input logic       [ REFUSALS_W-1:0]              i_refusals,
    input logic       [      RUN_W-1:0]              i_run_count,
    input cap_dir_e                                  i_run_dir,
    input thread_t                                   i_turn,

    output logic                                      o_enough,
    output logic                                      o_chosen,
    output cap_dir_e   [NUM_THREADS-1:0]              o_dir,
    output logic       [NUM_THREADS-1:0]              o_reversed,
    output logic       [NUM_THREADS-1:0][GRACE_W-1:0] o_grace_count,
    output cap_far_e                                  o_far_stage,
    output logic                                      o_far_retry,
    output logic       [NUM_THREADS-1:0]              o_far_held,
    output cap_phase_e                                o_phase,
    output cap_dir_e                                  o_joint_dir,
    output logic                                      o_joint_reversed,
    output logic       [ REFUSALS_W-1:0]              o_refusals,
    output logic       [      RUN_W-1:0]              o_run_count,
    output thread_t                                   o_turn,
    output cap_trial_e                                o_trial_kind,
    output thread_t                                   o_trial_thread,
    output logic       [NUM_THREADS-1:0]              o_trial_moved,
    output level_t     [NUM_THREADS-1:0]              o_trial_level
);

  localparam int UNPARKED_W = $clog2(NUM_THREADS + 1);

  // unparked threads
  logic [NUM_THREADS-1:0] unparked;
  logic [ UNPARKED_W-1:0] unparked_count;

  always_comb begin
    unparked = ~i_park;
    unparked_count = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      unparked_count += UNPARKED_W'(unparked[t]);
    end
  end

  // far trial to the bound of the stage, passing on at once when every candidate is there
  logic     [NUM_THREADS-1:0] at_low;
  logic     [NUM_THREADS-1:0] at_high;
  logic     [NUM_THREADS-1:0] far_candidates;
  logic     [NUM_THREADS-1:0] far_moved;
  cap_far_e                   far_stage;
  logic                       far_released;
  logic                       far_run;
  logic                       far_to_high;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      at_low[t]  = i_level[t] == i_low;
      at_high[t] = i_level[t] == i_high;
    end
    far_candidates = unparked & ~i_far_held;
    far_moved      = far_candidates;
    far_stage      = i_far_stage;
    far_released   = 1'b0;
    far_run        = 1'b0;
    far_to_high    = 1'b0;
    if (i_far_stage == CAP_FAR_NONE) begin
      far_stage = CAP_FAR_NONE;
    end else if (i_step == '0) begin
      far_stage = CAP_FAR_NONE;
    end else if (i_far_stage == CAP_FAR_DOWN && (far_candidates & ~at_low) != '0) begin
      far_run = 1'b1;
    end else if (i_far_stage == CAP_FAR_DOWN && (unparked & ~at_high) != '0) begin
      far_stage    = CAP_FAR_UP;
      far_released = 1'b1;
      far_run      = 1'b1;
      far_to_high  = 1'b1;
      far_moved    = unparked;
    end else if (i_far_stage == CAP_FAR_UP && (far_candidates & ~at_high) != '0) begin
      far_run     = 1'b1;
      far_to_high = 1'b1;
    end else begin
      far_stage    = CAP_FAR_NONE;
      far_released = 1'b1;
    end
  end

  // return to the joint phase
  logic     refusal_entry;
  logic     run_entry;
  logic     enter_joint;
  cap_dir_e entry_dir;
  logic     choice_joint;

  always_comb begin
    refusal_entry = i_phase == CAP_PHASE_THREAD
                    && {1'b0, i_refusals} >= ((REFUSALS_W + 1)'(unparked_count) << 1);
    run_entry = i_phase == CAP_PHASE_THREAD && !refusal_entry
                && (RUN_W + 1)'(i_run_count) >= (RUN_W + 1)'(unparked_count);
    enter_joint = refusal_entry || run_entry;
    entry_dir = run_entry ? i_run_dir : i_joint_dir;
    choice_joint = i_phase == CAP_PHASE_JOINT || enter_joint;
  end

  // joint trial, forced the other way when every unparked thread is blocked, and not
  // run when that move was just refused
  logic     joint_forced;
  logic     joint_skip;
  cap_dir_e joint_trial_dir;

  always_comb begin
    joint_forced = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (unparked[t] && !(entry_dir == DIR_UP ? i_blocked_up[t] : i_blocked_down[t])) begin
        joint_forced = 1'b0;
      end
    end
    joint_skip = choice_joint && joint_forced && i_joint_reversed && !enter_joint;
    joint_trial_dir = joint_forced ? flip_dir(entry_dir) : entry_dir;
  end

  // a skipped joint trial starts the thread phase within the same choice
  cap_dir_e [NUM_THREADS-1:0] choice_dir;
  logic     [NUM_THREADS-1:0] choice_reversed;
  logic     [NUM_THREADS-1:0] forced;
  logic     [NUM_THREADS-1:0] eligible;
  logic     [NUM_THREADS-1:0] skip;
  logic     [NUM_THREADS-1:0] runnable;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      choice_dir[t]      = joint_skip ? i_joint_dir : i_dir[t];
      choice_reversed[t] = joint_skip ? 1'b0 : i_reversed[t];
      forced[t]          = choice_dir[t] == DIR_UP ? i_blocked_up[t] : i_blocked_down[t];
      eligible[t]        = unparked[t] && i_grace_count[t] == '0;
    end
    skip     = eligible & forced & choice_reversed;
    runnable = eligible & ~skip;
  end

  // thread trial, first runnable thread of one lap from the turn pointer
  logic     [NUM_THREADS-1:0] from_turn;
  logic     [NUM_THREADS-1:0] runnable_upper;
  logic     [NUM_THREADS-1:0] pick_onehot;
  logic     [NUM_THREADS-1:0] passed;
  logic     [NUM_THREADS-1:0] skipped;
  logic                       pick_valid;
  thread_t                    pick;
  logic                       pick_forced;
  cap_dir_e                   pick_dir;

  always_comb begin
    from_turn      = ~((NUM_THREADS'(1) << i_turn) - 1'b1);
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
    pick = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pick_onehot[t]) begin
        pick = pick | thread_t'(t);
      end
    end
    pick_forced = forced[pick];
    pick_dir    = pick_forced ? flip_dir(choice_dir[pick]) : choice_dir[pick];
  end

  // refusals after the skipped candidates, saturating
  logic [  REFUSALS_W:0] refusals_sum;
  logic [REFUSALS_W-1:0] refusals_after_skip;

  always_comb begin
    refusals_sum = joint_skip ? '0 : {1'b0, i_refusals};
    for (int t = 0; t < NUM_THREADS; t++) begin
      refusals_sum += (REFUSALS_W + 1)'(skipped[t]);
    end
    refusals_after_skip = refusals_sum > (REFUSALS_W + 1)'(REFUSALS_MAX) ?
                          REFUSALS_W'(REFUSALS_MAX) : refusals_sum[REFUSALS_W-1:0];
  end

  // next state when the choice is made
  always_comb begin
    o_enough         = unparked_count >= UNPARKED_W'(2);
    o_chosen         = far_run || (choice_joint && !joint_skip) || pick_valid;
    o_dir            = i_dir;
    o_reversed       = i_reversed;
    o_grace_count    = i_grace_count;
    o_far_stage      = far_stage;
    o_far_retry      = far_released ? 1'b0 : i_far_retry;
    o_far_held       = far_released ? '0 : i_far_held;
    o_phase          = i_phase;
    o_joint_dir      = i_joint_dir;
    o_joint_reversed = i_joint_reversed;
    o_refusals       = i_refusals;
    o_run_count      = i_run_count;
    o_turn           = i_turn;
    o_trial_kind     = CAP_TRIAL_THREAD;
    o_trial_thread   = pick;
    o_trial_moved    = pick_onehot;
    o_trial_level    = i_level;

    if (far_run) begin
      o_trial_kind  = CAP_TRIAL_FAR;
      o_trial_moved = far_moved;
      for (int t = 0; t < NUM_THREADS; t++) begin
        o_trial_level[t] = far_to_high ? i_high : i_low;
      end
    end else begin
      if (enter_joint) begin
        o_phase     = CAP_PHASE_JOINT;
        o_refusals  = '0;
        o_run_count = '0;
      end
      if (choice_joint && !joint_skip) begin
        o_phase          = CAP_PHASE_JOINT;
        o_trial_kind     = CAP_TRIAL_JOINT;
        o_trial_moved    = unparked;
        o_joint_dir      = joint_trial_dir;
        o_joint_reversed = (i_joint_reversed && !enter_joint) || joint_forced;
        for (int t = 0; t < NUM_THREADS; t++) begin
          o_trial_level[t] = (joint_trial_dir == DIR_UP) ? i_level_up[t] : i_level_down[t];
        end
      end else begin
        if (joint_skip) begin
          o_phase          = CAP_PHASE_THREAD;
          o_joint_reversed = 1'b0;
          o_run_count      = '0;
          o_dir            = choice_dir;
          o_reversed       = '0;
        end
        o_refusals = refusals_after_skip;
        if (skipped != '0) begin
          o_run_count = '0;
        end
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (passed[t] && unparked[t] && i_grace_count[t] != '0) begin
            o_grace_count[t] = i_grace_count[t] - 1'b1;
          end
          if (skipped[t]) begin
            o_reversed[t]    = 1'b0;
            o_grace_count[t] = i_grace;
          end
        end
        if (pick_valid) begin
          o_turn              = pick + 1'b1;
          o_dir[pick]         = pick_dir;
          o_reversed[pick]    = choice_reversed[pick] || pick_forced;
          o_trial_level[pick] = (pick_dir == DIR_UP) ? i_level_up[pick] : i_level_down[pick];
        end
      end
    end
  end

endmodule
