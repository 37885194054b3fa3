module gw_capctl_tb;
  import gw_pkg::*;
  import gw_caps_ref_pkg::*;

  localparam int MAX_REPORTS = 12;
  localparam int LEVEL_MAX = 2 ** LEVEL_W - 1;

  // LEVEL_INIT after reset as the level field carries it
  localparam int RESET_LEVEL = int'(level_t'(40));

  logic                                     clk;
  logic                                     rst_n;
  csr_cfg_t                                 cfg;
  commit_t  [COMMIT_WIDTH-1:0]              commit;
  logic     [ NUM_THREADS-1:0]              park;
  level_t   [ NUM_THREADS-1:0]              level;
  cap_t     [ NUM_THREADS-1:0][NUM_RES-1:0] cap;
  cap_t     [     NUM_RES-1:0]              miss_cap;

  gw_capctl u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_commit     (commit),
      .i_park_active(park),
      .o_level      (level),
      .o_cap        (cap),
      .o_miss_cap   (miss_cap)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  capctl_ref model;
  capctl_ref previous;
  capctl_ref earlier;
  bit keep_previous;
  csr_cfg_t previous_cfg;
  csr_cfg_t earlier_cfg;
  logic [NUM_THREADS-1:0] previous_park;
  logic [NUM_THREADS-1:0] earlier_park;
  int previous_commits[NUM_THREADS];
  int earlier_commits[NUM_THREADS];
  ref_random rng;

  int commits[NUM_THREADS];
  longint unsigned cycle_count;
  bit reset_edge;
  string test_name;
  int test_checks;
  int test_errors;
  int compare_errors;
  int total_checks;
  int total_errors;
  int tests_passed;
  int tests_failed;
  string summary[$];

  // An arm that ends in a return gets no coverage count from Verilator 5.052, so the cycles in
  // which such an arm of gw_capctl decides a step or a cap are counted here. The values it gives
  // are checked against the model like every other output.
  int clamp_up_high;
  int clamp_up_low;
  int clamp_down_high;
  int clamp_down_low;
  int cap_floor;

  always @(negedge clk) begin
    if (rst_n && u_dut.eval_first_r && u_dut.snap_step_r != '0) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        int unsigned level_now;
        int unsigned sum;
        int unsigned difference;
        level_now = u_dut.level_r[t];
        sum = level_now + u_dut.snap_step_r;
        difference = (level_now > u_dut.snap_step_r) ? level_now - u_dut.snap_step_r : 0;
        if (level_now < u_dut.snap_high_r) begin
          if (sum > u_dut.snap_high_r) clamp_up_high++;
          else if (sum < u_dut.snap_low_r) clamp_up_low++;
        end
        if (level_now > u_dut.snap_low_r) begin
          if (difference > u_dut.snap_high_r) clamp_down_high++;
          else if (difference < u_dut.snap_low_r) clamp_down_low++;
        end
      end
    end
    if (rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++)
      for (int r = 0; r < NUM_RES; r++)
      if (int'(u_dut.u_caps.i_level[t]) * int'(cfg.ratio[r]) < 8) cap_floor++;
    end
  end

  // A thread trial is chosen only while the accepted run is shorter than the unparked count, so the
  // run count stays below NUM_THREADS until the trial is judged. The coverage exclusion of the
  // saturation arm of the run count rests on this.
  always @(negedge clk) begin
    if (rst_n && u_dut.trial_running_r && u_dut.trial_kind_r == CAP_TRIAL_THREAD)
      assert (int'(u_dut.run_count_r) < NUM_THREADS)
      else $error("run count %0d during a thread trial", u_dut.run_count_r);
  end

  function automatic void clear_probes();
    clamp_up_high = 0;
    clamp_up_low = 0;
    clamp_down_high = 0;
    clamp_down_low = 0;
    cap_floor = 0;
  endfunction

  function automatic void probes_now(output int counts[5]);
    counts = '{clamp_up_high, clamp_up_low, clamp_down_high, clamp_down_low, cap_floor};
  endfunction

  function automatic string probe_text(int counts[5]);
    return $sformatf(
        "step clamped up to HIGH %0d, up to LOW %0d, down to HIGH %0d, down to LOW %0d, caps raised to 1 %0d",
        counts[0],
        counts[1],
        counts[2],
        counts[3],
        counts[4]
    );
  endfunction

  // bookkeeping

  task automatic begin_test(string name);
    test_name = name;
    test_checks = 0;
    test_errors = 0;
    compare_errors = 0;
  endtask

  task automatic end_test();
    string line;
    total_checks += test_checks;
    total_errors += test_errors;
    if (test_errors == 0) tests_passed++;
    else tests_failed++;
    line = $sformatf(
        "%-22s %8d checks %6d errors  %s",
        test_name,
        test_checks,
        test_errors,
        (test_errors == 0) ? "PASS" : "FAIL"
    );
    summary.push_back(line);
    $display("[capctl] %s", line);
  endtask

  function automatic void fail(string what);
    test_errors++;
    compare_errors++;
    if (compare_errors <= MAX_REPORTS)
      $display("[capctl] %s cycle %0d: %s", test_name, cycle_count, what);
  endfunction

  function automatic void check(bit ok, string what);
    test_checks++;
    if (!ok) begin
      test_errors++;
      $display("[capctl] %s cycle %0d: check failed: %s", test_name, cycle_count, what);
    end
  endfunction

  // outputs right after a reset edge are checked by test_reset alone
  function automatic void compare();
    if (reset_edge) return;
    for (int t = 0; t < NUM_THREADS; t++) begin
      test_checks++;
      if (int'(level[t]) != model.out_level[t])
        fail($sformatf("o_level[%0d] expected %0d seen %0d", t, model.out_level[t], level[t]));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        test_checks++;
        if (int'(cap[t][r]) != model.out_cap[t][r])
          fail($sformatf(
               "o_cap[%0d][%0d] expected %0d seen %0d (level %0d ratio %0d)",
               t,
               r,
               model.out_cap[t][r],
               cap[t][r],
               model.out_level[t],
               cfg.ratio[r]
               ));
      end
    end
    for (int r = 0; r < NUM_RES; r++) begin
      test_checks++;
      if (int'(miss_cap[r]) != model.out_miss_cap[r])
        fail($sformatf(
             "o_miss_cap[%0d] expected %0d seen %0d", r, model.out_miss_cap[r], miss_cap[r]));
    end
  endfunction

  // stimulus

  // each thread's commits go to random slots, the other slots carry random invalid content
  task automatic drive_commits();
    logic [COMMIT_WIDTH-1:0] used;
    used = '0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit[c] = commit_t'({rng.next(), rng.next(), rng.next()});
      commit[c].valid = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int n = 0; n < commits[t]; n++) begin
        int slot;
        slot = rng.below(COMMIT_WIDTH);
        while (used[slot]) slot = (slot + 1) % COMMIT_WIDTH;
        used[slot] = 1'b1;
        commit[slot].valid = 1'b1;
        commit[slot].thread = thread_t'(t);
      end
    end
  endtask

  function automatic void no_commits();
    for (int t = 0; t < NUM_THREADS; t++) commits[t] = 0;
  endfunction

  // up to a full commit width over random threads
  function automatic void random_commits(int number);
    no_commits();
    for (int n = 0; n < number && n < COMMIT_WIDTH; n++) commits[rng.below(NUM_THREADS)]++;
  endfunction

  task automatic cycle();
    drive_commits();
    reset_edge = !rst_n;
    if (keep_previous) begin
      earlier = previous;
      earlier_cfg = previous_cfg;
      earlier_park = previous_park;
      earlier_commits = previous_commits;
      previous = new model;
      previous_cfg = cfg;
      previous_park = park;
      previous_commits = commits;
    end
    model.clock(rst_n, cfg, commits, park);
    @(negedge clk);
    cycle_count++;
    compare();
  endtask

  task automatic idle(int cycles);
    no_commits();
    repeat (cycles) cycle();
  endtask

  // the register block resets MODE, LEVEL_INIT, SETTLE and GUARD, and the unit sees those values in reset
  task automatic do_reset(int cycles);
    csr_cfg_t kept;
    kept = cfg;
    cfg.mode = CAP_MODE_THREAD;
    cfg.init_level = level_t'(40);
    rst_n = 1'b0;
    no_commits();
    repeat (cycles) cycle();
    rst_n = 1'b1;
    cfg   = kept;
  endtask

  // counted cycles left in the epoch, the current one included
  function automatic longint unsigned counted_left();
    longint unsigned left;
    longint unsigned first;
    left = model.cycles_left(cfg);
    if (left == 0) return 0;
    first = model.settle_in_force(cfg);
    if (model.counter > first) first = model.counter;
    if (first >= model.counter + left) return 0;
    return model.counter + left - first;
  endfunction

  // runs to the end of the epoch with exactly these counts in its window, and random
  // commits in its uncounted start when noise is set
  task automatic run_counts(int wanted[NUM_THREADS], bit noise = 1'b1);
    int remaining[NUM_THREADS];
    int sum;
    longint unsigned left;
    remaining = wanted;
    sum = 0;
    for (int t = 0; t < NUM_THREADS; t++) sum += wanted[t];
    left = counted_left();
    if (model.cycles_left(cfg) == 0 || longint'(sum) > COMMIT_WIDTH * left)
      $fatal(1, "run_counts: %0d commits in %0d counted cycles", sum, left);
    forever begin
      if (model.counter < model.settle_in_force(cfg)) begin
        if (noise) random_commits(rng.range(0, COMMIT_WIDTH));
        else no_commits();
      end else begin
        int low;
        int number;
        low = sum - COMMIT_WIDTH * int'(counted_left() - 1);
        if (low < 0) low = 0;
        number = rng.range(low, (sum < COMMIT_WIDTH) ? sum : COMMIT_WIDTH);
        no_commits();
        for (int n = 0; n < number; n++) begin
          int t;
          t = rng.below(NUM_THREADS);
          while (remaining[t] == 0) t = (t + 1) % NUM_THREADS;
          remaining[t]--;
          commits[t]++;
        end
        sum -= number;
      end
      cycle();
      if (model.epoch_ended) break;
    end
    no_commits();
    check(sum == 0 && counts_match(wanted), $sformatf("epoch stimulus %p", wanted));
  endtask

  function automatic bit counts_match(int wanted[NUM_THREADS]);
    for (int t = 0; t < NUM_THREADS; t++)
    if (model.last_count[t] != longint'(wanted[t])) return 1'b0;
    return 1'b1;
  endfunction

  // a total over random threads, for global mode
  task automatic run_epoch(int total);
    int wanted[NUM_THREADS];
    for (int t = 0; t < NUM_THREADS; t++) wanted[t] = 0;
    for (int n = 0; n < total; n++) wanted[rng.below(NUM_THREADS)]++;
    run_counts(wanted);
  endtask

  // counts of the first four threads, the others commit nothing
  task automatic run4(int count0, int count1, int count2, int count3);
    int wanted[NUM_THREADS];
    int given[4];
    given = '{count0, count1, count2, count3};
    for (int t = 0; t < NUM_THREADS; t++) wanted[t] = (t < 4) ? given[t] : 0;
    run_counts(wanted);
  endtask

  // every thread commits the same count
  task automatic run_even(int each);
    int wanted[NUM_THREADS];
    for (int t = 0; t < NUM_THREADS; t++) wanted[t] = each;
    run_counts(wanted);
  endtask

  // the global level in force appears on o_level one cycle later
  task automatic expect_all(int expected, string what);
    idle(1);
    for (int t = 0; t < NUM_THREADS; t++)
      check(int'(level[t]) == expected, $sformatf(
            "%s: o_level[%0d] expected %0d seen %0d", what, t, expected, level[t]));
  endtask

  task automatic expect_one(int t, int expected, string what);
    idle(1);
    check(int'(level[t]) == expected, $sformatf(
          "%s: o_level[%0d] expected %0d seen %0d", what, t, expected, level[t]));
  endtask

  // a per-thread result is in force from the third cycle of the next epoch and on o_level
  // from the fourth, checked on the unit and on the model
  task automatic expect_levels(int level0, int level1, int level2, int level3, string what);
    int expected[4];
    expected = '{level0, level1, level2, level3};
    idle(3);
    for (int t = 0; t < NUM_THREADS && t < 4; t++) begin
      check(int'(level[t]) == expected[t], $sformatf(
            "%s: o_level[%0d] expected %0d seen %0d", what, t, expected[t], level[t]));
      check(model.out_level[t] == expected[t], $sformatf(
            "%s: model level %0d expected %0d seen %0d", what, t, expected[t], model.out_level[t]));
    end
  endtask

  task automatic expect_same(int expected, string what);
    expect_levels(expected, expected, expected, expected, what);
  endtask

  function automatic csr_cfg_t default_cfg();
    csr_cfg_t c;
    c = '0;
    c.mode = CAP_MODE_THREAD;
    c.gate_miss_en = 1'b1;
    c.miss_hold_en = 1'b1;
    c.low = level_t'(8);
    c.high = level_t'(128);
    c.step = level_t'(8);
    c.init_level = level_t'(40);
    c.epoch = 32;
    c.threshold = 0;
    c.grace = 8'd2;
    c.settle = 0;
    c.guard_shift = 0;
    c.guard_slack = 0;
    c.pairs = 4'd1;
    c.bar_shift = 5'd6;
    c.ratio[RES_INT] = 8'd8;
    c.ratio[RES_FP] = 8'd4;
    c.ratio[RES_ROB] = 8'd12;
    c.ratio[RES_SCHED] = 8'd4;
    c.ratio[RES_LQ] = 8'd4;
    c.ratio[RES_SQ] = 8'd3;
    c.ratio[RES_CKPT] = 8'd1;
    c.miss_level = level_t'(8);
    c.miss_hold = 16'd64;
    c.miss_delay = 16'd48;
    c.starve_limit = 8'd16;
    for (int t = 0; t < NUM_THREADS; t++) c.fixed_level[t] = level_t'(40);
    return c;
  endfunction

  // the per-thread setting of the directed cases
  function automatic csr_cfg_t thread_cfg();
    csr_cfg_t c;
    c = default_cfg();
    c.low = 8;
    c.high = 64;
    c.step = 8;
    c.init_level = 40;
    c.epoch = 160;
    c.settle = 8;
    c.guard_shift = 3;
    c.guard_slack = 0;
    c.pairs = 1;
    c.bar_shift = 5;
    c.grace = 2;
    // per-thread mode does not read THRESHOLD, so trials are kept with it at its largest
    c.threshold = 32'hffff_ffff;
    return c;
  endfunction

  // a mode written now starts at the end of the current epoch
  task automatic restart_in(int mode);
    if (ref_mode(cfg.mode) == mode && model.mode == mode) begin
      cfg.mode = (mode == MODE_FIXED) ? CAP_MODE_GLOBAL : CAP_MODE_FIXED;
      run_epoch(0);
    end
    cfg.mode = cap_mode_e'(mode);
    run_epoch(0);
    check(model.mode == mode, "mode restart");
  endtask

  task automatic fresh(csr_cfg_t c, int mode);
    cfg  = c;
    park = '0;
    do_reset(2);
    model.clear_stats();
    restart_in(mode);
  endtask

  // tests

  task automatic test_reset();
    begin_test("reset");
    cfg   = default_cfg();
    park  = '0;
    rst_n = 1'b0;
    do_reset(3);
    for (int t = 0; t < NUM_THREADS; t++)
      check(int'(level[t]) == RESET_LEVEL, $sformatf(
            "first cycle after reset: o_level[%0d] expected %0d seen %0d", t, RESET_LEVEL, level[t]
            ));

    // reset in mid-epoch, with a trial in force
    cfg.epoch = 16;
    run_even(5);
    idle(5);
    check(model.state.trial_epoch && model.in_force[0] != RESET_LEVEL,
          "trial in force before reset");
    do_reset(1);
    for (int t = 0; t < NUM_THREADS; t++)
      check(int'(level[t]) == RESET_LEVEL, $sformatf(
            "after mid-epoch reset: o_level[%0d] expected %0d seen %0d", t, RESET_LEVEL, level[t]));
    check(!model.state.trial_epoch && model.state.joint_phase,
          "reference epoch and joint phase after reset");

    // reset in the cycles between an epoch end and the result in force
    run_even(5);
    idle(1);
    do_reset(1);
    idle(4);
    for (int t = 0; t < NUM_THREADS; t++)
      check(int'(level[t]) == RESET_LEVEL, $sformatf(
            "reset during the evaluation: o_level[%0d] %0d", t, level[t]));
    run_even(3);
    idle(3);
    end_test();
  endtask

  task automatic test_sizes();
    begin_test("structure sizes");
    for (int r = 0; r < NUM_RES; r++)
      check(RES_SIZE[r] == REF_SIZE[r], $sformatf(
            "gw_pkg RES_SIZE[%0d] = %0d, expected %0d", r, RES_SIZE[r], REF_SIZE[r]));
    if (NUM_THREADS == 4) begin
      int expected[NUM_RES] = '{131, 64, 192, 64, 64, 48, 16};
      for (int r = 0; r < NUM_RES; r++)
      check(REF_SIZE[r] == expected[r], $sformatf(
            "full build size %0d: %0d, expected %0d", r, REF_SIZE[r], expected[r]));
    end
    end_test();
  endtask

  task automatic test_fixed_caps();
    int levels[] = '{
        0,
        1,
        7,
        8,
        9,
        40,
        64,
        128,
        130,
        131,
        132,
        191,
        192,
        193,
        200,
        255,
        256,
        383,
        384,
        511
    };
    csr_cfg_t defaults;
    begin_test("fixed mode and caps");
    defaults = default_cfg();
    fresh(default_cfg(), MODE_FIXED);

    // default ratios at the default level
    idle(2);
    if (NUM_THREADS == 4) begin
      int expected[NUM_RES] = '{40, 20, 60, 20, 20, 15, 5};
      for (int r = 0; r < NUM_RES; r++)
      check(int'(cap[0][r]) == expected[r], $sformatf(
            "default caps at 40: res %0d expected %0d seen %0d", r, expected[r], cap[0][r]));
    end

    // every level against unit, default, full and random ratios
    foreach (levels[i]) begin
      for (int set = 0; set < 5; set++) begin
        for (int r = 0; r < NUM_RES; r++) begin
          case (set)
            0: cfg.ratio[r] = 8'd8;
            1: cfg.ratio[r] = 8'd255;
            2: cfg.ratio[r] = 8'd0;
            3: cfg.ratio[r] = defaults.ratio[r];
            default: cfg.ratio[r] = 8'(rng.below(256));
          endcase
        end
        for (int t = 0; t < NUM_THREADS; t++)
        cfg.fixed_level[t] = level_t'(levels[(i+t)%levels.size()]);
        cfg.miss_level = level_t'(levels[levels.size()-1-i]);
        idle(1);
        if (set == 0 && NUM_THREADS == 4) begin
          int expected[NUM_RES] = '{131, 64, 192, 64, 64, 48, 16};
          for (int r = 0; r < NUM_RES; r++) begin
            int want;
            want = (levels[i] < expected[r]) ? levels[i] : expected[r];
            if (want < 1) want = 1;
            check(int'(cap[0][r]) == want, $sformatf(
                  "ratio 8 level %0d res %0d: expected %0d seen %0d", levels[i], r, want, cap[0][r]
                  ));
          end
        end
      end
    end

    // every cap and miss cap is at least 1
    cfg = default_cfg();
    cfg.mode = CAP_MODE_FIXED;
    cfg.fixed_level[0] = 0;
    cfg.fixed_level[1] = 7;
    cfg.miss_level = 0;
    idle(2);
    for (int r = 0; r < NUM_RES; r++) begin
      check(int'(cap[0][r]) == 1, $sformatf("level 0 res %0d: cap %0d", r, cap[0][r]));
      check(int'(miss_cap[r]) == 1, $sformatf("MISS_LEVEL 0 res %0d: cap %0d", r, miss_cap[r]));
    end
    check(int'(cap[1][RES_CKPT]) == 1, $sformatf("level 7 checkpoint cap %0d", cap[1][RES_CKPT]));
    cfg.fixed_level[1] = 100;
    cfg.ratio[RES_SQ]  = 0;
    idle(2);
    check(int'(cap[1][RES_SQ]) == 1, $sformatf("ratio 0 cap %0d", cap[1][RES_SQ]));

    // a fixed level change reaches the outputs one cycle later
    cfg = default_cfg();
    cfg.mode = CAP_MODE_FIXED;
    idle(2);
    cfg.fixed_level[NUM_THREADS-1] = level_t'(77);
    no_commits();
    cycle();
    check(int'(level[NUM_THREADS-1]) == 77, $sformatf(
          "fixed level after one cycle: expected 77 seen %0d", level[NUM_THREADS-1]));

    // fixed mode never adapts
    for (int e = 0; e < 6; e++) run_epoch(e * 20);
    for (int t = 0; t < NUM_THREADS; t++)
      check(int'(level[t]) == int'(cfg.fixed_level[t]), "fixed level held over epochs");
    end_test();
  endtask

  task automatic test_global_bounce();
    csr_cfg_t c;
    begin_test("global bounce");
    c = default_cfg();
    c.low = 8;
    c.high = 32;
    c.step = 8;
    c.init_level = 16;
    fresh(c, MODE_GLOBAL);
    expect_all(16, "start");
    run_epoch(10);
    expect_all(24, "first epoch");
    run_epoch(11);
    expect_all(32, "up to HIGH");
    run_epoch(12);
    expect_all(24, "down from HIGH");
    run_epoch(13);
    expect_all(16, "down");
    run_epoch(14);
    expect_all(8, "down to LOW");
    run_epoch(15);
    expect_all(16, "up from LOW");

    // steps that pass a bound land on it
    c.step = 12;
    fresh(c, MODE_GLOBAL);
    run_epoch(10);
    expect_all(28, "first epoch, step 12");
    run_epoch(11);
    expect_all(32, "passes HIGH");
    run_epoch(12);
    expect_all(20, "down");
    run_epoch(13);
    expect_all(8, "passes LOW");
    run_epoch(14);
    expect_all(20, "up");

    // single-value range
    c.low = 24;
    c.high = 24;
    c.step = 8;
    c.init_level = 24;
    fresh(c, MODE_GLOBAL);
    for (int e = 0; e < 4; e++) begin
      run_epoch(10 + e);
      expect_all(24, "LOW equal to HIGH");
    end

    // widest values, where a 9-bit sum would wrap
    c.low = 300;
    c.high = 500;
    c.step = 400;
    c.init_level = 480;
    fresh(c, MODE_GLOBAL);
    run_epoch(10);
    expect_all(500, "480 plus 400 lands on HIGH");
    run_epoch(11);
    expect_all(300, "500 minus 400 lands on LOW");
    run_epoch(12);
    expect_all(500, "300 plus 400 lands on HIGH");
    end_test();
  endtask

  task automatic test_threshold();
    csr_cfg_t c;
    begin_test("threshold");
    c = default_cfg();
    c.threshold = 5;
    c.grace = 1;
    c.init_level = 40;
    fresh(c, MODE_GLOBAL);
    run_epoch(50);
    expect_all(48, "first epoch stores 50");
    run_epoch(55);
    expect_all(48, "50 plus THRESHOLD is no improvement");
    run_epoch(120);
    expect_all(48, "grace epoch holds");
    run_epoch(10);
    expect_all(56, "first epoch after grace stores 10");
    run_epoch(16);
    expect_all(64, "16 exceeds 10 by more than 5");
    run_epoch(16);
    expect_all(64, "equal count");

    c.threshold = 0;
    c.grace = 0;
    fresh(c, MODE_GLOBAL);
    run_epoch(20);
    expect_all(48, "first epoch");
    run_epoch(20);
    expect_all(48, "equal count with THRESHOLD 0");
    run_epoch(3);
    expect_all(56, "GRACE 0 restarts at once");
    run_epoch(4);
    expect_all(64, "one more is an improvement");

    // thresholds where stored plus THRESHOLD overflows 32 bits
    c.threshold = 32'hffff_ffff;
    c.grace = 0;
    fresh(c, MODE_GLOBAL);
    run_epoch(1);
    expect_all(48, "first epoch");
    run_epoch(100);
    expect_all(48, "THRESHOLD all ones");
    run_epoch(100);
    expect_all(56, "restart");
    end_test();
  endtask

  task automatic test_grace();
    csr_cfg_t c;
    begin_test("grace");
    c = default_cfg();
    c.grace = 3;
    fresh(c, MODE_GLOBAL);
    run_epoch(40);
    expect_all(48, "first epoch");
    run_epoch(30);
    expect_all(48, "worse count starts grace");
    for (int e = 0; e < 3; e++) begin
      run_epoch(100 + 10 * e);
      expect_all(48, $sformatf("grace epoch %0d holds", e));
    end
    run_epoch(1);
    expect_all(56, "first evaluation after grace steps on a low count");
    run_epoch(2);
    expect_all(64, "and compares with the count stored then");
    end_test();
  endtask

  task automatic test_dr15();
    csr_cfg_t c;
    int highest;
    begin_test("DR-15");
    c = default_cfg();
    c.low = 8;
    c.high = 32;
    c.step = 8;
    c.init_level = 24;
    c.grace = 2;
    fresh(c, MODE_GLOBAL);
    run_epoch(10);
    expect_all(32, "first epoch reaches HIGH");
    run_epoch(5);
    expect_all(32, "drop starts grace");
    run_epoch(5);
    expect_all(32, "grace");
    run_epoch(5);
    expect_all(32, "grace");
    run_epoch(100);
    expect_all(24, "improvement after grace steps down");
    run_epoch(110);
    expect_all(16, "and keeps going down");

    // again with a level that stays at HIGH through several grace periods
    fresh(c, MODE_GLOBAL);
    highest = 0;
    for (int e = 0; e < 40; e++) begin
      run_epoch((e % 4 == 0) ? 120 : 5 + e % 3);
      for (int t = 0; t < NUM_THREADS; t++) if (int'(level[t]) > highest) highest = int'(level[t]);
    end
    check(highest <= 32, $sformatf("level stays at or below HIGH, highest %0d", highest));

    // the same case in per-thread mode, whose window starts at cycle 3 at the earliest
    c.epoch = 40;
    fresh(c, MODE_THREAD);
    highest = 0;
    for (int e = 0; e < 60; e++) begin
      run_epoch((e % 5 == 1) ? 10 + 2 * e : 5);
      for (int t = 0; t < NUM_THREADS; t++) if (int'(level[t]) > highest) highest = int'(level[t]);
    end
    check(highest <= 32, $sformatf("per-thread levels stay at or below HIGH, highest %0d", highest
          ));
    end_test();
  endtask

  // both far trials refused from LEVEL_INIT 40 with every thread at 100, so the joint phase
  // starts at 40
  task automatic pass_far();
    run_even(100);
    expect_same(8, "far trial down");
    run_even(100);
    expect_same(40, "far trial refused");
    run_even(100);
    expect_same(64, "far trial up");
    run_even(100);
    expect_same(40, "far trial refused");
    check(model.state.far_stage == FAR_NONE && model.state.joint_phase &&
              model.far_refused_down == 1 && model.far_refused_up == 1,
          "far stages done, joint phase");
  endtask

  // the first four threads through both phases, worked out from the rules by hand
  task automatic test_thread_rules();
    csr_cfg_t c;
    begin_test("per-thread rules");
    c = thread_cfg();
    fresh(c, MODE_THREAD);
    expect_same(40, "start at LEVEL_INIT");
    check(model.state.joint_phase && !model.state.trial_epoch && model.state.far_stage == FAR_DOWN,
          "far stage down, joint phase, reference epoch");
    pass_far();
    if (NUM_THREADS == 4) begin
      // joint phase: bar 412, floors 88 after every reference of 100 each
      run_even(100);
      expect_same(48, "joint trial upward");
      run4(110, 100, 100, 100);
      expect_same(40, "410 is not above the bar, refused upward");
      check(model.state.joint_reversed && !model.state.joint_up && model.state.joint_phase,
            "joint turned");
      run_even(100);
      expect_same(32, "joint trial downward");
      run4(120, 100, 100, 100);
      expect_same(32, "kept downward");
      check(!model.state.joint_reversed && !model.state.joint_up, "joint keeps its direction");
      run_even(100);
      expect_same(24, "joint trial downward again");
      run4(150, 100, 100, 87);
      expect_same(32, "thread 3 below its floor refuses a total of 437");
      check(model.guard_refusals == 1 && model.state.joint_up && model.state.joint_reversed,
            "guard refusal");
      run_even(100);
      expect_same(40, "joint trial upward");
      run_even(100);
      expect_same(32, "refused in both directions");
      check(!model.state.joint_phase && !model.state.joint_up && model.state.refusals == 0,
            "thread phase");

      // thread phase from thread 0, every direction down as the joint direction
      for (int t = 0; t < 4; t++)
      check(!model.state.up[t] && !model.state.reversed[t],
            "thread directions taken from the joint phase");
      run_even(100);
      expect_levels(24, 32, 32, 32, "thread 0 downward");
      run4(130, 100, 100, 100);
      expect_levels(24, 32, 32, 32, "kept downward");
      run_even(100);
      expect_levels(24, 24, 32, 32, "thread 1 downward");
      run4(100, 130, 100, 100);
      expect_levels(24, 24, 32, 32, "kept downward");
      run_even(100);
      expect_levels(24, 24, 24, 32, "thread 2 downward");
      run4(100, 100, 130, 100);
      expect_levels(24, 24, 24, 32, "kept downward");
      run_even(100);
      expect_levels(24, 24, 24, 24, "thread 3 downward");
      run4(100, 100, 100, 130);
      expect_levels(24, 24, 24, 24, "kept downward");
      check(model.state.run == 4 && !model.state.run_up && !model.state.joint_phase,
            "four kept downward in a row");

      // joint phase again after the run, in its direction
      run_even(100);
      expect_same(16, "joint trial downward after the run");
      check(model.state.joint_phase && model.to_joint_on_run == 1 && model.state.run == 0,
            "joint re-entry");
      run4(150, 100, 100, 87);
      expect_same(24, "thread 3 below its floor refuses a total of 437");
      check(model.guard_refusals == 2 && model.state.joint_up && model.state.joint_reversed,
            "guard refusal");
      run_even(100);
      expect_same(32, "joint trial upward");
      run_even(100);
      expect_same(24, "refused in both directions");
      check(!model.state.joint_phase && !model.state.up[0] && !model.state.up[3],
            "thread phase downward");

      // the thread on trial is guarded as well
      run_even(100);
      expect_levels(16, 24, 24, 24, "thread 0 downward");
      run4(60, 130, 130, 130);
      expect_levels(24, 24, 24, 24, "thread 0 below its own floor refuses a total of 450");
      check(model.guard_refusals == 3 && model.state.up[0] && model.state.reversed[0] &&
                model.state.refusals == 1,
            "guard refusal of the thread on trial");
      run_even(100);
      expect_levels(24, 16, 24, 24, "thread 1 downward");
      run_even(100);
      expect_levels(24, 24, 24, 24, "refused");
      run_even(100);
      expect_levels(24, 24, 16, 24, "thread 2 downward");
      run_even(100);
      expect_levels(24, 24, 24, 24, "refused");
      run_even(100);
      expect_levels(24, 24, 24, 16, "thread 3 downward");
      run_even(100);
      expect_levels(24, 24, 24, 24, "refused");
      check(model.state.refusals == 4 && model.state.turn == 0,
            "four refusals, every thread turned upward");

      // a thread blocked in its direction after a refusal is not tried again, and a HIGH
      // written in a reference epoch with no trial chosen voids nothing
      cfg.high = 24;
      run_even(100);
      expect_levels(24, 24, 24, 24, "every thread blocked at HIGH after a refusal, no trial");
      check(model.skipped_repeats == 4 && model.state.refusals == 8 &&
                !model.state.trial_epoch && model.state.turn == 0,
            "four skipped trials counted as refused");
      for (int t = 0; t < 4; t++)
      check(model.state.grace[t] == 2 && !model.state.reversed[t] && model.state.up[t],
            "skipped thread rests");
      run_even(100);
      expect_same(16, "joint phase after eight refusals, downward");
      check(model.state.joint_phase && model.to_joint_phase == 2 && !model.state.void_record,
            "joint phase");
      run_even(100);
      expect_same(24, "refused");
      check(model.state.joint_up && model.state.joint_reversed, "joint turned upward");

      // a forced joint trial after a refusal is not run, the thread phase starts at once
      run_even(100);
      expect_same(24, "every thread blocked upward, no joint trial");
      check(!model.state.joint_phase && model.joint_skipped == 1 && model.state.refusals == 0 &&
                !model.state.trial_epoch,
            "thread phase without a trial");
      for (int t = 0; t < 4; t++)
      check(model.state.grace[t] == 1 && model.state.up[t], "threads in grace passed over");
      run_even(100);
      expect_same(24, "every thread passed over");
      run_even(100);
      expect_levels(16, 24, 24, 24, "thread 0 blocked at HIGH, forced downward");
      check(model.state.reversed[0] && !model.state.up[0] && model.state.turn == 1,
            "forced trial");
      run_even(100);
      expect_levels(24, 24, 24, 24, "refused forced trial");
      check(model.state.grace[0] == 2 && !model.state.reversed[0] && model.state.up[0],
            "thread 0 rests at once");
    end else begin
      for (int e = 0; e < 40; e++) run_even(20 + ((e * 7) % 5));
      check(model.thread_trials > 0 && model.joint_trials > 0, "both trial kinds ran");
    end
    end_test();
  endtask

  // far trials kept, refused, retried without the threads below their floors, skipped at the
  // target and made void
  task automatic test_far();
    csr_cfg_t c;
    begin_test("far trials");
    c = thread_cfg();
    fresh(c, MODE_THREAD);
    run_even(100);
    expect_same(8, "far trial down from LEVEL_INIT");
    check(model.state.trial_kind == TRIAL_FAR && !model.state.trial_up, "far trial down");
    run_even(105);
    expect_same(8, "kept at LOW");
    check(model.state.far_stage == FAR_UP && model.far_kept_down == 1, "stage up");
    run_even(100);
    expect_same(64, "far trial up from LOW");
    run_even(100);
    expect_same(8, "equal sums refused");
    check(model.state.far_stage == FAR_NONE && !model.state.far_retry &&
              model.far_refused_up == 1,
          "far stages done");
    run_even(100);
    expect_same(16, "joint trial upward from LOW");

    // a refusal on floors alone retries once without the threads below them
    fresh(c, MODE_THREAD);
    if (NUM_THREADS == 4) begin
      run_even(100);
      expect_same(8, "far trial down");
      run4(150, 150, 150, 50);
      expect_same(40, "thread 3 below its floor refuses a total of 500");
      check(model.state.far_retry && model.state.held[3] && !model.state.held[0] &&
                model.state.far_stage == FAR_DOWN && model.guard_refusals == 1,
            "far retry with thread 3 held");
      run_even(100);
      expect_levels(8, 8, 8, 40, "far retry down without thread 3");
      run4(110, 110, 110, 90);
      expect_levels(8, 8, 8, 40, "kept");
      check(model.state.far_stage == FAR_UP && !model.state.far_retry && !model.state.held[3],
            "retry cleared by the kept trial");
      run_even(100);
      expect_same(64, "far trial up moves every thread again");
      run4(150, 150, 150, 50);
      expect_levels(8, 8, 8, 40, "refused on the floor of thread 3");
      run_even(100);
      expect_levels(64, 64, 64, 40, "far retry up without thread 3");
      run4(150, 150, 150, 50);
      expect_levels(8, 8, 8, 40, "a second refusal on floors ends the stage");
      check(model.state.far_stage == FAR_NONE && !model.state.far_retry &&
                model.far_retries == 2,
            "no second retry");

      // threads at LOW stay there in a downward joint trial
      run_even(100);
      expect_levels(16, 16, 16, 48, "joint trial upward");
      run_even(100);
      expect_levels(8, 8, 8, 40, "refused");
      run_even(100);
      expect_levels(8, 8, 8, 32, "joint trial downward, threads at LOW blocked");
      check(!model.state.trial_forced, "not forced while thread 3 can step");
      run_even(105);
      expect_levels(8, 8, 8, 32, "kept");

      // a far refusal below the bar is not retried
      fresh(c, MODE_THREAD);
      run_even(100);
      expect_same(8, "far trial down");
      run4(120, 120, 120, 50);
      expect_same(40, "410 with thread 3 below its floor");
      check(model.state.far_stage == FAR_UP && !model.state.far_retry, "no retry below the bar");
    end

    // every thread at LOW skips the stage down
    c.init_level = 8;
    fresh(c, MODE_THREAD);
    run_even(100);
    expect_same(64, "every thread at LOW, far trial up at once");
    check(model.far_skipped == 1 && model.state.far_stage == FAR_UP, "down stage skipped");
    run_even(105);
    expect_same(64, "kept at HIGH");
    run_even(100);
    expect_same(56, "joint trial forced down at HIGH");
    check(model.state.joint_reversed && !model.state.joint_up, "forced joint trial");

    // a far trial made void is chosen again
    c = thread_cfg();
    fresh(c, MODE_THREAD);
    run_even(100);
    expect_same(8, "far trial down");
    cfg.settle = 9;
    run_even(105);
    expect_same(40, "SETTLE written in the trial epoch makes it void");
    check(model.far_void == 1 && model.settings_voids == 1 &&
              model.state.far_stage == FAR_DOWN && model.far_kept_down == 0,
          "void far trial keeps its stage");
    run_even(100);
    expect_same(8, "the far trial is chosen again");
    run_even(105);
    expect_same(8, "kept");
    end_test();
  endtask

  // trials of one to three pairs judged on their sums
  task automatic test_pairs();
    csr_cfg_t c;
    begin_test("trial pairs");
    c = thread_cfg();
    fresh(c, MODE_THREAD);
    pass_far();
    if (NUM_THREADS == 4) begin
      // two pairs: bar 825 and floors 175 after 200 each
      cfg.pairs = 2;
      run_even(100);
      expect_same(48, "joint trial upward, first pair");
      check(model.state.pairs == 2 && model.state.pairs_begun == 1, "two pairs latched");
      run4(130, 130, 130, 130);
      expect_same(40, "reference epoch of the second pair at the accepted levels");
      check(!model.last_judged && model.state.pairs_begun == 2, "not judged after one pair");
      run_even(100);
      expect_same(48, "trial epoch of the second pair");
      run_even(80);
      expect_same(48, "840 above 825 keeps it, though the second trial epoch fell");
      check(model.multi_pair_kept == 1 && model.joint_kept == 1, "kept on the sums");
      run_even(100);
      expect_same(56, "joint trial upward");
      run_even(120);
      expect_same(48, "second pair");
      run_even(100);
      expect_same(56, "trial epoch of the second pair");
      run_even(85);
      expect_same(48, "820 is not above 825, though the first pair alone would keep it");
      check(model.multi_pair_refused == 1 && !model.state.joint_up, "refused on the sums");

      // three pairs: bar 1,237 and floors 263 after 300 each
      cfg.pairs = 3;
      run_even(100);
      expect_same(40, "joint trial downward, three pairs");
      run_even(110);
      expect_same(48, "second pair");
      run_even(100);
      expect_same(40, "trial epoch");
      run_even(110);
      expect_same(48, "third pair");
      run_even(100);
      expect_same(40, "trial epoch");
      check(model.state.pairs_begun == 3 && model.state.trial_epoch, "three pairs begun");
      run_even(110);
      expect_same(40, "1,320 above 1,237, kept");
      check(model.multi_pair_kept == 2 && !model.state.joint_up && !model.state.joint_reversed,
            "kept after three pairs");

      // PAIRS written in a trial applies from the next one
      run_even(100);
      expect_same(32, "joint trial downward, three pairs");
      cfg.pairs = 1;
      for (int p = 0; p < 2; p++) begin
        run_even(100);
        expect_same(40, "later pair");
        run_even(100);
        expect_same(32, "trial epoch");
      end
      run_even(100);
      expect_same(40, "equal sums refused after three pairs");
      check(model.multi_pair_refused == 2 && model.state.joint_up, "refused");
      run_even(100);
      expect_same(48, "joint trial upward, one pair");
      run_even(110);
      expect_same(48, "judged after one pair");

      // PAIRS 0 acts as 1
      cfg.pairs = 0;
      run_even(100);
      expect_same(56, "joint trial upward");
      check(model.state.pairs == 1, "PAIRS 0 acts as 1");
      run_even(100);
      expect_same(48, "refused after one pair");

      // a park in the reference epoch of the second pair makes the trial void at its end
      cfg.pairs = 2;
      run_even(100);
      expect_same(40, "joint trial downward");
      run_even(110);
      expect_same(48, "second pair");
      idle(30);
      park[1] = 1'b1;
      idle(2);
      park[1] = 1'b0;
      run_even(100);
      expect_same(40, "the trial epoch of the second pair still runs");
      check(model.state.void_record && model.state.trial_epoch, "void record set");
      run_even(120);
      expect_same(48, "void");
      check(model.void_trials == 1 && model.last_void && !model.state.joint_up &&
                model.state.joint_reversed,
            "a void trial changes no state");

      // EPOCH 0 in the second pair ends the trial, and the trial is chosen again
      run_even(100);
      expect_same(40, "the same joint trial again");
      run_even(110);
      expect_same(48, "second pair");
      idle(20);
      cfg.epoch = 0;
      idle(5);
      check(model.state.trial_kind == TRIAL_NONE && model.ended_by_epoch_zero == 1 &&
                int'(level[0]) == 48,
            "trial ended by EPOCH 0");
      cfg.epoch = 160;
      run_even(100);
      expect_same(40, "reference epoch, then the same trial");
      check(!model.state.void_record, "the EPOCH write that ends the stop is not recorded");
      run_even(110);
      expect_same(48, "second pair");
      run_even(100);
      expect_same(40, "trial epoch");
      run_even(110);
      expect_same(40, "880 above 825, kept");
      check(model.void_trials == 1 && model.multi_pair_kept == 3, "kept after EPOCH 0");

      // a mode change in the second pair
      run_even(100);
      expect_same(32, "joint trial downward");
      run_even(110);
      expect_same(40, "second pair");
      cfg.mode = CAP_MODE_GLOBAL;
      run_even(100);
      check(model.mode == MODE_GLOBAL, "global mode");
      expect_all(40, "global mode at LEVEL_INIT");
      cfg.mode = CAP_MODE_THREAD;
      run_even(10);
      expect_all(40, "per-thread mode at LEVEL_INIT");
      check(model.state.far_stage == FAR_DOWN && model.state.trial_kind == TRIAL_NONE &&
                model.state.joint_phase && model.state.joint_up,
            "state of a mode change");
      run_even(100);
      expect_same(8, "far trial first");
    end else begin
      cfg.pairs = 3;
      for (int e = 0; e < 30; e++) run_even(20 + ((e * 7) % 5));
      check(model.multi_pair_kept + model.multi_pair_refused > 0, "three-pair trials judged");
    end
    end_test();
  endtask

  // joint trials kept from LEVEL_INIT up to HIGH and from there down to LOW
  task automatic test_bounds_kept();
    csr_cfg_t c;
    begin_test("kept up to the bounds");
    c = thread_cfg();
    fresh(c, MODE_THREAD);
    pass_far();
    for (int level_now = 48; level_now <= 64; level_now += 8) begin
      run_even(100);
      expect_same(level_now, "joint upward");
      run_even(106);
      expect_same(level_now, "kept");
    end
    run_even(100);
    expect_same(56, "forced downward at HIGH");
    run_even(106);
    expect_same(56, "kept");
    for (int level_now = 48; level_now >= 8; level_now -= 8) begin
      run_even(100);
      expect_same(level_now, "joint downward");
      run_even(106);
      expect_same(level_now, "kept");
    end
    run_even(100);
    expect_same(16, "forced upward at LOW");
    run_even(100);
    expect_same(8, "refused, thread phase");
    check(!model.state.joint_phase && model.kept_up == 3 && model.kept_down == 7 &&
              model.forced_trials == 2,
          "three kept upward, seven downward, two forced");
    end_test();
  endtask

  // trials at a bound are forced the other way and count as refused once
  task automatic test_forced();
    csr_cfg_t c;
    begin_test("forced trials");
    c = thread_cfg();
    c.init_level = 8;
    fresh(c, MODE_THREAD);
    run_even(100);
    expect_same(64, "far trial down skipped, far trial up");
    run_even(100);
    expect_same(8, "refused");
    if (NUM_THREADS == 4) begin
      run_even(100);
      expect_same(16, "joint upward from LOW");
      run_even(100);
      expect_same(8, "refused");

      // thread 0 at LOW with its direction down is forced upward
      run_even(100);
      expect_levels(16, 8, 8, 8, "joint trial not run, thread 0 forced upward");
      check(model.joint_skipped == 1 && !model.state.joint_phase && model.forced_trials == 1 &&
                model.state.up[0] && model.state.reversed[0] && model.state.turn == 1,
            "thread phase, thread 0 forced");
      for (int t = 1; t < 4; t++)
      check(!model.state.up[t] && !model.state.reversed[t], "directions downward");
      run_even(100);
      expect_levels(8, 8, 8, 8, "refused, thread 0 rests at once");
      check(model.state.grace[0] == 2 && !model.state.reversed[0] && !model.state.up[0],
            "thread 0 in grace");
      run_even(100);
      expect_levels(8, 16, 8, 8, "thread 1 forced upward");
      run4(100, 130, 100, 100);
      expect_levels(8, 16, 8, 8, "forced trial kept");
      check(model.state.accepted[1] == 16 && model.state.up[1] && !model.state.reversed[1],
            "kept upward");
    end

    // every level at HIGH
    c.init_level = 64;
    fresh(c, MODE_THREAD);
    run_even(100);
    expect_same(8, "far trial down");
    run_even(100);
    expect_same(64, "refused");
    run_even(100);
    expect_same(56, "far trial up skipped, every thread blocked at HIGH, forced downward");
    check(!model.state.joint_up && model.state.joint_reversed && model.far_skipped == 1,
          "joint turned");
    run_even(110);
    expect_same(56, "kept");
    check(!model.state.joint_reversed && !model.state.joint_up, "flag cleared, direction kept");

    // no step can move a level, and both far stages are skipped
    c.low = 40;
    c.high = 40;
    c.init_level = 40;
    fresh(c, MODE_THREAD);
    for (int e = 0; e < 12; e++) begin
      run_even(100 + 20 * (e % 2));
      expect_same(40, "LOW equal to HIGH");
    end
    check(model.forced_trials > 4 && model.far_skipped == 2 && model.far_trials == 0,
          "trials forced at the single level");
    end_test();
  endtask

  // bar, floors and the counting window
  task automatic test_window();
    csr_cfg_t c;
    begin_test("window and guard");
    c = thread_cfg();
    c.guard_shift = 0;
    fresh(c, MODE_THREAD);
    pass_far();
    if (NUM_THREADS == 4) begin
      run_even(100);
      expect_same(48, "joint upward");
      run4(413, 0, 0, 0);
      expect_same(48, "GUARD 0 keeps a trial that stops three threads");

      // the floors and the bar are taken at the end of the reference epoch
      cfg.guard_shift = 31;
      run_even(100);
      expect_same(56, "joint upward");
      cfg.guard_shift = 0;
      run4(114, 100, 100, 99);
      expect_same(48, "GUARD 31 taken at the reference refuses one commit less");
      check(model.guard_refusals == 1, "guard refusal");
      cfg.guard_shift = 3;
      run_even(100);
      expect_same(40, "joint downward");
      cfg.bar_shift = 1;
      cfg.guard_shift = 0;
      run4(150, 100, 100, 88);
      expect_same(40, "floor 88 and bar 412 of the reference");
      cfg.bar_shift = 5;
      cfg.guard_shift = 3;
      run_even(100);
      expect_same(32, "joint downward again");
      run4(150, 100, 100, 87);
      expect_same(40, "87 below the floor refuses");

      // BAR_SHIFT 0 puts the bar at the reference total
      cfg.bar_shift = 0;
      run_even(100);
      expect_same(48, "joint upward");
      run4(101, 100, 100, 100);
      expect_same(48, "one above the reference is kept");
      run_even(100);
      expect_same(56, "joint upward");
      run_even(100);
      expect_same(48, "the reference total itself is refused");
    end

    // a commit in the cycle before SETTLE is not counted, one in the last cycle is
    c = thread_cfg();
    c.epoch = 40;
    c.settle = 20;
    c.bar_shift = 0;
    fresh(c, MODE_THREAD);
    run_window(10, 40, 0);
    check(model.last_total == 40, $sformatf("window count %0d", model.last_total));
    expect_same(8, "far trial down");
    run_window(40, 40, 0);
    expect_same(40, "40 counted, 40 uncounted, refused");
    check(model.last_total == 40, "commits before SETTLE left out");
    run_window(0, 40, 0);
    expect_same(64, "far trial up");
    run_window(0, 40, 1);
    expect_same(64, "the commit of the last cycle kept the trial");
    check(model.last_total == 41, "last cycle counted");

    // SETTLE at EPOCH counts nothing, and its write voids the next trial
    cfg.settle = 40;
    run_window(30, 0, 0);
    check(model.last_total == 0, "no cycle counted");
    expect_same(56, "joint trial forced downward at HIGH");
    run_window(30, 0, 0);
    expect_same(64, "void on the SETTLE write");
    check(model.settings_voids == 1, "settings record");
    run_window(30, 0, 0);
    expect_same(56, "joint downward");
    run_window(30, 0, 0);
    expect_same(64, "nothing above a bar of 0");
    check(!model.state.joint_phase, "thread phase");
    cfg.settle = 39;
    run_window(30, 0, 2);
    check(model.last_total == 2, "only the last cycle counted");

    // SLACK lowers every floor, and a floor below zero is zero
    c = thread_cfg();
    c.guard_slack = 20;
    fresh(c, MODE_THREAD);
    pass_far();
    if (NUM_THREADS == 4) begin
      run_even(100);
      expect_same(48, "joint upward");
      run4(200, 100, 100, 68);
      expect_same(48, "68 is the floor of 100 with SLACK 20");
      run_even(100);
      expect_same(56, "joint upward");
      run4(200, 100, 100, 67);
      expect_same(48, "67 is below the floor");
      check(model.guard_refusals == 1, "guard refusal with SLACK");
      cfg.guard_slack = 16'hffff;
      cfg.guard_shift = 1;
      run_even(100);
      expect_same(40, "joint downward");
      run4(413, 0, 0, 0);
      expect_same(40, "floors below zero are zero");
    end

    // per-thread SETTLE below 3 acts as 3
    c = thread_cfg();
    c.epoch = 40;
    c.settle = 0;
    c.guard_shift = 0;
    c.bar_shift = 0;
    fresh(c, MODE_THREAD);
    run_start(COMMIT_WIDTH, 0);
    check(model.last_total == 0, "cycles 0 to 2 not counted with SETTLE 0");
    expect_same(8, "far trial down");
    run_start(0, 1);
    check(model.last_total == 1, "cycle 3 counted");
    expect_same(8, "one commit in cycle 3 is above a bar of 0");
    cfg.settle = 2;
    run_start(0, 1);
    run_start(COMMIT_WIDTH, 0);
    check(model.last_total == 0 && model.settings_voids == 1,
          "cycles 0 to 2 not counted with SETTLE 2, void on its write");
    run_start(0, 1);
    run_start(COMMIT_WIDTH, 0);
    check(model.far_refused_up == 1, "far trial up refused");
    expect_same(8, "commits of cycles 0 to 2 do not pass a bar of 1");
    end_test();
  endtask

  // commits per cycle in cycles 0 to 2 of the epoch and one at cycle 3
  task automatic run_start(int early, int at_three);
    forever begin
      no_commits();
      if (model.counter < 3) commits[0] = early;
      else if (model.counter == 3) commits[1] = at_three;
      cycle();
      if (model.epoch_ended) break;
    end
    no_commits();
  endtask

  // early commits per cycle ahead of SETTLE, window commits after it, last in the last cycle
  task automatic run_window(int early, int window, int last);
    int placed;
    placed = 0;
    forever begin
      no_commits();
      if (model.cycles_left(cfg) == 1) begin
        commits[0] = last;
      end else if (model.counter < model.settle_in_force(cfg)) begin
        if (model.counter + 1 == model.settle_in_force(cfg)) commits[0] = early % COMMIT_WIDTH;
        else commits[0] = (early >= COMMIT_WIDTH) ? COMMIT_WIDTH : early;
      end else if (placed < window) begin
        commits[NUM_THREADS-1] = (window - placed > COMMIT_WIDTH) ? COMMIT_WIDTH : window - placed;
        placed += commits[NUM_THREADS-1];
      end
      cycle();
      if (model.epoch_ended) break;
    end
    no_commits();
    check(placed == window, "window stimulus fits");
  endtask

  // parks at the choice, during a trial and during the reference epoch
  task automatic test_parks();
    csr_cfg_t c;
    int choices;
    begin_test("parked threads");
    c = thread_cfg();
    fresh(c, MODE_THREAD);
    park = '1;
    park[0] = 1'b0;
    choices = model.idle_references;
    for (int e = 0; e < 4; e++) begin
      run_even(100 - 10 * e);
      expect_same(40, "one unparked thread, no trial");
    end
    check(model.idle_references == choices + 4 && model.state.far_stage == FAR_DOWN,
          "references only, far stage kept");
    park = '0;
    if (NUM_THREADS == 4) begin
      // a far trial leaves the parked thread, and the unpark in its trial epoch voids it
      park[3] = 1'b1;
      run_even(100);
      expect_levels(8, 8, 8, 40, "thread 3 parked at the choice keeps its level");
      park[3] = 1'b0;
      run4(140, 140, 140, 0);
      expect_levels(40, 40, 40, 40, "void trial, the accepted levels return");
      check(model.void_trials == 1 && model.far_void == 1 && model.state.far_stage == FAR_DOWN,
            "void far trial");
      run_even(100);
      expect_same(8, "far trial down chosen again");
      run_even(100);
      expect_same(40, "refused");
      run_even(100);
      expect_same(64, "far trial up");
      run_even(100);
      expect_same(40, "refused");

      // a park of two cycles in the trial epoch
      run_even(100);
      expect_same(48, "joint upward");
      idle(30);
      park[2] = 1'b1;
      idle(2);
      park[2] = 1'b0;
      run4(220, 100, 0, 100);
      expect_same(40, "void, thread 2 parked for two cycles of the trial");
      check(model.void_trials == 2 && model.state.joint_up && !model.state.joint_reversed,
            "second void trial changes no state");
      run_even(100);
      expect_same(48, "joint upward");
      run_even(105);
      expect_same(48, "kept");

      // a park of two cycles in the reference epoch
      idle(30);
      park[1] = 1'b1;
      idle(2);
      park[1] = 1'b0;
      run_even(100);
      expect_same(56, "joint upward");
      run_even(110);
      expect_same(48, "void, thread 1 parked for two cycles of the reference");
      check(model.void_trials == 3 && model.kept_up == 1, "third void trial");

      // a thread parked through both epochs is not guarded
      park[3] = 1'b1;
      run_even(100);
      expect_levels(56, 56, 56, 48, "thread 3 parked at the choice keeps its level");
      run4(140, 140, 140, 0);
      expect_levels(48, 48, 48, 48, "void, thread 3 parked in the reference epoch");
      run_even(100);
      expect_levels(56, 56, 56, 48, "thread 3 parked at the choice");
      run4(140, 140, 140, 0);
      expect_levels(56, 56, 56, 48, "kept, thread 3 parked at the choice is not guarded");
      check(model.void_trials == 4 && model.kept_up == 2, "kept with thread 3 parked");

      // parked threads are passed over in the thread phase
      run_even(100);
      expect_levels(64, 64, 64, 48, "joint upward");
      run_even(100);
      run_even(100);
      expect_levels(48, 48, 48, 48, "joint downward");
      run_even(100);
      check(!model.state.joint_phase && model.state.up[0], "thread phase upward");
      park = 4'b0011;
      run_even(100);
      expect_levels(56, 56, 64, 48, "threads 0 and 1 passed over");
      check(model.state.turn == 3 && model.state.grace[0] == 0, "parked threads keep their turns");
      run_even(100);
      expect_levels(56, 56, 56, 48, "void, the park changed in its reference epoch");
      check(model.void_trials == 5 && model.state.up[2] && !model.state.reversed[2],
            "thread 2 unchanged by the void trial");

      // every thread parked but one in the second pair of a running trial
      cfg.pairs = 2;
      run_even(100);
      expect_levels(56, 56, 56, 56, "thread 3 upward, two pairs");
      run_even(100);
      expect_levels(56, 56, 56, 48, "second pair");
      park = 4'b1011;
      run_even(100);
      expect_levels(56, 56, 56, 56, "the running trial goes on to its trial epoch");
      run_even(150);
      expect_levels(56, 56, 56, 48, "then void");
      check(model.void_trials == 6, "void with one thread unparked");
      choices = model.idle_references;
      run_even(100);
      run_even(100);
      expect_levels(56, 56, 56, 48, "no trial with one thread unparked");
      check(model.idle_references == choices + 2, "references only");
    end
    park = '0;
    end_test();
  endtask

  // with no cycle counted every sum is zero and every trial is refused
  task automatic test_no_count();
    csr_cfg_t c;
    begin_test("nothing counted");
    c = thread_cfg();
    c.settle = 200;
    c.threshold = 0;
    fresh(c, MODE_THREAD);
    for (int e = 0; e < 48; e++) begin
      run_even(0);
      for (int t = 0; t < NUM_THREADS; t++)
      check(model.state.accepted[t] == 40, "accepted levels never move");
    end
    expect_same(40, "reference levels");
    check(model.kept_up + model.kept_down == 0 && model.far_refused_down == 1 &&
              model.far_refused_up == 1 && model.to_thread_phase > 1 &&
              model.to_joint_phase > 0 && model.graces > 0,
          "far stages, phases, flags and grace go on");
    end_test();
  endtask

  // the result of an evaluation is in force in the third cycle of the next epoch
  task automatic test_timing();
    csr_cfg_t c;
    int length;
    begin_test("per-thread timing");
    c = thread_cfg();
    fresh(c, MODE_THREAD);
    run_even(100);
    for (int k = 1; k <= 3; k++) begin
      idle(1);
      check(int'(level[0]) == ((k < 3) ? 40 : 8), $sformatf(
            "o_level in cycle %0d of the trial epoch: %0d", k, level[0]));
    end
    run_even(100);
    for (int k = 1; k <= 3; k++) begin
      idle(1);
      check(int'(level[0]) == ((k < 3) ? 8 : 40), $sformatf(
            "o_level in cycle %0d of the reference epoch: %0d", k, level[0]));
    end

    // EPOCH 0 drops an evaluation in flight
    run_even(100);
    cfg.epoch = 0;
    idle(10);
    check(int'(level[0]) == 40 && !model.state.trial_epoch && model.dropped == 1,
          "accepted levels with EPOCH 0");
    cfg.epoch = 160;
    run_even(100);
    expect_same(64, "the dropped choice is made again");
    check(!model.state.void_record, "the EPOCH write that ends the stop is not recorded");
    run_even(106);
    expect_same(64, "kept");

    // EPOCH 0 in a running trial drops it unjudged
    run_even(100);
    expect_same(56, "joint trial forced downward");
    idle(20);
    cfg.epoch = 0;
    idle(1);
    check(int'(level[0]) == 56, "trial level in the cycle EPOCH is 0");
    idle(1);
    check(int'(level[0]) == 64, "accepted levels one cycle later");
    idle(10);
    cfg.epoch = 160;
    run_even(100);
    expect_same(56, "reference epoch first, then a joint trial downward");
    check(model.state.joint_reversed && !model.state.joint_up && !model.state.void_record,
          "the turn of the forced choice stands");
    run_even(106);
    expect_same(56, "kept");

    // a mode change in the evaluation cancels it
    run_even(100);
    cfg.epoch = 0;
    cfg.mode  = CAP_MODE_FIXED;
    idle(6);
    check(model.mode == MODE_FIXED && int'(level[0]) == 40, "fixed mode, no trial");
    cfg.mode = CAP_MODE_THREAD;
    idle(3);
    cfg.epoch = 160;
    expect_same(40, "per-thread mode at LEVEL_INIT");
    check(model.state.joint_phase && !model.state.trial_epoch &&
              model.state.far_stage == FAR_DOWN,
          "state of a mode change");

    // EPOCH 1 and 2 act as 3
    for (int epoch = 1; epoch <= 3; epoch++) begin
      cfg.epoch = epoch;
      run_even(0);
      length = 0;
      do begin
        idle(1);
        length++;
      end while (!model.epoch_ended);
      check(length == 3, $sformatf("EPOCH %0d lasts %0d cycles", epoch, length));
    end
    for (int e = 0; e < 40; e++) begin
      random_commits(rng.range(0, COMMIT_WIDTH));
      cycle();
    end
    cfg.epoch = 160;
    end_test();
  endtask

  // a trial running into a mode write is dropped at the end of its epoch
  task automatic test_thread_mode_change();
    csr_cfg_t c;
    begin_test("per-thread mode change");
    c = thread_cfg();
    fresh(c, MODE_THREAD);
    pass_far();
    run_even(100);
    expect_same(48, "joint trial");
    if (NUM_THREADS == 4) begin
      run_even(100);
      run_even(100);
      run_even(100);
      check(!model.state.joint_phase, "thread phase before the change");
      run_even(100);
      run_even(100);
      run_even(100);
      expect_levels(40, 48, 40, 40, "thread 1 on trial");
    end
    idle(40);
    cfg.mode = CAP_MODE_GLOBAL;
    run_even(50);
    check(model.mode == MODE_GLOBAL && model.restarts > 0, "global mode");
    expect_all(40, "global mode at LEVEL_INIT, trial dropped");
    run_even(10);
    expect_all(48, "first global epoch");
    cfg.mode = CAP_MODE_THREAD;
    run_even(10);
    expect_all(40, "per-thread mode at LEVEL_INIT");
    check(model.state.joint_phase && model.state.joint_up && model.state.turn == 0 &&
              model.state.refusals == 0 && model.state.far_stage == FAR_DOWN &&
              !model.state.far_retry,
          "state of the table");
    for (int t = 0; t < NUM_THREADS; t++)
      check(model.state.up[t] && !model.state.reversed[t] && model.state.grace[t] == 0,
            "thread flags cleared");
    run_even(100);
    expect_same(8, "far trial first");
    end_test();
  endtask

  task automatic test_invalid();
    csr_cfg_t c;
    begin_test("invalid settings");

    // LOW above HIGH
    c = default_cfg();
    c.low = 32;
    c.high = 8;
    c.init_level = 16;
    fresh(c, MODE_GLOBAL);
    run_epoch(10);
    expect_all(24, "swapped bounds, first step");
    run_epoch(11);
    expect_all(32, "swapped bounds, HIGH is 32");
    run_epoch(12);
    expect_all(24, "swapped bounds, down");
    for (int e = 0; e < 4; e++) begin
      run_epoch(13 + e);
      for (int t = 0; t < NUM_THREADS; t++)
      check(level[t] >= 8 && level[t] <= 32, "within swapped bounds");
    end

    // STEP 0
    c = default_cfg();
    c.step = 0;
    fresh(c, MODE_GLOBAL);
    for (int e = 0; e < 5; e++) begin
      run_epoch(10 + 10 * e);
      expect_all(40, "STEP 0 holds the global level");
    end
    fresh(c, MODE_THREAD);
    for (int e = 0; e < 8; e++) begin
      run_epoch(10 + 10 * e);
      expect_all(40, "STEP 0 holds every thread level");
    end
    check(model.far_trials == 0 && model.state.far_stage == FAR_NONE && model.joint_trials > 0,
          "STEP 0 skips the far trials");
    c.init_level = 200;
    fresh(c, MODE_GLOBAL);
    for (int e = 0; e < 3; e++) begin
      run_epoch(10 + 10 * e);
      expect_all(200, "STEP 0 holds a global level above HIGH");
    end
    c.init_level = 3;
    fresh(c, MODE_THREAD);
    for (int e = 0; e < 8; e++) begin
      run_epoch(10 + 10 * e);
      expect_all(3, "STEP 0 holds thread levels below LOW");
    end

    // LEVEL_INIT above HIGH
    c = default_cfg();
    c.init_level = 200;
    fresh(c, MODE_GLOBAL);
    expect_all(200, "LEVEL_INIT above HIGH used as written");
    run_epoch(10);
    expect_all(128, "first step lands on HIGH");
    run_epoch(11);
    expect_all(120, "then steps down");
    c.init_level = 511;
    fresh(c, MODE_THREAD);
    expect_all(511, "per-thread LEVEL_INIT 511");
    run_epoch(10);
    expect_same(8, "far trial down to LOW");
    run_epoch(10);
    expect_same(511, "refusal returns above HIGH");
    run_epoch(10);
    expect_same(128, "far trial up to HIGH");
    run_epoch(10);
    expect_same(511, "refused");
    run_epoch(10);
    expect_same(128, "forced joint trial lands on HIGH");
    run_epoch(10);
    expect_same(511, "refused");
    for (int e = 0; e < 2 * NUM_THREADS + 2; e++) run_epoch(10);
    for (int t = 0; t < NUM_THREADS; t++)
      check(level[t] == 511 || level[t] <= 128, "trials land inside the bounds");

    // LEVEL_INIT below LOW
    c = default_cfg();
    c.init_level = 2;
    c.step = 4;
    fresh(c, MODE_GLOBAL);
    expect_all(2, "LEVEL_INIT below LOW used as written");
    run_epoch(10);
    expect_all(8, "first step returns to LOW");
    c.init_level = 0;
    c.step = 16;
    fresh(c, MODE_GLOBAL);
    run_epoch(10);
    expect_all(16, "0 plus 16 is inside");

    // MODE 3 is per-thread mode, and 2 and 3 are the same mode
    c = default_cfg();
    c.init_level = 40;
    fresh(c, MODE_GLOBAL);
    run_epoch(10);
    cfg.mode = cap_mode_e'(2'd3);
    run_epoch(10);
    check(model.mode == MODE_THREAD, "MODE 3 started");
    expect_all(40, "MODE 3 starts at LEVEL_INIT");
    run_epoch(10);
    expect_same(8, "MODE 3 runs trials");
    run_epoch(20);
    expect_same(8, "20 above a bar of 10 keeps the far trial");
    cfg.mode = CAP_MODE_THREAD;
    run_epoch(20);
    expect_same(128, "MODE 3 to 2 is no restart, the far trial up follows");

    // EPOCH 0 stops adaptation and applies a mode write in the next cycle
    c = default_cfg();
    c.grace = 0;
    fresh(c, MODE_GLOBAL);
    run_epoch(10);
    idle(7);
    cfg.epoch = 0;
    for (int i = 0; i < 300; i++) begin
      random_commits(rng.range(0, COMMIT_WIDTH));
      cycle();
    end
    no_commits();
    expect_all(48, "EPOCH 0 holds");
    for (int t = 0; t < NUM_THREADS; t++) cfg.fixed_level[t] = level_t'(60 + t);
    cfg.mode = CAP_MODE_FIXED;
    idle(1);
    check(level[0] == 48, "mode write not yet in force");
    expect_one(0, 60, "mode write in force in the next cycle with EPOCH 0");
    cfg.mode = CAP_MODE_THREAD;
    idle(2);
    expect_all(40, "per-thread start at LEVEL_INIT with EPOCH 0");
    idle(100);
    expect_all(40, "no trial with EPOCH 0");
    do_reset(1);
    end_test();
  endtask

  task automatic test_mode_change();
    csr_cfg_t c;
    int held;
    begin_test("mode and EPOCH changes");
    c = default_cfg();
    fresh(c, MODE_GLOBAL);
    run_epoch(10);
    run_epoch(20);
    expect_all(56, "global at 56");
    idle(6);
    for (int t = 0; t < NUM_THREADS; t++) cfg.fixed_level[t] = level_t'(100 + t);
    cfg.mode = CAP_MODE_FIXED;
    held = 0;
    while (!model.epoch_ended) begin
      random_commits(1);
      cycle();
      held++;
      check(level[0] == 56, "old mode until the end of the epoch");
    end
    no_commits();
    check(level[0] == 56, "last cycle of the old mode");
    expect_one(0, 100, "fixed mode after the epoch end");

    // per-thread trial dropped by a switch to global
    cfg.mode = CAP_MODE_THREAD;
    run_epoch(0);
    run_epoch(10);
    expect_same(8, "trial running");
    idle(3);
    cfg.mode = CAP_MODE_GLOBAL;
    run_epoch(50);
    expect_all(40, "global starts at LEVEL_INIT");
    run_epoch(1);
    expect_all(48, "global first epoch");

    // a written mode that is written back before the epoch ends
    idle(3);
    cfg.mode = CAP_MODE_FIXED;
    idle(3);
    cfg.mode = CAP_MODE_GLOBAL;
    run_epoch(2);
    expect_all(56, "mode written back, global continues");

    // EPOCH lowered below the counter ends the epoch at once
    cfg.epoch = 64;
    run_epoch(3);
    idle(30);
    check(level[0] == 64, "EPOCH 64 running");
    cfg.epoch = 16;
    random_commits(4);
    cycle();
    no_commits();
    check(model.epoch_ended, "lowered EPOCH ends the epoch in the same cycle");
    check(level[0] == 64, "level before the early end");
    idle(1);
    check(level[0] == 72, $sformatf(
          "early epoch end moves the level: expected 72 seen %0d", level[0]));
    end_test();
  endtask

  // state and inputs of the cycle whose outputs differ
  function automatic void describe_one(capctl_ref m, csr_cfg_t c, logic [NUM_THREADS-1:0] p,
                                       int n[NUM_THREADS]);
    $display(
        "[capctl]   mode %0d (CTRL %0d) LOW %0d HIGH %0d STEP %0d INIT %0d EPOCH %0d SETTLE %0d THRESHOLD %0d GUARD %0d/%0d TRIAL %0d/%0d GRACE %0d park %b commits %p",
        m.mode, c.mode, c.low, c.high, c.step, c.init_level, c.epoch, c.settle, c.threshold,
        c.guard_shift, c.guard_slack, c.pairs, c.bar_shift, c.grace, p, n);
    $display(
        "[capctl]   counter %0d counts %p total %0d park record %0d settings record %0d global %0d up %0d grace %0d first %0d stored %0d",
        m.counter, m.count, m.total, m.park_record, m.settings_record, m.global_level,
        m.global_up, m.global_grace, m.first, m.stored);
    $display(
        "[capctl]   far stage %s retry %0d held %p, trial %s up %0d pairs %0d of %0d void %0d, sums %p total %0d, trial sums %p total %0d",
        m.state.far_stage.name(), m.state.far_retry, m.state.held, m.state.trial_kind.name(),
        m.state.trial_up, m.state.pairs_begun, m.state.pairs, m.state.void_record,
        m.state.reference_sum, m.state.reference_total, m.state.trial_sum, m.state.trial_total);
    $display(
        "[capctl]   %s epoch, %s phase, joint up %0d reversed %0d, refusals %0d, turn %0d, bar %0d, floors %p",
        m.state.trial_epoch ? "trial" : "reference", m.state.joint_phase ? "joint" : "thread",
        m.state.joint_up, m.state.joint_reversed, m.state.refusals, m.state.turn, m.state.bar,
        m.state.floor_count);
    for (int t = 0; t < NUM_THREADS; t++)
    $display(
        "[capctl]   thread %0d accepted %0d up %0d reversed %0d grace %0d in force %0d%s",
        t,
        m.state.accepted[t],
        m.state.up[t],
        m.state.reversed[t],
        m.state.grace[t],
        m.in_force[t],
        m.state.moved[t] ? $sformatf(
            " trial %0d", m.state.trial_level[t]
        ) : ""
    );
  endfunction

  function automatic void describe();
    if (earlier != null) begin
      $display("[capctl]   two cycles before:");
      describe_one(earlier, earlier_cfg, earlier_park, earlier_commits);
    end
    $display("[capctl]   one cycle before:");
    describe_one(previous, previous_cfg, previous_park, previous_commits);
  endfunction

  // random traffic, parks and register writes on a fixed seed
  task automatic test_random(string name, bit bounded, int runs, int cycles);
    int errors_before;
    int divergences;
    int outside_divergences;
    int rate[NUM_THREADS];
    begin_test(name);
    outside_divergences = 0;
    model.clear_stats();
    divergences   = 0;
    keep_previous = 1'b1;
    for (int run = 0; run < runs; run++) begin
      cfg = default_cfg();
      cfg.epoch = rng.range(8, 64);
      cfg.settle = rng.range(0, 6);
      cfg.threshold = rng.range(0, 6);
      cfg.guard_shift = rng.range(0, 4);
      cfg.guard_slack = rng.chance(2) ? 0 : rng.range(0, 40);
      cfg.pairs = 4'(rng.range(0, 3));
      cfg.bar_shift = 5'(rng.range(0, 8));
      // the bounds hold 40, the level every reset starts from
      if (bounded) begin
        int low;
        int high;
        low = rng.range(0, RESET_LEVEL);
        high = rng.range(RESET_LEVEL, (LEVEL_MAX < 200) ? LEVEL_MAX : 200);
        cfg.low = level_t'(low);
        cfg.high = level_t'(high);
        if (rng.chance(4)) begin
          cfg.low  = level_t'(high);
          cfg.high = level_t'(low);
        end
        // a LEVEL_INIT on a bound skips a far stage after a mode change
        if (rng.chance(3)) cfg.init_level = level_t'(rng.chance(2) ? low : high);
        else cfg.init_level = level_t'(rng.range(low, high));
      end
      park = '0;
      do_reset(rng.range(1, 3));
      for (int t = 0; t < NUM_THREADS; t++) rate[t] = 2;
      for (int i = 0; i < cycles; i++) begin
        int room;
        if (model.epoch_ended) begin
          // rates mostly hold from a reference to its trial, so trials are kept as well as refused
          for (int t = 0; t < NUM_THREADS; t++) if (rng.chance(6)) rate[t] = rng.range(0, 8);
        end
        // rates are in eighths of a commit slot per cycle
        no_commits();
        room = COMMIT_WIDTH;
        for (int t = 0; t < NUM_THREADS; t++) begin
          for (int k = 0; k < 2 && room > 0; k++) begin
            if (rng.below(8) < rate[t]) begin
              commits[t]++;
              room--;
            end
          end
        end
        if (rng.chance(30)) randomize_field(bounded);
        if (rng.chance(300)) park[rng.below(NUM_THREADS)] ^= 1'b1;
        if (rng.chance(40000)) do_reset(rng.range(1, 3));
        errors_before = test_errors;
        cycle();

        // one report per divergence, then both sides restart from reset
        if (test_errors != errors_before) begin
          divergences++;
          if (earlier != null && earlier.outside(earlier_cfg)) outside_divergences++;
          if (divergences <= MAX_REPORTS) describe();
          do_reset(1);
        end
      end
    end
    keep_previous = 1'b0;
    $display(
        "[capctl] random: %0d divergences (%0d with a level outside the bounds), %0d epochs, %0d restarts, %0d global steps, %0d global graces",
        divergences, outside_divergences, model.epochs, model.restarts, model.global_steps,
        model.global_graces);
    $display(
        "[capctl] random: %0d thread and %0d joint trials, %0d forced, kept %0d up %0d down, refused %0d up %0d down, %0d by the guard",
        model.thread_trials, model.joint_trials, model.forced_trials, model.kept_up,
        model.kept_down, model.refused_up, model.refused_down, model.guard_refusals);
    $display(
        "[capctl] random: %0d joint kept, %0d joint refused, %0d graces, %0d turns passed in grace, %0d to thread phase, %0d to joint phase, %0d references without a trial",
        model.joint_kept, model.joint_refused, model.graces, model.grace_skips,
        model.to_thread_phase, model.to_joint_phase, model.idle_references);
    $display(
        "[capctl] random: %0d void trials (%0d on settings), %0d ended by EPOCH 0, %0d dropped evaluations, %0d skipped repeats, %0d joint trials not run, %0d joint phases after a run",
        model.void_trials, model.settings_voids, model.ended_by_epoch_zero, model.dropped,
        model.skipped_repeats, model.joint_skipped, model.to_joint_on_run);
    $display(
        "[capctl] random: %0d far trials, kept %0d down %0d up, refused %0d down %0d up, %0d skipped stages, %0d retries, %0d void",
        model.far_trials, model.far_kept_down, model.far_kept_up, model.far_refused_down,
        model.far_refused_up, model.far_skipped, model.far_retries, model.far_void);
    $display(
        "[capctl] random: %0d later pairs begun, trials of several pairs kept %0d refused %0d",
        model.pairs_begun_later, model.multi_pair_kept, model.multi_pair_refused);
    // guard refusals, far retries and dropped evaluations are too rare on some seeds of the
    // two-thread build, so the directed cases require them instead
    check(
        model.kept_up > 0 && model.kept_down > 0 && model.refused_up > 0 &&
          model.refused_down > 0 && model.forced_trials > 0 && model.joint_kept > 0 &&
          model.graces > 0 && model.grace_skips > 0 && model.to_thread_phase > 0 &&
          model.to_joint_phase > 0 && model.idle_references > 0 && model.restarts > 0 &&
          model.global_steps > 0 && model.global_graces > 0 && model.void_trials > 0 &&
          model.far_kept_down > 0 && model.far_kept_up > 0 && model.far_refused_down > 0 &&
          model.far_refused_up > 0 && model.far_skipped > 0 && model.far_void > 0 &&
          model.multi_pair_kept > 0 && model.multi_pair_refused > 0 && model.settings_voids > 0,
        "random run reached every outcome");
    end_test();
  endtask

  task automatic randomize_field(bit bounded);
    int field;
    field = rng.below(15);

    // a changed EPOCH, SETTLE, LOW or HIGH makes the running trial void, so they are written
    // less often than the other fields to leave trials of several pairs to be judged
    if ((field == 1 || field == 4 || field == 5 || field == 11) && !rng.chance(4)) return;
    case (field)
      0: if (rng.chance(3)) cfg.mode = cap_mode_e'(rng.below(4));
      1: begin
        if (rng.chance(4)) cfg.epoch = rng.range(0, 4);
        else cfg.epoch = rng.range(8, 64);
      end
      2: begin
        if (rng.chance(10)) cfg.threshold = 32'hffff_ffff - rng.below(3);
        else cfg.threshold = rng.range(0, 8);
      end
      3: cfg.grace = 8'(rng.range(0, 4));
      4: if (!bounded) cfg.low = level_t'(rng.chance(8) ? rng.below(512) : rng.range(0, 64));
      5: if (!bounded) cfg.high = level_t'(rng.chance(8) ? rng.below(512) : rng.range(32, 200));
      6: cfg.step = level_t'(rng.chance(8) ? rng.below(512) : rng.range(0, 24));
      7:
      if (!bounded) begin
        // a LEVEL_INIT on a bound skips a far stage after a mode change
        if (rng.chance(3)) cfg.init_level = rng.chance(2) ? cfg.low : cfg.high;
        else cfg.init_level = level_t'(rng.chance(4) ? rng.below(512) : rng.range(8, 128));
      end
      8: cfg.fixed_level[rng.below(NUM_THREADS)] = level_t'(rng.below(512));
      9: cfg.ratio[rng.below(NUM_RES)] = 8'(rng.chance(4) ? rng.below(256) : rng.range(0, 16));
      10: cfg.miss_level = level_t'(rng.chance(4) ? rng.below(512) : rng.range(0, 64));
      11: begin
        // mostly inside the epoch, so that most windows count something
        if (rng.chance(32)) cfg.settle = rng.next();
        else if (rng.chance(8)) cfg.settle = rng.range(0, 70);
        else cfg.settle = rng.range(0, 6);
      end
      12: begin
        cfg.guard_shift = 5'(rng.chance(4) ? rng.below(32) : rng.range(0, 6));
        cfg.guard_slack = 16'(rng.chance(4) ? rng.next() : rng.range(0, 60));
      end
      13: begin
        cfg.pairs = 4'(rng.chance(8) ? rng.below(16) : rng.range(0, 3));
        cfg.bar_shift = 5'(rng.chance(8) ? rng.below(32) : rng.range(0, 8));
      end
      default: begin
        cfg.gate_miss_en = rng.below(2);
        cfg.miss_hold = 16'(rng.next());
        cfg.miss_delay = 16'(rng.next());
        cfg.starve_limit = 8'(rng.next());
      end
    endcase
  endtask

  // Steps that overshoot a bound are clamped onto it. Each case reaches its joint trial after
  // both far trials are refused, and the unclamped level would be 64, 8, 12 and 92.
  task automatic test_clamped_steps();
    csr_cfg_t c;
    int at_start[5];
    int counts[5];
    begin_test("clamped steps");
    probes_now(at_start);

    // upward past HIGH
    c = thread_cfg();
    c.high = 60;
    c.init_level = 56;
    fresh(c, MODE_THREAD);
    run_even(100);
    expect_same(8, "far trial down");
    run_even(100);
    expect_same(56, "far trial refused");
    run_even(100);
    expect_same(60, "far trial up");
    run_even(100);
    expect_same(56, "far trial refused");
    run_even(100);
    expect_same(60, "joint step upward from 56 clamped to HIGH");
    check(model.state.joint_phase && model.state.joint_up && model.joint_trials == 1,
          "first joint trial upward");

    // downward past LOW
    c = thread_cfg();
    c.low = 12;
    c.init_level = 16;
    fresh(c, MODE_THREAD);
    run_even(100);
    expect_same(12, "far trial down");
    run_even(100);
    expect_same(16, "far trial refused");
    run_even(100);
    expect_same(64, "far trial up");
    run_even(100);
    expect_same(16, "far trial refused");
    run_even(100);
    expect_same(24, "joint trial upward");
    run_even(100);
    expect_same(16, "joint trial refused");
    run_even(100);
    expect_same(12, "joint step downward from 16 clamped to LOW");
    check(model.state.joint_reversed && !model.state.joint_up, "joint turned downward");

    // upward from below LOW, with caps that scale to 0
    c = thread_cfg();
    c.low = 16;
    c.init_level = 4;
    fresh(c, MODE_THREAD);
    expect_same(4, "LEVEL_INIT below LOW");
    for (int t = 0; t < NUM_THREADS; t++)
    check(int'(cap[t][RES_CKPT]) == 1, $sformatf(
          "level 4 checkpoint cap of thread %0d: expected 1 seen %0d", t, cap[t][RES_CKPT]));
    run_even(100);
    expect_same(16, "far trial down to LOW");
    run_even(100);
    expect_same(4, "far trial refused");
    run_even(100);
    expect_same(64, "far trial up");
    run_even(100);
    expect_same(4, "far trial refused");
    run_even(100);
    expect_same(16, "joint step upward from 4 clamped to LOW");
    check(model.state.joint_phase && model.state.joint_up && model.joint_trials == 1,
          "first joint trial upward");

    // downward from above HIGH, forced because every thread is blocked upward
    c = thread_cfg();
    c.high = 40;
    c.init_level = 100;
    fresh(c, MODE_THREAD);
    run_even(100);
    expect_same(8, "far trial down");
    run_even(100);
    expect_same(100, "far trial refused");
    run_even(100);
    expect_same(40, "far trial up to HIGH");
    run_even(100);
    expect_same(100, "far trial refused");
    run_even(100);
    expect_same(40, "forced joint step downward from 100 clamped to HIGH");
    check(model.state.joint_reversed && !model.state.joint_up && model.forced_trials == 1,
          "joint trial forced downward");

    probes_now(counts);
    foreach (counts[i]) counts[i] -= at_start[i];
    check(counts[0] > 0, "a step clamped upward to HIGH");
    check(counts[1] > 0, "a step clamped upward to LOW");
    check(counts[2] > 0, "a step clamped downward to HIGH");
    check(counts[3] > 0, "a step clamped downward to LOW");
    check(counts[4] > 0, "a cap raised to 1");
    $display("[capctl] clamped steps: %s", probe_text(counts));
    do_reset(1);
    end_test();
  endtask

  // runs the full suite
  initial begin
    longint unsigned seed;
    int random_runs;
    int random_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("runs=%d", random_runs)) random_runs = 4;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 50000;
    rng   = new(seed);
    model = new();
    clear_probes();
    cfg   = default_cfg();
    park  = '0;
    rst_n = 1'b0;
    no_commits();
    commit = '0;

    test_sizes();
    test_reset();
    test_fixed_caps();
    test_global_bounce();
    test_threshold();
    test_grace();
    test_dr15();
    test_thread_rules();
    test_far();
    test_pairs();
    test_forced();
    test_bounds_kept();
    test_window();
    test_parks();
    test_no_count();
    test_timing();
    test_thread_mode_change();
    test_invalid();
    test_mode_change();
    test_random("random inside bounds", 1'b1, random_runs, random_cycles);
    test_random("random", 1'b0, random_runs, random_cycles);

    // after the random runs, so their draws do not depend on it
    test_clamped_steps();

    $display("[capctl] summary, seed %0d", seed);
    begin
      int counts[5];
      probes_now(counts);
      $display("[capctl] whole run: %s", probe_text(counts));
    end
    foreach (summary[i]) $display("[capctl] result %s", summary[i]);
    $display("[capctl] %0d tests passed, %0d failed, %0d checks, %0d errors", tests_passed,
             tests_failed, total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "gw_capctl tests failed");
    $finish;
  end

endmodule
