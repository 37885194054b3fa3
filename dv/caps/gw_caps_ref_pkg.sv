package gw_caps_ref_pkg;
  import gw_pkg::*;

  localparam int MODE_FIXED = 0;
  localparam int MODE_GLOBAL = 1;
  localparam int MODE_THREAD = 2;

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

  function automatic int ref_cap(int level, int ratio, int res);
    int value;
    value = (level * ratio) / 8;
    return (value < REF_SIZE[res]) ? value : REF_SIZE[res];
  endfunction

  function automatic int ref_mode(logic [1:0] mode);
    return (mode == 2'd3) ? MODE_THREAD : int'(mode);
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

  class capctl_ref;
    int mode;
    longint unsigned counter;
    longint unsigned count;
    longint unsigned stored;
    bit first;

    // global mode
    int global_level;
    bit global_up;
    int global_grace;

    // per-thread mode, candidate NUM_THREADS is the joint candidate
    int accepted[NUM_THREADS];
    bit up[NUM_THREADS];
    int grace[NUM_THREADS];
    bit reversed[NUM_THREADS];
    bit joint_up;
    int joint_grace;
    bit joint_reversed;
    bit trial;
    int trial_candidate;
    bit on_trial[NUM_THREADS];
    int trial_level[NUM_THREADS];
    bit trial_up[NUM_THREADS];
    int last_tried;

    // registered outputs
    int out_level[NUM_THREADS];
    int out_cap[NUM_THREADS][NUM_RES];
    int out_miss_cap[NUM_RES];

    // epoch bookkeeping for the testbench
    bit epoch_ended;
    longint unsigned last_count;
    int epochs;
    int accepts;
    int reverts;
    int joint_trials;
    int joint_accepts;
    int joint_turns;
    int turns;
    int graces;
    int joint_grace_skips;
    int empty_epochs;
    int restarts;

    function void start(int new_mode, csr_cfg_t cfg);
      mode = new_mode;
      first = 1'b1;
      stored = 0;
      global_level = int'(cfg.init_level);
      global_up = 1'b1;
      global_grace = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        accepted[t] = int'(cfg.init_level);
        up[t] = 1'b1;
        grace[t] = 0;
        reversed[t] = 1'b0;
        on_trial[t] = 1'b0;
        trial_level[t] = 0;
        trial_up[t] = 1'b1;
      end
      joint_up = 1'b1;
      joint_grace = 0;
      joint_reversed = 1'b0;
      trial = 1'b0;
      trial_candidate = 0;
    endfunction

    // the round-robin position is kept over mode changes and starts at thread 0 after reset
    function void reset(csr_cfg_t cfg);
      start(ref_mode(cfg.mode), cfg);
      last_tried = NUM_THREADS;
      counter = 0;
      count = 0;
      epoch_ended = 1'b0;
      register_outputs(cfg);
    endfunction

    function int level_now(int t, csr_cfg_t cfg);
      case (mode)
        MODE_FIXED: return int'(cfg.fixed_level[t]);
        MODE_GLOBAL: return global_level;
        default: return (trial && on_trial[t]) ? trial_level[t] : accepted[t];
      endcase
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

    // a step that ends outside the bounds lands on the bound
    function void step(int level, bit going_up, csr_cfg_t cfg, output int new_level,
                       output bit new_up);
      int low;
      int high;
      int stride;
      int target;
      low  = int'(cfg.low);
      high = int'(cfg.high);
      if (low > high) begin
        low  = int'(cfg.high);
        high = int'(cfg.low);
      end
      stride = int'(cfg.step);
      new_level = level;
      new_up = going_up;
      if (stride == 0) return;
      if (going_up) begin
        target = level + stride;
        if (target >= high) begin
          new_level = high;
          new_up = 1'b0;
        end else if (target < low) begin
          new_level = low;
        end else begin
          new_level = target;
        end
      end else begin
        target = level - stride;
        if (target <= low) begin
          new_level = low;
          new_up = 1'b1;
        end else if (target > high) begin
          new_level = high;
        end else begin
          new_level = target;
        end
      end
    endfunction

    function bit improved(longint unsigned total, csr_cfg_t cfg);
      return total > stored + longint'(cfg.threshold);
    endfunction

    function void evaluate_global(longint unsigned total, csr_cfg_t cfg);
      if (global_grace > 0) begin
        global_grace--;
        if (global_grace == 0) first = 1'b1;
      end else if (first || improved(total, cfg)) begin
        stored = total;
        first  = 1'b0;
        step(global_level, global_up, cfg, global_level, global_up);
      end else begin
        global_grace = int'(cfg.grace);
        if (global_grace == 0) first = 1'b1;
      end
    endfunction

    function void evaluate_thread(longint unsigned total, csr_cfg_t cfg,
                                  logic [NUM_THREADS-1:0] park);
      bit joint;
      joint = trial_candidate == NUM_THREADS;

      // outcome of the trial
      if (trial && improved(total, cfg)) begin
        stored = total;
        accepts++;
        if (joint) begin
          bit turned;
          turned = 1'b0;
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (!on_trial[t]) continue;
            accepted[t] = trial_level[t];
            if (trial_up[t] != joint_up) turned = 1'b1;
          end
          if (turned) begin
            joint_up = !joint_up;
            joint_turns++;
          end
          joint_accepts++;
          joint_reversed = 1'b0;
        end else begin
          accepted[trial_candidate] = trial_level[trial_candidate];
          up[trial_candidate] = trial_up[trial_candidate];
          reversed[trial_candidate] = 1'b0;
        end
      end else if (trial) begin
        reverts++;
        if (joint) begin
          joint_up = !joint_up;
          if (joint_reversed) begin
            joint_grace = int'(cfg.grace);
            graces++;
          end else begin
            turns++;
          end
          joint_reversed = !joint_reversed;
        end else begin
          up[trial_candidate] = !up[trial_candidate];
          if (reversed[trial_candidate]) begin
            grace[trial_candidate] = int'(cfg.grace);
            graces++;
          end else begin
            turns++;
          end
          reversed[trial_candidate] = !reversed[trial_candidate];
        end
      end else begin
        stored = total;
        empty_epochs++;
      end
      trial = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) on_trial[t] = 1'b0;

      // next trial, round-robin after the last candidate tried
      for (int k = 1; k <= NUM_THREADS + 1; k++) begin
        int c;
        c = (last_tried + k) % (NUM_THREADS + 1);
        if (c < NUM_THREADS) begin
          if (park[c]) continue;
          if (grace[c] > 0) begin
            grace[c]--;
            continue;
          end
        end else begin
          if (&park) continue;
          if (joint_grace > 0) begin
            joint_grace--;
            joint_grace_skips++;
            continue;
          end
        end
        trial = 1'b1;
        trial_candidate = c;
        last_tried = c;
        break;
      end

      // trial levels
      if (trial && trial_candidate < NUM_THREADS) begin
        on_trial[trial_candidate] = 1'b1;
        step(accepted[trial_candidate], up[trial_candidate], cfg, trial_level[trial_candidate],
             trial_up[trial_candidate]);
      end else if (trial) begin
        joint_trials++;
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (park[t]) continue;
          on_trial[t] = 1'b1;
          step(accepted[t], joint_up, cfg, trial_level[t], trial_up[t]);
        end
      end
    endfunction

    // one clock edge with the inputs of the cycle before it
    function void clock(bit rst_n, csr_cfg_t cfg, int commits, logic [NUM_THREADS-1:0] park);
      int next_mode;
      longint unsigned total;
      epoch_ended = 1'b0;
      if (!rst_n) begin
        reset(cfg);
        return;
      end

      register_outputs(cfg);
      next_mode = ref_mode(cfg.mode);

      if (cfg.epoch == 0) begin
        counter = 0;
        count   = 0;
        if (next_mode != mode) begin
          start(next_mode, cfg);
          restarts++;
        end
        return;
      end

      total = count + longint'(commits);
      if (counter + 1 >= longint'(cfg.epoch)) begin
        epoch_ended = 1'b1;
        last_count  = total;
        epochs++;
        if (next_mode != mode) begin
          start(next_mode, cfg);
          restarts++;
        end else if (mode == MODE_GLOBAL) begin
          evaluate_global(total, cfg);
        end else if (mode == MODE_THREAD) begin
          evaluate_thread(total, cfg, park);
        end
        counter = 0;
        count   = 0;
      end else begin
        counter++;
        count = total;
      end
    endfunction

    // a level that the bounds rule cannot describe
    function bit outside(csr_cfg_t cfg);
      int low;
      int high;
      low  = (cfg.low > cfg.high) ? int'(cfg.high) : int'(cfg.low);
      high = (cfg.low > cfg.high) ? int'(cfg.low) : int'(cfg.high);
      if (mode == MODE_GLOBAL) return global_level < low || global_level > high;
      if (mode != MODE_THREAD) return 1'b0;
      for (int t = 0; t < NUM_THREADS; t++)
      if (accepted[t] < low || accepted[t] > high) return 1'b1;
      return 1'b0;
    endfunction

    // cycles left in the epoch, the current one included
    function longint unsigned cycles_left(csr_cfg_t cfg);
      if (cfg.epoch == 0) return 0;
      if (counter + 1 >= longint'(cfg.epoch)) return 1;
      return longint'(cfg.epoch) - counter;
    endfunction
  endclass

endpackage
