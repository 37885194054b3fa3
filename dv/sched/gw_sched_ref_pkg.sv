package gw_sched_ref_pkg;
  import gw_pkg::*;

  localparam int INT_FILE = 0;
  localparam int FP_FILE = 1;
  localparam int NUM_FILES = 2;
  localparam int NUM_CLASSES = 8;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;

  // release and kill reports may trail the event that allows them
  localparam int RELEASE_LAG = 2;
  localparam int KILL_LAG = 1;

  // a freed register reaches R1 two cycles later, as through the free-list pre-selection
  localparam int FREE_DELAY = 2;
  localparam int LATE_READ_DELAY = 2;
  localparam int WATCHDOG = 4000;
  localparam int MAX_ERRORS = 100;
  localparam int SEQ_LIMIT = 2 ** (SEQ_W - 1) - 2 * RENAME_WIDTH;

  typedef struct {
    int group_pct;
    int class_weight[NUM_CLASSES];
    int dep_regs;
    int zero_src_pct;
    int exc_pct;
    int hit_pct;
    int miss_pct;
    int fill_min;
    int fill_max;
    int long_min;
    int long_max;
    int busy_start_pct;
    int busy_max;
    int mispredict_pct;
    int full_flush_permille;
    int replay_flush_pct;
    int commit_pct;
    int window_limit;
    int thread_mask;
  } knobs_t;

  typedef struct {
    longint at;
    int file;
    int preg;
    int unsigned uid;
  } write_t;

  typedef struct {
    int unsigned uid;
    int port;
    longint appear;
    int slot;
    bit cancelled;
    lsu_status_e status;
  } lsu_record_t;

  typedef struct {
    longint at;
    int thread;
    bit full;
    int unsigned boundary;
    int unsigned trigger;
    int trigger_offset;
  } flush_script_t;

  typedef struct {
    bit valid;
    bit full;
    seq_t seq;
    ckpt_idx_t ckpt;
  } flush_plan_t;

  // result latency on the port, 0 where the result comes on a late bus or there is none
  function automatic int result_latency(uop_class_e c);
    case (c)
      CLASS_ALU, CLASS_BRANCH: return 1;
      CLASS_MUL: return 3;
      CLASS_LOAD, CLASS_FPU: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic bit port_legal(uop_class_e c, int port);
    case (c)
      CLASS_ALU: return port == PORT_ALU0 || port == PORT_ALU1 || port == PORT_MUL;
      CLASS_BRANCH: return port == PORT_ALU0 || port == PORT_ALU1;
      CLASS_MUL, CLASS_DIV: return port == PORT_MUL;
      CLASS_LOAD: return port == PORT_LOAD0 || port == PORT_LOAD1;
      CLASS_STORE: return port == PORT_LOAD1;
      default: return port == PORT_FP;
    endcase
  endfunction

  // shadow slot of a load that appears on its port in cycle appear (cycle 0 follows reset)
  function automatic int slot_of(int port, longint appear);
    longint phase;
    phase = (appear - 1) % SHADOW_DEPTH;
    if (phase < 0) phase += SHADOW_DEPTH;
    return SHADOW_DEPTH * (port - PORT_LOAD0) + int'(phase);
  endfunction

  function automatic string class_name(uop_class_e c);
    case (c)
      CLASS_ALU: return "alu";
      CLASS_BRANCH: return "branch";
      CLASS_MUL: return "mul";
      CLASS_DIV: return "div";
      CLASS_LOAD: return "load";
      CLASS_STORE: return "store";
      CLASS_FPU: return "fpu";
      default: return "fdiv";
    endcase
  endfunction

  class sched_random extends gw_tb_random_pkg::tb_random;
    function new(longint unsigned seed);
      super.new(seed, 7);
    endfunction
  endclass

  class sched_uop;
    int unsigned uid;
    int thread;
    uop_class_e cls;
    string label;

    // architectural operands as decode gives them
    bit arch_src_valid[NUM_SRCS];
    bit arch_src_fp[NUM_SRCS];
    int arch_src[NUM_SRCS];
    bit arch_dst_valid;
    bit arch_dst_fp;
    int arch_dst;
    bit exc;

    // rename results
    seq_t seq;
    int rob_bank;
    int rob_row;
    rob_idx_t rob;
    bit src_valid[NUM_SRCS];
    tag_t src_tag[NUM_SRCS];
    int unsigned src_producer[NUM_SRCS];
    bit dst_valid;
    tag_t dst_tag;
    int old_preg;
    bit takes_ckpt;
    ckpt_idx_t ckpt;

    // directed control
    int unsigned trigger;
    int trigger_issue;
    int trigger_offset;
    longint ds_at;
    lsu_status_e status_plan[$];
    int fill_offset;
    int latency;

    // progress
    bit renamed;
    bit dispatched;
    bit killed;
    bit completed;
    bit committed;
    bit in_flight;
    bit waiting_fill;
    longint r1_cycle;
    longint ds_cycle;
    int ds_slot;
    longint kill_cycle;
    longint confirm_cycle;
    longint complete_cycle;
    longint complete_at;
    longint late_due;
    longint issue_cycle[$];
    int issue_port[$];
    poison_t issue_poison[$];
    bit issue_cancelled[$];

    // entry release window
    bit has_entry;
    longint release_early;
    longint release_late;

    function new(int unsigned id, int t, uop_class_e c);
      uid = id;
      thread = t;
      cls = c;
      label = "";
      for (int s = 0; s < NUM_SRCS; s++) begin
        arch_src_valid[s] = 0;
        arch_src_fp[s] = 0;
        arch_src[s] = 0;
        src_valid[s] = 0;
        src_tag[s] = '0;
        src_producer[s] = 0;
      end
      arch_dst_valid = 0;
      arch_dst_fp = 0;
      arch_dst = 0;
      exc = 0;
      dst_valid = 0;
      dst_tag = '0;
      old_preg = 0;
      takes_ckpt = 0;
      ckpt = '0;
      trigger = 0;
      trigger_issue = 0;
      trigger_offset = 0;
      ds_at = 0;
      fill_offset = 0;
      latency = 0;
      renamed = 0;
      dispatched = 0;
      killed = 0;
      completed = 0;
      committed = 0;
      in_flight = 0;
      waiting_fill = 0;
      r1_cycle = -1;
      ds_cycle = -1;
      ds_slot = -1;
      kill_cycle = -1;
      confirm_cycle = -1;
      complete_cycle = -1;
      complete_at = NEVER;
      late_due = NEVER;
      has_entry = 0;
      release_early = NEVER;
      release_late = NEVER;
    endfunction

    function string name();
      if (label != "") return $sformatf("%s(uid %0d t%0d seq %0d)", label, uid, thread, seq);
      return $sformatf("%s uid %0d t%0d seq %0d", class_name(cls), uid, thread, seq);
    endfunction

    function bit is_load();
      return cls == CLASS_LOAD;
    endfunction

    function bit is_long();
      return cls == CLASS_DIV || cls == CLASS_FDIV;
    endfunction

    function bit needs_sched();
      return !exc;
    endfunction

    function longint last_issue();
      if (issue_cycle.size() == 0) return -1;
      return issue_cycle[issue_cycle.size()-1];
    endfunction
  endclass

  class sched_model;
    sched_random rng;
    knobs_t knobs;
    bit random_mode;
    bit trace;
    int fault;
    longint cycle;
    int errors;
    string test_name;
    int unsigned next_uid;
    longint hits[string];

    sched_uop uops[int unsigned];
    sched_uop window[NUM_THREADS][$];
    sched_uop pending[NUM_THREADS][$];
    sched_uop stage[$];

    // rename state
    int map_preg[NUM_THREADS][NUM_FILES][ARCH_REGS];
    int unsigned preg_producer[NUM_FILES][PREG_MAX];
    int free_preg[NUM_FILES][$];
    longint free_at[NUM_FILES][$];
    int rob_free[ROB_BANKS][$];
    seq_t seq_next[NUM_THREADS];
    int credits;
    int credits_peak;
    int commit_turn;

    // register values, named by the micro-op that wrote them
    int unsigned reg_writer[NUM_FILES][PREG_MAX];
    write_t writes[$];

    // execution units and LSU
    sched_uop timed[$];
    sched_uop long_ops[$];
    sched_uop fills[$];
    lsu_record_t lsu[$];
    poison_t clear_next;
    poison_t cancel_next;
    miss_mark_t [NUM_LOAD_PORTS-1:0] miss_expect;
    longint last_div;
    longint last_fdiv;
    bit div_busy_at[longint];
    bit fdiv_busy_at[longint];
    int div_burst;
    int fdiv_burst;
    int unsigned bus_owner[longint];

    // recovery
    flush_plan_t flush_now[NUM_THREADS];
    flush_plan_t flush_next[NUM_THREADS];
    flush_script_t flush_script[$];
    longint last_flush[NUM_THREADS];
    bit busy_script;
    bit div_busy_plan[longint];
    bit fdiv_busy_plan[longint];

    // entry accounting, keyed by cycle and thread
    int early_count[longint];
    int late_count[longint];
    int report_count[longint];
    longint early_total[NUM_THREADS];
    longint late_total[NUM_THREADS];
    longint report_total[NUM_THREADS];
    longint entries_total[NUM_THREADS];

    // inputs of the cycle
    r1_slot_t [RENAME_WIDTH-1:0] r1_out;
    ds_slot_t [RENAME_WIDTH-1:0] ds_out;
    flush_ctl_t [NUM_THREADS-1:0] flush_out;
    logic [NUM_LOAD_PORTS-1:0] lsu_valid_out;
    lsu_status_e [NUM_LOAD_PORTS-1:0] lsu_status_out;
    logic [NUM_LATE-1:0] late_valid_out;
    late_t [NUM_LATE-1:0] late_out;
    logic div_busy_out;
    logic fdiv_busy_out;

    function new(longint unsigned seed);
      rng = new(seed);
      errors = 0;
      fault = 0;
      next_uid = 1;
      test_name = "";
      set_default_knobs();
      reset_state();
    endfunction

    function void set_default_knobs();
      knobs.group_pct = 80;
      knobs.class_weight = '{30, 8, 8, 3, 22, 10, 15, 4};
      knobs.dep_regs = 8;
      knobs.zero_src_pct = 5;
      knobs.exc_pct = 1;
      knobs.hit_pct = 70;
      knobs.miss_pct = 18;
      knobs.fill_min = 6;
      knobs.fill_max = 60;
      knobs.long_min = 6;
      knobs.long_max = 30;
      knobs.busy_start_pct = 4;
      knobs.busy_max = 6;
      knobs.mispredict_pct = 6;
      knobs.full_flush_permille = 2;
      knobs.replay_flush_pct = 3;
      knobs.commit_pct = 90;
      knobs.window_limit = 96;
      knobs.thread_mask = (1 << NUM_THREADS) - 1;
    endfunction

    // checks and reports

    function void fail(string message);
      errors++;
      $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
      if (errors >= MAX_ERRORS) begin
        $display("ERROR too many errors, stopping");
        $fatal(1, "gw_sched_tb failed");
      end
    endfunction

    function void count(string point, int amount = 1);
      if (!hits.exists(point)) hits[point] = 0;
      hits[point] += amount;
    endfunction

    // Ports that micro-ops would reach if each were bound in dispatch order to the legal port
    // with the fewest waiting entries, ties to the lower port, while none of them leaves.
    // waiting holds the entries already waiting on each port, and gets the result added.
    function void bind_in_order(sched_uop group[$], ref int waiting[NUM_PORTS]);
      sched_uop ordered[$];
      ordered = group;
      ordered.sort(u) with (u.ds_cycle * RENAME_WIDTH + u.ds_slot);
      foreach (ordered[i]) begin
        int best;
        best = -1;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (port_legal(ordered[i].cls, p) && (best < 0 || waiting[p] < waiting[best])) best = p;
        end
        waiting[best]++;
      end
    endfunction

    function longint covered(string point);
      if (!hits.exists(point)) return 0;
      return hits[point];
    endfunction

    // reset of the engine and every neighbor

    function void reset_state();
      int next_int;
      int next_fp;
      uops.delete();
      stage.delete();
      writes.delete();
      timed.delete();
      long_ops.delete();
      fills.delete();
      lsu.delete();
      bus_owner.delete();
      div_busy_at.delete();
      fdiv_busy_at.delete();
      early_count.delete();
      late_count.delete();
      report_count.delete();
      flush_script.delete();
      div_busy_plan.delete();
      fdiv_busy_plan.delete();
      busy_script = 0;
      cycle = 0;
      credits = 0;
      credits_peak = 0;
      commit_turn = 0;
      clear_next = '0;
      cancel_next = '0;
      miss_expect = '0;
      last_div = -100;
      last_fdiv = -100;
      div_burst = 0;
      fdiv_burst = 0;
      for (int f = 0; f < NUM_FILES; f++) begin
        free_preg[f].delete();
        free_at[f].delete();
        for (int p = 0; p < PREG_MAX; p++) begin
          preg_producer[f][p] = 0;
          reg_writer[f][p] = 0;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        window[t].delete();
        pending[t].delete();
        seq_next[t] = '0;
        flush_now[t] = '{default: 0};
        flush_next[t] = '{default: 0};
        last_flush[t] = -100;
        early_total[t] = 0;
        late_total[t] = 0;
        report_total[t] = 0;
        entries_total[t] = 0;
        for (int a = 0; a < ARCH_REGS; a++) begin
          map_preg[t][INT_FILE][a] = (a == 0) ? ZERO_PREG : 1 + (ARCH_REGS - 1) * t + a - 1;
          map_preg[t][FP_FILE][a]  = ARCH_REGS * t + a;
        end
      end
      next_int = 1 + (ARCH_REGS - 1) * NUM_THREADS;
      next_fp  = ARCH_REGS * NUM_THREADS;
      for (int p = next_int; p < INT_PREGS; p++) begin
        free_preg[INT_FILE].push_back(p);
        free_at[INT_FILE].push_back(0);
      end
      for (int p = next_fp; p < FP_PREGS; p++) begin
        free_preg[FP_FILE].push_back(p);
        free_at[FP_FILE].push_back(0);
      end
      for (int b = 0; b < ROB_BANKS; b++) begin
        rob_free[b].delete();
        for (int r = 0; r < ROB_ROWS; r++) rob_free[b].push_back(r);
      end
      r1_out = '0;
      ds_out = '0;
      flush_out = '0;
      lsu_valid_out = '0;
      lsu_status_out = '{default: LSU_HIT};
      late_valid_out = '0;
      late_out = '0;
      div_busy_out = 1'b0;
      fdiv_busy_out = 1'b0;
    endfunction

    // stimulus

    function int pick_class();
      int total;
      int draw;
      total = 0;
      for (int c = 0; c < NUM_CLASSES; c++) total += knobs.class_weight[c];
      draw = rng.below(total);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (draw < knobs.class_weight[c]) return c;
        draw -= knobs.class_weight[c];
      end
      return 0;
    endfunction

    function int pick_areg(bit fp);
      int span;
      span = (knobs.dep_regs < ARCH_REGS - 1) ? knobs.dep_regs : ARCH_REGS - 1;
      if (fp) return rng.below(span + 1);
      return 1 + rng.below(span);
    endfunction

    function void set_src(sched_uop u, int s, bit fp);
      u.arch_src_valid[s] = 1;
      u.arch_src_fp[s] = fp;
      if (!fp && rng.chance(knobs.zero_src_pct)) u.arch_src[s] = 0;
      else u.arch_src[s] = pick_areg(fp);
    endfunction

    function void set_dst(sched_uop u, bit fp);
      u.arch_dst_valid = 1;
      u.arch_dst_fp = fp;
      if (!fp && rng.chance(3)) u.arch_dst = 0;
      else u.arch_dst = pick_areg(fp);
    endfunction

    function sched_uop random_uop(int t);
      sched_uop   u;
      uop_class_e c;
      c = uop_class_e'(pick_class());
      u = new(next_uid++, t, c);
      case (c)
        CLASS_ALU: begin
          for (int s = 0; s < rng.below(3); s++) set_src(u, s, 0);
          set_dst(u, 0);
        end
        CLASS_BRANCH: begin
          for (int s = 0; s < 1 + rng.below(2); s++) set_src(u, s, 0);
          if (rng.chance(20)) set_dst(u, 0);
        end
        CLASS_MUL, CLASS_DIV: begin
          set_src(u, 0, 0);
          set_src(u, 1, 0);
          set_dst(u, 0);
        end
        CLASS_LOAD: begin
          set_src(u, 0, 0);
          set_dst(u, rng.chance(20));
        end
        CLASS_STORE: begin
          set_src(u, 0, 0);
          set_src(u, 1, rng.chance(25));
        end
        CLASS_FPU: begin
          // the addend (source 2) is always an FP register
          for (int s = 0; s < 1 + rng.below(3); s++) set_src(u, s, !rng.chance(15) || s == 2);
          set_dst(u, !rng.chance(15));
        end
        default: begin
          set_src(u, 0, 1);
          set_src(u, 1, 1);
          set_dst(u, 1);
        end
      endcase
      if (rng.chance(knobs.exc_pct)) begin
        u.exc = 1;
        u.arch_dst_valid = 0;
      end
      uops[u.uid] = u;
      return u;
    endfunction

    // register numbers of directed cases wrap into the small build's register files
    function int fold(int areg, bit fp);
      if (fp) return areg % ARCH_REGS;
      if (areg == 0) return 0;
      return 1 + (areg - 1) % (ARCH_REGS - 1);
    endfunction

    // directed micro-op, a negative register number means no operand
    function sched_uop make(int t, uop_class_e c, int dst, int src0 = -1, int src1 = -1, bit fp = 0,
                            string label = "");
      sched_uop u;
      u = new(next_uid++, t, c);
      u.label = label;
      if (src0 >= 0) begin
        u.arch_src_valid[0] = 1;
        u.arch_src_fp[0] = fp;
        u.arch_src[0] = fold(src0, fp);
      end
      if (src1 >= 0) begin
        u.arch_src_valid[1] = 1;
        u.arch_src_fp[1] = fp;
        u.arch_src[1] = fold(src1, fp);
      end
      if (dst >= 0) begin
        u.arch_dst_valid = 1;
        u.arch_dst_fp = fp;
        u.arch_dst = fold(dst, fp);
      end
      uops[u.uid] = u;
      pending[t].push_back(u);
      return u;
    endfunction

    function void after(sched_uop u, sched_uop trigger, int offset, int issue_index = 0);
      u.trigger = trigger.uid;
      u.trigger_issue = issue_index;
      u.trigger_offset = offset;
    endfunction

    function void script_flush(int t, bit full, sched_uop boundary, sched_uop trigger = null,
                               int offset = 0, longint at = -1);
      flush_script_t f;
      f.at = at;
      f.thread = t;
      f.full = full;
      f.boundary = (boundary == null) ? 0 : boundary.uid;
      f.trigger = (trigger == null) ? 0 : trigger.uid;
      f.trigger_offset = offset;
      flush_script.push_back(f);
    endfunction

    // value model

    function void schedule_write(sched_uop u, longint at);
      write_t w;
      if (!u.dst_valid) return;
      w.at   = at;
      w.file = u.dst_tag.fp;
      w.preg = u.dst_tag.preg;
      w.uid  = u.uid;
      writes.push_back(w);
    endfunction

    function void apply_writes();
      for (int i = writes.size() - 1; i >= 0; i--) begin
        if (writes[i].at <= cycle) begin
          if (!(uops.exists(writes[i].uid) && uops[writes[i].uid].killed))
            reg_writer[writes[i].file][writes[i].preg] = writes[i].uid;
          writes.delete(i);
        end
      end
    endfunction

    function void complete(sched_uop u);
      u.completed = 1;
      u.in_flight = 0;
      u.waiting_fill = 0;
      u.complete_cycle = cycle;
    endfunction

    // entry accounting

    function longint key(longint at, int t);
      return at * NUM_THREADS + t;
    endfunction

    function void bump(ref int counts[longint], input longint at, input int t, input int amount);
      longint k;
      k = key(at, t);
      if (!counts.exists(k)) counts[k] = 0;
      counts[k] += amount;
    endfunction

    function void set_release(sched_uop u, longint early, longint late);
      longint new_early;
      longint new_late;
      if (!u.has_entry) return;
      new_early = (early < u.release_early) ? early : u.release_early;
      new_late  = (late < u.release_late) ? late : u.release_late;
      if (new_early != u.release_early) begin
        if (u.release_early != NEVER) bump(early_count, u.release_early, u.thread, -1);
        bump(early_count, new_early, u.thread, 1);
        u.release_early = new_early;
      end
      if (new_late != u.release_late) begin
        if (u.release_late != NEVER) bump(late_count, u.release_late, u.thread, -1);
        bump(late_count, new_late, u.thread, 1);
        u.release_late = new_late;
      end
    endfunction

    function void check_accounting(longint at);
      longint k;
      if (at < 0) return;
      for (int t = 0; t < NUM_THREADS; t++) begin
        k = key(at, t);
        if (early_count.exists(k)) begin
          early_total[t] += early_count[k];
          early_count.delete(k);
        end
        if (late_count.exists(k)) begin
          late_total[t] += late_count[k];
          late_count.delete(k);
        end
        if (report_count.exists(k)) begin
          report_total[t] += report_count[k];
          report_count.delete(k);
        end
        if (report_total[t] > early_total[t])
          fail($sformatf(
               "thread %0d: %0d entries released or killed by cycle %0d, at most %0d could be",
               t,
               report_total[t],
               at,
               early_total[t]
               ));
        if (report_total[t] < late_total[t])
          fail($sformatf(
               "thread %0d: %0d entries released or killed by cycle %0d, at least %0d must be",
               t,
               report_total[t],
               at,
               late_total[t]
               ));
        // resynchronise after a reported error so that one fault is reported once
        if (report_total[t] > early_total[t]) report_total[t] = early_total[t];
        if (report_total[t] < late_total[t]) report_total[t] = late_total[t];
      end
    endfunction

    function void take_release(logic [NUM_THREADS-1:0][SCHED_CNT_W-1:0] released,
                               logic [NUM_THREADS-1:0][SCHED_CNT_W-1:0] killed);
      int amount;
      for (int t = 0; t < NUM_THREADS; t++) begin
        amount = int'(released[t]) + int'(killed[t]);
        if (amount != 0) bump(report_count, cycle, t, amount);
        credits -= amount;
        if (killed[t] != 0) begin
          count("kill_report");
          if (cycle - last_flush[t] > KILL_LAG)
            fail($sformatf("thread %0d: o_kill %0d without a flush", t, killed[t]));
        end
      end
      if (credits < 0) begin
        fail($sformatf("more scheduler entries returned than taken (%0d)", credits));
        credits = 0;
      end
    endfunction

    // issue ports and announcements

    function void check_announce(poison_t clear, poison_t cancel);
      if (clear != clear_next) fail($sformatf("o_spec_clear %b, expected %b", clear, clear_next));
      if (cancel != cancel_next)
        fail($sformatf("o_spec_cancel %b, expected %b", cancel, cancel_next));
      if (clear != 0) count("clear");
      if (cancel != 0) count("cancel");
      if ($countones(clear_next | cancel_next) > 1) count("two_announced");
      clear_next  = '0;
      cancel_next = '0;
    endfunction

    function poison_t expected_poison(sched_uop u);
      poison_t  bits;
      sched_uop p;
      bits = '0;
      for (int s = 0; s < NUM_SRCS; s++) begin
        if (!u.src_valid[s] || u.src_producer[s] == 0 || !uops.exists(u.src_producer[s])) continue;
        p = uops[u.src_producer[s]];
        if (!p.is_load()) continue;
        for (int i = p.issue_cycle.size() - 1; i >= 0; i--) begin
          if (p.issue_cycle[i] == cycle - 4)
            bits[slot_of(p.issue_port[i], p.issue_cycle[i])] = 1'b1;
        end
      end
      return bits;
    endfunction

    function void check_bundle(sched_uop u, int port, issue_t b);
      if (b.thread != thread_t'(u.thread) || b.seq != u.seq || b.rob != u.rob || b.uop_class != u.cls)
        fail($sformatf(
             "%s on P%0d: thread %0d seq %0d rob %0d class %0d do not match",
             u.name(),
             port,
             b.thread,
             b.seq,
             b.rob,
             b.uop_class
             ));
      for (int s = 0; s < NUM_SRCS; s++) begin
        if (b.src_valid[s] != u.src_valid[s] || (u.src_valid[s] && b.src_tag[s] != u.src_tag[s]))
          fail($sformatf(
               "%s on P%0d: source %0d is %0d/%0h, dispatched %0d/%0h",
               u.name(),
               port,
               s,
               b.src_valid[s],
               b.src_tag[s],
               u.src_valid[s],
               u.src_tag[s]
               ));
      end
      if (b.dst_valid != u.dst_valid || (u.dst_valid && b.dst_tag != u.dst_tag))
        fail($sformatf(
             "%s on P%0d: destination %0d/%0h, dispatched %0d/%0h",
             u.name(),
             port,
             b.dst_valid,
             b.dst_tag,
             u.dst_valid,
             u.dst_tag
             ));
      if (u.takes_ckpt && b.ckpt != u.ckpt)
        fail($sformatf("%s on P%0d: checkpoint %0d, dispatched %0d", u.name(), port, b.ckpt, u.ckpt
             ));
      if (!port_legal(u.cls, port)) fail($sformatf("%s issued on P%0d", u.name(), port));
    endfunction

    function void check_order(sched_uop u);
      foreach (window[u.thread][i]) begin
        sched_uop o;
        o = window[u.thread][i];
        if (o == u) break;
        if (o.cls == CLASS_STORE && !o.exc && !o.killed && !(o.confirm_cycle >= 0 && o.confirm_cycle < cycle))
          fail($sformatf("%s issued while the older %s is in the scheduler", u.name(), o.name()));
      end
    endfunction

    function void check_operands(sched_uop u);
      int file;
      int preg;
      for (int s = 0; s < NUM_SRCS; s++) begin
        if (!u.src_valid[s]) continue;
        file = u.src_tag[s].fp;
        preg = u.src_tag[s].preg;
        if (file == INT_FILE && preg == ZERO_PREG) continue;
        if (reg_writer[file][preg] != u.src_producer[s])
          fail($sformatf(
               "%s reads source %0d (%s %0d) from uid %0d, its producer is uid %0d",
               u.name(),
               s,
               file ? "fp" : "int",
               preg,
               reg_writer[file][preg],
               u.src_producer[s]
               ));
      end
    endfunction

    function void check_long_rules(sched_uop u, int port);
      if (u.cls == CLASS_DIV) begin
        if (cycle - last_div <= 2)
          fail($sformatf("%s issued %0d cycles after the previous DIV", u.name(), cycle - last_div
               ));
        if (div_busy_at.exists(cycle - 2) && div_busy_at[cycle-2])
          fail($sformatf("%s issued two cycles after i_div_busy", u.name()));
        if (div_busy_at.exists(cycle - 1) && div_busy_at[cycle-1]) count("div_after_busy_1");
        last_div = cycle;
      end
      if (u.cls == CLASS_FDIV) begin
        if (cycle - last_fdiv <= 2)
          fail($sformatf("%s issued %0d cycles after the previous FDIV", u.name(), cycle - last_fdiv
               ));
        if (fdiv_busy_at.exists(cycle - 2) && fdiv_busy_at[cycle-2])
          fail($sformatf("%s issued two cycles after i_fdiv_busy", u.name()));
        if (fdiv_busy_at.exists(cycle - 1) && fdiv_busy_at[cycle-1]) count("fdiv_after_busy_1");
        last_fdiv = cycle;
      end
    endfunction

    function lsu_status_e pick_status(sched_uop u, int issue_index);
      int draw;
      if (issue_index < u.status_plan.size()) return u.status_plan[issue_index];
      if (!random_mode) return LSU_HIT;
      draw = rng.below(100);
      if (draw < knobs.hit_pct) return LSU_HIT;
      if (draw < knobs.hit_pct + knobs.miss_pct) return LSU_MISS;
      return LSU_CONFLICT;
    endfunction

    function void take_issue(int port, issue_t b, poison_t clear, poison_t cancel);
      sched_uop u;
      bit cancelled;
      int index;
      int latency;
      poison_t expected;
      lsu_record_t record;
      if (!uops.exists(b.payload)) begin
        fail($sformatf(
             "P%0d issues unknown micro-op uid %0d (thread %0d seq %0d)",
             port,
             b.payload,
             b.thread,
             b.seq
             ));
        return;
      end
      u = uops[b.payload];
      if (trace)
        $display(
            "TRACE %0d P%0d %s poison %b clear %b cancel %b ds %0d issues %0d srcs %0d %0d %0d",
            cycle,
            port,
            u.name(),
            b.poison,
            clear,
            cancel,
            u.ds_cycle,
            u.issue_cycle.size(),
            u.src_producer[0],
            u.src_producer[1],
            u.src_producer[2]
        );
      count("issue");
      count($sformatf("issue_p%0d", port));
      check_bundle(u, port, b);
      if (u.exc) fail($sformatf("%s with a decode exception issued", u.name()));
      if (!u.dispatched || cycle < u.ds_cycle + 2)
        fail($sformatf("%s issued in cycle %0d, dispatched in %0d", u.name(), cycle, u.ds_cycle));
      index = u.issue_cycle.size();
      u.issue_cycle.push_back(cycle);
      u.issue_port.push_back(port);
      u.issue_poison.push_back(b.poison);
      cancelled = (b.poison & cancel) != 0;
      // planted model faults prove that the checks can fire
      if (fault == 2) cancelled = 0;
      u.issue_cancelled.push_back(cancelled);
      check_long_rules(u, port);

      // the LSU owes a status for every load on P3 or P4
      if (u.is_load()) begin
        record.uid = u.uid;
        record.port = port;
        record.appear = cycle;
        record.slot = slot_of(port, cycle);
        record.cancelled = cancelled || u.killed;
        record.status = pick_status(u, index);
        if (record.cancelled && index >= u.status_plan.size())
          record.status = lsu_status_e'(rng.below(3));
        lsu.push_back(record);
      end

      if (u.killed) begin
        if (cycle > u.kill_cycle + 1)
          fail($sformatf("%s issued in cycle %0d, killed in %0d", u.name(), cycle, u.kill_cycle));
        count("issue_of_killed");
        return;
      end
      if (u.completed) fail($sformatf("%s issued again after it completed", u.name()));
      else if (u.in_flight)
        fail($sformatf(
             "%s issued again while its issue of cycle %0d is in flight", u.name(), u.confirm_cycle
             ));

      // a bit that the select cycle's hit clear removes may already be gone from the bundle, because
      // the clear acts on every value written at that edge. A bit that is cancelled must be there.
      expected = expected_poison(u);
      if ((b.poison & ~expected) != 0 || (expected & cancel & ~b.poison) != 0 ||
          (expected & ~b.poison & ~clear) != 0)
        fail($sformatf(
             "%s poison %b, expected %b (clear %b cancel %b)",
             u.name(),
             b.poison,
             expected,
             clear,
             cancel
             ));
      if ((expected & ~b.poison) != 0) count("bundle_bit_cleared_early");
      if (b.poison != 0) count("poisoned_issue");
      if (cancelled) begin
        count("cancelled_issue");
        if (u.is_load()) count("cancelled_load");
        return;
      end
      if ((b.poison & ~clear) != 0)
        fail($sformatf("%s poison %b not resolved in its issue cycle", u.name(), b.poison & ~clear
             ));
      if (b.poison != 0) count("cleared_issue");

      if (u.is_load()) check_order(u);
      check_operands(u);
      if (index > 0) count("reissue");

      latency = result_latency(u.cls);
      if (latency != 0 && !(u.cls == CLASS_LOAD && record.status != LSU_HIT)) begin
        longint bus;
        bus = (cycle + latency) * NUM_PORTS + port;
        // a killed micro-op is dropped by its unit and gives up its result cycle
        if (bus_owner.exists(bus) && uops.exists(bus_owner[bus]) && !uops[bus_owner[bus]].killed)
          fail($sformatf(
               "%s on P%0d returns in cycle %0d on the same bus as %s issued in %0d",
               u.name(),
               port,
               cycle + latency,
               uops[bus_owner[bus]].name(),
               uops[bus_owner[bus]].confirm_cycle
               ));
        bus_owner[bus] = u.uid;
      end

      u.in_flight = 1;
      u.confirm_cycle = cycle;
      if (!u.is_load()) set_release(u, cycle - 1, cycle - 1 + RELEASE_LAG);
      case (u.cls)
        CLASS_ALU, CLASS_BRANCH: begin
          schedule_write(u, cycle + ((fault == 1) ? 2 : 1));
          complete(u);
        end
        CLASS_STORE: complete(u);
        CLASS_MUL, CLASS_FPU: begin
          schedule_write(u, cycle + latency);
          u.complete_at = cycle + latency - 1;
          timed.push_back(u);
        end
        CLASS_DIV, CLASS_FDIV: begin
          u.late_due = cycle +
              ((u.latency > 0) ? u.latency : rng.range(knobs.long_min, knobs.long_max));
          long_ops.push_back(u);
          count("long_issue");
        end
        default: ;
      endcase
    endfunction

    function void take_issues(logic [NUM_PORTS-1:0] valid, issue_t [NUM_PORTS-1:0] bundle,
                              poison_t clear, poison_t cancel);
      int loads;
      loads = 0;
      check_announce(clear, cancel);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!valid[p]) continue;
        take_issue(p, bundle[p], clear, cancel);
        if (p == PORT_LOAD0 || p == PORT_LOAD1) loads++;
      end
      if (loads == NUM_LOAD_PORTS) count("two_loads");
      if (valid[PORT_MUL] && uops.exists(bundle[PORT_MUL].payload)) begin
        if (bundle[PORT_MUL].uop_class == CLASS_ALU) count("alu_on_p2");
        if (bundle[PORT_MUL].uop_class == CLASS_MUL) count("mul_on_p2");
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        sched_uop u;
        sched_uop producer;
        if (!valid[p] || !uops.exists(bundle[p].payload)) continue;
        u = uops[bundle[p].payload];
        for (int s = 0; s < NUM_SRCS; s++) begin
          if (!u.src_valid[s] || !uops.exists(u.src_producer[s])) continue;
          producer = uops[u.src_producer[s]];
          if ((producer.cls == CLASS_ALU || producer.cls == CLASS_BRANCH) &&
              producer.last_issue() == cycle - 1 && producer.confirm_cycle == cycle - 1)
            count("back_to_back");
        end
      end
    endfunction

    // units other than the load ports

    function void complete_timed();
      for (int i = timed.size() - 1; i >= 0; i--) begin
        if (timed[i].complete_at <= cycle) begin
          complete(timed[i]);
          timed.delete(i);
        end
      end
    endfunction

    function late_t late_report(sched_uop u);
      late_t l;
      l = '0;
      l.thread = thread_t'(u.thread);
      l.rob = u.rob;
      l.seq = u.seq;
      l.tag_valid = u.dst_valid;
      l.tag = u.dst_tag;
      return l;
    endfunction

    function int oldest_due(ref sched_uop list[$], input bit fill);
      int best;
      longint due;
      longint best_due;
      best = -1;
      best_due = NEVER;
      foreach (list[i]) begin
        due = fill ? list[i].complete_at : list[i].late_due;
        if (due <= cycle && due < best_due) begin
          best = i;
          best_due = due;
        end
      end
      return best;
    endfunction

    function void drive_late();
      int i;
      sched_uop u;
      late_valid_out = '0;
      late_out = '0;
      i = oldest_due(fills, 1);
      if (i >= 0) begin
        u = fills[i];
        fills.delete(i);
        late_valid_out[LATE_FILL] = 1'b1;
        late_out[LATE_FILL] = late_report(u);
        schedule_write(u, cycle + LATE_READ_DELAY);
        complete(u);
        count("fill");
      end
      i = oldest_due(long_ops, 0);
      if (i >= 0) begin
        u = long_ops[i];
        long_ops.delete(i);
        late_valid_out[LATE_LONG] = 1'b1;
        late_out[LATE_LONG] = late_report(u);
        schedule_write(u, cycle + LATE_READ_DELAY);
        complete(u);
        count("long_done");
      end
    endfunction

    // registers on the free lists, including those not yet reusable
    function void free_vectors(output logic [INT_PREGS-1:0] int_free,
                               output logic [FP_PREGS-1:0] fp_free);
      int_free = '0;
      fp_free  = '0;
      foreach (free_preg[INT_FILE][i]) int_free[free_preg[INT_FILE][i]] = 1'b1;
      foreach (free_preg[FP_FILE][i]) fp_free[free_preg[FP_FILE][i]] = 1'b1;
    endfunction

    function void drive_busy();
      if (busy_script) begin
        div_busy_out  = div_busy_plan.exists(cycle) && div_busy_plan[cycle];
        fdiv_busy_out = fdiv_busy_plan.exists(cycle) && fdiv_busy_plan[cycle];
      end else if (random_mode) begin
        if (div_burst == 0 && rng.chance(knobs.busy_start_pct))
          div_burst = rng.range(1, knobs.busy_max);
        if (fdiv_burst == 0 && rng.chance(knobs.busy_start_pct))
          fdiv_burst = rng.range(1, knobs.busy_max);
        div_busy_out  = div_burst != 0;
        fdiv_busy_out = fdiv_burst != 0;
        if (div_burst != 0) div_burst--;
        if (fdiv_burst != 0) fdiv_burst--;
      end else begin
        div_busy_out  = 1'b0;
        fdiv_busy_out = 1'b0;
      end
      div_busy_at[cycle]  = div_busy_out;
      fdiv_busy_at[cycle] = fdiv_busy_out;
      if (div_busy_out) count("div_busy");
    endfunction

    // commit in program order, freeing the previous mapping

    function void free_reg(int file, int preg);
      if (file == INT_FILE && preg == ZERO_PREG) return;
      free_preg[file].push_front(preg);
      free_at[file].push_front(cycle + FREE_DELAY);
    endfunction

    function void commit();
      int budget;
      int t;
      budget = COMMIT_WIDTH;
      if (random_mode && !rng.chance(knobs.commit_pct)) return;
      for (int k = 0; k < NUM_THREADS && budget > 0; k++) begin
        t = (commit_turn + k) % NUM_THREADS;
        while (budget > 0 && window[t].size() > 0 && window[t][0].completed) begin
          sched_uop u;
          u = window[t].pop_front();
          u.committed = 1;
          if (u.dst_valid) free_reg(u.dst_tag.fp, u.old_preg);
          rob_free[u.rob_bank].push_back(u.rob_row);
          budget--;
        end
      end
      commit_turn = (commit_turn + 1) % NUM_THREADS;
    endfunction

    // recovery

    function bit is_killed_by(sched_uop u, flush_plan_t plan);
      return plan.full || seq_younger(u.seq, plan.seq);
    endfunction

    function void remove_from(ref sched_uop list[$], input sched_uop u);
      for (int i = list.size() - 1; i >= 0; i--) if (list[i] == u) list.delete(i);
    endfunction

    function void kill(sched_uop u);
      u.killed = 1;
      u.kill_cycle = cycle;
      if (u.dst_valid) begin
        map_preg[u.thread][u.dst_tag.fp][u.arch_dst] = u.old_preg;
        free_reg(u.dst_tag.fp, u.dst_tag.preg);
      end
      rob_free[u.rob_bank].push_back(u.rob_row);
      if (!u.dispatched) begin
        remove_from(stage, u);
        if (u.needs_sched()) credits--;
        count("killed_before_ds");
      end else if (u.has_entry) begin
        set_release(u, cycle, cycle + KILL_LAG);
      end
      if (u.dispatched && !u.completed && u.issue_cycle.size() > 0 && !u.in_flight)
        count("killed_in_replay");
      if (u.waiting_fill) count("killed_waiting_fill");
      remove_from(timed, u);
      remove_from(long_ops, u);
      remove_from(fills, u);
      u.in_flight = 0;
      u.waiting_fill = 0;
    endfunction

    function void apply_flushes();
      flush_out = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        flush_now[t]  = flush_next[t];
        flush_next[t] = '{default: 0};
        if (!flush_now[t].valid) continue;
        flush_out[t].valid = 1'b1;
        flush_out[t].full = flush_now[t].full;
        flush_out[t].seq = flush_now[t].seq;
        flush_out[t].ckpt = flush_now[t].ckpt;
        last_flush[t] = cycle;
        if (trace)
          $display(
              "TRACE %0d flush t%0d full %0d seq %0d", cycle, t, flush_now[t].full, flush_now[t].seq
          );
        count(flush_now[t].full ? "flush_full" : "flush_mispredict");
        for (int i = window[t].size() - 1; i >= 0; i--) begin
          sched_uop u;
          u = window[t][i];
          if (!is_killed_by(u, flush_now[t])) break;
          seq_next[t] = u.seq;
          kill(u);
          window[t].delete(i);
        end
        foreach (pending[t][i]) begin
          pending[t][i].killed = 1;
          pending[t][i].kill_cycle = cycle;
        end
        pending[t].delete();
      end
    endfunction

    function void plan_flush(int t, bit full, sched_uop boundary);
      if (flush_next[t].valid) return;
      flush_next[t].valid = 1;
      flush_next[t].full  = full;
      flush_next[t].seq   = full ? seq_t'(0) : boundary.seq;
      flush_next[t].ckpt  = full ? ckpt_idx_t'(0) : boundary.ckpt;
    endfunction

    function void plan_flushes();
      for (int i = flush_script.size() - 1; i >= 0; i--) begin
        flush_script_t f;
        longint at;
        f  = flush_script[i];
        at = f.at;
        if (f.trigger != 0) begin
          sched_uop trigger;
          trigger = uops[f.trigger];
          at = (trigger.issue_cycle.size() > 0) ? trigger.issue_cycle[0] - 1 + f.trigger_offset : NEVER;
        end
        if (at == cycle + 1) begin
          plan_flush(f.thread, f.full, f.full ? null : uops[f.boundary]);
          flush_script.delete(i);
        end
      end
      if (!random_mode) return;
      for (int t = 0; t < NUM_THREADS; t++) begin
        bit replay_waiting;
        replay_waiting = 0;
        foreach (window[t][i]) begin
          sched_uop u;
          u = window[t][i];
          if (u.dispatched && !u.completed && !u.in_flight && u.issue_cycle.size() > 0)
            replay_waiting = 1;
        end
        if (replay_waiting && rng.chance(knobs.replay_flush_pct)) begin
          sched_uop boundary;
          boundary = null;
          foreach (window[t][i]) begin
            if (window[t][i].cls == CLASS_BRANCH && window[t][i].completed) begin
              boundary = window[t][i];
              break;
            end
          end
          count("flush_replay_planned");
          plan_flush(t, boundary == null, boundary);
        end
        if (rng.below(1000) < knobs.full_flush_permille) plan_flush(t, 1, null);
        foreach (window[t][i]) begin
          sched_uop u;
          u = window[t][i];
          if (u.cls == CLASS_BRANCH && u.completed && u.complete_cycle == cycle && rng.chance(
                  knobs.mispredict_pct
              )) begin
            plan_flush(t, 0, u);
            break;
          end
        end
      end
    endfunction

    // load status from the LSU, three cycles after the load is on its port

    function void drive_lsu();
      lsu_valid_out = '0;
      lsu_status_out = '{default: LSU_HIT};
      miss_expect = '0;
      for (int i = lsu.size() - 1; i >= 0; i--) begin
        lsu_record_t r;
        sched_uop u;
        int lane;
        bit live;
        r = lsu[i];
        if (r.appear + 3 != cycle) begin
          if (r.appear + 3 < cycle) lsu.delete(i);
          continue;
        end
        lsu.delete(i);
        lane = r.port - PORT_LOAD0;
        lsu_valid_out[lane] = 1'b1;
        lsu_status_out[lane] = r.status;
        if (trace)
          $display(
              "TRACE %0d status l%0d uid %0d %s cancelled %0d",
              cycle,
              lane,
              r.uid,
              r.status.name(),
              r.cancelled
          );
        if (!uops.exists(r.uid)) continue;
        u = uops[r.uid];
        live = !r.cancelled && !(u.killed && u.kill_cycle <= cycle);
        if (!live) begin
          count("status_ignored");
          continue;
        end
        case (r.status)
          LSU_HIT: begin
            clear_next[r.slot] = 1'b1;
            schedule_write(u, cycle + 1);
            complete(u);
            set_release(u, cycle, cycle + RELEASE_LAG);
            count($sformatf("hit_l%0d", lane));
          end
          LSU_MISS: begin
            cancel_next[r.slot] = 1'b1;
            u.waiting_fill = 1;
            u.complete_at = (u.fill_offset > 0) ? r.appear - 1 + u.fill_offset :
                cycle + rng.range(knobs.fill_min, knobs.fill_max);
            if (u.complete_at <= cycle) u.complete_at = cycle + 1;
            fills.push_back(u);
            set_release(u, cycle, cycle + RELEASE_LAG);
            miss_expect[lane].valid = 1'b1;
            miss_expect[lane].thread = thread_t'(u.thread);
            miss_expect[lane].rob = u.rob;
            miss_expect[lane].seq = u.seq;
            count($sformatf("miss_l%0d", lane));
          end
          default: begin
            cancel_next[r.slot] = 1'b1;
            u.in_flight = 0;
            count($sformatf("conflict_l%0d", lane));
          end
        endcase
      end
      if (lsu_valid_out == '1) count("two_statuses");
    endfunction

    function void check_miss(miss_mark_t [NUM_LOAD_PORTS-1:0] seen);
      for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
        if (seen[l].valid != miss_expect[l].valid || (seen[l].valid && seen[l] != miss_expect[l]))
          fail($sformatf(
               "miss mark on load port %0d is %0d t%0d rob %0d seq %0d, expected %0d t%0d rob %0d seq %0d",
               l,
               seen[l].valid,
               seen[l].thread,
               seen[l].rob,
               seen[l].seq,
               miss_expect[l].valid,
               miss_expect[l].thread,
               miss_expect[l].rob,
               miss_expect[l].seq
               ));
      end
    endfunction

    // rename: allocate in R1, dispatch two cycles later

    function int find_free(int file);
      for (int i = 0; i < free_preg[file].size(); i++) if (free_at[file][i] <= cycle) return i;
      return -1;
    endfunction

    function bit fits(sched_uop u, int t);
      int file;
      if (u.needs_sched() && credits >= SCHED_ENTRIES) return 0;
      if (rob_free[seq_next[t]%ROB_BANKS].size() == 0) return 0;
      if (window[t].size() >= SEQ_LIMIT || window[t].size() >= knobs.window_limit) return 0;
      if (u.arch_dst_valid && !u.exc && !(u.arch_dst == 0 && !u.arch_dst_fp)) begin
        file = u.arch_dst_fp;
        if (find_free(file) < 0) return 0;
      end
      return 1;
    endfunction

    function void rename(sched_uop u, int t);
      int file;
      int preg;
      int i;
      u.seq = seq_next[t];
      seq_next[t] = seq_next[t] + 1'b1;
      u.rob_bank = u.seq % ROB_BANKS;
      u.rob_row = rob_free[u.rob_bank].pop_front();
      u.rob = rob_idx_t'(u.rob_row * ROB_BANKS + u.rob_bank);
      for (int s = 0; s < NUM_SRCS; s++) begin
        if (!u.arch_src_valid[s]) continue;
        file = u.arch_src_fp[s];
        preg = map_preg[t][file][u.arch_src[s]];
        u.src_valid[s] = 1;
        u.src_tag[s].fp = file[0];
        u.src_tag[s].preg = preg_t'(preg);
        u.src_producer[s] = (file == INT_FILE && preg == ZERO_PREG) ? 0 : preg_producer[file][preg];
      end
      if (u.arch_dst_valid && !u.exc && !(u.arch_dst == 0 && !u.arch_dst_fp)) begin
        file = u.arch_dst_fp;
        i = find_free(file);
        preg = free_preg[file][i];
        free_preg[file].delete(i);
        free_at[file].delete(i);
        u.dst_valid = 1;
        u.dst_tag.fp = file[0];
        u.dst_tag.preg = preg_t'(preg);
        u.old_preg = map_preg[t][file][u.arch_dst];
        map_preg[t][file][u.arch_dst] = preg;
        preg_producer[file][preg] = u.uid;
      end
      u.takes_ckpt = u.cls == CLASS_BRANCH && !u.exc;
      u.ckpt = ckpt_idx_t'(u.uid % NUM_CHECKPOINTS);
      u.renamed = 1;
      u.r1_cycle = cycle;
      if (u.needs_sched()) credits++;
      if (credits > credits_peak) credits_peak = credits;
      if (credits == SCHED_ENTRIES) count("scheduler_full");
      window[t].push_back(u);
      stage.push_back(u);
    endfunction

    function r1_slot_t r1_slot(sched_uop u, bit second);
      r1_slot_t r;
      r = '0;
      r.valid = 1'b1;
      r.thread = thread_t'(u.thread);
      r.second = second;
      r.seq = u.seq;
      r.uop.ftag = ftag_t'(u.uid);
      r.uop.uop_class = u.cls;
      for (int s = 0; s < NUM_SRCS; s++) begin
        r.uop.src[s].valid = u.arch_src_valid[s];
        r.uop.src[s].fp = u.arch_src_fp[s];
        r.uop.src[s].areg = areg_t'(u.arch_src[s]);
      end
      r.uop.dst.valid = u.arch_dst_valid;
      r.uop.dst.fp = u.arch_dst_fp;
      r.uop.dst.areg = areg_t'(u.arch_dst);
      r.uop.ckpt = u.takes_ckpt;
      r.uop.exc = u.exc;
      r.uop.payload = u.uid;
      r.int_dst = u.dst_valid && !u.dst_tag.fp;
      r.fp_dst = u.dst_valid && u.dst_tag.fp;
      r.is_load = u.is_load() && !u.exc;
      r.is_store = u.cls == CLASS_STORE && !u.exc;
      r.needs_sched = u.needs_sched();
      r.takes_ckpt = u.takes_ckpt;
      r.ckpt = u.ckpt;
      r.preg = u.dst_valid ? u.dst_tag.preg : preg_t'(0);
      r.rob = u.rob;
      return r;
    endfunction

    function ds_slot_t ds_slot(sched_uop u);
      ds_slot_t d;
      d = '0;
      d.valid = 1'b1;
      d.thread = thread_t'(u.thread);
      d.seq = u.seq;
      d.rob = u.rob;
      d.ftag = ftag_t'(u.uid);
      d.uop_class = u.cls;
      for (int s = 0; s < NUM_SRCS; s++) begin
        d.src_valid[s] = u.src_valid[s];
        d.src_tag[s]   = u.src_valid[s] ? u.src_tag[s] : tag_t'(0);
      end
      d.dst_valid = u.dst_valid;
      d.dst_areg = areg_t'(u.arch_dst);
      d.dst_tag = u.dst_tag;
      d.old_preg = preg_t'(u.old_preg);
      d.is_load = u.is_load() && !u.exc;
      d.is_store = u.cls == CLASS_STORE && !u.exc;
      d.needs_sched = u.needs_sched();
      d.takes_ckpt = u.takes_ckpt;
      d.ckpt = u.ckpt;
      d.exc = u.exc;
      d.cause = u.exc ? 6'd2 : 6'd0;
      d.payload = u.uid;
      return d;
    endfunction

    function bit ds_due(sched_uop u);
      if (cycle < u.r1_cycle + 2 || cycle < u.ds_at) return 0;
      if (u.trigger != 0) begin
        sched_uop trigger;
        trigger = uops[u.trigger];
        if (trigger.issue_cycle.size() <= u.trigger_issue) return 0;
        if (cycle < trigger.issue_cycle[u.trigger_issue] - 1 + u.trigger_offset) return 0;
      end
      return 1;
    endfunction

    function void dispatch();
      int n;
      int used[$];
      bit blocked[NUM_THREADS];
      ds_out = '0;
      n = 0;
      for (int t = 0; t < NUM_THREADS; t++) blocked[t] = 0;
      for (int i = 0; i < stage.size() && n < RENAME_WIDTH; i++) begin
        sched_uop u;
        bit known;
        u = stage[i];
        if (blocked[u.thread]) continue;
        known = 0;
        foreach (used[k]) if (used[k] == u.thread) known = 1;
        if (!ds_due(u) || (!known && used.size() == MAX_SHARE_THREADS)) begin
          blocked[u.thread] = 1;
          continue;
        end
        if (!known) used.push_back(u.thread);
        ds_out[n] = ds_slot(u);
        if (trace) $display("TRACE %0d ds slot %0d %s", cycle, n, u.name());
        n++;
        u.dispatched = 1;
        u.ds_cycle   = cycle;
        u.ds_slot    = n;
        if (u.needs_sched()) begin
          u.has_entry = 1;
          entries_total[u.thread]++;
        end else begin
          complete(u);
          count("exception_slot");
        end
        stage.delete(i);
        i--;
      end
      if (n == RENAME_WIDTH) count("full_dispatch");
    endfunction

    function void allocate();
      int order  [$];
      int slot;
      int share;
      int chosen;
      r1_out = '0;
      if (random_mode && !rng.chance(knobs.group_pct)) return;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush_now[t].valid || flush_next[t].valid) continue;
        if (random_mode ? !knobs.thread_mask[t] : pending[t].size() == 0) continue;
        order.insert(rng.below(order.size() + 1), t);
      end
      slot   = 0;
      chosen = 0;
      foreach (order[k]) begin
        int t;
        bit took;
        t = order[k];
        if (chosen == MAX_SHARE_THREADS || slot == RENAME_WIDTH) break;
        share = (chosen == 0 && random_mode) ? rng.range(1, RENAME_WIDTH) : RENAME_WIDTH - slot;
        took  = 0;
        for (int s = 0; s < share && slot < RENAME_WIDTH; s++) begin
          sched_uop u;
          if (pending[t].size() == 0) begin
            if (!random_mode) break;
            pending[t].push_back(random_uop(t));
          end
          u = pending[t][0];
          if (!fits(u, t)) begin
            count("rename_stall");
            break;
          end
          void'(pending[t].pop_front());
          rename(u, t);
          r1_out[slot] = r1_slot(u, chosen == 1);
          slot++;
          took = 1;
        end
        if (took) chosen++;
      end
    endfunction

    // first dispatch after reset: no destination, so no R1 allocation is needed
    function void dispatch_after_reset();
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        sched_uop u;
        int t;
        t = (s / 2) % NUM_THREADS;
        u = new(next_uid++, t, (s % 2 == 0) ? CLASS_STORE : CLASS_BRANCH);
        u.label = "first";
        set_src(u, 0, 0);
        set_src(u, 1, 0);
        uops[u.uid] = u;
        rename(u, t);
        u.r1_cycle = -2;
      end
      count("dispatch_after_reset");
    endfunction

    // one cycle of the neighbors, with the outputs of the cycle already taken
    function void neighbors();
      complete_timed();
      drive_late();
      commit();
      apply_flushes();
      drive_lsu();
      plan_flushes();
      dispatch();
      allocate();
      drive_busy();
    endfunction

    function void watchdog();
      for (int t = 0; t < NUM_THREADS; t++) begin
        foreach (window[t][i]) begin
          sched_uop u;
          u = window[t][i];
          if (u.dispatched && !u.completed && cycle - u.ds_cycle > WATCHDOG) begin
            fail($sformatf(
                 "%s dispatched in cycle %0d has not completed (%0d issues)",
                 u.name(),
                 u.ds_cycle,
                 u.issue_cycle.size()
                 ));
            u.ds_cycle = cycle;
          end
        end
      end
    endfunction

    function void prune();
      int unsigned ids[$];
      foreach (uops[id]) begin
        sched_uop u;
        u = uops[id];
        if ((u.committed && cycle - u.complete_cycle > 32) || (u.killed && cycle - u.kill_cycle > 32))
          ids.push_back(id);
      end
      foreach (ids[i]) uops.delete(ids[i]);
    endfunction

    function bit idle();
      for (int t = 0; t < NUM_THREADS; t++)
      if (window[t].size() != 0 || pending[t].size() != 0) return 0;
      return stage.size() == 0 && timed.size() == 0 && long_ops.size() == 0 && fills.size() == 0 &&
             lsu.size() == 0 && flush_script.size() == 0;
    endfunction

    function int outstanding();
      int total;
      total = 0;
      for (int t = 0; t < NUM_THREADS; t++) total += window[t].size() + pending[t].size();
      return total;
    endfunction
  endclass

endpackage
