module gw_capctl_tb;
  import gw_pkg::*;
  import gw_caps_ref_pkg::*;

  localparam int MAX_REPORTS = 12;
  localparam int LEVEL_MAX = 2 ** LEVEL_W - 1;

  // LEVEL_INIT after reset as the level field carries it (the small build truncates 40)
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
  int previous_commits;
  int earlier_commits;
  ref_random rng;

  int commits;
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

  task automatic drive_commits(int count);
    logic [COMMIT_WIDTH-1:0] used;
    used = '0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit[c] = commit_t'({rng.next(), rng.next(), rng.next()});
      commit[c].valid = 1'b0;
    end
    for (int n = 0; n < count; n++) begin
      int slot;
      slot = rng.below(COMMIT_WIDTH);
      while (used[slot]) slot = (slot + 1) % COMMIT_WIDTH;
      used[slot] = 1'b1;
      commit[slot].valid = 1'b1;
      commit[slot].thread = thread_t'(rng.below(NUM_THREADS));
    end
  endtask

  task automatic cycle();
    drive_commits(commits);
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
    commits = 0;
    repeat (cycles) cycle();
  endtask

  // the register block resets MODE and LEVEL_INIT, and the unit sees those values while in reset
  task automatic do_reset(int cycles);
    csr_cfg_t kept;
    kept = cfg;
    cfg.mode = CAP_MODE_THREAD;
    cfg.init_level = level_t'(40);
    rst_n = 1'b0;
    commits = 0;
    repeat (cycles) cycle();
    rst_n = 1'b1;
    cfg   = kept;
  endtask

  // runs to the end of the current epoch with exactly total commits
  task automatic run_epoch(int total);
    longint unsigned left;
    int remaining;
    remaining = total;
    left = model.cycles_left(cfg);
    if (left == 0 || longint'(total) > 4 * left)
      $fatal(1, "run_epoch: %0d commits in %0d cycles", total, left);
    forever begin
      int low;
      int high;
      low = remaining - COMMIT_WIDTH * int'(left - 1);
      if (low < 0) low = 0;
      high = (remaining < COMMIT_WIDTH) ? remaining : COMMIT_WIDTH;
      commits = rng.range(low, high);
      remaining -= commits;
      cycle();
      if (model.epoch_ended) break;
      left--;
    end
    commits = 0;
    check(remaining == 0 && model.last_count == longint'(total), $sformatf(
          "epoch stimulus %0d commits", total));
  endtask

  // the level in force appears on o_level one cycle later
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

  // levels of the first four threads, checked on the unit and on the model
  task automatic expect_levels(int level0, int level1, int level2, int level3, string what);
    int expected[4];
    expected = '{level0, level1, level2, level3};
    idle(1);
    for (int t = 0; t < NUM_THREADS && t < 4; t++) begin
      check(int'(level[t]) == expected[t], $sformatf(
            "%s: o_level[%0d] expected %0d seen %0d", what, t, expected[t], level[t]));
      check(model.out_level[t] == expected[t], $sformatf(
            "%s: model level %0d expected %0d seen %0d", what, t, expected[t], model.out_level[t]));
    end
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
    $display("[capctl] note: first cycle after reset, o_cap[0] = %p, o_miss_cap = %p", cap[0],
             miss_cap);

    // reset in mid-epoch, with a trial running
    cfg.epoch = 16;
    run_epoch(20);
    run_epoch(30);
    idle(5);
    check(model.trial, "trial running before reset");
    do_reset(1);
    for (int t = 0; t < NUM_THREADS; t++)
      check(int'(level[t]) == RESET_LEVEL, $sformatf(
            "after mid-epoch reset: o_level[%0d] expected %0d seen %0d", t, RESET_LEVEL, level[t]));
    run_epoch(10);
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
            check(int'(cap[0][r]) == want, $sformatf(
                  "ratio 8 level %0d res %0d: expected %0d seen %0d", levels[i], r, want, cap[0][r]
                  ));
          end
        end
      end
    end

    // a fixed level change reaches the outputs one cycle later
    cfg = default_cfg();
    cfg.mode = CAP_MODE_FIXED;
    idle(2);
    cfg.fixed_level[NUM_THREADS-1] = level_t'(77);
    commits = 0;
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

    // the same case in per-thread mode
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

  task automatic test_thread_trials();
    csr_cfg_t c;
    begin_test("per-thread trials");
    c = default_cfg();
    c.low = 8;
    c.high = 64;
    c.step = 8;
    c.init_level = 40;
    c.grace = 2;
    c.epoch = 64;
    fresh(c, MODE_THREAD);
    expect_all(40, "first epoch runs the accepted levels");
    if (NUM_THREADS == 4) begin
      run_epoch(50);
      expect_levels(48, 40, 40, 40, "first epoch stores 50, thread 0 on trial");
      run_epoch(60);
      expect_levels(48, 48, 40, 40, "thread 0 accepted, thread 1 on trial");
      run_epoch(60);
      expect_levels(48, 40, 48, 40, "equal count turns thread 1, thread 2 on trial");
      check(model.reversed[1] && model.grace[1] == 0 && !model.up[1],
            "thread 1 reversed without grace");
      run_epoch(70);
      expect_levels(48, 40, 48, 48, "thread 2 accepted, thread 3 on trial");
      run_epoch(70);
      expect_levels(56, 48, 56, 48, "thread 3 turned, joint trial");
      run_epoch(70);
      expect_levels(56, 40, 48, 40, "joint turned, thread 0 on trial");
      run_epoch(69);
      expect_levels(48, 32, 48, 40, "worse count turns thread 0, thread 1 tries downward");

      // second failure in a row
      run_epoch(70);
      expect_levels(48, 40, 56, 40, "thread 1 fails both ways, thread 2 on trial");
      check(model.grace[1] == 2 && !model.reversed[1] && model.up[1], "thread 1 in grace GRACE");
      run_epoch(75);
      expect_levels(48, 40, 56, 32, "thread 2 accepted, thread 3 tries downward");
      run_epoch(80);
      expect_levels(40, 32, 48, 24, "reversed thread 3 accepted, joint tries downward");
      check(!model.reversed[3] && model.accepted[3] == 32, "acceptance clears the reversed flag");
      run_epoch(80);
      expect_levels(40, 40, 56, 32, "joint fails both ways, thread 0 tries downward");
      check(model.joint_grace == 2 && !model.joint_reversed, "joint candidate in grace");
      run_epoch(80);
      expect_levels(48, 40, 64, 32, "thread 0 in grace, thread 1 passed over, thread 2 on trial");
      check(model.grace[0] == 2 && model.grace[1] == 1, "grace of thread 1 decremented");
      run_epoch(80);
      expect_levels(48, 40, 56, 24, "thread 2 turned, thread 3 on trial");
      run_epoch(80);
      expect_levels(48, 40, 48, 32, "joint, 0 and 1 passed over, thread 2 tries downward");
      check(model.reversed[3] && model.grace[3] == 0, "thread 3 turned without grace");
      check(model.joint_grace == 1 && model.grace[0] == 1 && model.grace[1] == 0,
            "passed-over candidates decremented");
      run_epoch(80);
      expect_levels(48, 40, 56, 40, "thread 3 tried again after its acceptance");

      // parked threads and the joint candidate with every thread parked keep their grace
      park = '1;
      run_epoch(80);
      expect_levels(48, 40, 56, 32, "every thread parked, no trial");
      check(
          model.joint_grace == 1 && model.grace[0] == 1 && model.grace[2] == 2 &&
            model.grace[3] == 2,
          "grace kept while every thread is parked");
      run_epoch(20);
      expect_levels(48, 40, 56, 32, "no trial, count 20 stored");
      park = 4'b0001;
      run_epoch(21);
      expect_levels(48, 48, 56, 32,
                    "joint passed over in grace, thread 0 parked, thread 1 on trial");
      check(model.joint_grace == 0 && model.grace[0] == 1,
            "joint grace decremented, parked thread kept");
      run_epoch(22);
      expect_levels(48, 56, 64, 40,
                    "21 above the stored 20 accepted, joint trial without thread 0");
      run_epoch(23);
      expect_levels(48, 64, 64, 40, "joint accepted and turned at HIGH, thread 1 on trial");
      check(!model.joint_up && model.up[2], "joint direction down, thread 2 keeps its own");
      park = '0;
      run_epoch(23);
      expect_levels(40, 48, 56, 32, "2 and 3 passed over, joint tries downward");
    end else begin
      for (int e = 0; e < 40; e++) begin
        park = (e >= 20 && e < 24) ? '1 : NUM_THREADS'(e >> 2);
        run_epoch(20 + (e * 7) % 13);
      end
      park = '0;
    end
    check(model.accepts > 0 && model.reverts > 0 && model.empty_epochs > 1 && model.graces > 0,
          "accepts, reverts, graces and empty epochs seen");
    end_test();
  endtask

  task automatic test_joint_trials();
    csr_cfg_t c;
    begin_test("joint trials");
    c = default_cfg();
    c.low = 8;
    c.high = 64;
    c.step = 8;
    c.init_level = 48;
    c.grace = 2;
    c.epoch = 64;
    fresh(c, MODE_THREAD);
    if (NUM_THREADS == 4) begin
      run_epoch(100);
      for (int t = 0; t < NUM_THREADS; t++) run_epoch(100);
      expect_levels(56, 56, 56, 56, "every thread turned once, joint trial");
      check(model.trial && model.trial_candidate == NUM_THREADS, "joint candidate on trial");
      run_epoch(110);
      expect_levels(48, 56, 56, 56, "joint accepted, thread 0 tries downward");
      check(model.joint_up && !model.joint_reversed, "joint direction held");
      for (int t = 0; t < NUM_THREADS; t++) run_epoch(110);
      expect_levels(64, 64, 64, 64, "every thread in grace, joint trial reaches HIGH");

      // turn at HIGH, with every thread passed over in grace
      run_epoch(120);
      expect_levels(56, 56, 56, 56, "joint accepted at HIGH, joint again downward");
      check(!model.joint_up, "joint direction turned at HIGH");
      for (int t = 0; t < NUM_THREADS; t++)
      check(model.up[t] && model.grace[t] == 1 && model.accepted[t] == 64, $sformatf(
            "thread %0d keeps its direction and was passed over", t));
      run_epoch(130);
      expect_levels(48, 48, 48, 48, "joint accepted, joint again");

      // rejected twice, then passed over in grace
      run_epoch(130);
      expect_levels(64, 56, 56, 56, "joint turned without grace, thread 0 on trial");
      check(model.joint_reversed && model.joint_grace == 0 && model.joint_up, "joint reversed");
      for (int t = 0; t < NUM_THREADS; t++) run_epoch(130);
      expect_levels(64, 64, 64, 64, "joint tries upward");
      run_epoch(130);
      expect_levels(48, 56, 56, 56, "joint fails both ways, thread 0 on trial");
      check(model.joint_grace == 2 && !model.joint_reversed && !model.joint_up,
            "joint grace GRACE");
      for (int t = 0; t < NUM_THREADS; t++) run_epoch(130);
      expect_levels(56, 56, 56, 56, "every candidate in grace, no trial");
      check(!model.trial && model.joint_grace == 1, "joint passed over and decremented");
      run_epoch(50);
      expect_levels(56, 56, 56, 56, "every candidate passed over again");
      check(!model.trial && model.joint_grace == 0, "joint grace at zero");
      run_epoch(40);
      expect_levels(48, 48, 48, 48, "joint first after its grace, downward");
      run_epoch(50);
      expect_levels(56, 48, 48, 48, "thread 0 goes its own way after joint acceptances");

      // turn at LOW, with thread 3 parked
      c.low = 32;
      c.init_level = 40;
      fresh(c, MODE_THREAD);
      run_epoch(100);
      for (int t = 0; t < NUM_THREADS; t++) run_epoch(100);
      run_epoch(100);
      expect_levels(32, 40, 40, 40, "joint turned, thread 0 tries down to LOW");
      run_epoch(100);
      run_epoch(100);
      park = 4'b1000;
      run_epoch(100);
      expect_levels(32, 32, 32, 40, "joint trial down to LOW, parked thread 3 keeps its level");
      check(!model.on_trial[3] && model.on_trial[2], "thread 3 not on trial");
      run_epoch(120);
      expect_levels(40, 40, 40, 40, "joint accepted at LOW, joint again upward without thread 3");
      check(model.joint_up && !model.joint_reversed && model.accepted[3] == 40,
            "joint direction turned at LOW");
      park = '0;
      run_epoch(120);
      expect_levels(32, 32, 32, 32, "joint turned, 0 to 2 passed over, thread 3 tries downward");
      run_epoch(130);
      expect_levels(32, 32, 32, 32, "thread 3 accepted, joint trial with every level at LOW");
      run_epoch(140);
      expect_levels(40, 32, 32, 32, "joint accepted, thread 0 on trial");
      check(model.joint_up, "joint turned at LOW without a level change");
    end else begin
      for (int e = 0; e < 40; e++) begin
        park = (e % 9 == 8) ? '1 : NUM_THREADS'(e % 3 == 2);
        run_epoch((e % 3 == 0) ? 30 + e : 20);
      end
      park = '0;
    end
    check(model.joint_accepts > 0 && model.joint_turns > 0 && model.joint_grace_skips > 0,
          "joint accepts, turns and grace seen");
    end_test();
  endtask

  task automatic test_thread_restart();
    csr_cfg_t c;
    begin_test("per-thread mode change");
    c = default_cfg();
    c.low = 8;
    c.high = 64;
    c.step = 8;
    c.init_level = 40;
    c.grace = 2;
    c.epoch = 64;
    fresh(c, MODE_THREAD);
    if (NUM_THREADS == 4) begin
      run_epoch(50);
      run_epoch(50);
      run_epoch(60);
      run_epoch(60);
      run_epoch(60);
      expect_levels(48, 56, 48, 48, "joint trial");
      run_epoch(60);
      run_epoch(60);
      expect_levels(40, 56, 40, 40, "thread 0 in grace, thread 1 on trial");
      check(
          model.grace[0] == 2 && model.reversed[2] && model.reversed[3] && model.joint_reversed &&
            !model.joint_up && model.last_tried == 1,
          "flags set before the mode change");

      // through global mode and back
      idle(3);
      cfg.mode = CAP_MODE_GLOBAL;
      run_epoch(70);
      expect_all(40, "global mode starts at LEVEL_INIT");
      cfg.mode = CAP_MODE_THREAD;
      run_epoch(10);
      expect_all(40, "per-thread mode starts at LEVEL_INIT");
      for (int t = 0; t < NUM_THREADS; t++)
      check(model.up[t] && !model.reversed[t] && model.grace[t] == 0, $sformatf(
            "thread %0d flags cleared", t));
      check(
          model.joint_up && !model.joint_reversed && model.joint_grace == 0 &&
            model.last_tried == 1,
          "joint flags cleared, pointer kept");
      run_epoch(50);
      expect_levels(40, 40, 48, 40, "thread 2 first after the restart, upward");
      run_epoch(50);
      expect_levels(40, 40, 40, 48, "thread 2 turned without grace");
      run_epoch(50);
      expect_levels(48, 48, 48, 48, "joint upward");
      run_epoch(50);
      expect_levels(48, 40, 40, 40, "joint turned without grace, thread 0 out of grace");
      run_epoch(50);
      run_epoch(50);
      expect_levels(40, 40, 32, 40, "thread 2 tries downward");
      run_epoch(50);
      run_epoch(50);
      expect_levels(32, 32, 32, 32, "joint moves threads in grace");
      run_epoch(50);
      expect_levels(32, 40, 40, 40, "joint in grace, thread 0 tries downward");
      check(model.joint_grace == 2, "joint grace GRACE");
    end else begin
      for (int e = 0; e < 12; e++) run_epoch(20 + 5 * (e % 2));
      cfg.mode = CAP_MODE_GLOBAL;
      run_epoch(30);
      cfg.mode = CAP_MODE_THREAD;
      run_epoch(30);
      for (int e = 0; e < 12; e++) run_epoch(20 + 5 * (e % 3));
    end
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
    expect_one(0, 128, "trial lands on HIGH");
    run_epoch(10);
    expect_one(0, 511, "revert returns above HIGH");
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
    expect_one(0, 48, "MODE 3 runs trials");
    run_epoch(20);
    cfg.mode = CAP_MODE_THREAD;
    run_epoch(20);
    idle(1);
    check(level[0] >= 48, $sformatf("MODE 3 to 2 is no restart: o_level[0] %0d", level[0]));

    // EPOCH 0 stops adaptation and applies a mode write in the next cycle
    c = default_cfg();
    c.grace = 0;
    fresh(c, MODE_GLOBAL);
    run_epoch(10);
    idle(7);
    cfg.epoch = 0;
    for (int i = 0; i < 300; i++) begin
      commits = rng.range(0, COMMIT_WIDTH);
      cycle();
    end
    commits = 0;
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
      commits = 1;
      cycle();
      held++;
      check(level[0] == 56, "old mode until the end of the epoch");
    end
    commits = 0;
    check(level[0] == 56, "last cycle of the old mode");
    expect_one(0, 100, "fixed mode after the epoch end");

    // per-thread trial dropped by a switch to global
    cfg.mode = CAP_MODE_THREAD;
    run_epoch(0);
    run_epoch(10);
    expect_one(0, 48, "trial running");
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
    commits   = 4;
    cycle();
    commits = 0;
    check(model.epoch_ended, "lowered EPOCH ends the epoch in the same cycle");
    check(level[0] == 64, "level before the early end");
    idle(1);
    check(level[0] == 72, $sformatf(
          "early epoch end moves the level: expected 72 seen %0d", level[0]));
    end_test();
  endtask

  // state and inputs of the cycle whose outputs differ
  function automatic void describe_one(capctl_ref m, csr_cfg_t c, logic [NUM_THREADS-1:0] p, int n);
    $display(
        "[capctl]   mode %0d (CTRL %0d) LOW %0d HIGH %0d STEP %0d INIT %0d EPOCH %0d THRESHOLD %0d GRACE %0d park %b commits %0d",
        m.mode, c.mode, c.low, c.high, c.step, c.init_level, c.epoch, c.threshold, c.grace, p, n);
    $display(
        "[capctl]   counter %0d count %0d stored %0d first %0d global %0d up %0d grace %0d last tried %0d",
        m.counter, m.count, m.stored, m.first, m.global_level, m.global_up, m.global_grace,
        m.last_tried);
    for (int t = 0; t < NUM_THREADS; t++)
    $display(
        "[capctl]   thread %0d accepted %0d up %0d grace %0d reversed %0d%s",
        t,
        m.accepted[t],
        m.up[t],
        m.grace[t],
        m.reversed[t],
        (m.trial && m.on_trial[t]) ? $sformatf(
            " trial %0d up %0d", m.trial_level[t], m.trial_up[t]
        ) : ""
    );
    $display("[capctl]   joint up %0d grace %0d reversed %0d%s", m.joint_up, m.joint_grace,
             m.joint_reversed, (m.trial && m.trial_candidate == NUM_THREADS) ? " on trial" : "");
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
    begin_test(name);
    outside_divergences = 0;
    model.epochs = 0;
    model.accepts = 0;
    model.reverts = 0;
    model.empty_epochs = 0;
    model.restarts = 0;
    model.joint_trials = 0;
    model.joint_accepts = 0;
    model.joint_turns = 0;
    model.turns = 0;
    model.graces = 0;
    model.joint_grace_skips = 0;
    divergences = 0;
    keep_previous = 1'b1;
    for (int run = 0; run < runs; run++) begin
      int rate;
      cfg = default_cfg();
      cfg.epoch = rng.range(8, 64);
      cfg.threshold = rng.range(0, 6);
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
        cfg.init_level = level_t'(rng.range(low, high));
      end
      park = '0;
      do_reset(rng.range(1, 3));
      rate = 2;
      for (int i = 0; i < cycles; i++) begin
        if (model.epoch_ended) rate = rng.range(0, 4);
        commits = (rate == 0) ? rng.range(0, 1) :
            rng.range(rate - 1, (rate < COMMIT_WIDTH) ? rate : COMMIT_WIDTH);
        if (rng.chance(400)) park[rng.below(NUM_THREADS)] ^= 1'b1;
        if (rng.chance(30)) randomize_field(bounded);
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
    $display(
        "[capctl] random: %0d divergences (%0d with a level outside the bounds), %0d epochs, %0d accepts, %0d reverts, %0d empty epochs, %0d restarts",
        divergences, outside_divergences, model.epochs, model.accepts, model.reverts,
        model.empty_epochs, model.restarts);
    $display(
        "[capctl] random: %0d turns, %0d graces, %0d joint trials, %0d joint accepts, %0d joint turns at a bound, %0d joint grace skips",
        model.turns, model.graces, model.joint_trials, model.joint_accepts, model.joint_turns,
        model.joint_grace_skips);
    check(
        model.accepts > 50 && model.reverts > 50 && model.empty_epochs > 10 && model.restarts > 10 &&
        model.turns > 50 && model.graces > 50 && model.joint_accepts > 10 &&
        model.joint_turns > 0 && model.joint_grace_skips > 0,
        "random run reached every outcome");
    end_test();
  endtask

  // bounds and STEP are only changed while no trial runs, because the
  // specification leaves open whether a running trial follows them
  task automatic randomize_field(bit bounded);
    bit steady;
    steady = !(model.mode == MODE_THREAD && model.trial);
    case (rng.below(
        12
    ))
      0: if (rng.chance(3)) cfg.mode = cap_mode_e'(rng.below(4));
      1: begin
        if (rng.chance(4)) cfg.epoch = rng.range(1, 12);
        else cfg.epoch = rng.range(8, 64);
      end
      2: begin
        if (rng.chance(10)) cfg.threshold = 32'hffff_ffff - rng.below(3);
        else cfg.threshold = rng.range(0, 8);
      end
      3: cfg.grace = 8'(rng.range(0, 4));
      4:
      if (steady && !bounded) cfg.low = level_t'(rng.chance(8) ? rng.below(512) : rng.range(0, 64));
      5:
      if (steady && !bounded)
        cfg.high = level_t'(rng.chance(8) ? rng.below(512) : rng.range(32, 200));
      6: if (steady) cfg.step = level_t'(rng.chance(8) ? rng.below(512) : rng.range(0, 24));
      7:
      if (!bounded) cfg.init_level = level_t'(rng.chance(4) ? rng.below(512) : rng.range(8, 128));
      8: cfg.fixed_level[rng.below(NUM_THREADS)] = level_t'(rng.below(512));
      9: cfg.ratio[rng.below(NUM_RES)] = 8'(rng.chance(4) ? rng.below(256) : rng.range(0, 16));
      10: cfg.miss_level = level_t'(rng.chance(4) ? rng.below(512) : rng.range(0, 64));
      default: begin
        cfg.gate_miss_en = rng.below(2);
        cfg.miss_hold = 16'(rng.next());
        cfg.miss_delay = 16'(rng.next());
        cfg.starve_limit = 8'(rng.next());
      end
    endcase
  endtask

  // runs the full suite
  initial begin
    longint unsigned seed;
    int random_runs;
    int random_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("runs=%d", random_runs)) random_runs = 4;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 50000;
    rng = new(seed);
    model = new();
    cfg = default_cfg();
    park = '0;
    rst_n = 1'b0;
    commits = 0;
    commit = '0;

    // the directed cases use levels of the full build
    test_sizes();
    test_reset();
    if (LEVEL_W >= 9) begin
      test_fixed_caps();
      test_global_bounce();
      test_threshold();
      test_grace();
      test_dr15();
      test_thread_trials();
      test_joint_trials();
      test_thread_restart();
      test_invalid();
      test_mode_change();
    end
    test_random("random inside bounds", 1'b1, random_runs, random_cycles);
    test_random("random", 1'b0, random_runs, random_cycles);

    $display("[capctl] summary, seed %0d", seed);
    foreach (summary[i]) $display("[capctl] result %s", summary[i]);
    $display("[capctl] %0d tests passed, %0d failed, %0d checks, %0d errors", tests_passed,
             tests_failed, total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "gw_capctl tests failed");
    $finish;
  end

endmodule
