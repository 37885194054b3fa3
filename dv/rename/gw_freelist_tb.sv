module gw_freelist_tb;
  import gw_pkg::*;

  localparam int FILES = 2;
  localparam int INT_FILE = 0;
  localparam int FP_FILE = 1;
  localparam int NONE = -1;
  localparam int COMMIT_DELAY = 2;
  localparam int MAX_REPORTS = 20;

  typedef struct {
    int  thread;
    int  file;
    int  areg;
    int  preg;
    int  old;
    int  ckpt;
    bit  branch;
    longint cycle;
  } uop_t;

  // one slot of a group as the stimulus asks for it
  typedef struct {
    int thread;
    int file;
    int offer;
    int areg;
    bit branch;
  } request_t;

  typedef enum int {
    FLUSH_NONE,
    FLUSH_RESTORE,
    FLUSH_FULL
  } flush_e;

  logic                                clk;
  logic                                rst_n;
  logic       [    RENAME_WIDTH-1:0] int_pre_valid;
  preg_t      [    RENAME_WIDTH-1:0] int_pre;
  logic       [    RENAME_WIDTH-1:0] fp_pre_valid;
  preg_t      [    RENAME_WIDTH-1:0] fp_pre;
  r1_slot_t   [    RENAME_WIDTH-1:0] r1;
  commit_t    [    COMMIT_WIDTH-1:0] commit;
  flush_ctl_t [     NUM_THREADS-1:0] flush;
  logic       [ NUM_CHECKPOINTS-1:0] ckpt_valid;
  thread_t    [ NUM_CHECKPOINTS-1:0] ckpt_owner;
  logic       [       INT_PREGS-1:0] int_mapped;
  logic       [        FP_PREGS-1:0] fp_mapped;
  logic       [       INT_PREGS-1:0] int_free;
  logic       [        FP_PREGS-1:0] fp_free;

  gw_freelist u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_int_pre_valid(int_pre_valid),
      .o_int_pre      (int_pre),
      .o_fp_pre_valid (fp_pre_valid),
      .o_fp_pre       (fp_pre),
      .i_r1           (r1),
      .i_commit       (commit),
      .i_flush        (flush),
      .i_ckpt_valid   (ckpt_valid),
      .i_ckpt_owner   (ckpt_owner),
      .i_int_mapped   (int_mapped),
      .i_fp_mapped    (fp_mapped),
      .o_int_free     (int_free),
      .o_fp_free      (fp_free)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // model state
  int       num_regs                                             [FILES];
  int       first_free                                           [FILES];
  bit       model_free                                           [FILES][PREG_MAX];
  int       spec_map                                             [FILES][NUM_THREADS][ARCH_REGS];
  int       commit_map                                           [FILES][NUM_THREADS][ARCH_REGS];
  uop_t     window                                               [NUM_THREADS][$];
  bit       ckpt_live                                            [NUM_CHECKPOINTS];
  int       ckpt_thread                                          [NUM_CHECKPOINTS];

  // stimulus of the current cycle
  request_t requests                                             [$];
  int       commit_count                                         [NUM_THREADS];
  flush_e   flush_kind                                           [NUM_THREADS];
  int       flush_ckpt                                           [NUM_THREADS];
  int       resolves                                             [$];

  // offers seen at the start of the cycle
  int       offer                                                [FILES][$];

  longint   cycle;
  longint   rng_state;
  int       errors;
  int       reports;
  longint   supply_cycles                                        [FILES];
  longint   crowded_cycles                                       [FILES];
  longint   test_crowded;
  string    test_name;

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int below(int n);
    if (n <= 1) return 0;
    return int'(rng_next() % longint'(n));
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("ERROR %s cycle %0d: %s", test_name, cycle, text);
    end
  endfunction

  function automatic int bank_of(int preg);
    return preg % RENAME_WIDTH;
  endfunction

  function automatic int free_count(int file);
    int count = 0;
    for (int r = 0; r < num_regs[file]; r++) count += model_free[file][r];
    return count;
  endfunction

  function automatic int free_in_bank(int file, int bank);
    int count = 0;
    for (int r = bank; r < num_regs[file]; r += RENAME_WIDTH) count += model_free[file][r];
    return count;
  endfunction

  // free registers fill fewer banks than the rename width, so one offer per
  // bank would fall short
  function automatic bit crowded(int file);
    int banks = 0;
    for (int b = 0; b < RENAME_WIDTH; b++) banks += (free_in_bank(file, b) > 0);
    return free_count(file) >= RENAME_WIDTH && banks < RENAME_WIDTH;
  endfunction

  function automatic int first_areg(int file);
    return (file == INT_FILE) ? 1 : 0;
  endfunction

  // reset mapping of the specification
  function automatic void model_reset();
    for (int f = 0; f < FILES; f++) begin
      for (int r = 0; r < PREG_MAX; r++) model_free[f][r] = (r >= first_free[f] && r < num_regs[f]);
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          if (f == INT_FILE) commit_map[f][t][a] = (a == 0) ? 0 : 1 + (ARCH_REGS - 1) * t + a - 1;
          else commit_map[f][t][a] = ARCH_REGS * t + a;
          spec_map[f][t][a] = commit_map[f][t][a];
        end
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) window[t].delete();
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      ckpt_live[k]   = 1'b0;
      ckpt_thread[k] = NONE;
    end
  endfunction

  function automatic void clear_stimulus();
    requests.delete();
    resolves.delete();
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit_count[t] = 0;
      flush_kind[t]   = FLUSH_NONE;
      flush_ckpt[t]   = NONE;
    end
  endfunction

  function automatic void read_offers();
    for (int f = 0; f < FILES; f++) offer[f].delete();
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (int_pre_valid[k]) offer[INT_FILE].push_back(int'(int_pre[k]));
      if (fp_pre_valid[k]) offer[FP_FILE].push_back(int'(fp_pre[k]));
    end
  endfunction

  // partition, free vectors and offers against the model
  function automatic void check_state();
    int owners[FILES][PREG_MAX];

    for (int f = 0; f < FILES; f++) begin
      for (int r = 0; r < num_regs[f]; r++) owners[f][r] = model_free[f][r];
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int a = first_areg(f); a < ARCH_REGS; a++) owners[f][commit_map[f][t][a]]++;
        foreach (window[t][i]) begin
          if (window[t][i].file == f) owners[f][window[t][i].preg]++;
        end
      end
    end
    owners[INT_FILE][ZERO_PREG]++;
    for (int f = 0; f < FILES; f++) begin
      for (int r = 0; r < num_regs[f]; r++) begin
        if (owners[f][r] != 1) fail($sformatf("model: file %0d register %0d has %0d owners", f, r,
                                              owners[f][r]));
      end
    end

    for (int r = 0; r < INT_PREGS; r++) begin
      if (int_free[r] != model_free[INT_FILE][r])
        fail($sformatf("integer register %0d free %0b, expected %0b", r, int_free[r],
                       model_free[INT_FILE][r]));
    end
    for (int r = 0; r < FP_PREGS; r++) begin
      if (fp_free[r] != model_free[FP_FILE][r])
        fail($sformatf("FP register %0d free %0b, expected %0b", r, fp_free[r],
                       model_free[FP_FILE][r]));
    end

    for (int f = 0; f < FILES; f++) begin
      logic [RENAME_WIDTH-1:0] valid;
      int expected;
      valid    = (f == INT_FILE) ? int_pre_valid : fp_pre_valid;
      expected = (free_count(f) < RENAME_WIDTH) ? free_count(f) : RENAME_WIDTH;
      if (((valid + 1'b1) & valid) != '0) fail($sformatf("file %0d offers %b not a prefix", f, valid));
      if (offer[f].size() != expected)
        fail($sformatf("file %0d offers %0d with %0d free, expected %0d", f, offer[f].size(),
                       free_count(f), expected));
      foreach (offer[f][i]) begin
        if (offer[f][i] >= num_regs[f] || !model_free[f][offer[f][i]])
          fail($sformatf("file %0d offers register %0d, which is not free", f, offer[f][i]));
        for (int j = 0; j < i; j++) begin
          if (offer[f][j] == offer[f][i])
            fail($sformatf("file %0d offers register %0d twice", f, offer[f][i]));
        end
      end
      if (offer[f].size() == RENAME_WIDTH) supply_cycles[f]++;
      if (crowded(f)) begin
        crowded_cycles[f]++;
        test_crowded++;
      end
    end
  endfunction

  function automatic void drive_mapped();
    int_mapped = '0;
    fp_mapped  = '0;
    int_mapped[ZERO_PREG] = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 1; a < ARCH_REGS; a++) int_mapped[commit_map[INT_FILE][t][a]] = 1'b1;
      for (int a = 0; a < ARCH_REGS; a++) fp_mapped[commit_map[FP_FILE][t][a]] = 1'b1;
    end
  endfunction

  function automatic void drive_idle();
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      r1[s] = r1_slot_t'({$bits(r1_slot_t) / 32 + 1{$urandom()}});
      r1[s].valid = 1'b0;
    end
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit[c] = commit_t'({$bits(commit_t) / 32 + 1{$urandom()}});
      commit[c].valid = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush[t] = flush_ctl_t'({$bits(flush_ctl_t) / 32 + 1{$urandom()}});
      flush[t].valid = 1'b0;
    end
  endfunction

  // apply the cycle's stimulus to the ports and to the model, in the order
  // allocation, commit, recovery, resolution
  function automatic void apply_step();
    bit next_live[NUM_CHECKPOINTS];
    int next_thread[NUM_CHECKPOINTS];
    int slot;
    bit taken[FILES][RENAME_WIDTH];

    drive_idle();
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      ckpt_valid[k] = ckpt_live[k];
      ckpt_owner[k] = (ckpt_thread[k] == NONE) ? thread_t'($urandom()) : thread_t'(ckpt_thread[k]);
      next_live[k] = ckpt_live[k];
      next_thread[k] = ckpt_thread[k];
    end
    taken = '{default: 0};

    // allocation
    if (requests.size() > RENAME_WIDTH) fail("stimulus: group wider than the rename width");
    foreach (requests[s]) begin
      request_t request;
      uop_t uop;
      request = requests[s];
      if (flush_kind[request.thread] != FLUSH_NONE) fail("stimulus: rename of a flushing thread");
      uop = '{thread: request.thread, file: request.file, areg: 0, preg: NONE, old: NONE,
              ckpt: NONE, branch: request.branch, cycle: cycle};
      r1[s].valid   = 1'b1;
      r1[s].thread  = thread_t'(request.thread);
      r1[s].int_dst = (request.file == INT_FILE);
      r1[s].fp_dst  = (request.file == FP_FILE);
      r1[s].takes_ckpt = request.branch;
      if (request.file != NONE) begin
        if (request.offer >= offer[request.file].size() || taken[request.file][request.offer])
          fail("stimulus: destination without an offer");
        taken[request.file][request.offer] = 1'b1;
        uop.preg = offer[request.file][request.offer];
        uop.areg = (request.areg != NONE) ? request.areg :
            first_areg(request.file) + below(ARCH_REGS - first_areg(request.file));
        uop.old  = spec_map[request.file][request.thread][uop.areg];
        spec_map[request.file][request.thread][uop.areg] = uop.preg;
        if (!model_free[request.file][uop.preg])
          fail($sformatf("file %0d register %0d allocated while not free", request.file, uop.preg));
        model_free[request.file][uop.preg] = 1'b0;
        r1[s].preg = preg_t'(uop.preg);
        r1[s].offer = SLOT_IDX_W'(request.offer);
      end
      if (request.branch) begin
        int k;
        k = group_ckpt[s];
        uop.ckpt = k;
        r1[s].ckpt = ckpt_idx_t'(k);
        next_live[k] = 1'b1;
        next_thread[k] = request.thread;
      end
      window[request.thread].push_back(uop);
    end

    // commit of each thread's oldest micro-ops
    slot = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int n = 0; n < commit_count[t]; n++) begin
        uop_t uop;
        if (window[t].size() == 0) begin
          fail("stimulus: commit of an empty window");
          break;
        end
        uop = window[t].pop_front();
        commit[slot].valid = 1'b1;
        commit[slot].thread = thread_t'(t);
        commit[slot].dst_valid = (uop.file != NONE);
        commit[slot].dst_fp = (uop.file == FP_FILE);
        if (uop.file != NONE) begin
          if (commit_map[uop.file][t][uop.areg] != uop.old) fail("model: old register mismatch");
          commit[slot].dst_preg = preg_t'(uop.preg);
          commit[slot].old_preg = preg_t'(uop.old);
          commit_map[uop.file][t][uop.areg] = uop.preg;
          model_free[uop.file][uop.old] = 1'b1;
        end
        slot++;
      end
    end
    if (slot > COMMIT_WIDTH) fail("stimulus: too many commits");

    // recovery
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (flush_kind[t] == FLUSH_NONE) continue;
      flush[t].valid = 1'b1;
      flush[t].full  = (flush_kind[t] == FLUSH_FULL);
      flush[t].ckpt  = ckpt_idx_t'(flush_ckpt[t]);
      while (window[t].size() > 0) begin
        uop_t uop;
        uop = window[t][$];
        if (flush_kind[t] == FLUSH_RESTORE && uop.ckpt == flush_ckpt[t]) break;
        void'(window[t].pop_back());
        if (uop.file != NONE) model_free[uop.file][uop.preg] = 1'b1;
        if (uop.ckpt != NONE) next_live[uop.ckpt] = 1'b0;
      end
      if (flush_kind[t] == FLUSH_RESTORE) begin
        if (window[t].size() == 0) fail("stimulus: restore of a checkpoint not in the window");
        else window[t][$].ckpt = NONE;
        next_live[flush_ckpt[t]] = 1'b0;
      end
      for (int f = 0; f < FILES; f++) begin
        for (int a = 0; a < ARCH_REGS; a++) spec_map[f][t][a] = commit_map[f][t][a];
        foreach (window[t][i]) begin
          if (window[t][i].file == f) spec_map[f][t][window[t][i].areg] = window[t][i].preg;
        end
      end
    end

    // correct resolution
    foreach (resolves[i]) begin
      int k;
      k = resolves[i];
      next_live[k] = 1'b0;
      foreach (window[ckpt_thread[k]][j]) begin
        if (window[ckpt_thread[k]][j].ckpt == k) window[ckpt_thread[k]][j].ckpt = NONE;
      end
    end

    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      ckpt_live[k]   = next_live[k];
      ckpt_thread[k] = next_live[k] ? next_thread[k] : NONE;
    end

  endfunction

  function automatic void after_edge();
    cycle++;
    drive_mapped();
    read_offers();
    check_state();
    clear_stimulus();
  endfunction

  // every cycle runs through this one block, to keep the model code from
  // being copied into each caller
  bit step_request;

  always begin
    wait (step_request);
    apply_step();
    @(posedge clk);
    #1;
    after_edge();
    step_request = 1'b0;
  end

  task automatic step();
    step_request = 1'b1;
    wait (!step_request);
  endtask

  int group_ckpt[RENAME_WIDTH];

  // pick a distinct free checkpoint for every branch of the group, dropping
  // the branch when none is left
  function automatic void assign_ckpts();
    int free[$];
    for (int k = 0; k < NUM_CHECKPOINTS; k++) if (!ckpt_live[k]) free.push_back(k);
    foreach (requests[s]) begin
      group_ckpt[s] = NONE;
      if (!requests[s].branch) continue;
      if (free.size() == 0) begin
        requests[s].branch = 1'b0;
        continue;
      end
      begin
        int pick;
        pick = below(free.size());
        group_ckpt[s] = free[pick];
        free.delete(pick);
      end
    end
  endfunction

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    drive_idle();
    repeat (cycles) begin
      @(posedge clk);
      #1;
      drive_idle();
    end
    rst_n = 1'b1;
    model_reset();
    for (int k = 0; k < NUM_CHECKPOINTS; k++) ckpt_valid[k] = 1'b0;
    cycle--;
    after_edge();
  endtask

  function automatic bit can_commit(int t, int n);
    if (n >= window[t].size()) return 1'b0;
    if (window[t][n].ckpt != NONE) return 1'b0;
    return cycle - window[t][n].cycle >= COMMIT_DELAY;
  endfunction

  function automatic int thread_regs(int t, int file);
    int count = 0;
    foreach (window[t][i]) count += (window[t][i].file == file);
    return count;
  endfunction

  // take every offer of the file, those in the bank to one thread and the
  // rest to another, until nothing is left
  task automatic drain(int file, int bank, int bank_thread, int bank_areg, int other_thread);
    int guard;
    guard = 0;
    while (offer[file].size() > 0 && guard < 4 * PREG_MAX) begin
      foreach (offer[file][k]) begin
        if (bank_of(offer[file][k]) == bank)
          requests.push_back('{thread: bank_thread, file: file, offer: k, areg: bank_areg,
                               branch: 1'b0});
      end
      foreach (offer[file][k]) begin
        if (bank_of(offer[file][k]) != bank)
          requests.push_back('{thread: other_thread, file: file, offer: k, areg: NONE, branch: 1'b0});
      end
      assign_ckpts();
      step();
      guard++;
    end
  endtask

  // commit or flush everything left, leaving the free lists full
  task automatic wind_down();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (window[t].size() > 0) flush_kind[t] = FLUSH_FULL;
    end
    step();
    step();
  endtask

  task automatic start_test(string name);
    test_name = name;
    test_crowded = 0;
    reset_dut(1 + below(2));
  endtask

  task automatic end_test(bit need_crowded);
    if (need_crowded && test_crowded == 0) fail("the free registers never crowded into fewer banks");
    $display("%s: %0d cycles with at least four free in fewer than four banks", test_name,
             test_crowded);
  endtask

  // crowding needs at least four free registers of the bank after reset
  function automatic bit bank_can_crowd(int file, int bank);
    int count = 0;
    for (int r = first_free[file]; r < num_regs[file]; r++) count += (bank_of(r) == bank);
    return count >= RENAME_WIDTH;
  endfunction

  // Thread 0 takes every free register of the bank, all written to one
  // architectural register whose reset mapping is in the bank, so that each
  // of its commits releases a register of the bank.
  task automatic commit_one_bank(int file, int bank);
    int other;
    int areg;
    other = NUM_THREADS - 1;
    areg  = (file == INT_FILE && bank == 0) ? RENAME_WIDTH : bank;
    start_test($sformatf("commit_one_bank file %0d bank %0d", file, bank));
    if (bank_of(spec_map[file][0][areg]) != bank) fail("setup: reset mapping outside the bank");

    drain(file, bank, 0, areg, other);
    if (free_count(file) != 0) fail("setup: free registers left after the drain");

    // R1 takes one a cycle while thread 0 commits, then four
    while (window[0].size() > 0 || free_count(file) >= RENAME_WIDTH) begin
      int commits;
      int takes;
      commits = 0;
      while (commits < COMMIT_WIDTH && can_commit(0, commits)) commits++;
      commit_count[0] = commits;
      takes = (window[0].size() > 0) ? 1 : RENAME_WIDTH;
      for (int n = 0; n < offer[file].size() && n < takes; n++) begin
        requests.push_back('{thread: other, file: file, offer: n, areg: NONE, branch: 1'b0});
      end
      assign_ckpts();
      step();
    end
    end_test(bank_can_crowd(file, bank));
    wind_down();
  endtask

  // a restore returns registers of one bank only
  task automatic restore_one_bank(int file, int bank);
    int other;
    int k;
    int held;
    other = NUM_THREADS - 1;
    start_test($sformatf("restore_one_bank file %0d bank %0d", file, bank));

    requests.push_back('{thread: 0, file: NONE, offer: 0, areg: NONE, branch: 1'b1});
    assign_ckpts();
    k = group_ckpt[0];
    step();

    drain(file, bank, 0, NONE, other);
    held = thread_regs(0, file);
    if (free_count(file) != 0) fail("setup: free registers left after the drain");

    flush_kind[0] = FLUSH_RESTORE;
    flush_ckpt[0] = k;
    step();
    if (free_count(file) != held) fail("setup: restore returned another count");

    while (free_count(file) >= RENAME_WIDTH) begin
      for (int n = 0; n < RENAME_WIDTH; n++) begin
        requests.push_back('{thread: other, file: file, offer: n, areg: NONE, branch: 1'b0});
      end
      assign_ckpts();
      step();
    end
    end_test(bank_can_crowd(file, bank));
    wind_down();
  endtask

  // a park returns every register of a thread that holds the whole file
  task automatic park_all(int file);
    start_test($sformatf("park_all file %0d", file));
    drain(file, 0, 0, NONE, 0);
    if (free_count(file) != 0) fail("setup: free registers left after the drain");
    flush_kind[0] = FLUSH_FULL;
    step();
    while (free_count(file) >= RENAME_WIDTH) begin
      for (int n = 0; n < RENAME_WIDTH; n++) begin
        requests.push_back('{thread: NUM_THREADS - 1, file: file, offer: n, areg: NONE,
                             branch: 1'b0});
      end
      assign_ckpts();
      step();
    end
    end_test(1'b0);
    wind_down();
  endtask

  // six free and four on offer, R1 takes four while commit frees four
  // (the small build has fewer free registers and starts lower)
  task automatic pool_race(int file);
    int target;
    start_test($sformatf("pool_race file %0d", file));
    target = RENAME_WIDTH + 2;
    if (free_count(file) - target < COMMIT_WIDTH) target = free_count(file) - COMMIT_WIDTH;
    while (free_count(file) > target) begin
      int width;
      width = free_count(file) - target;
      if (width > offer[file].size()) width = offer[file].size();
      for (int n = 0; n < width; n++) begin
        requests.push_back('{thread: 0, file: file, offer: n, areg: NONE, branch: 1'b0});
      end
      assign_ckpts();
      step();
    end
    repeat (COMMIT_DELAY) step();
    if (window[0].size() < COMMIT_WIDTH) fail("setup: too few micro-ops to commit");
    commit_count[0] = COMMIT_WIDTH;
    for (int n = 0; n < offer[file].size(); n++) begin
      requests.push_back('{thread: NUM_THREADS - 1, file: file, offer: n, areg: NONE,
                           branch: 1'b0});
    end
    assign_ckpts();
    step();
    step();
    end_test(1'b0);
    wind_down();
  endtask

  // random traffic
  task automatic random_phase(int cycles, int dst_pct, int commit_pct, int restore_pct,
                              int full_pct, int reset_period);
    start_test("random");
    repeat (cycles) begin
      int threads[$];
      int width;
      int used[FILES];
      int restores;

      if (reset_period > 0 && below(reset_period) == 0) reset_dut(1 + below(2));

      // recovery, at most two restores
      restores = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        int live[$];
        if (chance(full_pct)) begin
          flush_kind[t] = FLUSH_FULL;
          continue;
        end
        foreach (window[t][i]) if (window[t][i].ckpt != NONE) live.push_back(window[t][i].ckpt);
        if (live.size() > 0 && restores < 2 && chance(restore_pct)) begin
          restores++;
          flush_kind[t] = FLUSH_RESTORE;
          flush_ckpt[t] = live[below(live.size())];
        end
      end

      // commits from up to two threads
      begin
        int left;
        left = COMMIT_WIDTH;
        for (int n = 0; n < 2; n++) begin
          int t;
          int count;
          t = below(NUM_THREADS);
          if (!chance(commit_pct) || commit_count[t] > 0) continue;
          count = 0;
          while (count < left && can_commit(t, count) && chance(85)) count++;
          commit_count[t] = count;
          left -= count;
        end
      end

      // resolutions of checkpoints not restored this cycle
      for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
        if (ckpt_live[k] && flush_kind[ckpt_thread[k]] == FLUSH_NONE && chance(10)) begin
          resolves.push_back(k);
        end
      end

      // a group from up to two threads
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush_kind[t] == FLUSH_NONE) threads.push_back(t);
      end
      threads.shuffle();
      while (threads.size() > 2) void'(threads.pop_back());
      width = below(RENAME_WIDTH + 1);
      used = '{default: 0};
      for (int s = 0; s < width && threads.size() > 0; s++) begin
        request_t request;
        request.thread = threads[(s * threads.size()) / (width > 0 ? width : 1)];
        request.file = NONE;
        request.branch = chance(15);
        if (chance(dst_pct)) request.file = chance(30) ? FP_FILE : INT_FILE;
        if (request.file != NONE && used[request.file] >= offer[request.file].size())
          request.file = NONE;
        request.offer = 0;
        request.areg = NONE;
        if (request.file != NONE) begin
          request.offer = used[request.file];
          used[request.file]++;
        end
        requests.push_back(request);
      end

      // offers taken out of order now and then
      for (int f = 0; f < FILES; f++) begin
        if (used[f] > 1 && chance(30)) begin
          int order[$];
          for (int k = 0; k < offer[f].size(); k++) order.push_back(k);
          order.shuffle();
          foreach (requests[s]) begin
            if (requests[s].file == f) requests[s].offer = order[requests[s].offer];
          end
        end
      end
      assign_ckpts();
      step();
    end
    end_test(1'b0);
    wind_down();
  endtask

  initial begin
    longint seed;
    int scale;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    rng_state = (seed + 64'd1) * 64'h9e3779b97f4a7c15;
    void'(rng_next());
    num_regs = '{INT_PREGS, FP_PREGS};
    first_free = '{1 + NUM_THREADS * (ARCH_REGS - 1), NUM_THREADS * ARCH_REGS};
    cycle = 0;
    errors = 0;
    reports = 0;
    supply_cycles = '{default: 0};
    crowded_cycles = '{default: 0};
    rst_n = 1'b0;
    step_request = 1'b0;
    clear_stimulus();
    drive_idle();

    for (int f = 0; f < FILES; f++) begin
      for (int b = 0; b < RENAME_WIDTH; b++) begin
        commit_one_bank(f, b);
        restore_one_bank(f, b);
      end
      park_all(f);
      pool_race(f);
    end

    random_phase(2000 * scale, 70, 60, 3, 1, 0);
    random_phase(2000 * scale, 95, 30, 1, 0, 0);
    random_phase(2000 * scale, 60, 80, 8, 3, 400);

    $display("supply: integer %0d cycles of four offers, %0d crowded; FP %0d and %0d",
             supply_cycles[INT_FILE], crowded_cycles[INT_FILE], supply_cycles[FP_FILE],
             crowded_cycles[FP_FILE]);
    if (errors == 0) $display("PASS gw_freelist_tb seed %0d, %0d cycles", seed, cycle);
    else $display("FAIL gw_freelist_tb seed %0d, %0d errors", seed, errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
