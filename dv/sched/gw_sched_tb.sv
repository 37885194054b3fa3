module gw_sched_tb;
  import gw_pkg::*;
  import gw_sched_ref_pkg::*;

  logic                                              clk;
  logic                                              rst_n;
  r1_slot_t    [  RENAME_WIDTH-1:0]                  r1;
  ds_slot_t    [  RENAME_WIDTH-1:0]                  ds;
  logic        [  RENAME_WIDTH-1:0][   NUM_SRCS-1:0] src_ready;
  poison_t     [  RENAME_WIDTH-1:0][   NUM_SRCS-1:0] src_poison;
  logic        [     NUM_PORTS-1:0]                  iss_valid;
  issue_t      [     NUM_PORTS-1:0]                  iss;
  logic                                              div_busy;
  logic                                              fdiv_busy;
  logic        [     NUM_PORTS-1:0]                  wake_valid;
  tag_t        [     NUM_PORTS-1:0]                  wake_tag;
  poison_t     [     NUM_PORTS-1:0]                  wake_poison;
  logic        [      NUM_LATE-1:0]                  late_valid;
  late_t       [      NUM_LATE-1:0]                  late;
  logic        [       PHASE_W-1:0]                  phase;
  logic        [NUM_LOAD_PORTS-1:0]                  load_sel_valid;
  logic        [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] load_sel_entry;
  issue_t      [NUM_LOAD_PORTS-1:0]                  load_sel;
  poison_t                                           clear_mask;
  poison_t                                           cancel_mask;
  logic        [NUM_LOAD_PORTS-1:0]                  load_release_valid;
  logic        [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] load_release_entry;
  logic        [NUM_LOAD_PORTS-1:0]                  load_retry_valid;
  logic        [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] load_retry_entry;
  miss_mark_t  [NUM_LOAD_PORTS-1:0]                  miss;
  flush_ctl_t  [   NUM_THREADS-1:0]                  flush;
  logic        [   NUM_THREADS-1:0][SCHED_CNT_W-1:0] released;
  logic        [   NUM_THREADS-1:0][SCHED_CNT_W-1:0] killed;
  logic        [NUM_LOAD_PORTS-1:0]                  lsu_valid;
  lsu_status_e [NUM_LOAD_PORTS-1:0]                  lsu_status;
  poison_t                                           spec_cancel;
  poison_t                                           spec_clear;
  poison_t                                           slot_live;
  logic        [     INT_PREGS-1:0]                  int_free;
  logic        [      FP_PREGS-1:0]                  fp_free;

  gw_busy u_busy (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_r1         (r1),
      .i_ds         (ds),
      .o_src_ready  (src_ready),
      .o_src_poison (src_poison),
      .i_wake_valid (wake_valid),
      .i_wake_tag   (wake_tag),
      .i_wake_poison(wake_poison),
      .i_late_valid (late_valid),
      .i_late       (late),
      .i_clear_mask (clear_mask),
      .i_cancel_mask(cancel_mask),
      .i_slot_live  (slot_live),
      .i_int_free   (int_free),
      .i_fp_free    (fp_free)
  );

  gw_sched u_sched (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_ds                (ds),
      .i_src_ready         (src_ready),
      .i_src_poison        (src_poison),
      .o_iss_valid         (iss_valid),
      .o_iss               (iss),
      .i_div_busy          (div_busy),
      .i_fdiv_busy         (fdiv_busy),
      .o_wake_valid        (wake_valid),
      .o_wake_tag          (wake_tag),
      .o_wake_poison       (wake_poison),
      .i_late_valid        (late_valid),
      .i_late              (late),
      .i_phase             (phase),
      .o_load_sel_valid    (load_sel_valid),
      .o_load_sel_entry    (load_sel_entry),
      .o_load_sel          (load_sel),
      .i_clear_mask        (clear_mask),
      .i_cancel_mask       (cancel_mask),
      .i_load_release_valid(load_release_valid),
      .i_load_release_entry(load_release_entry),
      .i_load_retry_valid  (load_retry_valid),
      .i_load_retry_entry  (load_retry_entry),
      .i_flush             (flush),
      .o_release           (released),
      .o_kill              (killed),
      .i_slot_live         (slot_live)
  );

  gw_replay u_replay (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .o_phase             (phase),
      .i_load_sel_valid    (load_sel_valid),
      .i_load_sel_entry    (load_sel_entry),
      .i_load_sel          (load_sel),
      .i_lsu_valid         (lsu_valid),
      .i_lsu_status        (lsu_status),
      .o_clear_mask        (clear_mask),
      .o_cancel_mask       (cancel_mask),
      .o_load_release_valid(load_release_valid),
      .o_load_release_entry(load_release_entry),
      .o_load_retry_valid  (load_retry_valid),
      .o_load_retry_entry  (load_retry_entry),
      .o_miss              (miss),
      .i_flush             (flush),
      .o_spec_cancel       (spec_cancel),
      .o_spec_clear        (spec_clear),
      .o_slot_live         (slot_live)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sched_model model;
  int seed;
  int scale;
  string only;
  int passed;
  int failed;
  int test_errors;
  longint test_start;
  longint total_cycles;
  string results[$];
  string reset_fault;

  // cycle loop

  task automatic drive();
    r1         = model.r1_out;
    ds         = model.ds_out;
    flush      = model.flush_out;
    lsu_valid  = model.lsu_valid_out;
    lsu_status = model.lsu_status_out;
    late_valid = model.late_valid_out;
    late       = model.late_out;
    div_busy   = model.div_busy_out;
    fdiv_busy  = model.fdiv_busy_out;
  endtask

  task automatic step();
    @(negedge clk);
    rst_n = 1'b1;
    model.apply_writes();
    model.take_issues(iss_valid, iss, spec_clear, spec_cancel);
    model.check_accounting(model.cycle - 1);
    model.free_vectors(int_free, fp_free);
    model.neighbors();
    drive();
    #1;
    model.take_release(released, killed);
    model.check_miss(miss);
    if (model.cycle % 16 == 0) model.watchdog();
    if (model.cycle % 64 == 0) model.prune();
    model.cycle++;
    total_cycles++;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  function automatic logic [1023:0] noise();
    logic [1023:0] bits;
    for (int i = 0; i < 16; i++) bits[i*64+:64] = model.rng.next();
    return bits;
  endfunction

  // inputs are noise during reset. Internal inputs are noise only in the first cycle, because the
  // units that drive them in gw_top are reset by the same edge.
  task automatic apply_reset(int length, bit first_dispatch);
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      rst_n = 1'b0;
      if (i == 0) begin
        r1    = noise();
        ds    = noise();
        flush = noise();
      end else begin
        r1    = '0;
        ds    = '0;
        flush = '0;
      end
      lsu_valid = noise();
      for (int l = 0; l < NUM_LOAD_PORTS; l++) lsu_status[l] = lsu_status_e'(model.rng.below(3));
      late_valid = noise();
      late       = noise();
      div_busy   = model.rng.chance(50);
      fdiv_busy  = model.rng.chance(50);
      #1;
      // judged once for the whole run by the reset_outputs case
      if (iss_valid != '0 || spec_cancel != '0 || spec_clear != '0) begin
        if (reset_fault == "")
          reset_fault = $sformatf(
              "%s, reset cycle %0d: o_iss_valid %b o_spec_cancel %b o_spec_clear %b",
              model.test_name,
              i,
              iss_valid,
              spec_cancel,
              spec_clear
          );
        model.count("reset_outputs_high");
      end
      total_cycles++;
    end
    model.reset_state();
    model.count("reset");
    if (first_dispatch) model.dispatch_after_reset();
  endtask

  // test bookkeeping

  task automatic begin_test(string name, bit random_mode);
    model.test_name = name;
    test_errors = model.errors;
    test_start = total_cycles;
    apply_reset(2, 0);
    model.set_default_knobs();
    model.random_mode = random_mode;
  endtask

  task automatic drain(int limit = 20000);
    int waited;
    model.random_mode = 0;
    waited = 0;
    while (!model.idle() && waited < limit) begin
      step();
      waited++;
    end
    if (!model.idle())
      model.fail($sformatf(
                 "%0d micro-ops still outstanding after %0d cycles", model.outstanding(), limit));
    run(RELEASE_LAG + 6);
    if (model.credits != 0)
      model.fail($sformatf("%0d scheduler entries never released", model.credits));
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (model.report_total[t] != model.entries_total[t])
        model.fail($sformatf(
                   "thread %0d: %0d entries written, %0d released or killed",
                   t,
                   model.entries_total[t],
                   model.report_total[t]
                   ));
    end
  endtask

  task automatic end_test();
    string line;
    int errors;
    errors = model.errors - test_errors;
    line = $sformatf(
        "%s %s (%0d cycles, %0d errors)",
        errors == 0 ? "PASS" : "FAIL",
        model.test_name,
        total_cycles - test_start,
        errors
    );
    $display("%s", line);
    results.push_back(line);
    if (errors == 0) passed++;
    else failed++;
  endtask

  function automatic bit wanted(string name);
    return only == "all" || only == name || (only == "directed" && name.substr(0, 6) != "random") ||
        (only == "random" && name.substr(0, 5) == "random");
  endfunction

  function automatic void expect_that(bit condition, string message);
    if (!condition) model.fail(message);
  endfunction

  function automatic longint issued(sched_uop u, int index = 0);
    if (u.issue_cycle.size() <= index) return -1;
    return u.issue_cycle[index];
  endfunction

  function automatic void expect_once(sched_uop u);
    int confirmed;
    confirmed = 0;
    foreach (u.issue_cancelled[i]) if (!u.issue_cancelled[i]) confirmed++;
    expect_that(u.completed, $sformatf("%s did not complete", u.name()));
    if (!u.is_load())
      expect_that(confirmed == 1, $sformatf("%s has %0d confirmed issues", u.name(), confirmed));
  endfunction

  // waiting stores of a spare thread make P4 the fuller load port, so loads bind to P3
  function automatic void occupy_p4(int t, int count, int latency);
    sched_uop long_op;
    sched_uop store;
    if (t >= NUM_THREADS) return;
    long_op = model.make(t, CLASS_DIV, 20, 1, 2, 0, "blocker");
    long_op.latency = latency;
    for (int i = 0; i < count; i++)
    store = model.make(t, CLASS_STORE, -1, 20, 2, 0, "blocked store");
  endfunction

  // directed cases

  task automatic test_latency();
    sched_uop chain[$];
    sched_uop m1;
    sched_uop m2;
    sched_uop f1;
    sched_uop f2;
    sched_uop l1;
    sched_uop l2;
    sched_uop a9;
    sched_uop d1;
    sched_uop a10;
    sched_uop l3;
    sched_uop a11;
    begin_test("latency", 0);
    for (int i = 0; i < 8; i++)
      chain.push_back(model.make(
                      0, CLASS_ALU, 1 + (i + 1) % 6, 1 + i % 6, -1, 0, $sformatf("a%0d", i)));
    drain();
    for (int i = 1; i < 8; i++)
      expect_that(issued(chain[i]) == issued(chain[i-1]) + 1, $sformatf(
                  "%s on port in %0d, its ALU producer in %0d",
                  chain[i].name(),
                  issued(
                      chain[i]
                  ),
                  issued(
                      chain[i-1]
                  )
                  ));
    m1 = model.make(0, CLASS_MUL, 7, 1, 2, 0, "m1");
    m2 = model.make(0, CLASS_MUL, 8, 7, 7, 0, "m2");
    f1 = model.make(1 % NUM_THREADS, CLASS_FPU, 1, 2, 3, 1, "f1");
    f2 = model.make(1 % NUM_THREADS, CLASS_FPU, 4, 1, 1, 1, "f2");
    drain();
    expect_that(issued(m2) == issued(m1) + 3, $sformatf(
                "m2 in %0d, m1 in %0d", issued(m2), issued(m1)));
    expect_that(issued(f2) == issued(f1) + 4, $sformatf(
                "f2 in %0d, f1 in %0d", issued(f2), issued(f1)));
    l1 = model.make(0, CLASS_LOAD, 9, 1, -1, 0, "l1");
    l2 = model.make(0, CLASS_LOAD, 10, 9, -1, 0, "l2");
    a9 = model.make(0, CLASS_ALU, 11, 10, -1, 0, "a9");
    drain();
    expect_that(issued(l2) == issued(l1) + 4, $sformatf(
                "l2 in %0d, l1 in %0d", issued(l2), issued(l1)));
    expect_that(issued(a9) == issued(l2) + 4, $sformatf(
                "a9 in %0d, l2 in %0d", issued(a9), issued(l2)));
    d1 = model.make(0, CLASS_DIV, 12, 1, 2, 0, "d1");
    d1.latency = 10;
    a10 = model.make(0, CLASS_ALU, 13, 12, -1, 0, "a10");
    l3 = model.make(1 % NUM_THREADS, CLASS_LOAD, 5, 1, -1, 0, "l3");
    l3.status_plan = '{LSU_MISS};
    l3.fill_offset = 20;
    a11 = model.make(1 % NUM_THREADS, CLASS_ALU, 6, 5, -1, 0, "a11");
    drain();
    expect_that(issued(a10) == d1.complete_cycle + 2, $sformatf(
                "a10 in %0d, DIV result on the late bus in %0d", issued(a10), d1.complete_cycle));
    expect_that(a11.last_issue() == l3.complete_cycle + 2, $sformatf(
                "a11 in %0d, fill in %0d", a11.last_issue(), l3.complete_cycle));
    expect_that(issued(a11) == issued(l3) + 4 && a11.issue_cancelled[0], $sformatf(
                "a11 first in %0d (cancelled %0d), l3 in %0d",
                issued(
                    a11
                ),
                a11.issue_cancelled[0],
                issued(
                    l3
                )
                ));
    end_test();
  endtask

  task automatic test_dr04_lookup(bit hit);
    sched_uop l1;
    sched_uop dv;
    longint   select;
    begin_test(hit ? "dr04_lookup_hit" : "dr04_lookup", 0);
    l1 = model.make(0, CLASS_LOAD, 5, 1, -1, 0, "l1");
    l1.status_plan = '{hit ? LSU_HIT : LSU_MISS};
    l1.fill_offset = 16;
    dv = model.make(0, CLASS_DIV, 6, 5, 2, 0, "dv");
    dv.latency = 12;
    model.after(dv, l1, 4);
    drain();
    select = issued(l1) - 1;
    expect_that(dv.ds_cycle == select + 4, $sformatf(
                "dv dispatched in %0d, l1 selected in %0d", dv.ds_cycle, select));
    if (hit)
      expect_that(issued(dv) == select + 6 && dv.issue_poison[0] == 0, $sformatf(
                  "dv on port in %0d with poison %b, l1 selected in %0d",
                  issued(
                      dv
                  ),
                  dv.issue_poison[0],
                  select
                  ));
    else
      expect_that(issued(dv) == l1.complete_cycle + 2, $sformatf(
                  "dv on port in %0d, l1 filled in %0d", issued(dv), l1.complete_cycle));
    expect_once(dv);
    end_test();
  endtask

  task automatic test_dr04_broadcast();
    sched_uop l1;
    sched_uop l2;
    sched_uop al;
    sched_uop a2;
    longint   select;
    begin_test("dr04_broadcast", 0);
    l1 = model.make(0, CLASS_LOAD, 5, 1, -1, 0, "l1");
    l2 = model.make(0, CLASS_LOAD, 6, 5, -1, 0, "l2");
    l2.status_plan = '{LSU_MISS};
    l2.fill_offset = 14;
    al = model.make(0, CLASS_ALU, 7, 6, -1, 0, "al");
    model.after(al, l2, 3);
    a2 = model.make(0, CLASS_ALU, 8, 7, -1, 0, "a2");
    model.after(a2, l2, 4);
    drain();
    select = issued(l2) - 1;
    expect_that(issued(l2) == issued(l1) + 4, $sformatf(
                "l2 in %0d, l1 in %0d", issued(l2), issued(l1)));
    expect_that(issued(al) == select + 5 && al.issue_cancelled[0], $sformatf(
                "al first on port in %0d (cancelled %0d), l2 selected in %0d",
                issued(
                    al
                ),
                al.issue_cancelled.size() > 0 && al.issue_cancelled[0],
                select
                ));
    expect_that(a2.ds_cycle == select + 4, $sformatf("a2 dispatched in %0d", a2.ds_cycle));
    expect_that(issued(a2) > al.confirm_cycle, $sformatf(
                "a2 on port in %0d, al confirmed in %0d", issued(a2), al.confirm_cycle));
    expect_once(al);
    expect_once(a2);
    end_test();
  endtask

  task automatic test_dr09();
    sched_uop l3;
    sched_uop l1;
    longint base;
    int other;
    int delay;
    begin_test("dr09", 0);
    other = 1 % NUM_THREADS;
    for (int round = 0; round < 2 * SHADOW_DEPTH + 2; round++) begin
      // the flush comes in l3's select cycle or while l3 waits for its status
      delay = (round % 2 == 0) ? 0 : 1 + round % 3;
      base = model.cycle + 4;
      l3 = model.make(other, CLASS_LOAD, 5, 1, -1, 0, "l3");
      l3.ds_at = base;
      if (other != 0) begin
        l1 = model.make(0, CLASS_LOAD, 5, 1, -1, 0, "l1");
        l1.ds_at = base + 5;
      end
      model.script_flush(other, 1, null, null, 0, base + 1 + delay);
      run(14);
      if (delay == 0 && issued(l3) < 0) model.count("killed_select_not_issued");
      else
        expect_that(issued(l3) == base + 2, $sformatf(
                    "round %0d: l3 on port in %0d, selectable in %0d", round, issued(l3), base + 1
                    ));
      if (other != 0) begin
        expect_that(issued(l1) == base + 7, $sformatf(
                    "round %0d: l1 on port in %0d, expected %0d", round, issued(l1), base + 7));
        if (issued(l3) > 0 && issued(l1) > 0 && l1.issue_port[0] == l3.issue_port[0])
          model.count("dr09_slot_reused");
      end
    end
    drain();
    expect_that(other == 0 || model.covered("dr09_slot_reused") > 0,
                "no load reused the slot of a killed load");
    end_test();
  endtask

  task automatic test_dr11();
    sched_uop l3;
    sched_uop pair[2];
    begin_test("dr11", 0);
    l3 = model.make(1 % NUM_THREADS, CLASS_LOAD, 5, -1, -1, 0, "l3");
    l3.status_plan = '{LSU_CONFLICT, LSU_CONFLICT, LSU_HIT};
    drain();
    expect_that(l3.issue_cycle.size() == 3 && issued(l3, 1) == issued(l3) + 5 && issued(l3, 2
                ) == issued(l3, 1) + 5, $sformatf(
                "l3 issued %0d times, in %0d %0d %0d",
                l3.issue_cycle.size(),
                issued(
                    l3
                ),
                issued(
                    l3, 1
                ),
                issued(
                    l3, 2
                )
                ));
    expect_that(l3.completed, "l3 did not complete");

    // both load ports conflict in the same cycle
    for (int i = 0; i < 2; i++) begin
      pair[i] = model.make(i % NUM_THREADS, CLASS_LOAD, 6, -1, -1, 0, $sformatf("pair%0d", i));
      pair[i].status_plan = '{LSU_CONFLICT, LSU_HIT};
    end
    drain();
    expect_that(issued(pair[0]) == issued(pair[1]
                ) && pair[0].issue_port[0] != pair[1].issue_port[0], $sformatf(
                "pair on port in %0d and %0d", issued(pair[0]), issued(pair[1])));
    for (int i = 0; i < 2; i++)
      expect_that(pair[i].completed && pair[i].issue_cycle.size() == 2, $sformatf("pair%0d", i));
    end_test();
  endtask

  task automatic test_dr14();
    sched_uop l1;
    sched_uop l2;
    sched_uop al;
    longint   select;
    begin_test("dr14", 0);
    l1 = model.make(0, CLASS_LOAD, 5, 1, -1, 0, "l1");
    l1.status_plan = '{LSU_MISS};
    l1.fill_offset = 15;
    l2 = model.make(0, CLASS_LOAD, 6, 5, -1, 0, "l2");
    al = model.make(0, CLASS_ALU, 7, 6, -1, 0, "al");
    model.after(al, l1, 7);
    drain();
    select = issued(l1) - 1;
    expect_that(issued(l2) == select + 5 && l2.issue_cancelled[0], $sformatf(
                "l2 first on port in %0d, l1 selected in %0d", issued(l2), select));
    expect_that(al.ds_cycle == select + 7, $sformatf("al dispatched in %0d", al.ds_cycle));
    expect_that(issued(al) >= issued(l2, 1) + 4, $sformatf(
                "al on port in %0d, l2 reissued in %0d", issued(al), issued(l2, 1)));
    expect_once(al);
    end_test();
  endtask

  task automatic test_spec_clear();
    sched_uop l1;
    sched_uop dv;
    sched_uop l2;
    longint   select;
    begin_test("spec_clear", 0);
    occupy_p4(2, 3, 150);
    l1 = model.make(0, CLASS_LOAD, 5, 1, -1, 0, "l1");
    dv = model.make(0, CLASS_DIV, 6, 5, 2, 0, "dv");
    dv.latency = 30;
    l2 = model.make(0, CLASS_LOAD, 7, 5, -1, 0, "l2");
    l2.status_plan = '{LSU_MISS};
    l2.fill_offset = 20;
    model.after(l2, l1, 4);
    drain();
    select = issued(l1) - 1;
    expect_that(issued(dv) == select + 5 && (dv.issue_poison[0] & ~(poison_t'(1) << slot_of(
                l1.issue_port[0], issued(l1)))) == 0, $sformatf(
                "dv on port in %0d with poison %b, l1 selected in %0d",
                issued(
                    dv
                ),
                dv.issue_poison.size() ? dv.issue_poison[0] : '0,
                select
                ));
    expect_that(issued(l2) == select + 6, $sformatf("l2 on port in %0d", issued(l2)));
    expect_that(slot_of(l2.issue_port[0], issued(l2)) == slot_of(l1.issue_port[0], issued(l1)),
                $sformatf(
                "l2 took slot %0d, l1 held %0d (the case needs the same slot)",
                slot_of(
                    l2.issue_port[0], issued(l2)
                ),
                slot_of(
                    l1.issue_port[0], issued(l1)
                )
                ));
    expect_that(dv.complete_cycle > issued(l2) + 4, "dv completed before the cancel of l2's miss");
    expect_once(dv);
    end_test();
  endtask

  task automatic test_own_bit();
    sched_uop l0;
    sched_uop l1;
    sched_uop l2;
    begin_test("own_bit", 0);
    l1 = model.make(0, CLASS_LOAD, 5, 1, -1, 0, "l1");
    l1.status_plan = '{LSU_MISS};
    l1.fill_offset = 12;
    l0 = model.make(1 % NUM_THREADS, CLASS_LOAD, 5, 1, -1, 0, "l0");
    l2 = model.make(1 % NUM_THREADS, CLASS_LOAD, 6, 5, -1, 0, "l2");
    l2.status_plan = '{LSU_MISS};
    l2.fill_offset = 10;
    drain();
    expect_that(l1.issue_cycle.size() == 1 && l1.issue_poison[0] == 0 && l1.completed, $sformatf(
                "l1 issued %0d times, poison %b", l1.issue_cycle.size(), l1.issue_poison[0]));
    expect_that(l2.issue_cycle.size() == 1 && l2.completed && l2.complete_cycle == issued(l2
                ) - 1 + 10, $sformatf(
                "l2 issued %0d times, completed in %0d", l2.issue_cycle.size(), l2.complete_cycle));
    end_test();
  endtask

  task automatic test_status_by_slot();
    sched_uop l1;
    sched_uop l2;
    sched_uop al;
    longint   select;
    begin_test("status_by_slot", 0);
    l1 = model.make(0, CLASS_LOAD, 5, 1, -1, 0, "l1");
    l1.status_plan = '{LSU_MISS};
    l1.fill_offset = 5;
    l2 = model.make(0, CLASS_LOAD, 6, 5, -1, 0, "l2");
    l2.status_plan = '{LSU_MISS, LSU_HIT};
    al = model.make(0, CLASS_ALU, 7, 6, -1, 0, "al");
    drain();
    select = issued(l1) - 1;
    expect_that(issued(l2) == select + 5 && l2.issue_cancelled[0], $sformatf(
                "l2 first on port in %0d, l1 selected in %0d", issued(l2), select));
    expect_that(l1.complete_cycle == select + 5, $sformatf("l1 filled in %0d", l1.complete_cycle));
    expect_that(issued(l2, 1) == select + 7, $sformatf("l2 again on port in %0d", issued(l2, 1)));
    expect_that(l2.issue_cycle.size() == 2 && l2.completed, "l2 did not complete after two issues");
    expect_that(issued(al) == issued(l2, 1) + 4, $sformatf("al on port in %0d", issued(al)));
    expect_once(al);
    end_test();
  endtask

  task automatic test_dr07();
    sched_uop divs[$];
    sched_uop fdivs[$];
    sched_uop fpus[$];
    longint busy_from;
    int fpu_in_window;
    begin_test("dr07", 0);
    for (int i = 0; i < 6; i++) begin
      divs.push_back(model.make(0, CLASS_DIV, 3 + i % 4, 1, 2, 0, $sformatf("d%0d", i)));
      divs[i].latency = 8;
    end
    drain();
    for (int i = 1; i < 6; i++)
      expect_that(issued(divs[i]) - issued(divs[i-1]) == 3, $sformatf(
                  "%s %0d cycles after the previous DIV",
                  divs[i].name(),
                  issued(
                      divs[i]
                  ) - issued(
                      divs[i-1]
                  )
                  ));

    // busy for six cycles in the middle of a stream of DIVs and FDIVs
    divs.delete();
    model.busy_script = 1;
    busy_from = model.cycle + 14;
    for (longint c = busy_from; c < busy_from + 6; c++) begin
      model.div_busy_plan[c]  = 1;
      model.fdiv_busy_plan[c] = 1;
    end
    for (int i = 0; i < ((SCHED_ENTRIES >= 32) ? 8 : 2); i++) begin
      divs.push_back(model.make(0, CLASS_DIV, 3 + i % 4, 1, 2, 0, $sformatf("d%0d", i)));
      fdivs.push_back(model.make(
                      1 % NUM_THREADS, CLASS_FDIV, 4 + i % 4, 2, 3, 1, $sformatf("q%0d", i)));
      fdivs[i].latency = 12;
      fpus.push_back(model.make(2 % NUM_THREADS, CLASS_FPU, 4 + i % 4, 2, 3, 1, $sformatf("f%0d", i)
                     ));
      fpus[i].ds_at = busy_from;
    end
    drain();
    foreach (divs[i])
      expect_that(!(issued(divs[i]) >= busy_from + 2 && issued(divs[i]) < busy_from + 8), $sformatf(
                  "%s on port in %0d, busy from %0d to %0d",
                  divs[i].name(),
                  issued(
                      divs[i]
                  ),
                  busy_from,
                  busy_from + 5
                  ));
    fpu_in_window = 0;
    foreach (fpus[i])
      if (issued(fpus[i]) >= busy_from + 2 && issued(fpus[i]) < busy_from + 8) fpu_in_window++;
    expect_that(fpu_in_window > 0, "no FPU micro-op issued on P5 while FDIV was held by busy");
    end_test();
  endtask

  task automatic test_dr08();
    begin_test("dr08", 0);
    for (int round = 0; round < 40; round++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        void'(model.make(t, CLASS_MUL, 5, 1, 2, 0));
        for (int i = 0; i < 3; i++) void'(model.make(t, CLASS_ALU, 6 + i, 1 + i, -1, 0));
      end
    end
    drain();
    expect_that(
        model.covered("alu_on_p2") > 0 && model.covered("mul_on_p2") > 0, $sformatf(
        "P2 took %0d ALU and %0d MUL issues", model.covered("alu_on_p2"), model.covered("mul_on_p2")
        ));
    end_test();
  endtask

  // branches waiting on a long DIV fill P0 and P1, so ALU micro-ops bind to P2
  function automatic void occupy_p01(int t, int count, int latency);
    sched_uop long_op;
    long_op = model.make(t, CLASS_DIV, 20, 1, 2, 0, "blocker");
    long_op.latency = latency;
    for (int i = 0; i < count; i++)
    void'(model.make(t, CLASS_BRANCH, -1, 20, -1, 0, "blocked branch"));
  endfunction

  task automatic test_dr08_pair();
    sched_uop m1;
    sched_uop second;
    sched_uop a1;
    sched_uop group  [$];
    begin_test("dr08_pair", 0);
    occupy_p01(1 % NUM_THREADS, 12, 600);
    run(4);

    // a1 waits with m1, is dispatched in m1's select cycle plus one, or is woken in that cycle
    for (int round = 0; round < 9; round++) begin
      m1 = model.make(0, CLASS_MUL, 5, 1, 2, 0, "m1");
      case (round < 6 ? round % 3 : 1)
        0: second = model.make(0, CLASS_MUL, 6, 1, 2, 0, "m2");
        1: second = model.make(0, CLASS_ALU, 6, 1, 2, 0, "a0");
        default: second = model.make(0, CLASS_DIV, 6, 1, 2, 0, "d0");
      endcase
      case (round / 3)
        0: a1 = model.make(0, CLASS_ALU, 7, 1, 2, 0, "a1");
        1: begin
          a1 = model.make(0, CLASS_ALU, 7, 1, 2, 0, "a1");
          model.after(a1, m1, 1);
        end
        default: a1 = model.make(0, CLASS_ALU, 7, 6, -1, 0, "a1");
      endcase
      run(14);
      expect_that(issued(second) == issued(m1
                  ) + 1 && second.issue_port[0] == PORT_MUL && a1.issue_port[0] == PORT_MUL,
                  $sformatf(
                  "round %0d: m1 in %0d, %s in %0d on P%0d, a1 on P%0d",
                  round,
                  issued(
                      m1
                  ),
                  second.name(),
                  issued(
                      second
                  ),
                  second.issue_port[0],
                  a1.issue_port[0]
                  ));
    end

    // a1 in each slot of a full group dispatched in the cycle after m1 is selected
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      m1 = model.make(0, CLASS_MUL, 5, 1, 2, 0, "m1");
      group.delete();
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (k == slot) begin
          a1 = model.make(0, CLASS_ALU, 7, 1, 2, 0, "a1");
          group.push_back(a1);
        end else group.push_back(model.make(0, CLASS_FPU, 1 + k, 2, 3, 1, "filler"));
        model.after(group[k], m1, 1);
      end
      run(14);
      expect_that(a1.issue_port[0] == PORT_MUL && a1.ds_cycle == issued(m1), $sformatf(
                  "slot %0d: a1 on P%0d dispatched in %0d, m1 on port in %0d",
                  slot,
                  a1.issue_port[0],
                  a1.ds_cycle,
                  issued(
                      m1
                  )
                  ));
    end
    drain();
    end_test();
  endtask

  // Groups of ALU micro-ops wait on DIVs that issued before them, so every entry stays waiting
  // while the burst is bound. The split over the ports must match in-order binding to within one
  // entry per port, and the woken burst must drain at three per cycle.
  task automatic bind_burst(sched_uop burst[$], sched_uop blockers[$], string phase);
    int expected[NUM_PORTS];
    int seen[NUM_PORTS];
    longint first;
    longint last;
    longint wake_first;
    longint wake_last;
    int deepest;
    foreach (expected[p]) expected[p] = 0;
    foreach (seen[p]) seen[p] = 0;
    model.bind_in_order(burst, expected);
    first = -1;
    last = -1;
    foreach (burst[i]) begin
      longint at;
      expect_once(burst[i]);
      if (burst[i].issue_port.size() == 0) continue;
      seen[burst[i].issue_port[0]]++;
      at = issued(burst[i], burst[i].issue_cycle.size() - 1);
      if (burst[i].cls == CLASS_ALU) begin
        if (first < 0 || at < first) first = at;
        if (at > last) last = at;
      end
    end
    deepest = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_that(seen[p] - expected[p] <= 1 && expected[p] - seen[p] <= 1, $sformatf(
                  "%s: P%0d took %0d micro-ops, in-order binding gives %0d",
                  phase,
                  p,
                  seen[p],
                  expected[p]
                  ));
      if (p <= PORT_MUL && expected[p] > deepest) deepest = expected[p];
    end
    wake_first = -1;
    wake_last  = -1;
    foreach (blockers[i]) begin
      if (wake_first < 0 || blockers[i].complete_cycle < wake_first)
        wake_first = blockers[i].complete_cycle;
      if (blockers[i].complete_cycle > wake_last) wake_last = blockers[i].complete_cycle;
    end
    expect_that(last - first + 1 <= deepest + (wake_last - wake_first) + 2, $sformatf(
                "%s: burst issued over %0d cycles, deepest port %0d, wakes %0d cycles apart",
                phase,
                last - first + 1,
                deepest,
                wake_last - wake_first
                ));
    model.count("bind_burst", burst.size());
  endtask

  // one DIV per thread, issued and gone from P2 before the burst arrives
  function automatic void add_blockers(ref sched_uop blockers[$], input int latency);
    blockers.delete();
    for (int t = 0; t < NUM_THREADS; t++) begin
      sched_uop long_op;
      long_op = model.make(t, CLASS_DIV, 20, 1, 2, 0, "blocker");
      long_op.latency = latency;
      blockers.push_back(long_op);
    end
  endfunction

  task automatic test_bind_balance();
    sched_uop blockers[$];
    sched_uop burst   [$];
    int       per_thread;
    int       branches;
    begin_test("bind_balance", 0);

    // empty ports
    add_blockers(blockers, 150);
    run(4 * NUM_THREADS + 8);
    per_thread = (SCHED_ENTRIES - 1) / NUM_THREADS;
    if (per_thread > 12) per_thread = 12;
    for (int i = 0; i < per_thread; i++)
      for (int t = 0; t < NUM_THREADS; t++)
        burst.push_back(model.make(t, CLASS_ALU, -1, 20, 1 + i % 4, 0, "burst"));
    drain();
    bind_burst(burst, blockers, "empty ports");

    // P0 and P1 held by waiting branches, so the first ALU micro-ops go to P2
    if (SCHED_ENTRIES >= 32) begin
      burst.delete();
      add_blockers(blockers, 200);
      run(4 * NUM_THREADS + 8);
      branches = SCHED_ENTRIES / 4;
      for (int i = 0; i < branches; i++)
        burst.push_back(model.make(0, CLASS_BRANCH, -1, 20, -1, 0, "blocked branch"));
      run(branches / 2 + 8);
      per_thread = (SCHED_ENTRIES - branches - 1) / NUM_THREADS;
      if (per_thread > 10) per_thread = 10;
      for (int i = 0; i < per_thread; i++)
        for (int t = 0; t < NUM_THREADS; t++)
          burst.push_back(model.make(t, CLASS_ALU, -1, 20, 1 + i % 4, 0, "burst"));
      drain();
      bind_burst(burst, blockers, "P0 and P1 held");
    end
    end_test();
  endtask

  task automatic test_flush_replay(int variant);
    sched_uop b;
    sched_uop l1;
    sched_uop b2;
    sched_uop deps[$];
    int other;
    int waited;
    begin_test($sformatf("flush_replay_%0d", variant), 0);
    other = 1 % NUM_THREADS;
    b = model.make(0, CLASS_BRANCH, -1, 3, -1, 0, "b");
    l1 = model.make(0, CLASS_LOAD, 5, 1, -1, 0, "l1");
    l1.status_plan = '{LSU_MISS};
    l1.fill_offset = 40;
    b2 = model.make(0, CLASS_BRANCH, -1, 3, -1, 0, "b2");
    deps.push_back(model.make(0, CLASS_ALU, 6, 5, -1, 0, "d1"));
    deps.push_back(model.make(0, CLASS_MUL, 7, 5, 6, 0, "d2"));
    deps.push_back(model.make(0, CLASS_LOAD, 8, 5, -1, 0, "d3"));
    deps.push_back(model.make(0, CLASS_ALU, 9, 8, -1, 0, "d4"));
    deps.push_back(model.make(0, CLASS_STORE, -1, 5, 9, 0, "d5"));
    deps.push_back(model.make(0, CLASS_FPU, 2, 5, -1, 0, "d6"));
    deps[5].arch_src_fp[0] = 0;
    case (variant)
      0: model.script_flush(0, 0, b, l1, 12);
      1: model.script_flush(0, 0, b2, l1, 12);
      default: model.script_flush(0, 1, null, l1, 12);
    endcase

    // The other thread starts once d4 is renamed. Started together, it can take every entry of
    // the small build first, and the dependants then arrive after the miss and never replay.
    waited = 0;
    while (!deps[3].renamed && waited < 50) begin
      step();
      waited++;
    end
    if (other != 0)
      for (int i = 0; i < 24; i++)
        void'(model.make(
            other, (i % 3 == 0) ? CLASS_LOAD : CLASS_ALU, 1 + (i + 1) % 8, 1 + i % 8, -1, 0
        ));
    drain();
    expect_that(model.covered("killed_in_replay") > 0,
                "no micro-op was waiting in replay when flushed");
    if (variant == 1) expect_that(l1.completed && !l1.killed, "l1 did not survive the flush");
    else expect_that(l1.killed, "l1 was not killed");
    foreach (deps[i]) expect_that(deps[i].killed, $sformatf("%s was not killed", deps[i].name()));
    end_test();
  endtask

  task automatic test_full_scheduler();
    sched_uop l1;
    begin_test("full_scheduler", 0);
    l1 = model.make(0, CLASS_LOAD, 5, 1, -1, 0, "l1");
    l1.status_plan = '{LSU_MISS};
    l1.fill_offset = 150;
    for (int i = 0; i < SCHED_ENTRIES + 16; i++) void'(model.make(0, CLASS_ALU, 0, 5, 1, 0));
    drain();
    expect_that(model.credits_peak == SCHED_ENTRIES, $sformatf(
                "at most %0d scheduler entries were in use", model.credits_peak));
    end_test();
  endtask

  task automatic test_store_load();
    sched_uop dv;
    sched_uop st;
    sched_uop ld;
    sched_uop ld_other;
    sched_uop l0;
    sched_uop st2;
    sched_uop ld2;
    int other;
    begin_test("store_load", 0);
    other = 1 % NUM_THREADS;
    dv = model.make(0, CLASS_DIV, 5, 1, 2, 0, "dv");
    dv.latency = 25;
    st = model.make(0, CLASS_STORE, -1, 5, 2, 0, "st");
    ld = model.make(0, CLASS_LOAD, 6, 3, -1, 0, "ld");
    if (other != 0) ld_other = model.make(other, CLASS_LOAD, 6, 3, -1, 0, "ld_other");
    drain();
    expect_that(issued(ld) > st.confirm_cycle, $sformatf(
                "ld in %0d, st confirmed in %0d", issued(ld), st.confirm_cycle));
    if (other != 0)
      expect_that(issued(ld_other) < st.confirm_cycle, $sformatf(
                  "ld_other in %0d waited for another thread's store", issued(ld_other)));

    // a store issued on a load's speculative wakeup, once with a hit and once with a miss
    for (int i = 0; i < 2; i++) begin
      l0 = model.make(0, CLASS_LOAD, 7, 1, -1, 0, "l0");
      l0.status_plan = '{i == 0 ? LSU_HIT : LSU_MISS};
      l0.fill_offset = 12;
      st2 = model.make(0, CLASS_STORE, -1, 7, 2, 0, "st2");
      ld2 = model.make(0, CLASS_LOAD, 8, 3, -1, 0, "ld2");
      drain();
      expect_that(issued(st2) == issued(l0) + 4 && st2.issue_cancelled[0] == (i == 1), $sformatf(
                  "st2 on port in %0d, l0 in %0d", issued(st2), issued(l0)));
      expect_that(issued(ld2) > st2.confirm_cycle, $sformatf(
                  "ld2 in %0d, st2 confirmed in %0d", issued(ld2), st2.confirm_cycle));
    end
    end_test();
  endtask

  task automatic test_reset();
    begin_test("reset", 1);
    model.knobs.miss_pct = 30;
    run(300 * scale);
    apply_reset(1, 1);
    model.random_mode = 1;
    run(200 * scale);
    apply_reset(3, 1);
    model.random_mode = 1;
    run(200 * scale);
    drain();
    expect_that(model.covered("dispatch_after_reset") >= 2,
                "no dispatch in the first cycle after reset");
    end_test();
  endtask

  task automatic test_reset_outputs();
    begin_test("reset_outputs", 1);
    for (int i = 0; i < 4; i++) begin
      run(150);
      apply_reset(1 + i % 2, 1);
      model.random_mode = 1;
    end
    drain();
    expect_that(reset_fault == "", $sformatf(
                "%0d resets with valid outputs, first in %s",
                model.covered(
                    "reset_outputs_high"
                ),
                reset_fault
                ));
    end_test();
  endtask

  // random phases

  task automatic random_phase(string name, int cycles, int reset_period);
    int since_reset;
    since_reset = 0;
    model.test_name = name;
    for (int c = 0; c < cycles; c++) begin
      step();
      since_reset++;
      if (reset_period > 0 && since_reset >= reset_period && model.rng.chance(2)) begin
        apply_reset(model.rng.range(1, 3), 1);
        model.random_mode = 1;
        since_reset = 0;
      end
    end
  endtask

  task automatic test_random(int variant);
    begin_test($sformatf("random_%0d", variant), 1);
    case (variant)
      0: ;
      1: begin
        // dense dependences, many misses and conflicts, short fills
        model.knobs.dep_regs = 3;
        model.knobs.hit_pct = 40;
        model.knobs.miss_pct = 35;
        model.knobs.fill_min = 2;
        model.knobs.fill_max = 12;
        model.knobs.class_weight = '{25, 6, 6, 3, 35, 12, 10, 3};
      end
      2: begin
        // long misses fill the scheduler, frequent flushes
        model.knobs.fill_min = 40;
        model.knobs.fill_max = 200;
        model.knobs.miss_pct = 25;
        model.knobs.mispredict_pct = 15;
        model.knobs.full_flush_permille = 6;
        model.knobs.replay_flush_pct = 10;
        model.knobs.window_limit = 160;
      end
      default: begin
        // long-latency units under busy, ALU and MUL pressure on P2
        model.knobs.class_weight = '{30, 4, 20, 10, 12, 4, 10, 10};
        model.knobs.busy_start_pct = 15;
        model.knobs.busy_max = 10;
        model.knobs.long_min = 3;
        model.knobs.long_max = 50;
        model.knobs.dep_regs = 5;
      end
    endcase
    random_phase($sformatf("random_%0d", variant), 10000 * scale, 2500);
    drain();
    end_test();
  endtask

  initial begin
    string point;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    if (!$value$plusargs("test=%s", only)) only = "all";
    model = new(seed);
    model.trace = $test$plusargs("trace");
    if (!$value$plusargs("fault=%d", model.fault)) model.fault = 0;
    passed = 0;
    failed = 0;
    total_cycles = 0;
    reset_fault = "";
    rst_n = 1'b0;
    $display("gw_sched_tb seed %0d scale %0d threads %0d entries %0d", seed, scale, NUM_THREADS,
             SCHED_ENTRIES);

    if (wanted("latency")) test_latency();
    if (wanted("dr04_lookup")) test_dr04_lookup(0);
    if (wanted("dr04_lookup_hit")) test_dr04_lookup(1);
    if (wanted("dr04_broadcast")) test_dr04_broadcast();
    if (wanted("dr07")) test_dr07();
    if (wanted("dr08")) test_dr08();
    // P0 and P1 can only be held fuller than P2 with more entries than the small build has
    if (wanted("dr08_pair") && SCHED_ENTRIES >= 32) test_dr08_pair();
    if (wanted("bind_balance")) test_bind_balance();
    if (wanted("dr09")) test_dr09();
    if (wanted("dr11")) test_dr11();
    if (wanted("dr14")) test_dr14();
    if (wanted("spec_clear")) test_spec_clear();
    if (wanted("own_bit")) test_own_bit();
    if (wanted("status_by_slot")) test_status_by_slot();
    for (int v = 0; v < 3; v++) if (wanted($sformatf("flush_replay_%0d", v))) test_flush_replay(v);
    if (wanted("full_scheduler")) test_full_scheduler();
    if (wanted("store_load")) test_store_load();
    if (wanted("reset")) test_reset();
    for (int v = 0; v < 4; v++) if (wanted($sformatf("random_%0d", v))) test_random(v);
    if (wanted("reset_outputs")) test_reset_outputs();

    $display("coverage:");
    foreach (model.hits[point]) $display("  %-24s %0d", point, model.hits[point]);
    $display("gw_sched_tb seed %0d: %0d passed, %0d failed, %0d cycles", seed, passed, failed,
             total_cycles);
    if (failed != 0 || passed == 0) $fatal(1, "gw_sched_tb failed");
    $finish;
  end

endmodule
