module gw_rename_tb;
  import gw_pkg::*;
  import gw_rename_ref_pkg::*;

  localparam int MAX_REPORTS = 20;
  localparam int RESOLVE_DELAY = 4;
  localparam int COMMIT_DELAY = 4;
  localparam int SEQ_WINDOW = 2 ** (SEQ_W - 1) - 2 * RENAME_WIDTH;
  localparam int PROBE_UOPS = (2 * ARCH_REGS - 1 + NUM_SRCS - 1) / NUM_SRCS;
  localparam int NO_CKPT = -1;

  // coverage points
  typedef enum int {
    COV_GROUP,
    COV_MIXED_GROUP,
    COV_INTRA_BYPASS,
    COV_R2_BYPASS,
    COV_RESTORE,
    COV_NESTED_RESTORE,
    COV_YOUNGER_RESOLVED,
    COV_DUAL_RESTORE,
    COV_RESTORE_COMMIT,
    COV_FULL_FLUSH,
    COV_FULL_COMMIT,
    COV_KILL_R2,
    COV_KILL_DS,
    COV_RENAME_AFTER_FLUSH,
    COV_CKPT_FULL,
    COV_CKPT_REFUSED,
    COV_CKPT_REUSE,
    COV_REG_REUSE,
    COV_INT_DRY,
    COV_FP_DRY,
    COV_INT_LOW,
    COV_POOL_RACE,
    COV_EXC_SLOT,
    COV_RESET_GROUP,
    COV_COUNT
  } cov_e;

  typedef struct {
    int group_pct;
    int two_thread_pct;
    int dst_pct;
    int fp_pct;
    int branch_pct;
    int exc_pct;
    int narrow_pct;
    int commit_pct;
    int resolve_pct;
    int restore_pct;
    int full_pct;
    int reset_period;
  } knobs_t;

  typedef struct {
    r1_slot_t slot;
    ds_slot_t ds;
    longint   cycle;
    longint   age;
  } uop_t;

  logic                                              clk;
  logic                                              rst_n;
  r1_slot_t   [      RENAME_WIDTH-1:0]               r1;
  ds_slot_t   [      RENAME_WIDTH-1:0]               ds;
  commit_t    [      COMMIT_WIDTH-1:0]               commit;
  flush_ctl_t [       NUM_THREADS-1:0]               flush;
  restore_t   [RESTORES_PER_CYCLE-1:0]               restore;
  logic       [       NUM_THREADS-1:0][SLOT_CNT_W:0] ds_kill;
  logic       [         INT_PREGS-1:0]               int_mapped;
  logic       [          FP_PREGS-1:0]               fp_mapped;
  logic       [         INT_PREGS-1:0]               int_free;
  logic       [          FP_PREGS-1:0]               fp_free;
  logic       [      RENAME_WIDTH-1:0]               int_pre_valid;
  preg_t      [      RENAME_WIDTH-1:0]               int_pre;
  logic       [      RENAME_WIDTH-1:0]               fp_pre_valid;
  preg_t      [      RENAME_WIDTH-1:0]               fp_pre;
  logic       [   NUM_CHECKPOINTS-1:0]               ckpt_valid;
  thread_t    [   NUM_CHECKPOINTS-1:0]               ckpt_owner;

  gw_freelist u_freelist (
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

  gw_rat u_rat (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_r1        (r1),
      .o_ds        (ds),
      .i_commit    (commit),
      .i_flush     (flush),
      .i_restore   (restore),
      .o_ds_kill   (ds_kill),
      .o_int_mapped(int_mapped),
      .o_fp_mapped (fp_mapped)
  );

  // gw_acct on its own, for the checkpoint allocation tests
  logic       [NUM_THREADS-1:0][RENAME_WIDTH-1:0]                             acct_head_valid;
  dec_uop_t   [NUM_THREADS-1:0][RENAME_WIDTH-1:0]                             acct_head_uop;
  thread_t    [NUM_THREADS-1:0]                                               acct_prio;
  logic       [NUM_THREADS-1:0]                                               acct_eligible;
  logic       [NUM_THREADS-1:0][  SLOT_CNT_W-1:0]                             acct_take;
  r1_slot_t   [RENAME_WIDTH-1:0]                                              acct_r1;
  logic       [RENAME_WIDTH-1:0]                                              acct_int_pre_valid;
  preg_t      [RENAME_WIDTH-1:0]                                              acct_int_pre;
  logic       [   ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0]                      acct_rob_pre_valid;
  logic       [   ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0]       acct_rob_pre_row;
  cap_t       [NUM_THREADS-1:0][     NUM_RES-1:0]                             acct_cap;
  cap_t       [    NUM_RES-1:0]                                               acct_miss_cap;
  csr_cfg_t                                                                   acct_cfg;
  logic       [NUM_THREADS-1:0]                                               acct_park;
  commit_t    [COMMIT_WIDTH-1:0]                                              acct_commit;
  logic       [NUM_THREADS-1:0][ SCHED_CNT_W-1:0]                             acct_sched_release;
  logic       [NUM_RESOLVE-1:0]                                               acct_resolve_valid;
  resolve_t   [NUM_RESOLVE-1:0]                                               acct_resolve;
  flush_ctl_t [NUM_THREADS-1:0]                                               acct_flush;
  logic       [NUM_CHECKPOINTS-1:0]                                           acct_ckpt_valid;
  thread_t    [NUM_CHECKPOINTS-1:0]                                           acct_ckpt_owner;
  seq_t       [NUM_CHECKPOINTS-1:0]                                           acct_ckpt_seq;
  ftag_t      [NUM_CHECKPOINTS-1:0]                                           acct_ckpt_ftag;
  seq_t       [NUM_THREADS-1:0]                                               acct_seq_next;
  logic       [NUM_THREADS-1:0][     NUM_RES-1:0][OCC_W-1:0]                  acct_occ;
  logic       [NUM_THREADS-1:0]                                               acct_empty;
  logic       [NUM_THREADS-1:0]                                               acct_cap_fail;
  logic       [NUM_THREADS-1:0][  NUM_STALLS-1:0]                             acct_stall;

  gw_acct u_acct (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_head_valid       (acct_head_valid),
      .i_head_uop         (acct_head_uop),
      .i_prio_order       (acct_prio),
      .i_eligible         (acct_eligible),
      .o_take             (acct_take),
      .o_r1               (acct_r1),
      .i_int_pre_valid    (acct_int_pre_valid),
      .i_int_pre          (acct_int_pre),
      .i_fp_pre_valid     (acct_int_pre_valid),
      .i_fp_pre           (acct_int_pre),
      .i_rob_pre_valid    (acct_rob_pre_valid),
      .i_rob_pre_row      (acct_rob_pre_row),
      .i_cap              (acct_cap),
      .i_miss_cap         (acct_miss_cap),
      .i_cfg              (acct_cfg),
      .i_head_missed      ('0),
      .i_park_active      (acct_park),
      .i_commit           (acct_commit),
      .i_sched_release    (acct_sched_release),
      .i_sched_kill       ('0),
      .i_ds_kill          ('0),
      .i_st_release_valid (1'b0),
      .i_st_release_thread('0),
      .i_st_release_count ('0),
      .i_resolve_valid    (acct_resolve_valid),
      .i_resolve          (acct_resolve),
      .i_flush            (acct_flush),
      .o_ckpt_valid       (acct_ckpt_valid),
      .o_ckpt_owner       (acct_ckpt_owner),
      .o_ckpt_seq         (acct_ckpt_seq),
      .o_ckpt_ftag        (acct_ckpt_ftag),
      .o_seq_next         (acct_seq_next),
      .o_occ              (acct_occ),
      .o_thread_empty     (acct_empty),
      .o_cap_fail         (acct_cap_fail),
      .o_stall            (acct_stall)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rename_model model;
  rename_random rng;
  knobs_t knobs;
  int seed;
  int scale;

  // testbench state
  longint cycle;
  longint age_next;
  longint reset_cycle;
  uop_t flight[NUM_THREADS][$];
  seq_t seq_next[NUM_THREADS];
  longint ckpt_cycle[NUM_CHECKPOINTS];
  longint ckpt_freed[NUM_CHECKPOINTS];
  longint int_restored[INT_PREGS];
  bit younger_resolved[NUM_CHECKPOINTS];
  int probe_left[NUM_THREADS];
  longint last_flush[NUM_THREADS];
  ds_slot_t [RENAME_WIDTH-1:0] model_r2;
  ds_slot_t [RENAME_WIDTH-1:0] model_ds;
  commit_t [COMMIT_WIDTH-1:0] commit_next;

  // events of the current cycle
  bit full_now[NUM_THREADS];
  int restore_now[NUM_THREADS];
  bit resolve_now[NUM_CHECKPOINTS];
  logic [NUM_THREADS-1:0][SLOT_CNT_W:0] kill_seen;

  // directed plan for the next cycle
  bit plan_active;
  dec_uop_t plan_uops[NUM_THREADS][$];
  int plan_threads[$];
  int plan_restore[NUM_THREADS];
  bit plan_full[NUM_THREADS];
  int plan_resolve[$];
  int plan_commits;

  // results
  string test_name;
  int test_checks;
  int test_errors;
  longint test_start;
  int total_checks;
  int total_errors;
  int reports;
  string summary[$];
  longint coverage[COV_COUNT];

  // reporting

  function automatic void fail(string message);
    test_errors++;
    total_errors++;
    if (reports < MAX_REPORTS)
      $display("ERROR seed %0d cycle %0d test %s: %s", seed, cycle, test_name, message);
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

  function automatic string int_set_diff(int_set_t got, int_set_t want);
    string text;
    int shown;
    text  = "";
    shown = 0;
    for (int p = 0; p < INT_PREGS && shown < 8; p++)
    if (got[p] !== want[p]) begin
      text = {text, $sformatf(" p%0d:%b/%b", p, got[p], want[p])};
      shown++;
    end
    return text;
  endfunction

  function automatic string fp_set_diff(fp_set_t got, fp_set_t want);
    string text;
    int shown;
    text  = "";
    shown = 0;
    for (int p = 0; p < FP_PREGS && shown < 8; p++)
    if (got[p] !== want[p]) begin
      text = {text, $sformatf(" f%0d:%b/%b", p, got[p], want[p])};
      shown++;
    end
    return text;
  endfunction

  // fields the RAT must produce, seen against the model
  function automatic string ds_diff(ds_slot_t got, ds_slot_t want);
    string text;
    text = "";
    if (got.valid !== 1'b1) return " valid low";
    if (got.thread !== want.thread)
      text = {text, $sformatf(" thread %0d/%0d", got.thread, want.thread)};
    if (got.seq !== want.seq) text = {text, $sformatf(" seq %0d/%0d", got.seq, want.seq)};
    if (got.rob !== want.rob) text = {text, " rob"};
    if (got.ftag !== want.ftag) text = {text, " ftag"};
    if (got.uop_class !== want.uop_class) text = {text, " class"};
    if (!want.exc)
      for (int s = 0; s < NUM_SRCS; s++) begin
        if (got.src_valid[s] !== want.src_valid[s])
          text = {text, $sformatf(" src%0d_valid %b/%b", s, got.src_valid[s], want.src_valid[s])};
        else if (want.src_valid[s] && got.src_tag[s] !== want.src_tag[s])
          text = {
            text,
            $sformatf(
                " src%0d %0d:%0d/%0d:%0d",
                s,
                got.src_tag[s].fp,
                got.src_tag[s].preg,
                want.src_tag[s].fp,
                want.src_tag[s].preg
            )
          };
      end
    if (got.dst_valid !== want.dst_valid)
      text = {text, $sformatf(" dst_valid %b/%b", got.dst_valid, want.dst_valid)};
    else if (want.dst_valid) begin
      if (got.dst_areg !== want.dst_areg) text = {text, " dst_areg"};
      if (got.dst_tag !== want.dst_tag)
        text = {
          text,
          $sformatf(
              " dst %0d:%0d/%0d:%0d",
              got.dst_tag.fp,
              got.dst_tag.preg,
              want.dst_tag.fp,
              want.dst_tag.preg
          )
        };
      if (got.old_preg !== want.old_preg)
        text = {text, $sformatf(" old_preg %0d/%0d", got.old_preg, want.old_preg)};
    end
    if (got.is_load !== want.is_load) text = {text, " is_load"};
    if (got.is_store !== want.is_store) text = {text, " is_store"};
    if (got.needs_sched !== want.needs_sched) text = {text, " needs_sched"};
    if (got.takes_ckpt !== want.takes_ckpt) text = {text, " takes_ckpt"};
    else if (want.takes_ckpt && got.ckpt !== want.ckpt) text = {text, " ckpt"};
    if (got.exc !== want.exc) text = {text, " exc"};
    else if (want.exc && got.cause !== want.cause) text = {text, " cause"};
    if (got.payload !== want.payload) text = {text, " payload"};
    return text;
  endfunction

  // micro-op templates

  function automatic areg_t pick_areg();
    if (rng.chance(knobs.narrow_pct)) return areg_t'(rng.below(4));
    return areg_t'(rng.below(ARCH_REGS));
  endfunction

  function automatic dec_uop_t random_uop();
    dec_uop_t   uop;
    uop_class_e classes[8];
    classes = '{
        CLASS_ALU,
        CLASS_ALU,
        CLASS_MUL,
        CLASS_DIV,
        CLASS_LOAD,
        CLASS_STORE,
        CLASS_FPU,
        CLASS_FDIV
    };
    uop = '0;
    uop.ftag = ftag_t'(rng.next());
    uop.payload = PAYLOAD_W'(rng.next());
    uop.cause = CAUSE_W'(rng.next());
    if (rng.chance(knobs.branch_pct)) uop.uop_class = CLASS_BRANCH;
    else uop.uop_class = classes[rng.below(8)];
    for (int s = 0; s < NUM_SRCS; s++) begin
      uop.src[s].valid = rng.chance(70);
      uop.src[s].fp = rng.chance(knobs.fp_pct);
      uop.src[s].areg = pick_areg();
    end
    case (uop.uop_class)
      CLASS_STORE: uop.dst.valid = 1'b0;
      CLASS_BRANCH: uop.dst.valid = rng.chance(30);
      default: uop.dst.valid = rng.chance(knobs.dst_pct);
    endcase
    uop.dst.fp = (uop.uop_class == CLASS_FPU || uop.uop_class == CLASS_FDIV) ?
        !rng.chance(15) : (uop.uop_class != CLASS_BRANCH && rng.chance(knobs.fp_pct));
    uop.dst.areg = pick_areg();
    uop.ckpt = (uop.uop_class == CLASS_BRANCH) && rng.chance(90);
    uop.exc = rng.chance(knobs.exc_pct);
    return uop;
  endfunction

  function automatic dec_uop_t plain_uop(int dst, bit dst_fp, int src0, int src1);
    dec_uop_t uop;
    uop = '0;
    uop.ftag = ftag_t'(rng.next());
    uop.payload = PAYLOAD_W'(rng.next());
    uop.uop_class = dst_fp ? CLASS_FPU : CLASS_ALU;
    uop.dst.valid = dst >= 0;
    uop.dst.fp = dst_fp;
    uop.dst.areg = areg_t'(dst < 0 ? 0 : dst);
    uop.src[0].valid = src0 >= 0;
    uop.src[0].fp = dst_fp;
    uop.src[0].areg = areg_t'(src0 < 0 ? 0 : src0);
    uop.src[1].valid = src1 >= 0;
    uop.src[1].fp = dst_fp;
    uop.src[1].areg = areg_t'(src1 < 0 ? 0 : src1);
    return uop;
  endfunction

  function automatic dec_uop_t branch_uop(int src0);
    dec_uop_t uop;
    uop = plain_uop(-1, 1'b0, src0, -1);
    uop.uop_class = CLASS_BRANCH;
    uop.ckpt = 1'b1;
    return uop;
  endfunction

  function automatic dec_uop_t linked_branch_uop(int dst, int src0);
    dec_uop_t uop;
    uop = branch_uop(src0);
    uop.dst.valid = 1'b1;
    uop.dst.areg = areg_t'(dst);
    return uop;
  endfunction

  // reads every architectural register of both files, writes nothing
  function automatic dec_uop_t probe_uop(int index);
    dec_uop_t uop;
    uop = '0;
    uop.ftag = ftag_t'(rng.next());
    uop.uop_class = CLASS_ALU;
    for (int s = 0; s < NUM_SRCS; s++) begin
      int reg_index;
      reg_index = index * NUM_SRCS + s;
      if (reg_index < ARCH_REGS - 1) begin
        uop.src[s].valid = 1'b1;
        uop.src[s].areg  = areg_t'(reg_index + 1);
      end else if (reg_index < 2 * ARCH_REGS - 1) begin
        uop.src[s].valid = 1'b1;
        uop.src[s].fp = 1'b1;
        uop.src[s].areg = areg_t'(reg_index - (ARCH_REGS - 1));
      end
    end
    return uop;
  endfunction

  // cycle pieces

  function automatic int leading_valid(logic [RENAME_WIDTH-1:0] valid);
    int n;
    n = 0;
    while (n < RENAME_WIDTH && valid[n] === 1'b1) n++;
    return n;
  endfunction

  function automatic int flight_total();
    int n;
    n = 0;
    for (int t = 0; t < NUM_THREADS; t++) n += flight[t].size();
    return n;
  endfunction

  function automatic bit flushed(int t);
    return full_now[t] || restore_now[t] != NO_CKPT;
  endfunction

  function automatic bit ckpt_ready(int k, longint delay);
    return model.ckpt_live[k] && ckpt_cycle[k] <= cycle - delay;
  endfunction

  function automatic void choose_events();
    int restores;
    int order[$];
    for (int t = 0; t < NUM_THREADS; t++) begin
      full_now[t] = 1'b0;
      restore_now[t] = NO_CKPT;
      order.push_back(t);
    end
    for (int k = 0; k < NUM_CHECKPOINTS; k++) resolve_now[k] = 1'b0;

    if (plan_active) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        full_now[t] = plan_full[t];
        restore_now[t] = plan_restore[t];
      end
      foreach (plan_resolve[i]) resolve_now[plan_resolve[i]] = 1'b1;
      return;
    end

    order.shuffle();
    restores = 0;
    foreach (order[i]) begin
      int t;
      int candidates[$];
      t = order[i];
      if (flight[t].size() != 0 && flight[t][0].slot.uop.exc
          && flight[t][0].cycle <= cycle - RESOLVE_DELAY && rng.chance(
              50
          )) begin
        full_now[t] = 1'b1;
        continue;
      end
      if (rng.chance(knobs.full_pct)) begin
        full_now[t] = 1'b1;
        continue;
      end
      if (restores == RESTORES_PER_CYCLE || !rng.chance(knobs.restore_pct)) continue;
      for (int k = 0; k < NUM_CHECKPOINTS; k++)
      if (ckpt_ready(k, RESOLVE_DELAY) && int'(model.ckpt_owner[k]) == t) candidates.push_back(k);
      if (candidates.size() == 0) continue;
      restore_now[t] = candidates[rng.below(candidates.size())];
      restores++;
    end

    for (int k = 0; k < NUM_CHECKPOINTS; k++)
    if (ckpt_ready(k, RESOLVE_DELAY - 1) && !flushed(int'(model.ckpt_owner[k])))
      resolve_now[k] = rng.chance(knobs.resolve_pct);
  endfunction

  function automatic void check_state();
    int int_count;
    int fp_count;
    int_set_t seen_int;
    fp_set_t seen_fp;

    expect_true(int_free === model.free_int, {
                "int free vector:", int_set_diff(int_free, model.free_int)});
    expect_true(fp_free === model.free_fp, {"fp free vector:", fp_set_diff(fp_free, model.free_fp)
                });
    expect_true(int_mapped === model.mapped_int(), {
                "int committed mapping:", int_set_diff(int_mapped, model.mapped_int())});
    expect_true(fp_mapped === model.mapped_fp(), {
                "fp committed mapping:", fp_set_diff(fp_mapped, model.mapped_fp())});

    // pre-selected registers
    int_count = leading_valid(int_pre_valid);
    fp_count  = leading_valid(fp_pre_valid);
    expect_true(int_pre_valid === RENAME_WIDTH'((1 << int_count) - 1), $sformatf(
                "int pre-selected valid %b is not a prefix", int_pre_valid));
    expect_true(fp_pre_valid === RENAME_WIDTH'((1 << fp_count) - 1), $sformatf(
                "fp pre-selected valid %b is not a prefix", fp_pre_valid));
    seen_int = '0;
    seen_fp  = '0;
    for (int k = 0; k < int_count; k++) begin
      expect_true(
          int'(int_pre[k]) < INT_PREGS && int_pre[k] != preg_t'(ZERO_PREG)
                  && model.free_int[int_pre[k]] && !seen_int[int_pre[k]],
          $sformatf("int pre-selected %0d is p%0d, not free or repeated", k, int_pre[k]));
      if (int'(int_pre[k]) < INT_PREGS) seen_int[int_pre[k]] = 1'b1;
    end
    for (int k = 0; k < fp_count; k++) begin
      expect_true(int'(fp_pre[k]) < FP_PREGS && model.free_fp[fp_pre[k]] && !seen_fp[fp_pre[k]],
                  $sformatf("fp pre-selected %0d is f%0d, not free or repeated", k, fp_pre[k]));
      if (int'(fp_pre[k]) < FP_PREGS) seen_fp[fp_pre[k]] = 1'b1;
    end

    // dispatch stage
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      if (model_ds[i].valid && flushed(int'(model_ds[i].thread))) continue;
      if (!model_ds[i].valid) begin
        expect_true(ds[i].valid === 1'b0, $sformatf("ds slot %0d valid, none expected", i));
      end else begin
        string diff;
        diff = ds_diff(ds[i], model_ds[i]);
        expect_true(
            diff == "", $sformatf(
            "ds slot %0d thread %0d seq %0d:%s", i, model_ds[i].thread, model_ds[i].seq, diff));
      end
    end
  endfunction

  function automatic void fill_slot(ref r1_slot_t slot, input int t, input bit second,
                                    input dec_uop_t uop, input int int_used, input int fp_used,
                                    input int ckpt);
    slot = '0;
    slot.valid = 1'b1;
    slot.thread = thread_t'(t);
    slot.second = second;
    slot.seq = seq_next[t];
    slot.uop = uop;
    slot.int_dst = uop.dst.valid && !uop.dst.fp && uop.dst.areg != '0 && !uop.exc;
    slot.fp_dst = uop.dst.valid && uop.dst.fp && !uop.exc;
    slot.is_load = class_is_load(uop.uop_class) && !uop.exc;
    slot.is_store = class_is_store(uop.uop_class) && !uop.exc;
    slot.needs_sched = !uop.exc;
    slot.takes_ckpt = uop.ckpt && !uop.exc;
    slot.ckpt = slot.takes_ckpt ? ckpt_idx_t'(ckpt) : ckpt_idx_t'(rng.next());
    if (slot.int_dst) slot.preg = int_pre[int_used];
    else if (slot.fp_dst) slot.preg = fp_pre[fp_used];
    else slot.preg = int_pre[int_used<RENAME_WIDTH?int_used : RENAME_WIDTH-1];
    if (slot.int_dst) slot.offer = SLOT_IDX_W'(int_used);
    else if (slot.fp_dst) slot.offer = SLOT_IDX_W'(fp_used);
    else slot.offer = SLOT_IDX_W'(rng.below(RENAME_WIDTH));
    slot.rob = rob_idx_t'({ROB_ROW_W'(rng.below(ROB_ROWS)), seq_next[t][ROB_BANK_W-1:0]});
  endfunction

  // gw_acct's part: shares, pools and checkpoints
  function automatic void build_group(ref r1_slot_t [RENAME_WIDTH-1:0] group,
                                      ref ds_slot_t [RENAME_WIDTH-1:0] group_ds);
    int eligible[$];
    int threads[$];
    int shares[$];
    int free_ckpts[$];
    int int_avail;
    int fp_avail;
    int int_used;
    int fp_used;
    int ckpt_used;
    int slot_index;

    for (int i = 0; i < RENAME_WIDTH; i++) begin
      group[i] = r1_slot_t'({rng.next(), rng.next(), rng.next(), rng.next()});
      group[i].valid = 1'b0;
      group_ds[i] = '0;
    end

    for (int t = 0; t < NUM_THREADS; t++) if (!flushed(t)) eligible.push_back(t);
    if (plan_active) begin
      foreach (plan_threads[i]) begin
        threads.push_back(plan_threads[i]);
        shares.push_back(RENAME_WIDTH);
      end
    end else if (eligible.size() != 0 && rng.chance(knobs.group_pct)) begin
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

    int_avail = leading_valid(int_pre_valid);
    fp_avail  = leading_valid(fp_pre_valid);
    for (int k = 0; k < NUM_CHECKPOINTS; k++) if (!model.ckpt_live[k]) free_ckpts.push_back(k);
    free_ckpts.shuffle();
    if (int_avail == 0) coverage[COV_INT_DRY]++;
    else if (int_avail < RENAME_WIDTH) coverage[COV_INT_LOW]++;
    if (fp_avail == 0) coverage[COV_FP_DRY]++;
    if (free_ckpts.size() == 0) coverage[COV_CKPT_FULL]++;

    int_used = 0;
    fp_used = 0;
    ckpt_used = 0;
    slot_index = 0;
    foreach (threads[n]) begin
      int t;
      int taken;
      bit written_int[ARCH_REGS];
      bit written_fp [ARCH_REGS];
      t = threads[n];
      taken = 0;
      for (int a = 0; a < ARCH_REGS; a++) begin
        written_int[a] = 1'b0;
        written_fp[a]  = 1'b0;
      end
      while (taken < shares[n] && slot_index < RENAME_WIDTH) begin
        dec_uop_t uop;
        r1_slot_t slot;
        bit wants_int;
        bit wants_fp;
        if (flight[t].size() >= SEQ_WINDOW || flight_total() >= ROB_ENTRIES) break;
        if (plan_active) begin
          if (plan_uops[t].size() == 0) break;
          uop = plan_uops[t][0];
        end else if (probe_left[t] != 0) begin
          uop = probe_uop(PROBE_UOPS - probe_left[t]);
        end else begin
          uop = random_uop();
        end
        wants_int = uop.dst.valid && !uop.dst.fp && uop.dst.areg != '0 && !uop.exc;
        wants_fp  = uop.dst.valid && uop.dst.fp && !uop.exc;

        // a share ends at the first micro-op that does not fit
        if (wants_int && int_used == int_avail) break;
        if (wants_fp && fp_used == fp_avail) break;
        if (uop.ckpt && !uop.exc && (ckpt_used == MAX_CKPT_PER_CYCLE || ckpt_used == free_ckpts.size())) begin
          coverage[COV_CKPT_REFUSED]++;
          break;
        end
        if (plan_active) void'(plan_uops[t].pop_front());
        else if (probe_left[t] != 0) probe_left[t]--;

        fill_slot(slot, t, n != 0, uop, int_used, fp_used,
                  ckpt_used < free_ckpts.size() ? free_ckpts[ckpt_used] : 0);
        if (slot.int_dst) int_used++;
        if (slot.fp_dst) fp_used++;
        if (slot.takes_ckpt) ckpt_used++;
        if (slot.takes_ckpt && ckpt_freed[slot.ckpt] == cycle - 1) coverage[COV_CKPT_REUSE]++;
        if (slot.int_dst && int_restored[slot.preg] == cycle - 1) coverage[COV_REG_REUSE]++;
        if (uop.exc) coverage[COV_EXC_SLOT]++;

        // bypass coverage
        for (int s = 0; s < NUM_SRCS; s++) begin
          if (!uop.src[s].valid || (!uop.src[s].fp && uop.src[s].areg == '0)) continue;
          if (uop.src[s].fp ? written_fp[uop.src[s].areg] : written_int[uop.src[s].areg])
            coverage[COV_INTRA_BYPASS]++;
          else
            for (int i = 0; i < RENAME_WIDTH; i++)
            if (model_r2[i].valid && int'(model_r2[i].thread) == t && model_r2[i].dst_valid
                  && model_r2[i].dst_tag.fp == uop.src[s].fp && model_r2[i].dst_areg == uop.src[s].areg) begin
              coverage[COV_R2_BYPASS]++;
              break;
            end
        end
        if (slot.int_dst) written_int[uop.dst.areg] = 1'b1;
        if (slot.fp_dst) written_fp[uop.dst.areg] = 1'b1;

        begin
          uop_t record;
          record.slot = slot;
          record.ds = model.rename(slot, age_next);
          record.cycle = cycle;
          record.age = age_next;
          age_next++;
          if (slot.takes_ckpt) begin
            ckpt_cycle[slot.ckpt] = cycle;
            younger_resolved[slot.ckpt] = 1'b0;
          end
          flight[t].push_back(record);
          group[slot_index] = slot;
          group_ds[slot_index] = record.ds;
        end
        seq_next[t]++;
        slot_index++;
        taken++;
      end
      if (taken != 0 && last_flush[t] == cycle - 1) coverage[COV_RENAME_AFTER_FLUSH]++;
    end
    if (slot_index != 0) coverage[COV_GROUP]++;
    if (slot_index != 0 && group[slot_index-1].second) coverage[COV_MIXED_GROUP]++;
    if (cycle == reset_cycle + 1 && slot_index != 0) coverage[COV_RESET_GROUP]++;
  endfunction

  // gw_rob's decide stage, for the apply stage of the next cycle
  function automatic void decide_commits();
    int order[$];
    int slot_index;
    int threads_used;
    commit_next = '0;
    if (plan_active && plan_commits == 0) return;
    for (int t = 0; t < NUM_THREADS; t++) if (!flushed(t)) order.push_back(t);
    order.shuffle();
    slot_index   = 0;
    threads_used = 0;
    foreach (order[i]) begin
      int t;
      int limit;
      t = order[i];
      if (threads_used == 2 || slot_index == COMMIT_WIDTH) break;
      if (!plan_active && !rng.chance(knobs.commit_pct)) continue;
      limit = plan_active ? plan_commits : 1 + rng.below(COMMIT_WIDTH);
      if (flight[t].size() != 0 && limit != 0) threads_used++;
      while (limit != 0 && slot_index < COMMIT_WIDTH && flight[t].size() != 0) begin
        uop_t head;
        commit_t c;
        head = flight[t][0];
        if (head.cycle > cycle + 1 - COMMIT_DELAY || head.slot.uop.exc) break;
        if (head.slot.takes_ckpt && model.ckpt_live[head.slot.ckpt]
            && model.ckpt_age[head.slot.ckpt] == head.age)
          break;
        c = '0;
        c.valid = 1'b1;
        c.thread = head.slot.thread;
        c.seq = head.slot.seq;
        c.rob = head.slot.rob;
        c.ftag = head.slot.uop.ftag;
        c.dst_valid = head.ds.dst_valid;
        c.dst_fp = head.ds.dst_tag.fp;
        c.dst_areg = head.ds.dst_areg;
        c.dst_preg = head.ds.dst_tag.preg;
        c.old_preg = head.ds.old_preg;
        c.is_load = head.slot.is_load;
        c.is_store = head.slot.is_store;
        commit_next[slot_index] = c;
        void'(flight[t].pop_front());
        slot_index++;
        limit--;
      end
      if (plan_active) plan_commits = limit;
    end
  endfunction

  function automatic void drive_recovery();
    int port;
    port = rng.below(RESTORES_PER_CYCLE);
    restore = '0;
    for (int p = 0; p < RESTORES_PER_CYCLE; p++) begin
      restore[p].thread = thread_t'(rng.next());
      restore[p].ckpt   = ckpt_idx_t'(rng.next());
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush[t] = '0;
      flush[t].seq = seq_t'(rng.next());
      flush[t].ckpt = ckpt_idx_t'(rng.next());
      if (full_now[t]) begin
        flush[t].valid = 1'b1;
        flush[t].full  = 1'b1;
        flush[t].seq   = seq_next[t];
        if (flight[t].size() != 0) flush[t].seq = flight[t][0].slot.seq;
      end else if (restore_now[t] != NO_CKPT) begin
        flush[t].valid = 1'b1;
        flush[t].ckpt  = ckpt_idx_t'(restore_now[t]);
        for (int i = 0; i < flight[t].size(); i++)
        if (flight[t][i].age == model.ckpt_age[restore_now[t]])
          flush[t].seq = flight[t][i].slot.seq;
        restore[port].valid = 1'b1;
        restore[port].thread = thread_t'(t);
        restore[port].ckpt = ckpt_idx_t'(restore_now[t]);
        port = (port + 1) % RESTORES_PER_CYCLE;
      end
    end
  endfunction

  function automatic void check_kill();
    for (int t = 0; t < NUM_THREADS; t++) begin
      int want;
      want = 0;
      if (flushed(t))
        for (int i = 0; i < RENAME_WIDTH; i++) begin
          if (model_r2[i].valid && int'(model_r2[i].thread) == t && model_r2[i].needs_sched) begin
            want++;
            coverage[COV_KILL_R2]++;
          end
          if (model_ds[i].valid && int'(model_ds[i].thread) == t && model_ds[i].needs_sched) begin
            want++;
            coverage[COV_KILL_DS]++;
          end
        end
      kill_seen[t] = ds_kill[t];
      expect_true(ds_kill[t] === (SLOT_CNT_W + 1)'(want), $sformatf(
                  "ds_kill thread %0d is %0d, want %0d", t, ds_kill[t], want));
    end
  endfunction

  // end of cycle: commits, then recovery, then resolutions
  function automatic void update_model(ds_slot_t [RENAME_WIDTH-1:0] group_ds);
    bit thread_committed[NUM_THREADS];
    int restores;
    string problem;

    for (int t = 0; t < NUM_THREADS; t++) thread_committed[t] = 1'b0;
    for (int c = 0; c < COMMIT_WIDTH; c++)
    if (commit[c].valid) begin
      model.commit(commit[c]);
      thread_committed[commit[c].thread] = 1'b1;
    end

    restores = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (full_now[t]) begin
        coverage[COV_FULL_FLUSH]++;
        if (thread_committed[t]) coverage[COV_FULL_COMMIT]++;
        model.full_flush(t);
        if (flight[t].size() != 0) seq_next[t] = flight[t][0].slot.seq;
        flight[t].delete();
      end else if (restore_now[t] != NO_CKPT) begin
        int k;
        longint branch_age;
        k = restore_now[t];
        branch_age = model.ckpt_age[k];
        coverage[COV_RESTORE]++;
        restores++;
        if (thread_committed[t]) coverage[COV_RESTORE_COMMIT]++;
        if (younger_resolved[k]) coverage[COV_YOUNGER_RESOLVED]++;
        for (int j = 0; j < NUM_CHECKPOINTS; j++)
        if (model.ckpt_live[j] && int'(model.ckpt_owner[j]) == t && model.ckpt_age[j] > branch_age) begin
          coverage[COV_NESTED_RESTORE]++;
          break;
        end
        for (int p = 0; p < INT_PREGS; p++) if (model.mask_int[k][p]) int_restored[p] = cycle;
        model.restore(t, k);
        while (flight[t].size() != 0 && flight[t][$].age > branch_age) begin
          seq_next[t] = flight[t][$].slot.seq;
          void'(flight[t].pop_back());
        end
      end
      if (flushed(t)) begin
        last_flush[t] = cycle;
        if (rng.chance(50)) probe_left[t] = PROBE_UOPS;
      end
    end
    if (restores > 1) coverage[COV_DUAL_RESTORE]++;

    for (int k = 0; k < NUM_CHECKPOINTS; k++)
    if (resolve_now[k] && model.ckpt_live[k]) begin
      for (int j = 0; j < NUM_CHECKPOINTS; j++)
      if (model.ckpt_live[j] && model.ckpt_owner[j] == model.ckpt_owner[k]
              && model.ckpt_age[j] < model.ckpt_age[k])
        younger_resolved[j] = 1'b1;
      model.resolve(k);
    end

    for (int k = 0; k < NUM_CHECKPOINTS; k++)
    if (ckpt_valid[k] && !model.ckpt_live[k]) ckpt_freed[k] = cycle;

    problem = model.self_check();
    if (problem != "") fail({"reference model: ", problem});

    // rename pipeline shift, killed R2 slots never reach DS
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      model_ds[i] = model_r2[i];
      if (model_ds[i].valid && flushed(int'(model_ds[i].thread))) model_ds[i].valid = 1'b0;
      model_r2[i] = group_ds[i];
    end
  endfunction

  function automatic void pool_race_coverage(r1_slot_t [RENAME_WIDTH-1:0] group);
    int taken;
    int released;
    int free_count;
    taken = 0;
    released = 0;
    for (int i = 0; i < RENAME_WIDTH; i++) if (group[i].valid && group[i].int_dst) taken++;
    for (int c = 0; c < COMMIT_WIDTH; c++)
    if (commit[c].valid && commit[c].dst_valid && !commit[c].dst_fp) released++;
    free_count = $countones(model.free_int) + taken;
    if (taken != 0 && released != 0 && free_count <= 2 * RENAME_WIDTH) coverage[COV_POOL_RACE]++;
  endfunction

  // one clock cycle
  task automatic run_cycle();
    r1_slot_t [RENAME_WIDTH-1:0] group;
    ds_slot_t [RENAME_WIDTH-1:0] group_ds;
    cycle++;
    rst_n = 1'b1;

    choose_events();
    check_state();

    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      ckpt_valid[k] = model.ckpt_live[k];
      ckpt_owner[k] = model.ckpt_owner[k];
    end
    commit = commit_next;
    drive_recovery();
    build_group(group, group_ds);
    r1 = group;
    decide_commits();
    pool_race_coverage(group);

    #1;
    check_kill();
    update_model(group_ds);
    if (plan_active) begin
      plan_threads.delete();
      plan_resolve.delete();
      for (int t = 0; t < NUM_THREADS; t++) begin
        plan_restore[t] = NO_CKPT;
        plan_full[t] = 1'b0;
      end
      plan_commits = 0;
    end
  endtask

  // the cycle body runs once here, not inlined at every caller
  bit engine_on;
  always @(negedge clk) if (engine_on) run_cycle();

  task automatic step();
    @(negedge clk);
    #2;
  endtask

  // reset, with idle or random inputs in the reset cycle
  task automatic apply_reset(int length, bit noisy);
    engine_on = 1'b0;
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      cycle++;
      rst_n = 1'b0;
      r1 = '0;
      commit = '0;
      flush = '0;
      restore = '0;
      ckpt_valid = '0;
      if (noisy) begin
        for (int s = 0; s < RENAME_WIDTH; s++)
        r1[s] = r1_slot_t'({rng.next(), rng.next(), rng.next(), rng.next()});
        for (int c = 0; c < COMMIT_WIDTH; c++) commit[c] = commit_t'({rng.next(), rng.next()});
        for (int t = 0; t < NUM_THREADS; t++) flush[t] = flush_ctl_t'(rng.next());
        for (int p = 0; p < RESTORES_PER_CYCLE; p++) restore[p] = restore_t'(rng.next());
        ckpt_valid = NUM_CHECKPOINTS'(rng.next());
      end
    end
    model.reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      flight[t].delete();
      seq_next[t]   = seq_t'(rng.next());
      probe_left[t] = PROBE_UOPS;
      last_flush[t] = -10;
    end
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      ckpt_cycle[k] = 0;
      ckpt_freed[k] = -10;
    end
    for (int p = 0; p < INT_PREGS; p++) int_restored[p] = -10;
    model_r2 = '0;
    model_ds = '0;
    commit_next = '0;
    reset_cycle = cycle;

    // enable the engine after this edge's event region, or it could run the reset cycle
    #2;
    engine_on = 1'b1;
  endtask

  // directed helpers

  task automatic plan_group(int t, dec_uop_t uops[$]);
    plan_active = 1'b1;
    plan_threads.push_back(t);
    foreach (uops[i]) plan_uops[t].push_back(uops[i]);
  endtask

  task automatic idle(int cycles);
    plan_active = 1'b1;
    repeat (cycles) step();
  endtask

  function automatic int last_ckpt(int t);
    for (int i = flight[t].size() - 1; i >= 0; i--)
    if (flight[t][i].slot.takes_ckpt) return int'(flight[t][i].slot.ckpt);
    return NO_CKPT;
  endfunction

  function automatic void expect_plan_used(string what);
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_true(plan_uops[t].size() == 0, $sformatf("%s: thread %0d group was not taken", what, t
                  ));
      plan_uops[t].delete();
    end
  endfunction

  // commit everything old enough, resolving checkpoints correctly on the way
  task automatic drain();
    plan_active = 1'b1;
    for (int i = 0; i < 200 && flight_total() != 0; i++) begin
      for (int k = 0; k < NUM_CHECKPOINTS; k++)
      if (ckpt_ready(k, RESOLVE_DELAY)) plan_resolve.push_back(k);
      for (int t = 0; t < NUM_THREADS; t++)
      if (flight[t].size() != 0 && flight[t][0].slot.uop.exc && flight[t][0].cycle <= cycle - RESOLVE_DELAY)
        plan_full[t] = 1'b1;
      plan_commits = COMMIT_WIDTH;
      step();
    end
    idle(2);
    expect_true(flight_total() == 0, "drain did not finish");
  endtask

  task automatic probe(int t);
    for (int i = 0; i < PROBE_UOPS; i += RENAME_WIDTH) begin
      dec_uop_t uops[$];
      for (int j = i; j < i + RENAME_WIDTH && j < PROBE_UOPS; j++) uops.push_back(probe_uop(j));
      plan_group(t, uops);

      // the small build's window can be full, so commit until the probe fits
      for (int tries = 0; tries < 50 && plan_uops[t].size() != 0; tries++) begin
        if (tries != 0) begin
          plan_threads.push_back(t);
          for (int k = 0; k < NUM_CHECKPOINTS; k++)
          if (ckpt_ready(k, RESOLVE_DELAY)) plan_resolve.push_back(k);
        end
        plan_commits = COMMIT_WIDTH;
        step();
      end
    end
    expect_plan_used("probe");
  endtask

  task automatic directed_reset_mapping();
    begin_test("reset_mapping");
    apply_reset(2, 1'b0);
    for (int t = 0; t < NUM_THREADS; t++) probe(t);
    idle(3);
    drain();
    end_test();
  endtask

  // checkpoint order independence of the allocation masks
  task automatic directed_ckpt_order();
    int free_before[2];
    int free_after [2];
    begin_test("dr02_ckpt_order");
    apply_reset(1, 1'b0);
    for (int order = 0; order < 2; order++) begin
      int t;
      int k1;
      int k2;
      t = order % NUM_THREADS;
      idle(1);
      free_before[order] = $countones(int_free);
      plan_group(
          t, '{plain_uop(5, 0, 1, 2), branch_uop(5), plain_uop(5, 0, 5, 3), plain_uop(6, 0, 5, 1)});
      step();
      k1 = last_ckpt(t);
      plan_group(
          t, '{plain_uop(7, 0, 6, 5), branch_uop(7), plain_uop(5, 0, 7, 7), plain_uop(2, 0, 5, 6)});
      step();
      k2 = last_ckpt(t);
      expect_plan_used("dr02 groups");
      idle(RESOLVE_DELAY);
      if (order == 0) begin
        plan_active = 1'b1;
        plan_resolve.push_back(k2);
        step();
      end
      plan_active = 1'b1;
      plan_restore[t] = k1;
      step();
      idle(1);
      free_after[order] = $countones(int_free);
      expect_true(free_after[order] == free_before[order] - 1, $sformatf(
                  "order %0d: %0d free registers after the restore, want %0d",
                  order,
                  free_after[order],
                  free_before[order] - 1
                  ));
      probe(t);
    end
    drain();
    end_test();
  endtask

  // killed R2 and DS slots counted on ds_kill
  task automatic directed_kill_count();
    begin_test("dr03_ds_kill");
    apply_reset(1, 1'b0);
    for (int full = 0; full < 2; full++) begin
      int t;
      int u;
      int k;
      dec_uop_t faulty;
      t = 0;
      u = NUM_THREADS - 1;
      faulty = plain_uop(9, 0, 1, -1);
      faulty.exc = 1'b1;
      plan_group(t, '{plain_uop(3, 0, 1, 2), branch_uop(3)});
      step();
      k = last_ckpt(t);
      idle(RESOLVE_DELAY);
      plan_group(t, '{plain_uop(4, 0, 3, 3), faulty, plain_uop(10, 1, 2, 2)});
      plan_group(u, '{plain_uop(4, 0, 1, 1)});
      step();
      plan_group(t, '{plain_uop(4, 0, 4, 4), plain_uop(11, 0, 4, 3), plain_uop(-1, 0, 11, 4)});
      step();
      expect_plan_used("dr03 groups");
      plan_active = 1'b1;
      if (full == 1) plan_full[t] = 1'b1;
      else plan_restore[t] = k;
      plan_full[u] = 1'b1;
      step();
      expect_true(kill_seen[t] == 5, $sformatf(
                  "ds_kill of thread %0d is %0d, want 5", t, kill_seen[t]));
      expect_true(kill_seen[u] == 1, $sformatf(
                  "ds_kill of thread %0d is %0d, want 1", u, kill_seen[u]));
      idle(1);
      probe(t);
      probe(u);
      drain();
    end
    end_test();
  endtask

  // few free registers: demand follows the valid pre-selected count
  task automatic directed_low_pool();
    int free_count;
    begin_test("dr12_low_pool");
    apply_reset(1, 1'b0);
    for (int round = 0; round < 3; round++) begin
      // fill until six integer registers are free
      for (int i = 0; i < 200; i++) begin
        dec_uop_t uops[$];
        int t;
        free_count = $countones(model.free_int);
        if (free_count <= 6) break;
        t = i % NUM_THREADS;
        for (int j = 0; j < RENAME_WIDTH && j < free_count - 6; j++)
        uops.push_back(plain_uop(1 + (i + j) % (ARCH_REGS - 1), 0, 1 + j % (ARCH_REGS - 1), -1));
        plan_group(t, uops);
        step();
        expect_plan_used("dr12 fill");
      end
      idle(COMMIT_DELAY);

      // take every valid pre-selected register while four commits free theirs
      plan_active  = 1'b1;
      plan_commits = COMMIT_WIDTH;
      step();
      for (int i = 0; i < 4; i++) begin
        dec_uop_t uops[$];
        for (int j = 0; j < RENAME_WIDTH; j++) uops.push_back(plain_uop(1 + j, 0, 2, -1));
        plan_group(i % NUM_THREADS, uops);
        plan_commits = round == 0 ? 0 : COMMIT_WIDTH;
        step();
        plan_uops[i%NUM_THREADS].delete();
      end
      drain();
    end
    end_test();
  endtask

  // full flush and mispredict with older commits of the thread in the flush cycle
  task automatic directed_flush_commit();
    begin_test("dr13_flush_commit");
    apply_reset(1, 1'b0);
    for (int kind = 0; kind < 2; kind++) begin
      int t;
      int k;
      t = kind % NUM_THREADS;
      plan_group(t,
                 '{
                     plain_uop(1, 0, 2, 3),
                     plain_uop(2, 1, 2, 3),
                     plain_uop(3, 0, 1, 2),
                     plain_uop(1, 0, 1, 3)
                 });
      step();
      plan_group(
          t,
          '{plain_uop(4, 0, 1, -1), branch_uop(4), plain_uop(1, 0, 4, 2), plain_uop(5, 1, 2, -1)});
      step();
      k = last_ckpt(t);
      expect_plan_used("dr13 groups");
      idle(COMMIT_DELAY);
      plan_active  = 1'b1;
      plan_commits = COMMIT_WIDTH;
      step();
      plan_active = 1'b1;
      if (kind == 0) plan_full[t] = 1'b1;
      else plan_restore[t] = k;
      step();
      idle(1);
      probe(t);
      drain();
    end
    end_test();
  endtask

  // two restores in one cycle and a restore of an older checkpoint after younger ones
  task automatic directed_nested_restore();
    int held[NUM_THREADS][$];
    int rounds;
    begin_test("nested_restore");
    apply_reset(1, 1'b0);
    rounds = NUM_CHECKPOINTS / NUM_THREADS < 3 ? NUM_CHECKPOINTS / NUM_THREADS : 3;
    for (int round = 0; round < rounds; round++)
      for (int t = 0; t < NUM_THREADS; t++) begin
        plan_group(t,
                   '{plain_uop(1 + round, 0, 1, 2), branch_uop(1 + round), plain_uop(4, 1, 4, 2)});
        step();
        held[t].push_back(last_ckpt(t));
      end
    expect_plan_used("nested groups");
    idle(RESOLVE_DELAY);

    // youngest first on thread 0, oldest with younger ones live on thread 1
    plan_active = 1'b1;
    plan_restore[0] = held[0][rounds-1];
    plan_restore[1%NUM_THREADS] = held[1%NUM_THREADS][0];
    step();
    idle(1);
    probe(0);
    plan_active = 1'b1;
    plan_restore[0] = held[0][0];
    if (NUM_THREADS > 2) plan_restore[2] = held[2][1];
    step();
    idle(1);
    for (int t = 0; t < NUM_THREADS; t++) probe(t);
    drain();
    end_test();
  endtask

  // every checkpoint held, further branches must wait
  task automatic directed_ckpt_exhaustion();
    begin_test("ckpt_exhaustion");
    apply_reset(1, 1'b0);
    for (int i = 0; i < NUM_CHECKPOINTS; i++) begin
      plan_group(i % NUM_THREADS, '{plain_uop(1 + i % (ARCH_REGS - 1), 0, 1, -1), branch_uop(2)});
      step();
      expect_plan_used("exhaustion groups");
    end
    expect_true(model.live_ckpts() == NUM_CHECKPOINTS, "not every checkpoint is held");
    plan_group(0, '{plain_uop(3, 0, 1, -1), branch_uop(3)});
    step();
    expect_true(plan_uops[0].size() == 1, "a branch was renamed with every checkpoint held");
    plan_uops[0].delete();
    idle(RESOLVE_DELAY);
    plan_active = 1'b1;
    for (int t = 0; t < NUM_THREADS && t < RESTORES_PER_CYCLE; t++) plan_restore[t] = last_ckpt(t);
    step();
    idle(1);
    for (int t = 0; t < NUM_THREADS; t++) probe(t);
    drain();
    end_test();
  endtask

  // groups of four branches back to back, each writing a register the next one reads
  task automatic plan_branch_group(int t, int base);
    dec_uop_t uops[$];
    for (int s = 0; s < RENAME_WIDTH; s++)
    uops.push_back(linked_branch_uop(1 + (base + s) % 5, 1 + (base + s + 4) % 5));
    plan_group(t, uops);
  endtask

  function automatic void group_ckpts(int t, ref int ckpts[$]);
    ckpts.delete();
    for (int i = flight[t].size() - RENAME_WIDTH; i < flight[t].size(); i++)
    ckpts.push_back(int'(flight[t][i].slot.ckpt));
  endfunction

  task automatic directed_branch_groups();
    int groups;
    begin_test("four_branch_groups");
    apply_reset(1, 1'b0);
    groups = NUM_CHECKPOINTS / RENAME_WIDTH;
    for (int g = 0; g < groups; g++) begin
      plan_branch_group(0, g);
      step();
      expect_plan_used("four-branch group");
    end
    expect_true(model.live_ckpts() == groups * RENAME_WIDTH, $sformatf(
                "%0d checkpoints held, want %0d", model.live_ckpts(), groups * RENAME_WIDTH));
    idle(1);
    probe(0);
    drain();
    end_test();
  endtask

  // a restore of every slot's checkpoint, with a younger group behind it
  task automatic directed_branch_restores();
    int ckpts[$];
    begin_test("four_branch_restores");
    apply_reset(1, 1'b0);
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      int t;
      t = slot % NUM_THREADS;
      plan_branch_group(t, slot);
      step();
      group_ckpts(t, ckpts);
      plan_group(t, '{plain_uop(1, 0, 2, 3), plain_uop(2, 1, 1, 2), plain_uop(3, 0, 1, 1)});
      step();
      expect_plan_used("restore groups");
      idle(RESOLVE_DELAY);
      plan_active = 1'b1;
      plan_restore[t] = ckpts[slot];
      step();
      idle(1);
      probe(t);
      drain();
    end

    // two threads restore slots of their own groups in one cycle
    if (NUM_THREADS > 1 && NUM_CHECKPOINTS >= 2 * RENAME_WIDTH)
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        int other[$];
        plan_branch_group(0, slot);
        step();
        group_ckpts(0, ckpts);
        plan_branch_group(1, slot + 1);
        step();
        group_ckpts(1, other);
        expect_plan_used("dual restore groups");
        idle(RESOLVE_DELAY);
        plan_active = 1'b1;
        plan_restore[0] = ckpts[slot];
        plan_restore[1] = other[RENAME_WIDTH-1-slot];
        step();
        idle(1);
        probe(0);
        probe(1);
        drain();
      end
    end_test();
  endtask

  // gw_acct checkpoint allocation, against the pool model

  ckpt_pool_model pool;
  dec_uop_t acct_queue[$];
  seq_t acct_seq;
  int acct_last_take;
  int acct_next_cap;
  int acct_branch_pct;
  int acct_resolve_pct;
  typedef struct {
    seq_t seq;
    bit   branch;
    int   ckpt;
    bit   resolved;
  } acct_uop_t;
  acct_uop_t acct_flight[$];

  function automatic dec_uop_t acct_uop(bit branch);
    dec_uop_t uop;
    uop = plain_uop(-1, 0, 1, -1);
    if (branch) uop = branch_uop(1);
    return uop;
  endfunction

  task automatic acct_reset();
    pool.reset();
    acct_queue.delete();
    acct_flight.delete();
    acct_seq = '0;
    acct_last_take = 0;
    acct_next_cap = -1;
    acct_head_valid = '0;
    acct_head_uop = '0;
    for (int t = 0; t < NUM_THREADS; t++) acct_prio[t] = thread_t'(t);
    acct_eligible = '0;
    acct_eligible[0] = 1'b1;
    for (int s = 0; s < RENAME_WIDTH; s++) acct_int_pre[s] = preg_t'(1 + s);
    acct_int_pre_valid = '1;
    acct_rob_pre_valid = '1;
    for (int b = 0; b < ROB_BANKS; b++)
    for (int r = 0; r < ROB_BANK_PRESELECT; r++) acct_rob_pre_row[b][r] = ROB_ROW_W'(r);
    for (int t = 0; t < NUM_THREADS; t++)
    for (int r = 0; r < NUM_RES; r++) acct_cap[t][r] = cap_t'(RES_SIZE[r]);
    for (int r = 0; r < NUM_RES; r++) acct_miss_cap[r] = cap_t'(RES_SIZE[r]);
    acct_cfg = CFG_RESET;
    acct_cfg.miss_hold_en = 1'b0;
    acct_park = '1;
    acct_park[0] = 1'b0;
    acct_commit = '0;
    acct_sched_release = '0;
    acct_resolve_valid = '0;
    acct_resolve = '0;
    acct_flush = '0;
    apply_reset(1, 1'b0);
  endtask

  // one cycle: drive, check the share against the model, then update the model
  task automatic acct_cycle(int resolves);
    bit branch[$];
    int want;
    int taken;
    int picked[$];
    bit in_group[NUM_CHECKPOINTS];
    bit capped;

    @(negedge clk);
    if (acct_next_cap >= 0) acct_cap[0][RES_CKPT] = cap_t'(acct_next_cap);
    acct_next_cap = -1;
    acct_sched_release = '0;
    acct_sched_release[0] = SCHED_CNT_W'(acct_last_take);
    while (acct_queue.size() < RENAME_WIDTH) acct_queue.push_back(acct_uop(rng.chance(acct_branch_pct)));

    // the heads stand in for the reorder buffer too, so the window stays within half of it
    acct_head_valid = '0;
    for (int k = 0; k < RENAME_WIDTH && acct_flight.size() + k < ROB_ENTRIES / 2; k++) begin
      acct_head_valid[0][k] = 1'b1;
      branch.push_back(acct_queue[k].ckpt);
    end
    for (int k = 0; k < RENAME_WIDTH; k++) acct_head_uop[0][k] = acct_queue[k];

    // correct resolutions of live checkpoints, mostly oldest first
    acct_resolve_valid = '0;
    acct_resolve = '0;
    foreach (acct_flight[i])
    if (acct_flight[i].branch && !acct_flight[i].resolved) picked.push_back(acct_flight[i].ckpt);
    if (rng.chance(25)) picked.shuffle();
    for (int p = 0; p < NUM_RESOLVE && p < resolves && p < picked.size(); p++) begin
      acct_resolve_valid[p] = 1'b1;
      acct_resolve[p].thread = thread_t'(pool.owner[picked[p]]);
      acct_resolve[p].seq = pool.seq[picked[p]];
      acct_resolve[p].ckpt = ckpt_idx_t'(picked[p]);
    end

    // in-order commit of what is old enough and resolved
    acct_commit = '0;
    for (int c = 0; c < COMMIT_WIDTH && c < acct_flight.size(); c++) begin
      if (acct_flight[c].branch && !acct_flight[c].resolved) break;
      acct_commit[c].valid  = 1'b1;
      acct_commit[c].thread = '0;
      acct_commit[c].seq    = acct_flight[c].seq;
    end

    #1;
    capped = acct_park == '0;
    want = pool.share(branch, 0, capped, int'(acct_cap[0][RES_CKPT]));
    taken = int'(acct_take[0]);
    expect_true(taken == want, $sformatf(
                "took %0d, want %0d with %0d checkpoints free, %0d held", taken, want,
                pool.free_count(), pool.held(0)));
    expect_true(int'(acct_occ[0][RES_CKPT]) == pool.held(0), $sformatf(
                "checkpoint occupancy %0d, want %0d", acct_occ[0][RES_CKPT], pool.held(0)));
    expect_true(acct_stall[0][STALL_CKPT] == (taken < branch.size() && branch[taken]), $sformatf(
                "checkpoint stall %b after taking %0d", acct_stall[0][STALL_CKPT], taken));
    for (int k = 0; k < NUM_CHECKPOINTS; k++) in_group[k] = 1'b0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (s >= taken) begin
        expect_true(!acct_r1[s].valid, $sformatf("slot %0d valid beyond the share", s));
        continue;
      end
      expect_true(acct_r1[s].valid && acct_r1[s].thread == '0
                  && acct_r1[s].seq == acct_seq + seq_t'(s)
                  && acct_r1[s].takes_ckpt == branch[s], $sformatf("slot %0d fields", s));
      if (branch[s]) begin
        int k;
        k = int'(acct_r1[s].ckpt);
        expect_true(!pool.live[k] && !in_group[k], $sformatf(
                    "slot %0d took checkpoint %0d, which is held", s, k));
        in_group[k] = 1'b1;
      end
    end

    // the edge
    for (int p = 0; p < NUM_RESOLVE; p++)
    if (acct_resolve_valid[p]) begin
      pool.free(int'(acct_resolve[p].ckpt));
      foreach (acct_flight[i])
      if (acct_flight[i].branch && acct_flight[i].ckpt == int'(acct_resolve[p].ckpt))
        acct_flight[i].resolved = 1'b1;
    end
    for (int c = 0; c < COMMIT_WIDTH; c++) if (acct_commit[c].valid) void'(acct_flight.pop_front());
    for (int s = 0; s < taken; s++) begin
      acct_uop_t record;
      record.seq = acct_seq + seq_t'(s);
      record.branch = branch[s];
      record.ckpt = int'(acct_r1[s].ckpt);
      record.resolved = 1'b0;
      if (branch[s]) pool.take(record.ckpt, 0, record.seq);
      acct_flight.push_back(record);
      void'(acct_queue.pop_front());
    end
    acct_seq += seq_t'(taken);
    acct_last_take = taken;
  endtask

  // quiet inputs, after the last credits are returned
  task automatic acct_stop();
    @(negedge clk);
    acct_head_valid = '0;
    acct_resolve_valid = '0;
    acct_commit = '0;
    acct_sched_release = '0;
    acct_sched_release[0] = SCHED_CNT_W'(acct_last_take);
    acct_last_take = 0;
    @(negedge clk);
    acct_sched_release = '0;
  endtask

  // every checkpoint held, then freed one and two at a time, then random traffic
  task automatic directed_acct_ckpt();
    int groups;
    begin_test("acct_ckpt_exhaustion");
    plan_active = 1'b1;
    acct_reset();
    acct_branch_pct = 100;
    groups = NUM_CHECKPOINTS / RENAME_WIDTH;
    for (int g = 0; g < groups + 3; g++) begin
      acct_cycle(0);
      expect_true(int'(acct_take[0]) == (g < groups ? RENAME_WIDTH : 0), $sformatf(
                  "group %0d of four branches took %0d", g, acct_take[0]));
    end
    for (int n = 1; n <= NUM_RESOLVE; n++) begin
      acct_cycle(n);
      acct_cycle(0);
      expect_true(int'(acct_take[0]) == n, $sformatf(
                  "%0d freed, %0d taken in the next cycle", n, acct_take[0]));
    end
    acct_branch_pct = 60;
    for (int i = 0; i < 400; i++) acct_cycle(rng.below(NUM_RESOLVE + 1));
    acct_stop();
    end_test();

    // caps on, with the checkpoint cap lowered below the holdings halfway
    begin_test("acct_ckpt_cap");
    acct_reset();
    acct_park = '0;
    acct_cap[0][RES_CKPT] = cap_t'(NUM_CHECKPOINTS * 3 / 8);
    for (int i = 0; i < 400; i++) begin
      if (i == 200) acct_next_cap = 1;
      acct_cycle(rng.below(4) == 0 ? 1 : 0);
    end
    acct_stop();
    acct_park = '1;
    acct_park[0] = 1'b0;
    end_test();
  endtask

  // reset under traffic, then a group in the first cycle after reset
  task automatic reset_under_traffic(bit noisy);
    plan_active = 1'b0;
    repeat (300 + rng.below(300)) step();
    apply_reset(1 + rng.below(2), noisy);
    plan_group(0, '{plain_uop(1, 0, 1, 2), plain_uop(2, 1, 1, 2)});
    plan_group(NUM_THREADS - 1, '{plain_uop(3, 0, 3, -1), plain_uop(-1, 0, 1, 2)});
    step();
    plan_uops[0].delete();
    plan_uops[NUM_THREADS-1].delete();
    for (int t = 0; t < NUM_THREADS; t++) probe(t);
    plan_active = 1'b0;
    repeat (200) step();
  endtask

  task automatic directed_reset();
    begin_test("reset_first_cycle");
    for (int i = 0; i < 4; i++) reset_under_traffic(1'b0);
    plan_active = 1'b1;
    drain();
    end_test();
    begin_test("reset_active_inputs");
    for (int i = 0; i < 4; i++) reset_under_traffic(1'b1);
    plan_active = 1'b1;
    drain();
    end_test();
  endtask

  task automatic random_phase(string name, knobs_t phase_knobs, int cycles);
    begin_test(name);
    knobs = phase_knobs;
    plan_active = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      if (knobs.reset_period != 0 && i != 0 && rng.below(knobs.reset_period) == 0) begin
        apply_reset(1, 1'b0);
        plan_group(0, '{plain_uop(1, 0, 1, 2)});
        plan_group(1 % NUM_THREADS, '{plain_uop(2, 1, 1, 2), plain_uop(3, 0, 1, 2)});
        step();
        plan_uops[0].delete();
        plan_uops[1%NUM_THREADS].delete();
        plan_active = 1'b0;
      end
      step();
    end
    knobs.resolve_pct = 40;
    plan_active = 1'b1;
    drain();
    end_test();
  endtask

  initial begin
    knobs_t base;
    knobs_t phase;
    int required[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    rng = new(longint'(seed));
    model = new();
    pool = new();
    acct_head_valid = '0;
    acct_head_uop = '0;
    acct_prio = '0;
    acct_eligible = '0;
    acct_int_pre_valid = '0;
    acct_int_pre = '0;
    acct_rob_pre_valid = '0;
    acct_rob_pre_row = '0;
    acct_cap = '0;
    acct_miss_cap = '0;
    acct_cfg = CFG_RESET;
    acct_park = '1;
    acct_commit = '0;
    acct_sched_release = '0;
    acct_resolve_valid = '0;
    acct_resolve = '0;
    acct_flush = '0;
    cycle = 0;
    age_next = 0;
    reports = 0;
    total_checks = 0;
    total_errors = 0;
    plan_active = 1'b0;
    plan_commits = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      plan_restore[t] = NO_CKPT;
      plan_full[t] = 1'b0;
      restore_now[t] = NO_CKPT;
      full_now[t] = 1'b0;
    end
    foreach (coverage[i]) coverage[i] = 0;
    engine_on = 1'b0;
    rst_n = 1'b0;
    r1 = '0;
    commit = '0;
    flush = '0;
    restore = '0;
    ckpt_valid = '0;
    ckpt_owner = '0;

    base = '{
        group_pct: 85,
        two_thread_pct: 60,
        dst_pct: 75,
        fp_pct: 25,
        branch_pct: 12,
        exc_pct: 1,
        narrow_pct: 40,
        commit_pct: 70,
        resolve_pct: 8,
        restore_pct: 3,
        full_pct: 0,
        reset_period: 0
    };
    knobs = base;

    apply_reset(3, 1'b0);
    directed_reset_mapping();
    directed_ckpt_order();
    directed_kill_count();
    directed_low_pool();
    directed_flush_commit();
    directed_nested_restore();
    directed_ckpt_exhaustion();
    directed_branch_groups();
    directed_branch_restores();
    directed_acct_ckpt();
    directed_reset();

    phase = base;
    random_phase("random_mixed", phase, 6000 * scale);

    phase = base;
    phase.branch_pct = 35;
    phase.resolve_pct = 1;
    phase.restore_pct = 1;
    random_phase("random_ckpt_storm", phase, 3000 * scale);

    phase = base;
    phase.commit_pct = 15;
    phase.dst_pct = 95;
    phase.resolve_pct = 20;
    random_phase("random_dry_pool", phase, 4000 * scale);

    phase = base;
    phase.restore_pct = 20;
    phase.full_pct = 2;
    phase.branch_pct = 25;
    phase.exc_pct = 3;
    phase.resolve_pct = 5;
    random_phase("random_recovery", phase, 6000 * scale);

    phase = base;
    phase.restore_pct = 8;
    phase.full_pct = 1;
    phase.reset_period = 700;
    random_phase("random_reset", phase, 4000 * scale);

    // every listed point must be hit, or the run says nothing about it
    required = '{
        COV_MIXED_GROUP,
        COV_INTRA_BYPASS,
        COV_R2_BYPASS,
        COV_RESTORE,
        COV_NESTED_RESTORE,
        COV_YOUNGER_RESOLVED,
        COV_DUAL_RESTORE,
        COV_RESTORE_COMMIT,
        COV_FULL_COMMIT,
        COV_KILL_R2,
        COV_KILL_DS,
        COV_RENAME_AFTER_FLUSH,
        COV_CKPT_FULL,
        COV_CKPT_REFUSED,
        COV_CKPT_REUSE,
        COV_REG_REUSE,
        COV_INT_DRY,
        COV_FP_DRY,
        COV_INT_LOW,
        COV_POOL_RACE,
        COV_EXC_SLOT,
        COV_RESET_GROUP
    };
    begin_test("coverage");
    foreach (required[i]) begin
      cov_e point;
      point = cov_e'(required[i]);
      expect_true(coverage[point] != 0, $sformatf("cover point %s never hit", point.name()));
    end
    end_test();

    $display("gw_rename_tb seed %0d, %0d threads, %0d/%0d registers", seed, NUM_THREADS, INT_PREGS,
             FP_PREGS);
    foreach (summary[i]) $display("  %s", summary[i]);
    for (int i = 0; i < COV_COUNT; i++) begin
      cov_e point;
      point = cov_e'(i);
      $display("  cover %s %0d", point.name(), coverage[i]);
    end
    $display("total %0d cycles, %0d checks, %0d errors", cycle, total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "gw_rename_tb FAILED");
    $display("gw_rename_tb PASSED");
    $finish;
  end

endmodule
