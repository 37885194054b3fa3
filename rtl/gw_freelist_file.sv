module gw_freelist_file
  import gw_pkg::*;
#(
    parameter int   NUM_REGS   = INT_PREGS,
    parameter logic FP         = 1'b0,
    parameter int   FIRST_FREE = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic  [RENAME_WIDTH-1:0] o_pre_valid,
    output preg_t [RENAME_WIDTH-1:0] o_pre,

    input r1_slot_t   [   RENAME_WIDTH-1:0] i_r1,
    input commit_t    [   COMMIT_WIDTH-1:0] i_commit,
    input flush_ctl_t [    NUM_THREADS-1:0] i_flush,
    input logic       [NUM_CHECKPOINTS-1:0] i_ckpt_valid,
    input thread_t    [NUM_CHECKPOINTS-1:0] i_ckpt_owner,

    input  logic [NUM_REGS-1:0] i_mapped,
    output logic [NUM_REGS-1:0] o_free
);

  typedef logic [NUM_REGS-1:0] vec_t;

  // the pickers run over a power-of-two vector, indices above NUM_REGS stay clear
  localparam int IDX_W = $clog2(NUM_REGS);
  localparam int LEAVES = 2 ** IDX_W;
  localparam int PICKS = 4;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [LEAVES-1:0] leaf_vec_t;

  typedef struct packed {
    logic first_valid;
    idx_t first;
    logic second_valid;
    idx_t second;
  } pair_t;

  function automatic vec_t reset_free();
    vec_t free;
    for (int r = 0; r < NUM_REGS; r++) begin
      free[r] = (r >= FIRST_FREE);
    end
    return free;
  endfunction

  function automatic logic [RENAME_WIDTH-1:0] reset_pre_valid();
    logic [RENAME_WIDTH-1:0] valid;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      valid[k] = (FIRST_FREE + k < NUM_REGS);
    end
    return valid;
  endfunction

  function automatic preg_t [RENAME_WIDTH-1:0] reset_pre();
    preg_t [RENAME_WIDTH-1:0] pre;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      pre[k] = (FIRST_FREE + k < NUM_REGS) ? preg_t'(FIRST_FREE + k) : '0;
    end
    return pre;
  endfunction

  localparam vec_t FREE_RESET = reset_free();
  localparam logic [RENAME_WIDTH-1:0] PRE_VALID_RESET = reset_pre_valid();
  localparam preg_t [RENAME_WIDTH-1:0] PRE_RESET = reset_pre();

  // two lowest set bits of the lower half, then of the upper half
  function automatic pair_t merge_pair(pair_t low, pair_t high);
    pair_t pair;
    pair.first_valid = low.first_valid || high.first_valid;
    pair.first       = low.first_valid ? low.first : high.first;
    if (low.second_valid) begin
      pair.second_valid = 1'b1;
      pair.second       = low.second;
    end else if (low.first_valid) begin
      pair.second_valid = high.first_valid;
      pair.second       = high.first;
    end else begin
      pair.second_valid = high.second_valid;
      pair.second       = high.second;
    end
    return pair;
  endfunction

  function automatic pair_t lowest_two(leaf_vec_t bits);
    pair_t node[IDX_W+1][LEAVES];
    for (int n = 0; n < LEAVES; n++) begin
      node[0][n] = '{first_valid: bits[n], first: idx_t'(n), second_valid: 1'b0, second: '0};
    end
    for (int level = 1; level <= IDX_W; level++) begin
      for (int n = 0; n < (LEAVES >> level); n++) begin
        node[level][n] = merge_pair(node[level-1][2*n], node[level-1][2*n+1]);
      end
    end
    return node[IDX_W][0];
  endfunction

  vec_t                                              free_r;
  vec_t                                              free_nxt;
  vec_t      [    NUM_THREADS-1:0]                   inflight_r;
  vec_t      [    NUM_THREADS-1:0]                   inflight_nxt;
  vec_t      [NUM_CHECKPOINTS-1:0]                   mask_r;
  vec_t      [NUM_CHECKPOINTS-1:0]                   mask_nxt;

  logic      [   RENAME_WIDTH-1:0]                   slot_alloc;
  logic      [   RENAME_WIDTH-1:0][RENAME_WIDTH-1:0] slot_offer;
  vec_t      [   RENAME_WIDTH-1:0]                   offer_vec;
  vec_t                                              alloc_all;
  logic      [    NUM_THREADS-1:0][RENAME_WIDTH-1:0] thread_taken;
  vec_t      [    NUM_THREADS-1:0]                   alloc_thread;
  logic      [NUM_CHECKPOINTS-1:0][RENAME_WIDTH-1:0] ckpt_taken;
  logic      [NUM_CHECKPOINTS-1:0]                   ckpt_start;

  vec_t      [   COMMIT_WIDTH-1:0]                   commit_dst;
  vec_t      [   COMMIT_WIDTH-1:0]                   commit_old;
  vec_t                                              commit_dst_all;
  vec_t                                              commit_old_all;

  logic      [NUM_CHECKPOINTS-1:0]                   restore_sel;
  vec_t                                              restore_free;
  vec_t      [    NUM_THREADS-1:0]                   flush_vec;
  vec_t                                              flush_free;
  vec_t                                              clear;
  vec_t                                              survive;

  vec_t                                              on_offer;
  vec_t                                              pick_src;
  leaf_vec_t                                         pick_low_bits;
  leaf_vec_t                                         pick_high_bits;
  pair_t                                             pick_low;
  pair_t                                             pick_high;
  logic      [          PICKS-1:0]                   pick_valid;
  preg_t     [          PICKS-1:0]                   pick_preg;
  logic      [   RENAME_WIDTH-1:0]                   pre_taken;
  logic      [   RENAME_WIDTH-1:0]                   pre_valid_nxt;
  preg_t     [   RENAME_WIDTH-1:0]                   pre_nxt;
  logic      [   RENAME_WIDTH-1:0]                   pre_valid_r;
  preg_t     [   RENAME_WIDTH-1:0]                   pre_r;

  // offers as vectors, from flops only
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      offer_vec[k] = '0;
      offer_vec[k][pre_r[k]] = pre_valid_r[k];
    end
  end

  // allocation in R1
  // Each slot names the offer it took, so the grant reaches the vectors only through a
  // select of the registered offers. R1 never holds a slot of a thread in its flush cycle
  // (a_r1_not_flushed), so the flush is not looked at here either.
  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      slot_alloc[s] = i_r1[s].valid && (FP ? i_r1[s].fp_dst : i_r1[s].int_dst);
      slot_offer[s] = RENAME_WIDTH'(slot_alloc[s]) << i_r1[s].offer;
    end

    pre_taken    = '0;
    thread_taken = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      pre_taken = pre_taken | slot_offer[s];
      thread_taken[i_r1[s].thread] = thread_taken[i_r1[s].thread] | slot_offer[s];
    end

    alloc_all = '0;
    alloc_thread = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      alloc_all = alloc_all | (offer_vec[k] & {NUM_REGS{pre_taken[k]}});
      for (int t = 0; t < NUM_THREADS; t++) begin
        alloc_thread[t] = alloc_thread[t] | (offer_vec[k] & {NUM_REGS{thread_taken[t][k]}});
      end
    end
  end

  // slots added to each allocation mask, a new checkpoint taking only the
  // later slots of its own thread
  always_comb begin
    logic [NUM_CHECKPOINTS-1:0][RENAME_WIDTH-1:0] start_add;
    ckpt_start = '0;
    start_add  = '0;
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      if (i_r1[j].valid && i_r1[j].takes_ckpt) begin
        ckpt_start[i_r1[j].ckpt] = 1'b1;
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          start_add[i_r1[j].ckpt][s] = (s > j) && (i_r1[s].thread == i_r1[j].thread);
        end
      end
    end

    // offers taken by those slots
    ckpt_taken = '0;
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        logic add;
        add = ckpt_start[k] ? start_add[k][s] :
            i_ckpt_valid[k] && (i_ckpt_owner[k] == i_r1[s].thread);
        ckpt_taken[k] = ckpt_taken[k] | (slot_offer[s] & {RENAME_WIDTH{add}});
      end
    end
  end

  // commit release
  always_comb begin
    commit_dst_all = '0;
    commit_old_all = '0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit_dst[c] = '0;
      commit_old[c] = '0;
      if (i_commit[c].valid && i_commit[c].dst_valid && i_commit[c].dst_fp == FP) begin
        commit_dst[c][i_commit[c].dst_preg] = 1'b1;
        commit_old[c][i_commit[c].old_preg] = 1'b1;
      end
      commit_dst_all = commit_dst_all | commit_dst[c];
      commit_old_all = commit_old_all | commit_old[c];
    end
  end

  // recovery release
  always_comb begin
    restore_sel = '0;
    flush_free  = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_vec[t] = '0;
      if (i_flush[t].valid && !i_flush[t].full) begin
        restore_sel[i_flush[t].ckpt] = 1'b1;
      end

      // a committed register is only in its own thread's mask
      if (i_flush[t].valid && i_flush[t].full) begin
        flush_vec[t] = inflight_r[t] & ~commit_dst_all;
      end
      flush_free = flush_free | flush_vec[t];
    end

    restore_free = '0;
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      if (restore_sel[k]) begin
        restore_free = restore_free | mask_r[k];
      end
    end

    clear   = restore_free | flush_free;
    survive = ~clear & ~commit_dst_all;
  end

  // next state
  always_comb begin
    free_nxt = (free_r & ~alloc_all) | commit_old_all | clear;

    // in-flight masks are disjoint, so clearing a restored mask from all of
    // them touches only its owner
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_flush[t].valid && i_flush[t].full) begin
        inflight_nxt[t] = '0;
      end else begin
        inflight_nxt[t] = (inflight_r[t] & ~commit_dst_all & ~restore_free) | alloc_thread[t];
      end
    end
  end

  // committed registers also leave every mask, so that a restore can never
  // free a register that is already mapped
  for (genvar k = 0; k < NUM_CHECKPOINTS; k++) begin : g_mask
    always_comb begin
      mask_nxt[k] = mask_r[k] & survive & {NUM_REGS{i_ckpt_valid[k] && !ckpt_start[k]}};
      for (int o = 0; o < RENAME_WIDTH; o++) begin
        mask_nxt[k] = mask_nxt[k] | (offer_vec[o] & {NUM_REGS{ckpt_taken[k][o]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= FREE_RESET;
      inflight_r <= '0;
      mask_r     <= '0;
    end else begin
      free_r     <= free_nxt;
      inflight_r <= inflight_nxt;
      mask_r     <= mask_nxt;
    end
  end

  // registers free next cycle and not on offer now
  always_comb begin
    on_offer = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      on_offer = on_offer | offer_vec[k];
    end
    pick_src       = (free_r & ~on_offer) | commit_old_all | clear;
    pick_low_bits  = leaf_vec_t'(pick_src);
    pick_high_bits = {<<{pick_low_bits}};
  end

  // two pickers from each end
  always_comb begin
    logic high_first_new;
    logic high_second_new;

    pick_low = lowest_two(pick_low_bits);
    pick_high = lowest_two(pick_high_bits);

    // the ends meet when fewer than four are free
    high_first_new = pick_low.second_valid && pick_high.first_valid &&
        (~pick_high.first != pick_low.second);
    high_second_new = high_first_new && pick_high.second_valid &&
        (~pick_high.second != pick_low.second) && (~pick_high.second != pick_low.first);

    pick_valid = {high_second_new, high_first_new, pick_low.second_valid, pick_low.first_valid};
    pick_preg = {
      preg_t'(~pick_high.second),
      preg_t'(~pick_high.first),
      preg_t'(pick_low.second),
      preg_t'(pick_low.first)
    };
  end

  // untaken offers stay, picks fill the rest
  // Only the keep bits come from the grant, so every position and count below is a small
  // function of four bits and the picks are selected last.
  always_comb begin
    logic [RENAME_WIDTH-1:0]                 keep;
    logic [RENAME_WIDTH-1:0][SLOT_CNT_W-1:0] place;
    logic [  SLOT_CNT_W-1:0]                 kept;

    keep = pre_valid_r & ~pre_taken;
    kept = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      place[k] = kept;
      kept     = kept + SLOT_CNT_W'(keep[k]);
    end

    pre_nxt       = '0;
    pre_valid_nxt = '0;
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      for (int k = i; k < RENAME_WIDTH; k++) begin
        if (keep[k] && place[k] == SLOT_CNT_W'(i)) begin
          pre_nxt[i]       = pre_nxt[i] | pre_r[k];
          pre_valid_nxt[i] = 1'b1;
        end
      end
      for (int p = 0; p <= i && p < PICKS; p++) begin
        if (pick_valid[p] && kept == SLOT_CNT_W'(i - p)) begin
          pre_nxt[i]       = pre_nxt[i] | pick_preg[p];
          pre_valid_nxt[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r <= PRE_VALID_RESET;
      pre_r       <= PRE_RESET;
    end else begin
      pre_valid_r <= pre_valid_nxt;
      pre_r       <= pre_nxt;
    end
  end

  assign o_pre_valid = pre_valid_r;
  assign o_pre       = pre_r;
  assign o_free      = free_r;

`ifndef SYNTHESIS
  logic owner_bad;
  logic inflight_overlap;
  logic take_bad;
  logic release_bad;
  logic pre_bad;
  logic r1_flushed;
  logic start_live;
  logic zero_touched;
  logic supply_short;

  always_comb begin
    vec_t seen;
    vec_t released;

    // every register has exactly one owner
    seen             = '0;
    inflight_overlap = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      inflight_overlap = inflight_overlap || ((seen & inflight_r[t]) != '0);
      seen             = seen | inflight_r[t];
    end
    owner_bad = inflight_overlap || ((free_r & i_mapped) != '0) || (((free_r | i_mapped) & seen) != '0) ||
        ((free_r | i_mapped | seen) != '1);

    // taken registers are free, pre-selected and distinct, and each slot names the offer
    // that holds its register
    take_bad = 1'b0;
    seen = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      vec_t slot_vec;
      logic offered;
      slot_vec = '0;
      slot_vec[i_r1[s].preg] = slot_alloc[s];
      offered = pre_valid_r[i_r1[s].offer] && pre_r[i_r1[s].offer] == i_r1[s].preg;
      take_bad = take_bad || ((slot_vec & seen) != '0) || ((slot_vec & ~free_r) != '0) ||
          (slot_alloc[s] && !offered) || (slot_alloc[s] && int'(i_r1[s].preg) >= NUM_REGS);
      for (int u = 0; u < s; u++) begin
        take_bad = take_bad || ((slot_offer[s] & slot_offer[u]) != '0);
      end
      seen = seen | slot_vec;
    end

    // released registers are not free and are released once
    release_bad = 1'b0;
    released    = '0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      release_bad = release_bad || ((released & commit_old[c]) != '0);
      released    = released | commit_old[c];
    end
    release_bad = release_bad || ((released & clear) != '0) || ((restore_free & flush_free) != '0);
    released    = released | clear;
    release_bad = release_bad || ((released & free_r) != '0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = t + 1; u < NUM_THREADS; u++) begin
        release_bad = release_bad || ((flush_vec[t] & flush_vec[u]) != '0);
      end
    end

    // pre-selected registers form a prefix of distinct free registers
    pre_bad = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (pre_valid_r[k]) begin
        pre_bad = pre_bad || !free_r[pre_r[k]];
        if (k > 0) begin
          pre_bad = pre_bad || !pre_valid_r[k-1];
        end
        for (int m = 0; m < k; m++) begin
          pre_bad = pre_bad || (pre_r[m] == pre_r[k]);
        end
      end
    end

    // as many on offer as are free, up to the rename width
    supply_short = $countones(pre_valid_r) !=
        (($countones(free_r) < RENAME_WIDTH) ? $countones(free_r) : RENAME_WIDTH);

    r1_flushed = 1'b0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      r1_flushed = r1_flushed || (i_r1[s].valid && i_flush[i_r1[s].thread].valid);
    end

    start_live   = (ckpt_start & i_ckpt_valid) != '0;

    zero_touched = !FP && (alloc_all[ZERO_PREG] || released[ZERO_PREG]);
  end

  a_owner_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !owner_bad);

  a_inflight_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !inflight_overlap);

  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take_bad);

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !release_bad);

  a_pre_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pre_bad);

  a_r1_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !r1_flushed);

  a_start_free_ckpt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !start_live);

  a_zero_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !zero_touched);

  a_pre_supply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !supply_short);
`endif

endmodule
