package gw_caps_ref_pkg;
  import gw_pkg::*;

  localparam int MODE_FIXED = 0;
  localparam int MODE_GLOBAL = 1;
  localparam int MODE_THREAD = 2;

  localparam longint unsigned COUNT_MASK = 64'hffff_ffff;

  // the per-thread evaluation puts its result in force in the third cycle after the epoch end
  localparam int EVAL_DELAY = 2;

  // structure sizes as the microarchitecture document gives them
  localparam int REF_SIZE[NUM_RES] = '{
      INT_PREGS - 1 - NUM_THREADS * (ARCH_REGS - 1),
      FP_PREGS - NUM_THREADS * ARCH_REGS,
      ROB_ENTRIES,
      SCHED_ENTRIES,
      LQ_ENTRIES,
      SQ_ENTRIES,
      NUM_CHECKPOINTS
  };

  typedef enum int {
    TRIAL_NONE,
    TRIAL_THREAD,
    TRIAL_JOINT,
    TRIAL_FAR
  } trial_kind_e;

  typedef enum int {
    FAR_DOWN,
    FAR_UP,
    FAR_NONE
  } far_stage_e;

  function automatic int ref_cap(int level, int ratio, int res);
    int value;
    value = (level * ratio) / 8;
    if (value > REF_SIZE[res]) value = REF_SIZE[res];
    return (value < 1) ? 1 : value;
  endfunction

  function automatic int ref_mode(logic [1:0] mode);
    return (mode == 2'd3) ? MODE_THREAD : int'(mode);
  endfunction

  // TRIAL fields
  function automatic int ref_pairs(csr_cfg_t cfg);
    return (cfg.pairs == 0) ? 1 : int'(cfg.pairs);
  endfunction

  function automatic int ref_bar_shift(csr_cfg_t cfg);
    return int'(cfg.bar_shift);
  endfunction

  function automatic longint unsigned saturate(longint unsigned value);
    return (value > COUNT_MASK) ? COUNT_MASK : value;
  endfunction

  // xorshift generator, so that seeds give the same runs on every simulator
  class ref_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return int'(state[31:0]);
    endfunction

    function int below(int limit);
      return (limit <= 1) ? 0 : int'(next() % limit);
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int one_in);
      return below(one_in) == 0;
    endfunction
  endclass

  // per-thread mode state, saved at every epoch end so that a dropped evaluation can be undone
  typedef struct {
    int accepted[NUM_THREADS];
    bit up[NUM_THREADS];
    bit reversed[NUM_THREADS];
    int grace[NUM_THREADS];
    far_stage_e far_stage;
    bit far_retry;
    bit held[NUM_THREADS];
    bit joint_phase;
    bit joint_up;
    bit joint_reversed;
    int refusals;
    int run;
    bit run_up;
    int turn;
    bit trial_epoch;
    trial_kind_e trial_kind;
    int trial_thread;
    bit trial_up;
    bit trial_forced;
    int pairs;
    int pairs_begun;
    bit moved[NUM_THREADS];
    bit guarded[NUM_THREADS];
    int trial_level[NUM_THREADS];
    longint unsigned reference_sum[NUM_THREADS];
    longint unsigned reference_total;
    longint unsigned trial_sum[NUM_THREADS];
    longint unsigned trial_total;
    bit void_record;
    bit void_on_settings;
    longint unsigned bar;
    longint unsigned floor_count[NUM_THREADS];
  } thread_state_t;

  class capctl_ref;
    int mode;

    // epoch counter, the counts of the window and the records
    longint unsigned counter;
    longint unsigned count[NUM_THREADS];
    longint unsigned total;
    bit park_record;
    bit settings_record;
    logic [NUM_THREADS-1:0] park_before;
    csr_cfg_t cfg_before;
    bit first_cycle;

    // global mode
    longint unsigned stored;
    bit first;
    int global_level;
    bit global_up;
    int global_grace;

    // per-thread mode
    thread_state_t state;
    thread_state_t saved;

    // levels in force and the per-thread result on its way
    int in_force[NUM_THREADS];
    int pending[NUM_THREADS];
    int pending_delay;

    // registered outputs
    int out_level[NUM_THREADS];
    int out_cap[NUM_THREADS][NUM_RES];
    int out_miss_cap[NUM_RES];

    // last epoch, for the testbench
    bit epoch_ended;
    longint unsigned last_count[NUM_THREADS];
    longint unsigned last_total;
    bit last_was_trial;
    bit last_judged;
    bit last_accepted;
    bit last_guard_refused;
    bit last_void;

    // outcomes reached
    int epochs;
    int restarts;
    int reference_epochs;
    int idle_references;
    int thread_trials;
    int joint_trials;
    int far_trials;
    int forced_trials;
    int kept_up;
    int kept_down;
    int refused_up;
    int refused_down;
    int joint_kept;
    int joint_refused;
    int far_kept_down;
    int far_kept_up;
    int far_refused_down;
    int far_refused_up;
    int far_skipped;
    int far_retries;
    int far_void;
    int guard_refusals;
    int multi_pair_kept;
    int multi_pair_refused;
    int pairs_begun_later;
    int graces;
    int grace_skips;
    int to_thread_phase;
    int to_joint_phase;
    int global_steps;
    int global_graces;
    int void_trials;
    int settings_voids;
    int ended_by_epoch_zero;
    int dropped;
    int skipped_repeats;
    int joint_skipped;
    int to_joint_on_run;
    int forced_after_refusal;

    function void clear_stats();
      epochs = 0;
      restarts = 0;
      reference_epochs = 0;
      idle_references = 0;
      thread_trials = 0;
      joint_trials = 0;
      far_trials = 0;
      forced_trials = 0;
      kept_up = 0;
      kept_down = 0;
      refused_up = 0;
      refused_down = 0;
      joint_kept = 0;
      joint_refused = 0;
      far_kept_down = 0;
      far_kept_up = 0;
      far_refused_down = 0;
      far_refused_up = 0;
      far_skipped = 0;
      far_retries = 0;
      far_void = 0;
      guard_refusals = 0;
      multi_pair_kept = 0;
      multi_pair_refused = 0;
      pairs_begun_later = 0;
      graces = 0;
      grace_skips = 0;
      to_thread_phase = 0;
      to_joint_phase = 0;
      global_steps = 0;
      global_graces = 0;
      void_trials = 0;
      settings_voids = 0;
      ended_by_epoch_zero = 0;
      dropped = 0;
      skipped_repeats = 0;
      joint_skipped = 0;
      to_joint_on_run = 0;
      forced_after_refusal = 0;
    endfunction

    function new();
      clear_stats();
    endfunction

    function void end_running_trial();
      state.trial_kind = TRIAL_NONE;
      state.trial_epoch = 1'b0;
      state.void_record = 1'b0;
      state.void_on_settings = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) state.moved[t] = 1'b0;
    endfunction

    // state of the mode-change table, levels at LEVEL_INIT from the next cycle
    function void start(int new_mode, csr_cfg_t cfg);
      mode = new_mode;
      first = 1'b1;
      stored = 0;
      global_level = int'(cfg.init_level);
      global_up = 1'b1;
      global_grace = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        state.accepted[t] = int'(cfg.init_level);
        state.up[t] = 1'b1;
        state.reversed[t] = 1'b0;
        state.grace[t] = 0;
        state.held[t] = 1'b0;
        state.guarded[t] = 1'b0;
        state.trial_level[t] = int'(cfg.init_level);
        state.reference_sum[t] = 0;
        state.trial_sum[t] = 0;
        state.floor_count[t] = 0;
        in_force[t] = int'(cfg.init_level);
      end
      state.far_stage = FAR_DOWN;
      state.far_retry = 1'b0;
      state.joint_phase = 1'b1;
      state.joint_up = 1'b1;
      state.joint_reversed = 1'b0;
      state.refusals = 0;
      state.run = 0;
      state.run_up = 1'b1;
      state.turn = 0;
      state.trial_thread = 0;
      state.trial_up = 1'b1;
      state.trial_forced = 1'b0;
      state.pairs = 1;
      state.pairs_begun = 0;
      state.reference_total = 0;
      state.trial_total = 0;
      state.bar = 0;
      end_running_trial();
      pending_delay = 0;
    endfunction

    function void clear_counts();
      counter = 0;
      total = 0;
      park_record = 1'b0;
      settings_record = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) count[t] = 0;
    endfunction

    function void save();
      saved = state;
    endfunction

    function void restore();
      state = saved;
    endfunction

    function void reset(csr_cfg_t cfg);
      start(ref_mode(cfg.mode), cfg);
      clear_counts();
      park_before = '0;
      first_cycle = 1'b1;
      epoch_ended = 1'b0;
      register_outputs(cfg);
    endfunction

    function int level_now(int t, csr_cfg_t cfg);
      return (mode == MODE_FIXED) ? int'(cfg.fixed_level[t]) : in_force[t];
    endfunction

    function void register_outputs(csr_cfg_t cfg);
      for (int t = 0; t < NUM_THREADS; t++) begin
        out_level[t] = level_now(t, cfg);
        for (int r = 0; r < NUM_RES; r++)
        out_cap[t][r] = ref_cap(out_level[t], int'(cfg.ratio[r]), r);
      end
      for (int r = 0; r < NUM_RES; r++)
      out_miss_cap[r] = ref_cap(int'(cfg.miss_level), int'(cfg.ratio[r]), r);
    endfunction

    function int bound_low(csr_cfg_t cfg);
      return (cfg.low > cfg.high) ? int'(cfg.high) : int'(cfg.low);
    endfunction

    function int bound_high(csr_cfg_t cfg);
      return (cfg.low > cfg.high) ? int'(cfg.low) : int'(cfg.high);
    endfunction

    // global step of the reference climber, turned at the bounds
    function void global_step(csr_cfg_t cfg);
      int target;
      if (cfg.step == 0) return;
      if (global_up) target = global_level + int'(cfg.step);
      else target = global_level - int'(cfg.step);
      if (target >= bound_high(cfg)) begin
        global_level = bound_high(cfg);
        global_up = 1'b0;
      end else if (target <= bound_low(cfg)) begin
        global_level = bound_low(cfg);
        global_up = 1'b1;
      end else begin
        global_level = target;
      end
    endfunction

    function void evaluate_global(csr_cfg_t cfg);
      if (global_grace > 0) begin
        global_grace--;
        if (global_grace == 0) first = 1'b1;
      end else if (first || total > stored + longint'(cfg.threshold)) begin
        stored = total;
        first  = 1'b0;
        global_step(cfg);
        global_steps++;
      end else begin
        global_grace = int'(cfg.grace);
        global_graces++;
        if (global_grace == 0) first = 1'b1;
      end
      for (int t = 0; t < NUM_THREADS; t++) in_force[t] = global_level;
    endfunction

    // per-thread steps never turn the direction
    function bit blocked(int level, bit going_up, csr_cfg_t cfg);
      return going_up ? (level >= bound_high(cfg)) : (level <= bound_low(cfg));
    endfunction

    function int thread_step(int level, bit going_up, csr_cfg_t cfg);
      int target;
      if (blocked(level, going_up, cfg) || cfg.step == 0) return level;
      if (going_up) target = level + int'(cfg.step);
      else target = (level > int'(cfg.step)) ? level - int'(cfg.step) : 0;
      if (target < bound_low(cfg)) target = bound_low(cfg);
      if (target > bound_high(cfg)) target = bound_high(cfg);
      return target;
    endfunction

    function void schedule(bit trial_levels);
      for (int t = 0; t < NUM_THREADS; t++)
      pending[t] = (trial_levels && state.moved[t]) ? state.trial_level[t] : state.accepted[t];
      pending_delay = EVAL_DELAY;
    endfunction

    function void start_thread_phase();
      state.joint_phase = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        state.up[t] = state.joint_up;
        state.reversed[t] = 1'b0;
      end
      state.joint_reversed = 1'b0;
      state.refusals = 0;
      state.run = 0;
      to_thread_phase++;
    endfunction

    function void start_joint_phase();
      state.joint_phase = 1'b1;
      state.joint_reversed = 1'b0;
      state.refusals = 0;
      state.run = 0;
      to_joint_phase++;
    endfunction

    function void count_refusal();
      if (state.refusals < 2 * NUM_THREADS) state.refusals++;
      state.run = 0;
    endfunction

    function void next_far_stage();
      state.far_stage = (state.far_stage == FAR_DOWN) ? FAR_UP : FAR_NONE;
      state.far_retry = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) state.held[t] = 1'b0;
    endfunction

    // far trial of the stage, or none when the stages are done
    function bit choose_far(csr_cfg_t cfg, logic [NUM_THREADS-1:0] park);
      while (state.far_stage != FAR_NONE) begin
        int target;
        bit at_target;
        if (cfg.step == 0) begin
          state.far_stage = FAR_NONE;
          break;
        end
        target = (state.far_stage == FAR_DOWN) ? bound_low(cfg) : bound_high(cfg);
        at_target = 1'b1;
        for (int t = 0; t < NUM_THREADS; t++)
        if (!park[t] && !state.held[t] && state.accepted[t] != target) at_target = 1'b0;
        if (at_target) begin
          next_far_stage();
          far_skipped++;
          continue;
        end
        for (int t = 0; t < NUM_THREADS; t++) begin
          state.moved[t] = !park[t] && !state.held[t];
          state.guarded[t] = !park[t];
          state.trial_level[t] = state.moved[t] ? target : state.accepted[t];
        end
        state.trial_kind = TRIAL_FAR;
        state.trial_up = state.far_stage == FAR_UP;
        state.trial_forced = 1'b0;
        far_trials++;
        far_retries += state.far_retry;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void choose_trial(csr_cfg_t cfg, logic [NUM_THREADS-1:0] park);
      int unparked;
      int chosen;
      unparked = 0;
      for (int t = 0; t < NUM_THREADS; t++) if (!park[t]) unparked++;
      state.trial_kind = TRIAL_NONE;
      if (unparked < 2) return;
      if (choose_far(cfg, park)) return;

      if (!state.joint_phase && state.refusals >= 2 * unparked) begin
        start_joint_phase();
      end else if (!state.joint_phase && state.run >= unparked) begin
        state.joint_up = state.run_up;
        start_joint_phase();
        to_joint_on_run++;
      end

      if (state.joint_phase) begin
        bit all_blocked;
        all_blocked = 1'b1;
        for (int t = 0; t < NUM_THREADS; t++)
        if (!park[t] && !blocked(state.accepted[t], state.joint_up, cfg)) all_blocked = 1'b0;
        if (all_blocked && state.joint_reversed) begin
          joint_skipped++;
          start_thread_phase();
        end else begin
          state.trial_forced = all_blocked;
          if (all_blocked) begin
            state.joint_up = !state.joint_up;
            state.joint_reversed = 1'b1;
          end
          for (int t = 0; t < NUM_THREADS; t++) begin
            state.moved[t] = !park[t];
            state.guarded[t] = !park[t];
            state.trial_level[t] = state.moved[t] ?
                thread_step(state.accepted[t], state.joint_up, cfg) : state.accepted[t];
          end
          state.trial_kind = TRIAL_JOINT;
          state.trial_up   = state.joint_up;
          joint_trials++;
          forced_trials += all_blocked;
          return;
        end
      end

      // one lap from the turn pointer, stopped at the chosen thread
      chosen = -1;
      for (int k = 0; k < NUM_THREADS; k++) begin
        int t;
        t = (state.turn + k) % NUM_THREADS;
        if (park[t]) continue;
        if (state.grace[t] > 0) begin
          state.grace[t]--;
          grace_skips++;
          continue;
        end
        if (state.reversed[t] && blocked(state.accepted[t], state.up[t], cfg)) begin
          state.reversed[t] = 1'b0;
          state.grace[t] = int'(cfg.grace);
          count_refusal();
          skipped_repeats++;
          continue;
        end
        chosen = t;
        break;
      end
      if (chosen < 0) return;
      state.turn = (chosen + 1) % NUM_THREADS;
      state.trial_forced = blocked(state.accepted[chosen], state.up[chosen], cfg);
      if (state.trial_forced) begin
        state.up[chosen] = !state.up[chosen];
        state.reversed[chosen] = 1'b1;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        state.moved[t] = t == chosen;
        state.guarded[t] = !park[t];
        state.trial_level[t] = state.moved[t] ? thread_step(state.accepted[t], state.up[t], cfg) :
            state.accepted[t];
      end
      state.trial_kind = TRIAL_THREAD;
      state.trial_thread = chosen;
      state.trial_up = state.up[chosen];
      thread_trials++;
      forced_trials += state.trial_forced;
      forced_after_refusal += state.trial_forced && state.refusals > 0;
    endfunction

    function void note_records();
      if (park_record || settings_record) state.void_record = 1'b1;
      if (settings_record) state.void_on_settings = 1'b1;
    endfunction

    function void end_reference(csr_cfg_t cfg, logic [NUM_THREADS-1:0] park);
      longint unsigned shifted;
      bit running;
      reference_epochs++;
      running = state.trial_kind != TRIAL_NONE;
      for (int u = 0; u < NUM_THREADS; u++)
      state.reference_sum[u] = running ? saturate(state.reference_sum[u] + count[u]) : count[u];
      state.reference_total = running ? saturate(state.reference_total + total) : total;
      if (running) note_records();

      // bar 33 bits wide, floors not below zero
      shifted = (ref_bar_shift(cfg) == 0) ? 0 : state.reference_total >> ref_bar_shift(cfg);
      state.bar = state.reference_total + shifted;
      for (int u = 0; u < NUM_THREADS; u++) begin
        longint signed value;
        value = longint'(state.reference_sum[u]) -
            longint'(state.reference_sum[u] >> cfg.guard_shift) - longint'(cfg.guard_slack);
        state.floor_count[u] = (value < 0) ? 0 : longint'(value);
      end

      if (running) begin
        state.trial_epoch = 1'b1;
        return;
      end
      choose_trial(cfg, park);
      if (state.trial_kind == TRIAL_NONE) begin
        idle_references++;
        return;
      end
      state.pairs = ref_pairs(cfg);
      state.pairs_begun = 1;
      note_records();
      state.trial_epoch = 1'b1;
    endfunction

    function void judge_far(bit accepted, bit above_bar);
      if (accepted) begin
        for (int t = 0; t < NUM_THREADS; t++)
        if (state.moved[t]) state.accepted[t] = state.trial_level[t];
        if (state.trial_up) far_kept_up++;
        else far_kept_down++;
        next_far_stage();
        return;
      end
      if (state.trial_up) far_refused_up++;
      else far_refused_down++;
      if (above_bar && !state.far_retry) begin
        state.far_retry = 1'b1;
        for (int t = 0; t < NUM_THREADS; t++)
        state.held[t] = state.guarded[t] && state.trial_sum[t] < state.floor_count[t];
      end else begin
        next_far_stage();
      end
    endfunction

    function void judge_joint(bit accepted);
      if (accepted) begin
        for (int t = 0; t < NUM_THREADS; t++)
        if (state.moved[t]) state.accepted[t] = state.trial_level[t];
        state.joint_reversed = 1'b0;
        joint_kept++;
      end else begin
        joint_refused++;
        state.joint_up = !state.joint_up;
        if (!state.joint_reversed) state.joint_reversed = 1'b1;
        else start_thread_phase();
      end
    endfunction

    function void judge_thread(bit accepted, csr_cfg_t cfg);
      int t;
      t = state.trial_thread;
      if (accepted) begin
        state.accepted[t] = state.trial_level[t];
        state.reversed[t] = 1'b0;
        state.refusals = 0;
        if (state.run > 0 && state.run_up == state.trial_up) begin
          if (state.run < NUM_THREADS) state.run++;
        end else begin
          state.run = 1;
          state.run_up = state.trial_up;
        end
      end else begin
        state.up[t] = !state.up[t];
        if (!state.reversed[t]) begin
          state.reversed[t] = 1'b1;
        end else begin
          state.reversed[t] = 1'b0;
          state.grace[t] = int'(cfg.grace);
          graces++;
        end
        count_refusal();
      end
    endfunction

    function void end_trial(csr_cfg_t cfg);
      bit above_bar;
      bit guard_ok;
      bit first_pair;
      first_pair = state.pairs_begun == 1;
      for (int u = 0; u < NUM_THREADS; u++)
      state.trial_sum[u] = first_pair ? count[u] : saturate(state.trial_sum[u] + count[u]);
      state.trial_total = first_pair ? total : saturate(state.trial_total + total);
      note_records();

      if (state.void_record) begin
        last_void = 1'b1;
        void_trials++;
        settings_voids += state.void_on_settings;
        far_void += state.trial_kind == TRIAL_FAR;
        end_running_trial();
        return;
      end

      if (state.pairs_begun < state.pairs) begin
        state.pairs_begun++;
        pairs_begun_later++;
        state.trial_epoch = 1'b0;
        return;
      end

      above_bar = state.trial_total > state.bar;
      guard_ok  = 1'b1;
      for (int u = 0; u < NUM_THREADS; u++)
      if (state.guarded[u] && state.trial_sum[u] < state.floor_count[u]) guard_ok = 1'b0;
      last_judged = 1'b1;
      last_accepted = above_bar && guard_ok;
      last_guard_refused = above_bar && !guard_ok;
      guard_refusals += last_guard_refused;
      if (state.pairs > 1) begin
        multi_pair_kept += last_accepted;
        multi_pair_refused += !last_accepted;
      end

      case (state.trial_kind)
        TRIAL_FAR: judge_far(last_accepted, above_bar);
        TRIAL_JOINT: judge_joint(last_accepted);
        default: judge_thread(last_accepted, cfg);
      endcase
      if (state.trial_kind != TRIAL_FAR) begin
        if (last_accepted) begin
          if (state.trial_up) kept_up++;
          else kept_down++;
        end else begin
          if (state.trial_up) refused_up++;
          else refused_down++;
        end
      end
      end_running_trial();
    endfunction

    function longint unsigned epoch_in_force(csr_cfg_t cfg);
      if (mode == MODE_THREAD && cfg.epoch != 0 && cfg.epoch < 3) return 3;
      return longint'(cfg.epoch);
    endfunction

    function longint unsigned settle_in_force(csr_cfg_t cfg);
      if (mode == MODE_THREAD && cfg.settle < 3) return 3;
      return longint'(cfg.settle);
    endfunction

    // an evaluation in flight is undone, so the state is that of before the epoch end
    function void drop_evaluation();
      if (pending_delay == 0) return;
      restore();
      pending_delay = 0;
      dropped++;
    endfunction

    function bit settings_changed(csr_cfg_t cfg);
      return cfg.epoch != cfg_before.epoch || cfg.settle != cfg_before.settle ||
          cfg.low != cfg_before.low || cfg.high != cfg_before.high;
    endfunction

    // one clock edge with the inputs of the cycle before it
    function void clock(bit rst_n, csr_cfg_t cfg, int commits[NUM_THREADS],
                        logic [NUM_THREADS-1:0] park);
      int next_mode;
      bit park_change;
      bit settings_change;
      epoch_ended = 1'b0;
      if (!rst_n) begin
        reset(cfg);
        return;
      end

      register_outputs(cfg);
      if (cfg.epoch == 0) drop_evaluation();
      if (pending_delay > 0) begin
        pending_delay--;
        if (pending_delay == 0) in_force = pending;
      end
      next_mode = ref_mode(cfg.mode);
      park_change = park != park_before;
      park_before = park;
      // the first cycle after reset and the first after EPOCH 0 record no change
      settings_change = !first_cycle && cfg_before.epoch != 0 && settings_changed(cfg);
      cfg_before = cfg;
      first_cycle = 1'b0;

      if (cfg.epoch == 0) begin
        clear_counts();
        if (next_mode != mode) begin
          start(next_mode, cfg);
          restarts++;
        end else if (mode == MODE_THREAD) begin
          if (state.trial_kind != TRIAL_NONE) ended_by_epoch_zero++;
          end_running_trial();
          for (int t = 0; t < NUM_THREADS; t++) in_force[t] = state.accepted[t];
        end
        return;
      end

      if (park_change) park_record = 1'b1;
      if (settings_change) settings_record = 1'b1;
      if (counter >= settle_in_force(cfg)) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          count[t] = saturate(count[t] + longint'(commits[t]));
          total = saturate(total + longint'(commits[t]));
        end
      end

      if (counter + 1 < epoch_in_force(cfg)) begin
        counter++;
        return;
      end

      epoch_ended = 1'b1;
      epochs++;
      last_count = count;
      last_total = total;
      last_was_trial = mode == MODE_THREAD && state.trial_epoch;
      last_judged = 1'b0;
      last_accepted = 1'b0;
      last_guard_refused = 1'b0;
      last_void = 1'b0;
      if (next_mode != mode) begin
        start(next_mode, cfg);
        restarts++;
      end else if (mode == MODE_GLOBAL) begin
        evaluate_global(cfg);
      end else if (mode == MODE_THREAD) begin
        save();
        if (state.trial_epoch) end_trial(cfg);
        else end_reference(cfg, park);
        schedule(state.trial_epoch);
      end
      clear_counts();
    endfunction

    // cycles left in the epoch, the current one included
    function longint unsigned cycles_left(csr_cfg_t cfg);
      longint unsigned length;
      if (cfg.epoch == 0) return 0;
      length = epoch_in_force(cfg);
      if (counter + 1 >= length) return 1;
      return length - counter;
    endfunction

    // a level that the bounds rule cannot describe
    function bit outside(csr_cfg_t cfg);
      if (mode == MODE_GLOBAL)
        return global_level < bound_low(cfg) || global_level > bound_high(cfg);
      if (mode != MODE_THREAD) return 1'b0;
      for (int t = 0; t < NUM_THREADS; t++)
      if (state.accepted[t] < bound_low(cfg) || state.accepted[t] > bound_high(cfg)) return 1'b1;
      return 1'b0;
    endfunction
  endclass

endpackage
