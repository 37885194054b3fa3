module gw_rob_tb;
  import gw_pkg::*;
  import gw_rob_ref_pkg::*;

  localparam int MAX_REPORTS = 20;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  localparam int DRAIN_LIMIT = 4000;

  typedef enum int {
    EV_GROUP_FOUR,
    EV_GROUP_TWO_THREADS,
    EV_BANK_SHARED,
    EV_CKPT_FOUR,
    EV_OFFER_DRY,
    EV_OFFER_REFILL,
    EV_REUSE_BEFORE_APPLY,
    EV_APPEND_EMPTY,
    EV_APPEND_ON_LAST_COMMIT,
    EV_COMMIT_FOUR_ONE,
    EV_COMMIT_TWO_THREADS,
    EV_COMMIT_SECOND_CUT,
    EV_COMMIT_THIRD_WAITS,
    EV_TRAP,
    EV_TRAP_HELD,
    EV_DECODE_EXC_TRAP,
    EV_MISPREDICT,
    EV_MISPREDICT_APPLY_COMMIT,
    EV_RESTORE_EMPTY_CHAIN,
    EV_DR01,
    EV_FULL_FLUSH,
    EV_FLUSH_TWO_THREADS,
    EV_FLUSH_TRAP_OTHER,
    EV_PEND_ONLY,
    EV_DS_IN_FLUSH,
    EV_KILLED_REPORT,
    EV_STRAY_REPORT,
    EV_MISS_MARK,
    EV_HEAD_MISSED,
    EV_FILL,
    EV_SEQ_WRAP,
    EV_RESET_TRAFFIC,
    EV_CLAIM_AFTER_RESET,
    EV_COUNT
  } event_e;

  typedef enum int {
    KIND_ALU,
    KIND_BRANCH,
    KIND_LOAD,
    KIND_STORE,
    KIND_MUL,
    KIND_DIV,
    KIND_FPU,
    KIND_FDIV,
    KIND_DEC_EXC
  } kind_e;

  typedef struct {
    int group_pct;
    int two_thread_pct;
    int branch_pct;
    int mispredict_pct;
    int load_pct;
    int miss_pct;
    int dec_exc_pct;
    int cmp_exc_pct;
    int park_pct;
    int pend_pct;
    int stray_pct;
    int lat_max;
    int slow_pct;
    int slow_max;
    int fill_max;
    int reset_period;
  } knobs_t;

  // a micro-op between dispatch and completion, as the execution units see it
  typedef struct {
    int         thread;
    seq_t       seq;
    int         rob;
    uop_class_e uop_class;
    bit         takes_ckpt;
    int         ckpt;
    longint     due;
    bit         exc;
    bit         mispredict;
    bit         will_miss;
    bit         missed;
    longint     fill_due;
  } op_t;

  typedef struct {
    seq_t seq;
    int   ckpt;
  } resolve_rec_t;

  logic                                                                   clk;
  logic                                                                   rst_n;
  logic       [   ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0]                  pre_valid;
  logic       [   ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][  ROB_ROW_W-1:0] pre_row;
  r1_slot_t   [RENAME_WIDTH-1:0]                                          r1;
  seq_t       [ NUM_THREADS-1:0]                                          seq_next;
  ds_slot_t   [RENAME_WIDTH-1:0]                                          ds;
  logic       [   NUM_PORTS-1:0]                                          cmp_valid;
  complete_t  [   NUM_PORTS-1:0]                                          cmp;
  logic       [    NUM_LATE-1:0]                                          late_valid;
  late_t      [    NUM_LATE-1:0]                                          late;
  miss_mark_t [NUM_LOAD_PORTS-1:0]                                        miss;
  commit_t    [COMMIT_WIDTH-1:0]                                          commit;
  trap_req_t  [ NUM_THREADS-1:0]                                          trap_req;
  logic       [ NUM_THREADS-1:0]                                          head_missed;
  logic       [ NUM_THREADS-1:0]                                          head_valid;
  seq_t       [ NUM_THREADS-1:0]                                          head_seq;
  ftag_t      [ NUM_THREADS-1:0]                                          head_ftag;
  flush_ctl_t [ NUM_THREADS-1:0]                                          flush;
  logic       [ NUM_THREADS-1:0]                                          flush_pend;

  gw_rob u_rob (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_pre_valid (pre_valid),
      .o_pre_row   (pre_row),
      .i_r1        (r1),
      .i_seq_next  (seq_next),
      .i_ds        (ds),
      .i_cmp_valid (cmp_valid),
      .i_cmp       (cmp),
      .i_late_valid(late_valid),
      .i_late      (late),
      .i_miss      (miss),
      .o_commit    (commit),
      .o_trap_req  (trap_req),
      .o_head_missed(head_missed),
      .o_head_valid(head_valid),
      .o_head_seq  (head_seq),
      .o_head_ftag (head_ftag),
      .i_flush     (flush),
      .i_flush_pend(flush_pend)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rob_model model;
  rob_random rng;
  knobs_t knobs;
  int seed;
  int scale;

  longint cycle;
  longint reset_end;
  ds_slot_t [RENAME_WIDTH-1:0] stage_r2;
  ds_slot_t [RENAME_WIDTH-1:0] stage_ds;
  op_t ops[$];
  bit dec_exc_entry[ROB_ENTRIES];
  int freed_by[ROB_ENTRIES];
  longint freed_at[ROB_ENTRIES];

  // checkpoint pool, as gw_acct keeps it
  bit ckpt_live[NUM_CHECKPOINTS];
  int ckpt_owner[NUM_CHECKPOINTS];
  seq_t ckpt_seq[NUM_CHECKPOINTS];
  longint ckpt_freed[NUM_CHECKPOINTS];

  // events registered for the next cycle, as gw_flush registers them
  bit trap_next[NUM_THREADS];
  bit park_next[NUM_THREADS];
  bit pend_next[NUM_THREADS];
  resolve_rec_t mispredict_next[NUM_THREADS][$];
  longint park_hold[NUM_THREADS];

  // directed control
  bit plan_active;
  kind_e plan_uops[NUM_THREADS][$];
  int plan_threads[$];
  bit hold_new;
  bit any_port;
  bit no_groups;
  bit noisy_reset;

  // results
  string test_name;
  int test_checks;
  int test_errors;
  longint test_start;
  int total_checks;
  int total_errors;
  int reports;
  string summary[$];
  longint events[EV_COUNT];
  longint events_at_start[EV_COUNT];
  longint commits;

  function automatic void fail(string message);
    test_errors++;
    total_errors++;
    if (reports < MAX_REPORTS) $display("ERROR seed %0d cycle %0d test %s: %s", seed, cycle, test_name, message);
    reports++;
  endfunction

  function automatic void expect_true(bit condition, string message);
    test_checks++;
    total_checks++;
    if (!condition) fail(message);
  endfunction

  function automatic void begin_test(string name);
    test_name   = name;
    test_checks = 0;
    test_errors = 0;
    test_start  = cycle;
    events_at_start = events;
  endfunction

  // a directed case must reach the event it was written for
  function automatic void expect_event(event_e kind);
    expect_true(events[kind] != events_at_start[kind], $sformatf("case did not reach %s", kind.name()));
  endfunction

  function automatic void end_test();
    summary.push_back($sformatf(
                      "%s: %0d cycles, %0d checks, %0d errors, %s",
                      test_name,
                      cycle - test_start,
                      test_checks,
                      test_errors,
                      test_errors == 0 ? "pass" : "FAIL"
                      ));
  endfunction

  function automatic int age(int t, seq_t seq);
    return int'(seq_t'(seq - model.head[t]));
  endfunction

  function automatic bit killed_by(flush_ctl_t command, int t, int op_thread, seq_t op_seq);
    if (!command.valid || op_thread != t) return 1'b0;
    if (command.full) return 1'b1;
    return seq_younger(op_seq, command.seq);
  endfunction

  // micro-op templates

  function automatic kind_e random_kind();
    int pick;
    if (rng.chance(knobs.dec_exc_pct)) return KIND_DEC_EXC;
    if (rng.chance(knobs.branch_pct)) return KIND_BRANCH;
    if (rng.chance(knobs.load_pct)) return KIND_LOAD;
    pick = rng.below(10);
    case (pick)
      0, 1, 2, 3: return KIND_ALU;
      4: return KIND_STORE;
      5: return KIND_MUL;
      6: return KIND_DIV;
      7, 8: return KIND_FPU;
      default: return KIND_FDIV;
    endcase
  endfunction

  function automatic dec_uop_t make_uop(kind_e kind);
    dec_uop_t uop;
    uop = '0;
    uop.ftag = ftag_t'(rng.next());
    uop.payload = PAYLOAD_W'(rng.next());
    uop.cause = CAUSE_W'(rng.next());
    case (kind)
      KIND_BRANCH: uop.uop_class = CLASS_BRANCH;
      KIND_LOAD: uop.uop_class = CLASS_LOAD;
      KIND_STORE: uop.uop_class = CLASS_STORE;
      KIND_MUL: uop.uop_class = CLASS_MUL;
      KIND_DIV: uop.uop_class = CLASS_DIV;
      KIND_FPU: uop.uop_class = CLASS_FPU;
      KIND_FDIV: uop.uop_class = CLASS_FDIV;
      KIND_DEC_EXC: uop.uop_class = uop_class_e'(rng.below(8));
      default: uop.uop_class = CLASS_ALU;
    endcase
    for (int s = 0; s < NUM_SRCS; s++) begin
      uop.src[s].valid = rng.chance(60);
      uop.src[s].fp = rng.chance(20);
      uop.src[s].areg = areg_t'(rng.below(ARCH_REGS));
    end
    if (uop.uop_class != CLASS_FPU && uop.uop_class != CLASS_FDIV) uop.src[2] = '0;
    uop.dst.valid = uop.uop_class != CLASS_STORE && (uop.uop_class != CLASS_BRANCH || rng.chance(30))
        && rng.chance(85);
    uop.dst.fp = (uop.uop_class == CLASS_FPU || uop.uop_class == CLASS_FDIV
                  || (uop.uop_class == CLASS_LOAD && rng.chance(25)));
    uop.dst.areg = areg_t'(rng.chance(10) ? 0 : rng.below(ARCH_REGS));
    uop.ckpt = uop.uop_class == CLASS_BRANCH;
    uop.exc = kind == KIND_DEC_EXC;
    return uop;
  endfunction

  // gw_acct's part: the group of R1 against the offered rows and free checkpoints
  function automatic void build_group(input logic [NUM_THREADS-1:0] pend, input pick_t picks[$]);
    int eligible[$];
    int threads[$];
    int shares[$];
    int free_ckpts[$];
    int ckpt_used;
    int slot_index;
    bit bank_used[ROB_BANKS];
    int bank_left[NUM_THREADS][ROB_BANKS];

    for (int i = 0; i < RENAME_WIDTH; i++) r1[i] = '0;
    for (int b = 0; b < ROB_BANKS; b++) bank_used[b] = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++)
    for (int b = 0; b < ROB_BANKS; b++) begin
      bank_left[t][b] = model.bank_live(t, b);
      foreach (picks[i])
      if (picks[i].thread == t && int'(picks[i].seq) % ROB_BANKS == b) bank_left[t][b]--;
    end

    for (int t = 0; t < NUM_THREADS; t++) if (!pend[t] && park_hold[t] < cycle) eligible.push_back(t);
    if (plan_active) begin
      foreach (plan_threads[i])
      if (!pend[plan_threads[i]] && plan_uops[plan_threads[i]].size() != 0 && threads.size() < 2) begin
        threads.push_back(plan_threads[i]);
        shares.push_back(RENAME_WIDTH);
      end
    end else if (!no_groups && eligible.size() != 0 && rng.chance(knobs.group_pct)) begin
      int n1;
      eligible.shuffle();
      n1 = 1 + rng.below(RENAME_WIDTH);
      threads.push_back(eligible[0]);
      shares.push_back(n1);
      if (eligible.size() > 1 && n1 < RENAME_WIDTH && rng.chance(knobs.two_thread_pct)) begin
        threads.push_back(eligible[1]);
        shares.push_back(1 + rng.below(RENAME_WIDTH - n1));
      end
    end

    for (int k = 0; k < NUM_CHECKPOINTS; k++) if (!ckpt_live[k] && ckpt_freed[k] < cycle) free_ckpts.push_back(k);
    free_ckpts.shuffle();

    ckpt_used  = 0;
    slot_index = 0;
    foreach (threads[n]) begin
      int t;
      int taken;
      t = threads[n];
      taken = 0;
      while (taken < shares[n] && slot_index < RENAME_WIDTH) begin
        kind_e kind;
        dec_uop_t uop;
        r1_slot_t slot;
        seq_t seq;
        int bank;
        int place;
        seq = seq_t'(model.next[t] + seq_t'(taken));
        bank = int'(seq) % ROB_BANKS;
        place = bank_used[bank] ? 1 : 0;
        if (!model.offer_valid[bank][place]) break;
        if (plan_active) begin
          if (plan_uops[t].size() == 0) break;
          kind = plan_uops[t][0];
        end else begin
          kind = random_kind();
        end
        uop = make_uop(kind);
        if (uop.ckpt && !uop.exc && (ckpt_used == free_ckpts.size())) break;
        if (plan_active) void'(plan_uops[t].pop_front());

        slot = '0;
        slot.valid = 1'b1;
        slot.thread = thread_t'(t);
        slot.second = n != 0;
        slot.seq = seq;
        slot.uop = uop;
        slot.int_dst = uop.dst.valid && !uop.dst.fp && uop.dst.areg != '0 && !uop.exc;
        slot.fp_dst = uop.dst.valid && uop.dst.fp && !uop.exc;
        slot.is_load = class_is_load(uop.uop_class) && !uop.exc;
        slot.is_store = class_is_store(uop.uop_class) && !uop.exc;
        slot.needs_sched = !uop.exc;
        slot.takes_ckpt = uop.ckpt && !uop.exc;
        if (slot.takes_ckpt) begin
          int k;
          k = free_ckpts[ckpt_used];
          ckpt_used++;
          slot.ckpt = ckpt_idx_t'(k);
          ckpt_live[k] = 1'b1;
          ckpt_owner[k] = t;
          ckpt_seq[k] = seq;
        end
        if (slot.int_dst) slot.preg = preg_t'(1 + rng.below(INT_PREGS - 1));
        else if (slot.fp_dst) slot.preg = preg_t'(rng.below(FP_PREGS));
        slot.offer = SLOT_IDX_W'(rng.below(RENAME_WIDTH));
        slot.rob = rob_idx_t'(entry_index(model.offer_row[bank][place], bank));

        if (place == 1) events[EV_BANK_SHARED]++;
        if (bank_left[t][bank] == 0) events[EV_APPEND_EMPTY]++;
        if (bank_left[t][bank] == 0 && model.bank_live(t, bank) != 0) events[EV_APPEND_ON_LAST_COMMIT]++;
        bank_left[t][bank]++;
        for (int c = 0; c < COMMIT_WIDTH; c++)
        if (model.apply[c].valid && model.apply[c].rob == slot.rob) events[EV_REUSE_BEFORE_APPLY]++;
        if (seq == '1) events[EV_SEQ_WRAP]++;
        if (cycle == reset_end) events[EV_CLAIM_AFTER_RESET]++;

        bank_used[bank] = 1'b1;
        r1[slot_index] = slot;
        slot_index++;
        taken++;
      end
    end
    if (slot_index == RENAME_WIDTH) events[EV_GROUP_FOUR]++;
    if (slot_index != 0 && r1[slot_index-1].second) events[EV_GROUP_TWO_THREADS]++;
    if (ckpt_used == RENAME_WIDTH) events[EV_CKPT_FOUR]++;
  endfunction

  function automatic ds_slot_t ds_of(r1_slot_t slot);
    ds_slot_t out;
    out = '0;
    out.valid = 1'b1;
    out.thread = slot.thread;
    out.seq = slot.seq;
    out.rob = slot.rob;
    out.ftag = slot.uop.ftag;
    out.uop_class = slot.uop.uop_class;
    for (int s = 0; s < NUM_SRCS; s++) begin
      out.src_valid[s] = slot.uop.src[s].valid && !slot.uop.exc;
      out.src_tag[s] = tag_t'(rng.next());
    end
    out.dst_valid = slot.int_dst || slot.fp_dst;
    out.dst_areg = slot.uop.dst.areg;
    out.dst_tag.fp = slot.fp_dst;
    out.dst_tag.preg = slot.preg;
    out.old_preg = preg_t'(rng.below(slot.fp_dst ? FP_PREGS : INT_PREGS));
    out.is_load = slot.is_load;
    out.is_store = slot.is_store;
    out.needs_sched = slot.needs_sched;
    out.takes_ckpt = slot.takes_ckpt;
    out.ckpt = slot.ckpt;
    out.exc = slot.uop.exc;
    out.cause = slot.uop.cause;
    out.payload = slot.uop.payload;
    return out;
  endfunction

  function automatic longint latency();
    if (rng.chance(knobs.slow_pct)) return 2 + rng.below(knobs.slow_max);
    return 2 + rng.below(knobs.lat_max);
  endfunction

  function automatic void dispatch(ds_slot_t slot);
    op_t op;
    dec_exc_entry[slot.rob] = slot.exc;
    if (slot.exc) return;
    op.thread = int'(slot.thread);
    op.seq = slot.seq;
    op.rob = int'(slot.rob);
    op.uop_class = slot.uop_class;
    op.takes_ckpt = slot.takes_ckpt;
    op.ckpt = int'(slot.ckpt);
    op.due = hold_new ? NEVER : cycle + latency();
    op.exc = rng.chance(knobs.cmp_exc_pct);
    op.mispredict = rng.chance(knobs.mispredict_pct);
    op.will_miss = slot.is_load && rng.chance(knobs.miss_pct);
    op.missed = 1'b0;
    op.fill_due = NEVER;
    ops.push_back(op);
  endfunction

  // execution units: at most one report per port and bus per cycle
  function automatic void execute(flush_ctl_t [NUM_THREADS-1:0] command);
    bit port_busy[NUM_PORTS];
    bit late_busy[NUM_LATE];
    bit miss_busy[NUM_LOAD_PORTS];
    int order[$];
    int done[$];

    cmp_valid = '0;
    cmp = '0;
    late_valid = '0;
    late = '0;
    miss = '0;
    foreach (port_busy[p]) port_busy[p] = 1'b0;
    foreach (late_busy[k]) late_busy[k] = 1'b0;
    foreach (miss_busy[l]) miss_busy[l] = 1'b0;
    foreach (ops[i]) order.push_back(i);
    order.shuffle();

    foreach (order[n]) begin
      int i;
      int ports[$];
      int chosen;
      bit killed;
      i = order[n];
      killed = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) killed |= killed_by(command[t], t, ops[i].thread, ops[i].seq);

      if (ops[i].missed) begin
        if (ops[i].fill_due > cycle || late_busy[LATE_FILL]) continue;
        late_busy[LATE_FILL] = 1'b1;
        late_valid[LATE_FILL] = 1'b1;
        late[LATE_FILL] = '{thread: thread_t'(ops[i].thread), rob: rob_idx_t'(ops[i].rob), seq: ops[i].seq,
                            exc: ops[i].exc, cause: CAUSE_W'(rng.next()), tag_valid: rng.chance(80),
                            tag: tag_t'(rng.next())};
        events[EV_FILL]++;
        if (killed) events[EV_KILLED_REPORT]++;
        done.push_back(i);
        continue;
      end
      if (ops[i].due > cycle) continue;

      if (ops[i].will_miss) begin
        int l;
        l = rng.below(NUM_LOAD_PORTS);
        if (miss_busy[l]) l = 1 - l;
        if (miss_busy[l]) continue;
        miss_busy[l] = 1'b1;
        miss[l] = '{valid: 1'b1, thread: thread_t'(ops[i].thread), rob: rob_idx_t'(ops[i].rob), seq: ops[i].seq};
        ops[i].missed = 1'b1;
        ops[i].fill_due = cycle + 1 + rng.below(knobs.fill_max);
        events[EV_MISS_MARK]++;
        if (killed) events[EV_KILLED_REPORT]++;
        continue;
      end

      if (ops[i].uop_class == CLASS_DIV || ops[i].uop_class == CLASS_FDIV) begin
        if (late_busy[LATE_LONG]) continue;
        late_busy[LATE_LONG] = 1'b1;
        late_valid[LATE_LONG] = 1'b1;
        late[LATE_LONG] = '{thread: thread_t'(ops[i].thread), rob: rob_idx_t'(ops[i].rob), seq: ops[i].seq,
                            exc: ops[i].exc, cause: CAUSE_W'(rng.next()), tag_valid: 1'b1,
                            tag: tag_t'(rng.next())};
        if (killed) events[EV_KILLED_REPORT]++;
        done.push_back(i);
        continue;
      end

      case (ops[i].uop_class)
        CLASS_ALU: ports = '{PORT_ALU0, PORT_ALU1, PORT_MUL};
        CLASS_BRANCH: ports = '{PORT_ALU0, PORT_ALU1};
        CLASS_MUL: ports = '{PORT_MUL};
        CLASS_LOAD: ports = '{PORT_LOAD0, PORT_LOAD1};
        CLASS_STORE: ports = '{PORT_LOAD1};
        default: ports = '{PORT_FP};
      endcase
      if (any_port) ports = '{0, 1, 2, 3, 4, 5};
      ports.shuffle();
      chosen = -1;
      foreach (ports[k]) if (chosen < 0 && !port_busy[ports[k]]) chosen = ports[k];
      if (chosen < 0) continue;
      port_busy[chosen] = 1'b1;
      cmp_valid[chosen] = 1'b1;
      cmp[chosen] = '{thread: thread_t'(ops[i].thread), rob: rob_idx_t'(ops[i].rob), seq: ops[i].seq,
                      exc: ops[i].exc, cause: CAUSE_W'(rng.next())};
      if (killed) events[EV_KILLED_REPORT]++;

      // a checkpointed branch resolves in its completion cycle
      if (ops[i].uop_class == CLASS_BRANCH && ops[i].takes_ckpt) begin
        if (ops[i].mispredict) begin
          mispredict_next[ops[i].thread].push_back('{ops[i].seq, ops[i].ckpt});
        end else if (ckpt_live[ops[i].ckpt] && ckpt_owner[ops[i].ckpt] == ops[i].thread
                     && ckpt_seq[ops[i].ckpt] == ops[i].seq) begin
          ckpt_live[ops[i].ckpt]  = 1'b0;
          ckpt_freed[ops[i].ckpt] = cycle;
        end
      end
      done.push_back(i);
    end

    done.sort();
    for (int n = done.size() - 1; n >= 0; n--) ops.delete(done[n]);

    // reports that must be dropped: a free entry not claimed now, or a live entry under another name
    for (int p = 0; p < NUM_PORTS + NUM_LATE + NUM_LOAD_PORTS; p++) begin
      int index;
      thread_t thread;
      seq_t seq;
      bit claimed;
      if (!rng.chance(knobs.stray_pct)) continue;
      if (p < NUM_PORTS && cmp_valid[p]) continue;
      if (p >= NUM_PORTS && p < NUM_PORTS + NUM_LATE && late_valid[p-NUM_PORTS]) continue;
      if (p >= NUM_PORTS + NUM_LATE && miss[p-NUM_PORTS-NUM_LATE].valid) continue;
      index = rng.below(ROB_ENTRIES);
      claimed = 1'b0;
      for (int i = 0; i < RENAME_WIDTH; i++) if (r1[i].valid && int'(r1[i].rob) == index) claimed = 1'b1;
      if (claimed) continue;
      if (model.entry[index].valid) begin
        thread = thread_t'(model.entry[index].thread);
        seq = model.entry[index].seq;
        if (NUM_THREADS > 1 && rng.chance(50)) thread = thread_t'((int'(thread) + 1 + rng.below(NUM_THREADS - 1)) % NUM_THREADS);
        else seq = seq_t'(seq + seq_t'(1 + rng.below(SEQ_SPAN - 1)));
      end else begin
        thread = thread_t'(rng.below(NUM_THREADS));
        seq = seq_t'(rng.next());
      end
      events[EV_STRAY_REPORT]++;
      if (p < NUM_PORTS) begin
        cmp_valid[p] = 1'b1;
        cmp[p] = '{thread: thread, rob: rob_idx_t'(index), seq: seq, exc: rng.chance(50), cause: CAUSE_W'(rng.next())};
      end else if (p < NUM_PORTS + NUM_LATE) begin
        late_valid[p-NUM_PORTS] = 1'b1;
        late[p-NUM_PORTS] = '{thread: thread, rob: rob_idx_t'(index), seq: seq, exc: rng.chance(50),
                              cause: CAUSE_W'(rng.next()), tag_valid: 1'b1, tag: tag_t'(rng.next())};
      end else begin
        miss[p-NUM_PORTS-NUM_LATE] = '{valid: 1'b1, thread: thread, rob: rob_idx_t'(index), seq: seq};
      end
    end
  endfunction

  // gw_flush's part: one event per thread in the cycle after it was registered
  function automatic void recovery();
    int mispredicts;
    int traps;
    int fulls;
    flush = '0;
    flush_pend = '0;
    mispredicts = 0;
    traps = 0;
    fulls = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_pend[t] = trap_next[t] || park_next[t] || pend_next[t] || mispredict_next[t].size() != 0;
      if (trap_next[t] || park_next[t]) begin
        flush[t] = '{valid: 1'b1, full: 1'b1, seq: model.head[t], ckpt: '0};
        if (trap_next[t]) traps++;
        fulls++;
      end else begin
        int best;
        best = -1;
        foreach (mispredict_next[t][i]) begin
          int k;
          k = mispredict_next[t][i].ckpt;
          if (!ckpt_live[k] || ckpt_owner[k] != t || ckpt_seq[k] != mispredict_next[t][i].seq) continue;
          if (best < 0 || age(t, mispredict_next[t][i].seq) < age(t, mispredict_next[t][best].seq)) best = i;
        end
        if (best >= 0) begin
          flush[t] = '{valid: 1'b1, full: 1'b0, seq: mispredict_next[t][best].seq,
                       ckpt: ckpt_idx_t'(mispredict_next[t][best].ckpt)};
          mispredicts++;
        end
      end
      if (flush_pend[t] && !flush[t].valid) events[EV_PEND_ONLY]++;
      if (flush_pend[t] && model.trap_candidate(t)) events[EV_TRAP_HELD]++;
      trap_next[t] = 1'b0;
      park_next[t] = 1'b0;
      pend_next[t] = 1'b0;
      mispredict_next[t].delete();
    end
    if (fulls != 0) events[EV_FULL_FLUSH]++;
    if (mispredicts + fulls > 1) events[EV_FLUSH_TWO_THREADS]++;
    if (mispredicts != 0 && traps != 0) events[EV_FLUSH_TRAP_OTHER]++;

    for (int t = 0; t < NUM_THREADS; t++)
    if (flush[t].valid && !flush[t].full) begin
      int left[ROB_BANKS];
      bit some_empty;
      bit some_held;
      events[EV_MISPREDICT]++;
      for (int c = 0; c < COMMIT_WIDTH; c++)
      if (model.apply[c].valid && int'(model.apply[c].thread) == t) events[EV_MISPREDICT_APPLY_COMMIT]++;
      foreach (left[b]) left[b] = 0;
      for (int i = 0; i <= age(t, flush[t].seq); i++) left[int'(seq_t'(model.head[t] + seq_t'(i))) % ROB_BANKS]++;
      some_empty = 1'b0;
      some_held  = 1'b0;
      foreach (left[b]) begin
        if (left[b] == 0) some_empty = 1'b1;
        else some_held = 1'b1;
        // DR-01: a row this thread gave up lately is held by another thread
        for (int r = 0; r < ROB_ROWS && left[b] == 0; r++) begin
          int index;
          index = entry_index(r, b);
          if (model.entry[index].valid && model.entry[index].thread != t && freed_by[index] == t
              && freed_at[index] >= cycle - 64) begin
            events[EV_DR01]++;
            break;
          end
        end
      end
      if (some_empty && some_held) events[EV_RESTORE_EMPTY_CHAIN]++;
    end
  endfunction

  function automatic void check_outputs(logic [NUM_THREADS-1:0] pend);
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit_t want;
      commit_t got;
      string text;
      want = model.apply[c];
      got  = commit[c];
      text = "";
      if (got.valid !== want.valid) begin
        text = $sformatf(" valid %b, %b expected", got.valid, want.valid);
        if (want.valid) text = {text, $sformatf(" (thread %0d seq %0d)", want.thread, want.seq)};
        else text = {text, $sformatf(" (got thread %0d seq %0d)", got.thread, got.seq)};
      end else if (want.valid) begin
        if (got.thread !== want.thread) text = {text, $sformatf(" thread %0d/%0d", got.thread, want.thread)};
        if (got.seq !== want.seq) text = {text, $sformatf(" seq %0d/%0d", got.seq, want.seq)};
        if (got.rob !== want.rob) text = {text, $sformatf(" rob %0d/%0d", got.rob, want.rob)};
        if (got.ftag !== want.ftag) text = {text, " ftag"};
        if (got.is_load !== want.is_load) text = {text, " is_load"};
        if (got.is_store !== want.is_store) text = {text, " is_store"};
        if (got.dst_valid !== want.dst_valid) text = {text, $sformatf(" dst_valid %b/%b", got.dst_valid, want.dst_valid)};
        else if (want.dst_valid) begin
          if (got.dst_fp !== want.dst_fp) text = {text, " dst_fp"};
          if (got.dst_areg !== want.dst_areg) text = {text, " dst_areg"};
          if (got.dst_preg !== want.dst_preg) text = {text, $sformatf(" dst_preg %0d/%0d", got.dst_preg, want.dst_preg)};
          if (got.old_preg !== want.old_preg) text = {text, $sformatf(" old_preg %0d/%0d", got.old_preg, want.old_preg)};
        end
      end
      expect_true(text == "", $sformatf("commit slot %0d:%s", c, text));
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      trap_req_t want;
      bit valid;
      valid = model.live(t) != 0;
      expect_true(head_valid[t] === valid, $sformatf("thread %0d head valid %b, %b expected", t, head_valid[t], valid));
      expect_true(head_seq[t] === model.head[t], $sformatf(
                  "thread %0d head seq %0d, %0d expected", t, head_seq[t], model.head[t]));
      if (valid)
        expect_true(head_ftag[t] === model.head_ftag(t), $sformatf(
                    "thread %0d head ftag %h, %h expected", t, head_ftag[t], model.head_ftag(t)));
      expect_true(head_missed[t] === model.head_missed(t), $sformatf(
                  "thread %0d head missed %b, %b expected", t, head_missed[t], model.head_missed(t)));
      if (model.head_missed(t)) events[EV_HEAD_MISSED]++;

      want = model.trap_of(t, pend[t]);
      expect_true(trap_req[t].valid === want.valid, $sformatf(
                  "thread %0d trap request %b, %b expected (head seq %0d)", t, trap_req[t].valid, want.valid,
                  model.head[t]));
      if (trap_req[t].valid === 1'b1 && want.valid)
        expect_true(trap_req[t].seq === want.seq && trap_req[t].ftag === want.ftag && trap_req[t].cause === want.cause,
                    $sformatf("thread %0d trap request seq %0d ftag %h cause %0d, %0d %h %0d expected", t,
                              trap_req[t].seq, trap_req[t].ftag, trap_req[t].cause, want.seq, want.ftag,
                              want.cause));
      if (want.valid) begin
        events[EV_TRAP]++;
        if (dec_exc_entry[model.entry_of(t, model.head[t])]) events[EV_DECODE_EXC_TRAP]++;
        trap_next[t] = 1'b1;
      end
    end
  endfunction

  task automatic run_cycle();
    logic [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0] offer_valid_seen;
    logic [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0] offer_row_seen;
    logic [NUM_THREADS-1:0] pend;
    ds_slot_t [RENAME_WIDTH-1:0] ds_now;
    pick_t picks[$];
    int first;
    int eligible;
    int owner_before[ROB_ENTRIES];
    string text;
    cycle++;
    rst_n = 1'b1;

    // offer, from flops
    offer_valid_seen = pre_valid;
    offer_row_seen = pre_row;
    text = model.check_offer(offer_valid_seen, offer_row_seen);
    expect_true(text == "", {"offer:", text});
    for (int b = 0; b < ROB_BANKS; b++) begin
      if (!model.offer_valid[b][0]) events[EV_OFFER_DRY]++;
      for (int k = 0; k < ROB_BANK_PRESELECT; k++)
      if (model.offer_valid[b][k] && model.freed_cycle[entry_index(model.offer_row[b][k], b)] == cycle - 1)
        events[EV_OFFER_REFILL]++;
    end

    recovery();
    pend = flush_pend;

    // decide stage as the model sees it
    model.decide(pend, picks, first, eligible);
    if (picks.size() == COMMIT_WIDTH && picks[0].thread == picks[COMMIT_WIDTH-1].thread)
      events[EV_COMMIT_FOUR_ONE]++;
    if (picks.size() != 0 && picks[0].thread != picks[picks.size()-1].thread) begin
      int second;
      int taken;
      events[EV_COMMIT_TWO_THREADS]++;
      second = picks[picks.size()-1].thread;
      taken = 0;
      foreach (picks[i]) if (picks[i].thread == second) taken++;
      if (model.ready_prefix(second) > taken) events[EV_COMMIT_SECOND_CUT]++;
    end
    if (eligible > 2) events[EV_COMMIT_THIRD_WAITS]++;

    build_group(pend, picks);
    seq_next = '0;
    for (int t = 0; t < NUM_THREADS; t++) seq_next[t] = model.next[t];

    // dispatch stage, where a slot of a thread flushed now may or may not be shown
    ds_now = stage_ds;
    for (int i = 0; i < RENAME_WIDTH; i++)
    if (ds_now[i].valid) begin
      int t;
      t = int'(ds_now[i].thread);
      if (flush[t].valid) begin
        if (rng.chance(50)) begin
          ds_now[i].valid = 1'b0;
        end else begin
          events[EV_DS_IN_FLUSH]++;
          dec_exc_entry[ds_now[i].rob] = ds_now[i].exc;
        end
      end else begin
        dispatch(ds_now[i]);
      end
    end
    ds = ds_now;

    execute(flush);

    #1;
    expect_true(pre_valid === offer_valid_seen && pre_row === offer_row_seen,
                "offer changed with the inputs of its own cycle");
    check_outputs(pend);

    // park and blocked commits for the next cycle
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!plan_active && park_hold[t] < cycle && rng.chance(knobs.park_pct)) begin
        park_next[t] = 1'b1;
        park_hold[t] = cycle + 1 + rng.below(40);
      end
      if (!plan_active && rng.chance(knobs.pend_pct)) pend_next[t] = 1'b1;
    end

    commits += picks.size();
    for (int i = 0; i < ROB_ENTRIES; i++) owner_before[i] = model.entry[i].valid ? model.entry[i].thread : -1;

    model.update(cycle, pend, flush, r1, ds, cmp_valid, cmp, late_valid, late, miss);
    for (int i = 0; i < ROB_ENTRIES; i++)
    if (model.freed_cycle[i] == cycle && owner_before[i] >= 0) begin
      freed_by[i] = owner_before[i];
      freed_at[i] = cycle;
    end

    // what the flush removes from the testbench's own pipeline and pools
    for (int i = ops.size() - 1; i >= 0; i--)
    for (int t = 0; t < NUM_THREADS; t++)
    if (killed_by(flush[t], t, ops[i].thread, ops[i].seq)) begin
      ops.delete(i);
      break;
    end
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      int t;
      t = ckpt_owner[k];
      if (!ckpt_live[k] || !flush[t].valid) continue;
      if (flush[t].full || ckpt_seq[k] == flush[t].seq || seq_younger(ckpt_seq[k], flush[t].seq)) begin
        ckpt_live[k]  = 1'b0;
        ckpt_freed[k] = cycle;
      end
    end
    stage_ds = stage_r2;
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      if (stage_ds[i].valid && flush[int'(stage_ds[i].thread)].valid) stage_ds[i].valid = 1'b0;
      stage_r2[i] = r1[i].valid ? ds_of(r1[i]) : '0;
    end
  endtask

  bit engine_on;
  always @(negedge clk) if (engine_on) run_cycle();

  task automatic step();
    @(negedge clk);
    #2;
  endtask

  function automatic int live_total();
    int n;
    n = 0;
    for (int t = 0; t < NUM_THREADS; t++) n += model.live(t);
    return n;
  endfunction

  task automatic apply_reset(int length);
    engine_on = 1'b0;
    if (live_total() != 0) events[EV_RESET_TRAFFIC]++;
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      if (i != 0) begin
        for (int c = 0; c < COMMIT_WIDTH; c++)
        expect_true(commit[c].valid === 1'b0, $sformatf("commit slot %0d valid in reset cycle %0d", c, i));
      end
      cycle++;
      rst_n = 1'b0;
      r1 = '0;
      ds = '0;
      cmp_valid = '0;
      cmp = '0;
      late_valid = '0;
      late = '0;
      miss = '0;
      flush = '0;
      flush_pend = '0;
      seq_next = '0;
      if (noisy_reset) begin
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          r1[s] = r1_slot_t'({rng.next(), rng.next(), rng.next(), rng.next()});
          ds[s] = ds_slot_t'({rng.next(), rng.next(), rng.next(), rng.next()});
        end
        cmp_valid = NUM_PORTS'(rng.next());
        for (int p = 0; p < NUM_PORTS; p++) cmp[p] = complete_t'(rng.next());
        late_valid = NUM_LATE'(rng.next());
        for (int k = 0; k < NUM_LATE; k++) late[k] = late_t'(rng.next());
        for (int l = 0; l < NUM_LOAD_PORTS; l++) miss[l] = miss_mark_t'(rng.next());
        for (int t = 0; t < NUM_THREADS; t++) begin
          flush[t] = flush_ctl_t'(rng.next());
          seq_next[t] = seq_t'(rng.next());
        end
        flush_pend = NUM_THREADS'(rng.next());
      end
    end
    model.reset();
    ops.delete();
    stage_r2 = '0;
    stage_ds = '0;
    for (int i = 0; i < ROB_ENTRIES; i++) begin
      dec_exc_entry[i] = 1'b0;
      freed_by[i] = -1;
      freed_at[i] = -100;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      trap_next[t] = 1'b0;
      park_next[t] = 1'b0;
      pend_next[t] = 1'b0;
      mispredict_next[t].delete();
      park_hold[t] = -1;
    end
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      ckpt_live[k]  = 1'b0;
      ckpt_freed[k] = -10;
    end
    reset_end = cycle + 1;
    #2;
    engine_on = 1'b1;
  endtask

  // directed helpers

  task automatic plan_group(int t, kind_e kinds[$]);
    plan_active = 1'b1;
    if (plan_threads.size() == 0 || plan_threads[plan_threads.size()-1] != t) plan_threads.push_back(t);
    foreach (kinds[i]) plan_uops[t].push_back(kinds[i]);
  endtask

  // run until every planned micro-op is renamed and dispatched
  task automatic settle();
    for (int i = 0; i < 400; i++) begin
      bit left;
      left = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) if (plan_uops[t].size() != 0) left = 1'b1;
      if (!left) break;
      step();
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_true(plan_uops[t].size() == 0, $sformatf("thread %0d: planned group was not renamed", t));
      plan_uops[t].delete();
    end
    plan_threads.delete();
    repeat (3) step();
  endtask

  function automatic int find_op(int t, seq_t seq);
    foreach (ops[i]) if (ops[i].thread == t && ops[i].seq == seq) return i;
    return -1;
  endfunction

  // the micro-op completes in the next cycle
  function automatic void release_op(int t, int seq, bit exc = 1'b0, bit mispredict = 1'b0, bit will_miss = 1'b0);
    int i;
    i = find_op(t, seq_t'(seq));
    expect_true(i >= 0, $sformatf("thread %0d seq %0d is not waiting to complete", t, seq));
    if (i < 0) return;
    ops[i].due = cycle + 1;
    ops[i].exc = exc;
    ops[i].mispredict = mispredict;
    ops[i].will_miss = will_miss;
  endfunction

  function automatic void release_range(int t, int from, int to);
    for (int s = from; s <= to; s++) release_op(t, s);
  endfunction

  function automatic void release_all();
    foreach (ops[i])
    if (ops[i].due == NEVER) begin
      ops[i].due = cycle + 1;
      ops[i].mispredict = 1'b0;
    end
  endfunction

  task automatic drain();
    int i;
    no_groups = 1'b1;
    plan_active = 1'b0;
    plan_threads.delete();
    for (int t = 0; t < NUM_THREADS; t++) plan_uops[t].delete();
    hold_new = 1'b0;
    release_all();
    for (i = 0; i < DRAIN_LIMIT && (live_total() != 0 || ops.size() != 0); i++) step();
    repeat (3) step();
    expect_true(live_total() == 0, $sformatf("%0d micro-ops left after draining", live_total()));
    no_groups = 1'b0;
  endtask

  task automatic start_directed(string name);
    knobs_t quiet;
    quiet = '{default: 0};
    quiet.lat_max = 1;
    quiet.slow_max = 1;
    quiet.fill_max = 1;
    knobs = quiet;
    begin_test(name);
    apply_reset(1 + rng.below(2));
    plan_active = 1'b1;
    hold_new = 1'b1;
    any_port = 1'b1;
  endtask

  task automatic finish_directed();
    any_port = 1'b0;
    drain();
    end_test();
  endtask

  task automatic plan_repeat(int t, kind_e kind, int count);
    kind_e kinds[$];
    repeat (count) kinds.push_back(kind);
    plan_group(t, kinds);
  endtask

  // the last entry of a chain commits in the cycle a new entry is appended to it
  task automatic directed_append_on_commit();
    start_directed("append_on_commit");
    plan_repeat(0, KIND_ALU, 1);
    settle();
    release_op(0, 0);
    step();
    plan_repeat(0, KIND_ALU, 4);
    step();
    expect_true(plan_uops[0].size() == 0, "the group beside the commit was not renamed");
    expect_event(EV_APPEND_ON_LAST_COMMIT);
    finish_directed();
  endtask

  // DR-01: older micro-ops commit, another thread takes their rows, then the branch mispredicts
  task automatic directed_dr01(bit commit_in_flush);
    int other;
    int branch;
    int taken;
    other  = NUM_THREADS - 1;
    branch = ROB_ENTRIES >= 32 ? 20 : 8;
    taken  = ROB_ENTRIES >= 32 ? 12 : 6;
    start_directed(commit_in_flush ? "dr01_commit_in_flush" : "dr01");
    plan_repeat(0, KIND_ALU, branch);
    plan_repeat(0, KIND_BRANCH, 1);
    plan_repeat(0, KIND_ALU, 7);
    settle();
    if (commit_in_flush) begin
      release_range(0, 0, branch - 5);
      repeat (8) step();
      release_range(0, branch - 4, branch - 1);
      step();
      release_op(0, branch, 1'b0, 1'b1);
      step();
    end else begin
      release_range(0, 0, branch - 1);
      repeat (8) step();
      plan_repeat(other, KIND_ALU, taken);
      settle();
      release_op(0, branch, 1'b0, 1'b1);
      step();
    end
    step();
    expect_event(EV_MISPREDICT);
    if (commit_in_flush) expect_event(EV_MISPREDICT_APPLY_COMMIT);
    else expect_event(EV_DR01);
    plan_repeat(0, KIND_ALU, 8);
    settle();
    finish_directed();
  endtask

  // a restore that leaves some chains empty and others not
  task automatic directed_restore_partial();
    start_directed("restore_partial");
    plan_repeat(0, KIND_ALU, 1);
    plan_repeat(0, KIND_BRANCH, 1);
    plan_repeat(0, KIND_ALU, 5);
    settle();
    release_op(0, 1, 1'b0, 1'b1);
    repeat (2) step();
    expect_event(EV_RESTORE_EMPTY_CHAIN);
    plan_repeat(0, KIND_ALU, 6);
    settle();
    release_op(0, 0);
    repeat (2) step();
    finish_directed();
  endtask

  // every thread becomes ready at once, so the round robin and the second share decide
  task automatic directed_commit_order();
    start_directed("commit_order");
    for (int t = 0; t < NUM_THREADS; t++) plan_repeat(t, KIND_ALU, 3);
    settle();
    foreach (ops[i]) ops[i].due = cycle + 1;
    repeat (6) step();
    for (int t = 0; t < NUM_THREADS; t++) plan_repeat(t, KIND_ALU, 4);
    settle();
    foreach (ops[i]) ops[i].due = cycle + 1;
    repeat (8) step();
    expect_event(EV_COMMIT_TWO_THREADS);
    expect_event(EV_COMMIT_SECOND_CUT);
    expect_event(EV_COMMIT_FOUR_ONE);
    if (NUM_THREADS > 2) expect_event(EV_COMMIT_THIRD_WAITS);
    finish_directed();
  endtask

  // a completed exception at the head, behind an older micro-op that completes last
  task automatic directed_trap();
    start_directed("trap_head");
    plan_repeat(0, KIND_ALU, 3);
    plan_repeat(0, KIND_DEC_EXC, 1);
    plan_repeat(0, KIND_ALU, 1);
    settle();
    release_op(0, 1, 1'b1);
    release_op(0, 2);
    repeat (3) step();
    release_op(0, 0);
    repeat (6) step();
    plan_repeat(0, KIND_ALU, 1);
    plan_repeat(0, KIND_DEC_EXC, 1);
    plan_repeat(0, KIND_ALU, 2);
    settle();
    release_op(0, int'(model.head[0]));
    repeat (6) step();
    expect_event(EV_TRAP);
    expect_event(EV_TRAP_HELD);
    expect_event(EV_DECODE_EXC_TRAP);
    finish_directed();
  endtask

  // a mispredict with older commits applied in its flush cycle, and a trap of another thread beside it
  task automatic directed_mispredict_commit_trap();
    int other;
    other = NUM_THREADS - 1;
    start_directed("mispredict_commit_trap");
    plan_repeat(0, KIND_ALU, 4);
    plan_repeat(0, KIND_BRANCH, 1);
    plan_repeat(0, KIND_ALU, 3);
    settle();
    plan_repeat(other, KIND_ALU, 2);
    settle();
    release_op(other, 0);
    repeat (4) step();
    release_range(0, 0, 3);
    release_op(other, 1, 1'b1);
    step();
    release_op(0, 4, 1'b0, 1'b1);
    repeat (3) step();
    expect_event(EV_MISPREDICT_APPLY_COMMIT);
    expect_event(EV_FLUSH_TRAP_OTHER);
    finish_directed();
  endtask

  // one thread fills every row, then a freed row is offered again and claimed before its commit is applied
  task automatic directed_bank_full();
    start_directed("bank_full");
    plan_repeat(0, KIND_ALU, ROB_ENTRIES);
    settle();
    expect_true(model.live(0) == ROB_ENTRIES, $sformatf("%0d of %0d entries taken", model.live(0), ROB_ENTRIES));
    plan_repeat(0, KIND_ALU, 4);
    repeat (3) step();
    release_op(0, 0);
    repeat (4) step();
    release_range(0, 1, 6);
    repeat (6) step();
    expect_event(EV_OFFER_DRY);
    expect_event(EV_OFFER_REFILL);
    expect_event(EV_REUSE_BEFORE_APPLY);
    finish_directed();
  endtask

  // a missed load at the head until its fill
  task automatic directed_head_missed();
    start_directed("head_missed");
    plan_repeat(0, KIND_LOAD, 1);
    plan_repeat(0, KIND_ALU, 3);
    settle();
    knobs.fill_max = 1;
    release_op(0, 0, 1'b0, 1'b0, 1'b1);
    release_range(0, 1, 3);
    step();
    begin
      int i;
      i = find_op(0, 0);
      if (i >= 0) ops[i].fill_due = cycle + 30;
    end
    repeat (40) step();
    expect_event(EV_MISS_MARK);
    expect_event(EV_HEAD_MISSED);
    expect_event(EV_FILL);
    finish_directed();
  endtask

  // four checkpoints in one group, restored youngest first
  task automatic directed_four_ckpt();
    start_directed("four_ckpt");
    plan_repeat(0, KIND_BRANCH, 4);
    plan_repeat(0, KIND_ALU, 4);
    settle();
    release_op(0, 3, 1'b0, 1'b1);
    repeat (2) step();
    plan_repeat(0, KIND_ALU, 3);
    settle();
    release_op(0, 1, 1'b0, 1'b1);
    repeat (2) step();
    plan_repeat(0, KIND_ALU, 5);
    settle();
    release_op(0, 0, 1'b0, 1'b1);
    repeat (4) step();
    expect_event(EV_CKPT_FOUR);
    expect_event(EV_RESTORE_EMPTY_CHAIN);
    finish_directed();
  endtask

  // resets in traffic, each followed by a group in the first cycle after it
  task automatic directed_reset(bit noisy);
    knobs_t busy;
    begin_test(noisy ? "reset_active_inputs" : "reset_idle_inputs");
    busy = '{group_pct: 90, two_thread_pct: 50, branch_pct: 10, mispredict_pct: 20, load_pct: 20, miss_pct: 20,
             dec_exc_pct: 2, cmp_exc_pct: 2, park_pct: 0, pend_pct: 1, stray_pct: 5, lat_max: 6, slow_pct: 5,
             slow_max: 60, fill_max: 40, reset_period: 0};
    knobs = busy;
    for (int i = 0; i < 4; i++) begin
      plan_active = 1'b0;
      hold_new = 1'b0;
      repeat (150 + rng.below(150)) step();
      noisy_reset = noisy;
      apply_reset(1 + rng.below(3));
      noisy_reset = 1'b0;
      repeat (100) step();
    end
    drain();
    expect_event(EV_RESET_TRAFFIC);
    expect_event(EV_CLAIM_AFTER_RESET);
    end_test();
  endtask

  task automatic random_phase(string name, knobs_t phase_knobs, int cycles);
    begin_test(name);
    knobs = phase_knobs;
    plan_active = 1'b0;
    hold_new = 1'b0;
    any_port = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      if (knobs.reset_period != 0 && i != 0 && rng.below(knobs.reset_period) == 0) apply_reset(1 + rng.below(2));
      step();
    end
    drain();
    end_test();
  endtask

  initial begin
    knobs_t base;
    knobs_t phase;
    string only;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    if (!$value$plusargs("test=%s", only)) only = "";
    rng = new(longint'(seed));
    model = new();
    cycle = 0;
    commits = 0;
    reports = 0;
    total_checks = 0;
    total_errors = 0;
    plan_active = 1'b0;
    hold_new = 1'b0;
    any_port = 1'b0;
    no_groups = 1'b0;
    noisy_reset = 1'b0;
    foreach (events[i]) events[i] = 0;
    engine_on = 1'b0;
    rst_n = 1'b0;
    r1 = '0;
    ds = '0;
    cmp_valid = '0;
    cmp = '0;
    late_valid = '0;
    late = '0;
    miss = '0;
    flush = '0;
    flush_pend = '0;
    seq_next = '0;
    apply_reset(2);

    if (only == "" || only == "directed") begin
      directed_append_on_commit();
      directed_dr01(1'b0);
      directed_dr01(1'b1);
      directed_restore_partial();
      directed_commit_order();
      directed_trap();
      directed_mispredict_commit_trap();
      directed_bank_full();
      directed_head_missed();
      directed_four_ckpt();
      directed_reset(1'b0);
      directed_reset(1'b1);
    end

    base = '{group_pct: 70, two_thread_pct: 50, branch_pct: 15, mispredict_pct: 15, load_pct: 25, miss_pct: 15,
             dec_exc_pct: 1, cmp_exc_pct: 1, park_pct: 0, pend_pct: 1, stray_pct: 5, lat_max: 8, slow_pct: 5,
             slow_max: 80, fill_max: 60, reset_period: 0};
    if (only == "" || only == "random") begin
      random_phase("random_mixed", base, 4000 * scale);

      phase = base;
      phase.mispredict_pct = 40;
      phase.branch_pct = 30;
      phase.park_pct = 1;
      phase.cmp_exc_pct = 3;
      phase.dec_exc_pct = 3;
      phase.pend_pct = 3;
      random_phase("random_recovery", phase, 4000 * scale);

      phase = base;
      phase.group_pct = 95;
      phase.slow_pct = 20;
      phase.slow_max = 200;
      phase.miss_pct = 40;
      phase.fill_max = 150;
      random_phase("random_full_window", phase, 4000 * scale);

      phase = base;
      phase.stray_pct = 40;
      phase.mispredict_pct = 25;
      phase.park_pct = 1;
      phase.reset_period = 600;
      random_phase("random_stray_reset", phase, 3000 * scale);
    end

    // every event kind must have been reached, or the run says nothing about it
    begin_test("events");
    if (only == "") for (int i = 0; i < EV_COUNT; i++) begin
      event_e kind;
      kind = event_e'(i);
      // a third eligible thread needs more than two threads
      if (kind == EV_COMMIT_THIRD_WAITS && NUM_THREADS < 3) continue;
      expect_true(events[i] != 0, $sformatf("event %s never reached", kind.name()));
    end
    end_test();

    $display("gw_rob_tb seed %0d, %0d threads, %0d entries", seed, NUM_THREADS, ROB_ENTRIES);
    foreach (summary[i]) $display("  %s", summary[i]);
    for (int i = 0; i < EV_COUNT; i++) begin
      event_e kind;
      kind = event_e'(i);
      $display("  event %s %0d", kind.name(), events[i]);
    end
    $display("total %0d cycles, %0d commits, %0d checks, %0d errors", cycle, commits, total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "gw_rob_tb FAILED");
    $display("gw_rob_tb PASSED");
    $finish;
  end

endmodule
