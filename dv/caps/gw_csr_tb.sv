module gw_csr_tb;
  import gw_pkg::*;
  import gw_caps_ref_pkg::*;

  localparam int MAX_REPORTS = 12;
  localparam int NUM_CONFIG = 64;
  localparam int NUM_COUNTERS = 5;
  localparam int THREAD_BASE = 'h100;
  localparam int THREAD_STRIDE = 'h40;
  localparam int COUNTER_BASE = 'h20;
  localparam logic [31:0] ID_VALUE = 32'h4757_0100;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_CONFIG,
    KIND_ID,
    KIND_LEVEL,
    KIND_OCC,
    KIND_COUNTER
  } kind_e;

  logic                                                   clk;
  logic                                                   rst_n;
  logic                                                   psel;
  logic                                                   penable;
  logic                                                   pwrite;
  logic     [  APB_ADDR_W-1:0]                            paddr;
  logic     [  APB_DATA_W-1:0]                            pwdata;
  logic     [  APB_STRB_W-1:0]                            pstrb;
  logic     [             2:0]                            pprot;
  logic     [  APB_DATA_W-1:0]                            prdata;
  logic                                                   pready;
  logic                                                   pslverr;
  csr_cfg_t                                               cfg;
  level_t   [ NUM_THREADS-1:0]                            level;
  logic     [ NUM_THREADS-1:0][   NUM_RES-1:0][OCC_W-1:0] occ;
  commit_t  [COMMIT_WIDTH-1:0]                            commit;
  logic     [ NUM_THREADS-1:0][NUM_STALLS-1:0]            stall;

  gw_csr u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (pprot),
      .o_prdata (prdata),
      .o_pready (pready),
      .o_pslverr(pslverr),
      .o_cfg    (cfg),
      .i_level  (level),
      .i_occ    (occ),
      .i_commit (commit),
      .i_stall  (stall)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ref_random rng;

  // reference state
  logic [31:0] config_mask[NUM_CONFIG];
  logic [31:0] config_reset[NUM_CONFIG];
  logic [31:0] config_value[NUM_CONFIG];
  logic [31:0] counter_value[NUM_THREADS][NUM_COUNTERS];

  // background activity of the current cycle
  bit activity;
  bit status_changes;
  int commits_of[NUM_THREADS];

  longint unsigned cycle_count;
  bit reset_edge;
  bit known;
  string test_name;
  int test_checks;
  int test_errors;
  int total_checks;
  int total_errors;
  int tests_passed;
  int tests_failed;
  string summary[$];

  // bookkeeping

  task automatic begin_test(string name);
    test_name   = name;
    test_checks = 0;
    test_errors = 0;
  endtask

  task automatic end_test();
    string line;
    total_checks += test_checks;
    total_errors += test_errors;
    if (test_errors == 0) tests_passed++;
    else tests_failed++;
    line = $sformatf(
        "%-24s %8d checks %6d errors  %s",
        test_name,
        test_checks,
        test_errors,
        (test_errors == 0) ? "PASS" : "FAIL"
    );
    summary.push_back(line);
    $display("[csr] %s", line);
  endtask

  function automatic void check(bit ok, string what);
    test_checks++;
    if (!ok) begin
      test_errors++;
      if (test_errors <= MAX_REPORTS)
        $display("[csr] %s cycle %0d: %s", test_name, cycle_count, what);
    end
  endfunction

  // register map

  function automatic void define_config(int offset, logic [31:0] mask, logic [31:0] value);
    config_mask[offset/4]  = mask;
    config_reset[offset/4] = value;
  endfunction

  function automatic void build_map();
    for (int i = 0; i < NUM_CONFIG; i++) begin
      config_mask[i]  = '0;
      config_reset[i] = '0;
    end
    define_config('h000, 32'h0000_0033, 32'h0000_0032);
    define_config('h004, 32'h0000_01ff, 8);
    define_config('h008, 32'h0000_01ff, 128);
    define_config('h00c, 32'h0000_01ff, 8);
    define_config('h010, 32'h0000_01ff, 40);
    define_config('h014, 32'hffff_ffff, 4096);
    define_config('h018, 32'hffff_ffff, 300);
    define_config('h01c, 32'h0000_00ff, 5);
    define_config('h020, 32'h0000_01ff, 8);
    define_config('h024, 32'h0000_ffff, 64);
    define_config('h028, 32'h0000_ffff, 48);
    define_config('h02c, 32'h0000_00ff, 16);
    define_config('h030, 32'hffff_ffff, 32'h040c_0408);
    define_config('h034, 32'h00ff_ffff, 32'h0001_0304);
    define_config('h038, 32'hffff_ffff, 1024);
    define_config('h03c, 32'hffff_001f, 32'h0180_0003);
    for (int t = 0; t < NUM_THREADS; t++) define_config('h040 + 4 * t, 32'h0000_01ff, 40);
    define_config('h050, 32'h0000_1f0f, 32'h0000_0602);
  endfunction

  function automatic kind_e decode(int addr, output int thread, output int index);
    thread = 0;
    index  = 0;
    if (addr[1:0] != 0) return KIND_UNMAPPED;
    if (addr < 'h100) begin
      if (addr == 'h0fc) return KIND_ID;
      index = addr / 4;
      return (config_mask[index] != 0) ? KIND_CONFIG : KIND_UNMAPPED;
    end
    thread = (addr - THREAD_BASE) / THREAD_STRIDE;
    if (thread >= NUM_THREADS) return KIND_UNMAPPED;
    index = (addr - THREAD_BASE) % THREAD_STRIDE;
    if (index == 0) return KIND_LEVEL;
    if (index < COUNTER_BASE) begin
      index = index / 4 - 1;
      return KIND_OCC;
    end
    index = (index - COUNTER_BASE) / 4;
    return (index < NUM_COUNTERS) ? KIND_COUNTER : KIND_UNMAPPED;
  endfunction

  function automatic logic [31:0] expected_read(int addr);
    int thread;
    int index;
    case (decode(
        addr, thread, index
    ))
      KIND_CONFIG: return config_value[index];
      KIND_ID: return ID_VALUE;
      KIND_LEVEL: return 32'(level[thread]);
      KIND_OCC: return 32'(occ[thread][index]);
      KIND_COUNTER: return counter_value[thread][index];
      default: return '0;
    endcase
  endfunction

  // counter index of each stall cause, in register order after COMMITTED
  function automatic int stall_counter(int cause);
    case (cause)
      STALL_CAP: return 1;
      STALL_POOL: return 2;
      STALL_CKPT: return 3;
      default: return 4;
    endcase
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < NUM_CONFIG; i++) config_value[i] = config_reset[i];
    for (int t = 0; t < NUM_THREADS; t++)
    for (int c = 0; c < NUM_COUNTERS; c++) counter_value[t][c] = '0;
  endfunction

  function automatic logic [31:0] byte_mask(logic [APB_STRB_W-1:0] strobes);
    logic [31:0] mask;
    for (int b = 0; b < APB_STRB_W; b++) mask[8*b+:8] = {8{strobes[b]}};
    return mask;
  endfunction

  // one clock edge with the inputs of the cycle before it
  function automatic void model_clock();
    int thread;
    int index;
    if (!rst_n) begin
      model_reset();
      return;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      counter_value[t][0] += 32'(commits_of[t]);
      for (int cause = 0; cause < NUM_STALLS; cause++)
      if (stall[t][cause]) counter_value[t][stall_counter(cause)] += 1;
    end
    if (psel && penable && pwrite) begin
      case (decode(
          int'(paddr), thread, index
      ))
        KIND_CONFIG: begin
          logic [31:0] mask;
          mask = byte_mask(pstrb) & config_mask[index];
          config_value[index] = (config_value[index] & ~mask) | (pwdata & mask);
        end
        KIND_COUNTER: counter_value[thread][index] = '0;
        default: ;
      endcase
    end
  endfunction

  function automatic csr_cfg_t expected_cfg();
    csr_cfg_t c;
    c.mode = cap_mode_e'(config_value['h000/4][1:0]);
    c.gate_miss_en = config_value['h000/4][4];
    c.miss_hold_en = config_value['h000/4][5];
    c.low = level_t'(config_value['h004/4]);
    c.high = level_t'(config_value['h008/4]);
    c.step = level_t'(config_value['h00c/4]);
    c.init_level = level_t'(config_value['h010/4]);
    c.epoch = config_value['h014/4];
    c.threshold = config_value['h018/4];
    c.grace = config_value['h01c/4][7:0];
    c.settle = config_value['h038/4];
    c.guard_shift = config_value['h03c/4][4:0];
    c.guard_slack = config_value['h03c/4][31:16];
    c.pairs = config_value['h050/4][3:0];
    c.bar_shift = config_value['h050/4][12:8];
    c.ratio[RES_INT] = config_value['h030/4][7:0];
    c.ratio[RES_FP] = config_value['h030/4][15:8];
    c.ratio[RES_ROB] = config_value['h030/4][23:16];
    c.ratio[RES_SCHED] = config_value['h030/4][31:24];
    c.ratio[RES_LQ] = config_value['h034/4][7:0];
    c.ratio[RES_SQ] = config_value['h034/4][15:8];
    c.ratio[RES_CKPT] = config_value['h034/4][23:16];
    c.miss_level = level_t'(config_value['h020/4]);
    c.miss_hold = config_value['h024/4][15:0];
    c.miss_delay = config_value['h028/4][15:0];
    c.starve_limit = config_value['h02c/4][7:0];
    for (int t = 0; t < NUM_THREADS; t++) c.fixed_level[t] = level_t'(config_value[('h040+4*t)/4]);
    return c;
  endfunction

  // stimulus

  task automatic drive_activity();
    for (int t = 0; t < NUM_THREADS; t++) commits_of[t] = 0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit[c] = commit_t'({rng.next(), rng.next(), rng.next()});
      commit[c].valid = activity && rng.chance(2);
      if (commit[c].valid) commits_of[commit[c].thread]++;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      stall[t] = '0;
      if (activity && !rng.chance(3)) stall[t][rng.below(NUM_STALLS)] = 1'b1;
    end
  endtask

  // status inputs move only while the bus is idle, so a registered copy reads the same
  task automatic drive_status();
    for (int t = 0; t < NUM_THREADS; t++) begin
      level[t] = level_t'(rng.next());
      for (int r = 0; r < NUM_RES; r++) occ[t][r] = OCC_W'(rng.next());
    end
  endtask

  task automatic idle_bus();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = rng.below(2);
    paddr = APB_ADDR_W'(rng.next());
    pwdata = rng.next();
    pstrb = APB_STRB_W'(rng.next());
    pprot = 3'(rng.next());
  endtask

  task automatic compare_cfg();
    csr_cfg_t want;
    want = expected_cfg();
    test_checks++;
    if (cfg !== want) begin
      test_errors++;
      if (test_errors <= MAX_REPORTS)
        $display(
            "[csr] %s cycle %0d: o_cfg expected %h seen %h", test_name, cycle_count, want, cfg
        );
    end
  endtask

  // inputs are set after a falling edge, checked just before the rising edge
  task automatic cycle();
    drive_activity();
    #1;
    if (!rst_n) check(pready === 1'b0, "o_pready low during reset");
    reset_edge = !rst_n;
    model_clock();
    @(negedge clk);
    cycle_count++;
    if (!rst_n || reset_edge) known = 1'b1;
    if (known) compare_cfg();
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      idle_bus();
      if (status_changes && rng.chance(4)) drive_status();
      cycle();
    end
  endtask

  // a transfer with its setup and access phases, after gap idle cycles
  task automatic transfer(bit write, int addr, logic [31:0] data, logic [APB_STRB_W-1:0] strobes,
                          int gap, output logic [31:0] read_data, output logic error);
    idle(gap);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_W'(addr);
    pwdata = data;
    pstrb = write ? strobes : '0;
    pprot = 3'(rng.next());
    cycle();
    penable = 1'b1;
    #1;
    read_data = prdata;
    error = pslverr;
    if (rst_n) begin
      check(pready === 1'b1, $sformatf("o_pready high in the access phase at %h", addr));
      if (!write)
        check(prdata === expected_read(addr), $sformatf(
              "read %h expected %h seen %h", addr, expected_read(addr), prdata));
    end
    cycle();
    idle_bus();
  endtask

  task automatic write_reg(int addr, logic [31:0] data, logic [APB_STRB_W-1:0] strobes = '1,
                           int gap = -1);
    logic [31:0] unused;
    logic error;
    transfer(1'b1, addr, data, strobes, (gap < 0) ? rng.below(3) : gap, unused, error);
    check(error === expected_error(addr), $sformatf("write %h: o_pslverr %b", addr, error));
  endtask

  task automatic read_reg(int addr, int gap = -1);
    logic [31:0] data;
    logic error;
    transfer(1'b0, addr, '0, '0, (gap < 0) ? rng.below(3) : gap, data, error);
    check(error === expected_error(addr), $sformatf("read %h: o_pslverr %b", addr, error));
  endtask

  function automatic logic expected_error(int addr);
    int thread;
    int index;
    return decode(addr, thread, index) == KIND_UNMAPPED;
  endfunction

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) idle(1);
    rst_n = 1'b1;
  endtask

  // reads every mapped register and a few unmapped ones
  task automatic sweep();
    for (int addr = 0; addr < 'h100; addr += 4) read_reg(addr);
    for (int t = 0; t < NUM_THREADS; t++)
      for (int offset = 0; offset < THREAD_STRIDE; offset += 4)
        read_reg(THREAD_BASE + THREAD_STRIDE * t + offset);
  endtask

  // tests

  task automatic test_reset_values();
    logic [31:0] data;
    begin_test("reset values");
    activity = 1'b1;
    do_reset(3);
    activity = 1'b0;
    compare_cfg();
    sweep();
    for (int t = 0; t < NUM_THREADS; t++)
      for (int c = 0; c < NUM_COUNTERS; c++)
        check(counter_value[t][c] == 0, "counter zero after reset");
    check(cfg == CFG_RESET, "o_cfg equals CFG_RESET of gw_pkg");
    end_test();
  endtask

  task automatic test_access_types();
    begin_test("access types");
    for (int addr = 0; addr < 'h100; addr += 4) begin
      write_reg(addr, 32'hffff_ffff);
      read_reg(addr);
      write_reg(addr, 32'h0);
      read_reg(addr);
      write_reg(addr, rng.next());
      read_reg(addr);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int offset = 0; offset < COUNTER_BASE; offset += 4) begin
        write_reg(THREAD_BASE + THREAD_STRIDE * t + offset, rng.next());
        read_reg(THREAD_BASE + THREAD_STRIDE * t + offset);
      end
    end
    end_test();
  endtask

  task automatic test_strobes();
    begin_test("byte strobes");
    for (int addr = 0; addr < 'h0fc; addr += 4) begin
      int thread;
      int index;
      if (decode(addr, thread, index) != KIND_CONFIG) continue;
      for (int strobes = 0; strobes < 2 ** APB_STRB_W; strobes++) begin
        write_reg(addr, 32'h0, '1);
        write_reg(addr, rng.next(), APB_STRB_W'(strobes));
        read_reg(addr);
        write_reg(addr, 32'hffff_ffff, '1);
        write_reg(addr, rng.next(), APB_STRB_W'(strobes));
        read_reg(addr);
      end
    end
    end_test();
  endtask

  task automatic test_unmapped();
    int addresses[$];
    begin_test("unmapped and unaligned");
    addresses = '{
        'h054,
        'h0f4,
        'h0f8,
        THREAD_BASE + THREAD_STRIDE * NUM_THREADS,
        'h400,
        'h800,
        'hffc,
        'h001,
        'h002,
        'h003,
        'h005,
        'h016,
        'h0fd,
        'h103,
        'h122
    };
    for (int t = 0; t < NUM_THREADS; t++)
      for (int offset = 'h34; offset < THREAD_STRIDE; offset += 4)
        addresses.push_back(THREAD_BASE + THREAD_STRIDE * t + offset);
    for (int n = 0; n < 200; n++) addresses.push_back(rng.below(2 ** APB_ADDR_W));
    foreach (addresses[i]) begin
      write_reg(addresses[i], rng.next(), APB_STRB_W'(rng.next()));
      read_reg(addresses[i]);
    end
    sweep();
    end_test();
  endtask

  task automatic test_cfg_struct();
    begin_test("o_cfg fields");
    for (int n = 0; n < 400; n++) begin
      int addr;
      addr = 4 * rng.below(NUM_CONFIG);
      write_reg(addr, rng.next());
      if (rng.chance(8)) read_reg(addr);
    end
    end_test();
  endtask

  task automatic test_status();
    begin_test("status registers");
    status_changes = 1'b1;
    for (int n = 0; n < 600; n++) begin
      int thread;
      thread = rng.below(NUM_THREADS);
      read_reg(THREAD_BASE + THREAD_STRIDE * thread + 4 * rng.below(8), rng.range(1, 4));
    end
    status_changes = 1'b0;
    end_test();
  endtask

  task automatic test_counters();
    begin_test("counters");
    activity = 1'b1;
    for (int n = 0; n < 3000; n++) begin
      int thread;
      int counter;
      thread  = rng.below(NUM_THREADS);
      counter = rng.below(NUM_COUNTERS);
      if (rng.chance(4))
        write_reg(THREAD_BASE + THREAD_STRIDE * thread + COUNTER_BASE + 4 * counter, rng.next());
      else read_reg(THREAD_BASE + THREAD_STRIDE * thread + COUNTER_BASE + 4 * counter);
    end

    // a clear in a cycle in which the counter counts leaves zero
    for (int thread = 0; thread < NUM_THREADS; thread++) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        logic [31:0] data;
        logic error;
        int addr;
        addr = THREAD_BASE + THREAD_STRIDE * thread + COUNTER_BASE + 4 * counter;
        activity = 1'b1;
        idle(20);
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = APB_ADDR_W'(addr);
        pwdata = rng.next();
        pstrb = '1;
        cycle();
        penable = 1'b1;
        for (int t = 0; t < NUM_THREADS; t++) commits_of[t] = 0;
        for (int c = 0; c < COMMIT_WIDTH; c++) begin
          commit[c].valid  = 1'b1;
          commit[c].thread = thread_t'(thread);
        end
        commits_of[thread] = COMMIT_WIDTH;
        stall = '0;
        for (int t = 0; t < NUM_THREADS; t++) stall[t][(counter==0)?0 : counter-1] = 1'b1;
        #1;
        check(pready === 1'b1 && pslverr === 1'b0, "counter write accepted");
        reset_edge = 1'b0;
        model_clock();
        @(negedge clk);
        cycle_count++;
        check(counter_value[thread][counter] == 0, "model counter cleared");
        idle_bus();
        activity = 1'b0;
        read_reg(addr, 0);
        read_reg(addr, 3);
      end
    end
    activity = 1'b0;
    end_test();
  endtask

  task automatic test_wrap(longint unsigned cycles);
    logic [31:0] start[NUM_THREADS][NUM_COUNTERS];
    begin_test("counter wrap");
    do_reset(1);
    idle(2);

    // every counter of every thread counts every cycle
    psel = 1'b0;
    penable = 1'b0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit[c] = '0;
      commit[c].valid = 1'b1;
      commit[c].thread = thread_t'(c % NUM_THREADS);
    end
    for (int t = 0; t < NUM_THREADS; t++) stall[t] = NUM_STALLS'(1) << (t % NUM_STALLS);
    repeat (cycles) @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      counter_value[t][0] = 32'(cycles * (COMMIT_WIDTH / NUM_THREADS));
      for (int cause = 0; cause < NUM_STALLS; cause++)
      counter_value[t][stall_counter(cause)] = (cause == t % NUM_STALLS) ? 32'(cycles) : '0;
    end
    activity = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++)
      for (int c = 0; c < NUM_COUNTERS; c++)
        read_reg(THREAD_BASE + THREAD_STRIDE * t + COUNTER_BASE + 4 * c, 0);
    end_test();
  endtask

  task automatic test_reset_traffic();
    logic [31:0] data;
    logic error;
    begin_test("reset in traffic");
    activity = 1'b1;
    for (int n = 0; n < 40; n++) begin
      // registers away from reset
      for (int k = 0; k < 20; k++) write_reg(4 * rng.below(NUM_CONFIG), rng.next());
      idle(rng.range(0, 30));

      // reset lands in the setup or the access phase of a write
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = APB_ADDR_W'(4 * rng.below(16));
      pwdata = rng.next();
      pstrb = '1;
      if (rng.chance(2)) begin
        cycle();
        penable = 1'b1;
      end
      rst_n = 1'b0;
      for (int k = rng.range(1, 3); k > 0; k--) cycle();

      // first cycle after reset: the access phase of a transfer set up in reset, or a new setup
      rst_n = 1'b1;
      if (rng.chance(2)) begin
        penable = 1'b1;
        #1;
        check(pready === 1'b1, "o_pready high in the first cycle after reset");
        if (!pwrite)
          check(prdata === expected_read(int'(paddr)), "read in the first cycle after reset");
        cycle();
        idle_bus();
      end else begin
        idle_bus();
        write_reg(4 * rng.below(16), rng.next(), '1, 0);
      end
      sweep();
    end

    // a read as the first access after reset
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 'h014;
    cycle();
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    check(pready === 1'b1 && prdata === 32'd4096, $sformatf(
          "first-cycle read of EPOCH: o_pready %b data %h", pready, prdata));
    cycle();
    idle_bus();
    activity = 1'b0;
    end_test();
  endtask

  task automatic test_random(int transfers);
    begin_test("random traffic");
    activity = 1'b1;
    status_changes = 1'b1;
    for (int n = 0; n < transfers; n++) begin
      int addr;
      case (rng.below(
          6
      ))
        0, 1: addr = 4 * rng.below(NUM_CONFIG);
        2, 3: addr = THREAD_BASE + 4 * rng.below(NUM_THREADS * THREAD_STRIDE / 4);
        4: addr = rng.below(2 ** APB_ADDR_W);
        default: addr = 4 * rng.below(2 ** APB_ADDR_W / 4);
      endcase
      if (rng.chance(2)) begin
        int thread;
        int index;
        write_reg(addr, rng.next(), (decode(addr, thread, index
                  ) == KIND_COUNTER) ? '1 : APB_STRB_W'(rng.next()), rng.chance(2) ? 0 : rng.below(5
                  ));
      end else begin
        read_reg(addr, rng.chance(2) ? 0 : rng.below(5));
      end
      if (rng.chance(500)) do_reset(rng.range(1, 2));
    end
    activity = 1'b0;
    status_changes = 1'b0;
    sweep();
    end_test();
  endtask

  initial begin
    longint unsigned seed;
    longint unsigned wrap_cycles;
    int transfers;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("transfers=%d", transfers)) transfers = 20000;
    if (!$value$plusargs("wrap=%d", wrap_cycles)) wrap_cycles = 0;
    rng = new(seed);
    build_map();
    model_reset();
    activity = 1'b0;
    status_changes = 1'b0;
    known = 1'b0;
    rst_n = 1'b0;
    drive_status();
    idle_bus();

    test_reset_values();
    test_access_types();
    test_strobes();
    test_unmapped();
    test_cfg_struct();
    test_status();
    test_counters();
    test_reset_traffic();
    test_random(transfers);
    if (wrap_cycles != 0) test_wrap(wrap_cycles);

    $display("[csr] summary, seed %0d", seed);
    foreach (summary[i]) $display("[csr] result %s", summary[i]);
    $display("[csr] %0d tests passed, %0d failed, %0d checks, %0d errors", tests_passed,
             tests_failed, total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "gw_csr tests failed");
    $finish;
  end

endmodule
