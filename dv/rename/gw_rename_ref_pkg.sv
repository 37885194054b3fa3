package gw_rename_ref_pkg;
  import gw_pkg::*;

  typedef logic [INT_PREGS-1:0] int_set_t;
  typedef logic [FP_PREGS-1:0] fp_set_t;

  // reset mapping
  function automatic preg_t reset_int_preg(int thread, int areg);
    if (areg == 0) return preg_t'(ZERO_PREG);
    return preg_t'(1 + (ARCH_REGS - 1) * thread + areg - 1);
  endfunction

  function automatic preg_t reset_fp_preg(int thread, int areg);
    return preg_t'(ARCH_REGS * thread + areg);
  endfunction

  typedef gw_tb_random_pkg::tb_random rename_random;

  // speculative and committed state of both register files
  class rename_model;
    preg_t spec_int[NUM_THREADS][ARCH_REGS];
    preg_t spec_fp[NUM_THREADS][ARCH_REGS];
    preg_t arch_int[NUM_THREADS][ARCH_REGS];
    preg_t arch_fp[NUM_THREADS][ARCH_REGS];
    int_set_t free_int;
    fp_set_t free_fp;
    int_set_t busy_int[NUM_THREADS];
    fp_set_t busy_fp[NUM_THREADS];

    // checkpoints
    bit ckpt_live[NUM_CHECKPOINTS];
    thread_t ckpt_owner[NUM_CHECKPOINTS];
    longint ckpt_age[NUM_CHECKPOINTS];
    preg_t snap_int[NUM_CHECKPOINTS][ARCH_REGS];
    preg_t snap_fp[NUM_CHECKPOINTS][ARCH_REGS];
    int_set_t mask_int[NUM_CHECKPOINTS];
    fp_set_t mask_fp[NUM_CHECKPOINTS];

    function new();
      reset();
    endfunction

    function void reset();
      free_int = '1;
      free_fp = '1;
      free_int[ZERO_PREG] = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        busy_int[t] = '0;
        busy_fp[t]  = '0;
        for (int a = 0; a < ARCH_REGS; a++) begin
          spec_int[t][a] = reset_int_preg(t, a);
          spec_fp[t][a] = reset_fp_preg(t, a);
          arch_int[t][a] = spec_int[t][a];
          arch_fp[t][a] = spec_fp[t][a];
          free_int[spec_int[t][a]] = 1'b0;
          free_fp[spec_fp[t][a]] = 1'b0;
        end
      end
      for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
        ckpt_live[k] = 1'b0;
        ckpt_owner[k] = '0;
        ckpt_age[k] = -1;
        mask_int[k] = '0;
        mask_fp[k] = '0;
      end
    endfunction

    // rename one valid R1 slot in program order and return its DS image
    function ds_slot_t rename(r1_slot_t slot, longint age);
      ds_slot_t ds;
      int t;
      t              = int'(slot.thread);
      ds             = '0;
      ds.valid       = 1'b1;
      ds.thread      = slot.thread;
      ds.seq         = slot.seq;
      ds.rob         = slot.rob;
      ds.ftag        = slot.uop.ftag;
      ds.uop_class   = slot.uop.uop_class;
      ds.is_load     = slot.is_load;
      ds.is_store    = slot.is_store;
      ds.needs_sched = slot.needs_sched;
      ds.takes_ckpt  = slot.takes_ckpt;
      ds.ckpt        = slot.ckpt;
      ds.exc         = slot.uop.exc;
      ds.cause       = slot.uop.cause;
      ds.payload     = slot.uop.payload;

      for (int s = 0; s < NUM_SRCS; s++) begin
        ds.src_valid[s] = slot.uop.src[s].valid;
        ds.src_tag[s].fp = slot.uop.src[s].fp;
        ds.src_tag[s].preg    = slot.uop.src[s].fp ? spec_fp[t][slot.uop.src[s].areg]
                                                   : spec_int[t][slot.uop.src[s].areg];
      end

      ds.dst_valid = slot.int_dst || slot.fp_dst;
      ds.dst_areg = slot.uop.dst.areg;
      ds.dst_tag.fp = slot.fp_dst;
      ds.dst_tag.preg = slot.preg;
      if (slot.int_dst) begin
        ds.old_preg = spec_int[t][slot.uop.dst.areg];
        spec_int[t][slot.uop.dst.areg] = slot.preg;
        free_int[slot.preg] = 1'b0;
        busy_int[t][slot.preg] = 1'b1;
        for (int k = 0; k < NUM_CHECKPOINTS; k++)
        if (ckpt_live[k] && ckpt_owner[k] == slot.thread) mask_int[k][slot.preg] = 1'b1;
      end else if (slot.fp_dst) begin
        ds.old_preg = spec_fp[t][slot.uop.dst.areg];
        spec_fp[t][slot.uop.dst.areg] = slot.preg;
        free_fp[slot.preg] = 1'b0;
        busy_fp[t][slot.preg] = 1'b1;
        for (int k = 0; k < NUM_CHECKPOINTS; k++)
        if (ckpt_live[k] && ckpt_owner[k] == slot.thread) mask_fp[k][slot.preg] = 1'b1;
      end

      // the snapshot includes the branch's own destination
      if (slot.takes_ckpt) begin
        ckpt_live[slot.ckpt]  = 1'b1;
        ckpt_owner[slot.ckpt] = slot.thread;
        ckpt_age[slot.ckpt]   = age;
        mask_int[slot.ckpt]   = '0;
        mask_fp[slot.ckpt]    = '0;
        for (int a = 0; a < ARCH_REGS; a++) begin
          snap_int[slot.ckpt][a] = spec_int[t][a];
          snap_fp[slot.ckpt][a]  = spec_fp[t][a];
        end
      end
      return ds;
    endfunction

    function void commit(commit_t c);
      int t;
      t = int'(c.thread);
      if (!c.dst_valid) return;
      if (c.dst_fp) begin
        arch_fp[t][c.dst_areg] = c.dst_preg;
        free_fp[c.old_preg] = 1'b1;
        busy_fp[t][c.dst_preg] = 1'b0;
      end else begin
        arch_int[t][c.dst_areg] = c.dst_preg;
        free_int[c.old_preg] = 1'b1;
        busy_int[t][c.dst_preg] = 1'b0;
      end
    endfunction

    // mispredict of checkpoint k
    function void restore(int thread, int k);
      int_set_t gone_int;
      fp_set_t  gone_fp;
      gone_int = mask_int[k];
      gone_fp = mask_fp[k];
      free_int = free_int | gone_int;
      free_fp = free_fp | gone_fp;
      busy_int[thread] = busy_int[thread] & ~gone_int;
      busy_fp[thread] = busy_fp[thread] & ~gone_fp;
      for (int j = 0; j < NUM_CHECKPOINTS; j++) begin
        mask_int[j] = mask_int[j] & ~gone_int;
        mask_fp[j]  = mask_fp[j] & ~gone_fp;
      end
      for (int a = 0; a < ARCH_REGS; a++) begin
        spec_int[thread][a] = snap_int[k][a];
        spec_fp[thread][a]  = snap_fp[k][a];
      end
      for (int j = 0; j < NUM_CHECKPOINTS; j++)
      if (ckpt_live[j] && int'(ckpt_owner[j]) == thread && ckpt_age[j] > ckpt_age[k])
        ckpt_live[j] = 1'b0;
      ckpt_live[k] = 1'b0;
    endfunction

    // trap or park, applied after the cycle's commits
    function void full_flush(int thread);
      free_int = free_int | busy_int[thread];
      free_fp = free_fp | busy_fp[thread];
      busy_int[thread] = '0;
      busy_fp[thread] = '0;
      for (int a = 0; a < ARCH_REGS; a++) begin
        spec_int[thread][a] = arch_int[thread][a];
        spec_fp[thread][a]  = arch_fp[thread][a];
      end
      for (int j = 0; j < NUM_CHECKPOINTS; j++)
      if (ckpt_live[j] && int'(ckpt_owner[j]) == thread) ckpt_live[j] = 1'b0;
    endfunction

    function void resolve(int k);
      ckpt_live[k] = 1'b0;
    endfunction

    function int_set_t mapped_int();
      int_set_t m;
      m = '0;
      m[ZERO_PREG] = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++)
      for (int a = 0; a < ARCH_REGS; a++) m[arch_int[t][a]] = 1'b1;
      return m;
    endfunction

    function fp_set_t mapped_fp();
      fp_set_t m;
      m = '0;
      for (int t = 0; t < NUM_THREADS; t++)
      for (int a = 0; a < ARCH_REGS; a++) m[arch_fp[t][a]] = 1'b1;
      return m;
    endfunction

    function int live_ckpts();
      int n;
      n = 0;
      for (int k = 0; k < NUM_CHECKPOINTS; k++) n += int'(ckpt_live[k]);
      return n;
    endfunction

    // the model's own partition of every register
    function string self_check();
      int_set_t seen_int;
      fp_set_t  seen_fp;
      seen_int = free_int;
      seen_fp  = free_fp;
      if ((seen_int & mapped_int()) != '0) return "int free and mapped overlap";
      if ((seen_fp & mapped_fp()) != '0) return "fp free and mapped overlap";
      seen_int = seen_int | mapped_int();
      seen_fp  = seen_fp | mapped_fp();
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((seen_int & busy_int[t]) != '0)
          return $sformatf("int in-flight overlap, thread %0d", t);
        if ((seen_fp & busy_fp[t]) != '0) return $sformatf("fp in-flight overlap, thread %0d", t);
        seen_int = seen_int | busy_int[t];
        seen_fp  = seen_fp | busy_fp[t];
      end
      if (seen_int != '1) return "int register in no state";
      if (seen_fp != '1) return "fp register in no state";
      return "";
    endfunction
  endclass

  // checkpoint pool as gw_acct sees it: a share is a prefix of the thread's heads, and each
  // branch in it needs a free checkpoint and room under the thread's checkpoint cap
  class ckpt_pool_model;
    bit live[NUM_CHECKPOINTS];
    int owner[NUM_CHECKPOINTS];
    seq_t seq[NUM_CHECKPOINTS];

    function new();
      reset();
    endfunction

    function void reset();
      for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
        live[k]  = 1'b0;
        owner[k] = 0;
        seq[k]   = '0;
      end
    endfunction

    function int free_count();
      int n;
      n = 0;
      for (int k = 0; k < NUM_CHECKPOINTS; k++) n += int'(!live[k]);
      return n;
    endfunction

    function int held(int t);
      int n;
      n = 0;
      for (int k = 0; k < NUM_CHECKPOINTS; k++) n += int'(live[k] && owner[k] == t);
      return n;
    endfunction

    function int share(bit branch[$], int t, bit capped, int cap);
      int avail;
      int used;
      int n;
      avail = free_count();
      if (capped) begin
        int room;
        room = cap - held(t);
        if (room < 0) room = 0;
        if (room < avail) avail = room;
      end
      used = 0;
      n = 0;
      while (n < branch.size() && n < RENAME_WIDTH) begin
        if (branch[n]) begin
          if (used == avail) break;
          used++;
        end
        n++;
      end
      return n;
    endfunction

    function void take(int k, int t, seq_t branch_seq);
      live[k]  = 1'b1;
      owner[k] = t;
      seq[k]   = branch_seq;
    endfunction

    function void free(int k);
      live[k] = 1'b0;
    endfunction
  endclass

endpackage
