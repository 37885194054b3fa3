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

  // register r is offered by pre-selection bank r mod NUM_BANKS
  localparam int NUM_BANKS = RENAME_WIDTH;
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int BANK_REGS = (NUM_REGS + NUM_BANKS - 1) / NUM_BANKS;
  localparam int GROUP_REGS = 8;
  localparam int GROUP_W = $clog2(GROUP_REGS);
  localparam int NUM_GROUPS = (BANK_REGS + GROUP_REGS - 1) / GROUP_REGS;
  localparam int GROUP_IDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  function automatic vec_t reset_free();
    vec_t free;
    for (int r = 0; r < NUM_REGS; r++) begin
      free[r] = (r >= FIRST_FREE);
    end
    return free;
  endfunction

  localparam vec_t FREE_RESET = reset_free();

  vec_t                                                        free_r;
  vec_t                                                        free_nxt;
  vec_t  [    NUM_THREADS-1:0]                                 inflight_r;
  vec_t  [    NUM_THREADS-1:0]                                 inflight_nxt;
  vec_t  [NUM_CHECKPOINTS-1:0]                                 mask_r;
  vec_t  [NUM_CHECKPOINTS-1:0]                                 mask_nxt;

  logic  [   RENAME_WIDTH-1:0]                                 slot_alloc;
  vec_t  [   RENAME_WIDTH-1:0]                                 slot_vec;
  vec_t                                                        alloc_all;
  vec_t  [    NUM_THREADS-1:0]                                 alloc_thread;
  logic  [NUM_CHECKPOINTS-1:0]                                 ckpt_start;
  vec_t  [NUM_CHECKPOINTS-1:0]                                 ckpt_start_vec;

  vec_t  [   COMMIT_WIDTH-1:0]                                 commit_dst;
  vec_t  [   COMMIT_WIDTH-1:0]                                 commit_old;
  vec_t  [    NUM_THREADS-1:0]                                 commit_dst_thread;
  vec_t                                                        commit_dst_all;
  vec_t                                                        commit_old_all;

  logic  [NUM_CHECKPOINTS-1:0]                                 restore_sel;
  vec_t                                                        restore_free;
  vec_t  [    NUM_THREADS-1:0]                                 flush_vec;
  vec_t                                                        flush_free;
  vec_t                                                        clear;

  vec_t                                                        pick_src;
  logic  [      NUM_BANKS-1:0][NUM_GROUPS-1:0][GROUP_REGS-1:0] bank_bits;
  logic  [      NUM_BANKS-1:0]                                 bank_valid;
  preg_t [      NUM_BANKS-1:0]                                 bank_preg;
  logic  [   RENAME_WIDTH-1:0]                                 pre_valid_nxt;
  preg_t [   RENAME_WIDTH-1:0]                                 pre_nxt;
  logic  [   RENAME_WIDTH-1:0]                                 pre_valid_r;
  preg_t [   RENAME_WIDTH-1:0]                                 pre_r;

  // allocation in R1
  always_comb begin
    alloc_all    = '0;
    alloc_thread = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      slot_alloc[s] = i_r1[s].valid && !i_flush[i_r1[s].thread].valid &&
          (FP ? i_r1[s].fp_dst : i_r1[s].int_dst);
      slot_vec[s] = '0;
      if (slot_alloc[s]) begin
        slot_vec[s][i_r1[s].preg] = 1'b1;
      end
      alloc_all = alloc_all | slot_vec[s];
      alloc_thread[i_r1[s].thread] = alloc_thread[i_r1[s].thread] | slot_vec[s];
    end
  end

  // new checkpoints start with the later slots of their own thread
  always_comb begin
    vec_t later;
    ckpt_start     = '0;
    ckpt_start_vec = '0;
    later          = '0;
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      if (i_r1[j].valid && !i_flush[i_r1[j].thread].valid && i_r1[j].takes_ckpt) begin
        later = '0;
        for (int s = j + 1; s < RENAME_WIDTH; s++) begin
          if (i_r1[s].thread == i_r1[j].thread) begin
            later = later | slot_vec[s];
          end
        end
        ckpt_start[i_r1[j].ckpt]     = 1'b1;
        ckpt_start_vec[i_r1[j].ckpt] = later;
      end
    end
  end

  // commit release
  always_comb begin
    commit_dst_thread = '0;
    commit_dst_all    = '0;
    commit_old_all    = '0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit_dst[c] = '0;
      commit_old[c] = '0;
      if (i_commit[c].valid && i_commit[c].dst_valid && i_commit[c].dst_fp == FP) begin
        commit_dst[c][i_commit[c].dst_preg] = 1'b1;
        commit_old[c][i_commit[c].old_preg] = 1'b1;
      end
      commit_dst_all = commit_dst_all | commit_dst[c];
      commit_old_all = commit_old_all | commit_old[c];
      commit_dst_thread[i_commit[c].thread] = commit_dst_thread[i_commit[c].thread] | commit_dst[c];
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
      if (i_flush[t].valid && i_flush[t].full) begin
        flush_vec[t] = inflight_r[t] & ~commit_dst_thread[t];
      end
      flush_free = flush_free | flush_vec[t];
    end

    restore_free = '0;
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      if (restore_sel[k]) begin
        restore_free = restore_free | mask_r[k];
      end
    end

    clear = restore_free | flush_free;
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
        inflight_nxt[t] = (inflight_r[t] & ~commit_dst_thread[t] & ~restore_free) | alloc_thread[t];
      end
    end

    // committed registers also leave every mask, so that a restore can
    // never free a register that is already mapped
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      if (ckpt_start[k]) begin
        mask_nxt[k] = ckpt_start_vec[k];
      end else if (i_ckpt_valid[k]) begin
        mask_nxt[k] = (mask_r[k] | alloc_thread[i_ckpt_owner[k]]) & ~clear & ~commit_dst_all;
      end else begin
        mask_nxt[k] = '0;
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

  // pre-selection from the next free vector, one register per bank
  always_comb begin
    pick_src  = i_rst_n ? free_nxt : FREE_RESET;
    bank_bits = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < BANK_REGS; i++) begin
        if (b + NUM_BANKS * i < NUM_REGS) begin
          bank_bits[b][i/GROUP_REGS][i%GROUP_REGS] = pick_src[b+NUM_BANKS*i];
        end
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [ NUM_GROUPS-1:0] group_any;
      logic [GROUP_IDX_W-1:0] group_idx;
      logic [    GROUP_W-1:0] word_idx;

      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_any[g] = |bank_bits[b][g];
      end
      group_idx = '0;
      for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
        if (group_any[g]) begin
          group_idx = GROUP_IDX_W'(g);
        end
      end
      word_idx = '0;
      for (int w = GROUP_REGS - 1; w >= 0; w--) begin
        if (bank_bits[b][group_idx][w]) begin
          word_idx = GROUP_W'(w);
        end
      end

      bank_valid[b] = |group_any;
      bank_preg[b]  = preg_t'({group_idx, word_idx, BANK_W'(b)});
    end
  end

  // pack the banks' picks into a prefix
  always_comb begin
    logic [SLOT_CNT_W-1:0] count;
    count         = '0;
    pre_nxt       = '0;
    pre_valid_nxt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_valid[b]) begin
        pre_nxt[count[SLOT_IDX_W-1:0]]       = bank_preg[b];
        pre_valid_nxt[count[SLOT_IDX_W-1:0]] = 1'b1;
        count                                = count + 1'b1;
      end
    end
  end

  // loaded from the reset free vector while reset is asserted
  always_ff @(posedge i_clk) begin
    pre_valid_r <= pre_valid_nxt;
    pre_r       <= pre_nxt;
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

    // taken registers are free, pre-selected and distinct
    take_bad = 1'b0;
    seen = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      logic offered;
      offered = 1'b0;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        offered = offered || (pre_valid_r[k] && pre_r[k] == i_r1[s].preg);
      end
      take_bad = take_bad || ((slot_vec[s] & seen) != '0) || ((slot_vec[s] & ~free_r) != '0) ||
          (slot_alloc[s] && !offered) || (slot_alloc[s] && int'(i_r1[s].preg) >= NUM_REGS);
      seen = seen | slot_vec[s];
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

    // pre-selected registers form a prefix of free registers
    pre_bad = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (pre_valid_r[k]) begin
        pre_bad = pre_bad || !free_r[pre_r[k]];
        if (k > 0) begin
          pre_bad = pre_bad || !pre_valid_r[k-1];
        end
      end
    end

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
`endif

endmodule
