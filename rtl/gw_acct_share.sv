module gw_acct_share
  import gw_pkg::*;
(
    // queue heads and thread order
    input logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] i_head_valid,
    input dec_uop_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0] i_head_uop,
    input thread_t  [NUM_THREADS-1:0]                   i_prio_order,
    input logic     [NUM_THREADS-1:0]                   i_eligible,

    // thread state
    input seq_t [NUM_THREADS-1:0]                         i_seq_next,
    input logic [NUM_THREADS-1:0][  OCC_W-1:0]            i_int_alloc,
    input logic [NUM_THREADS-1:0][  OCC_W-1:0]            i_fp_alloc,
    input logic [NUM_THREADS-1:0][  OCC_W-1:0]            i_lq_alloc,
    input logic [NUM_THREADS-1:0][  OCC_W-1:0]            i_sq_alloc,
    input logic [NUM_THREADS-1:0][NUM_RES-1:0][OCC_W-1:0] i_occ,
    input cap_t [NUM_THREADS-1:0][NUM_RES-1:0]            i_cap,
    input logic [NUM_THREADS-1:0]                         i_capped,

    // free pools
    input logic [RENAME_WIDTH-1:0] i_int_pre_valid,
    input preg_t [RENAME_WIDTH-1:0] i_int_pre,
    input logic [RENAME_WIDTH-1:0] i_fp_pre_valid,
    input preg_t [RENAME_WIDTH-1:0] i_fp_pre,
    input logic [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0] i_rob_pre_valid,
    input logic [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0] i_rob_pre_row,
    input logic [OCC_W-1:0] i_sched_free,
    input logic [OCC_W-1:0] i_lq_free,
    input logic [OCC_W-1:0] i_sq_free,
    input logic [MAX_CKPT_PER_CYCLE-1:0] i_ckpt_pre_valid,
    input ckpt_idx_t [MAX_CKPT_PER_CYCLE-1:0] i_ckpt_pre,

    // rename group
    output logic     [ NUM_THREADS-1:0][SLOT_CNT_W-1:0]                 o_take,
    output r1_slot_t [RENAME_WIDTH-1:0]                                 o_r1,
    output logic     [ NUM_THREADS-1:0][   NUM_RES-1:0][SLOT_CNT_W-1:0] o_used,

    // checkpoint writes
    output logic    [MAX_CKPT_PER_CYCLE-1:0]            o_ckpt_wr_valid,
    output thread_t [MAX_CKPT_PER_CYCLE-1:0]            o_ckpt_wr_owner,
    output seq_t    [MAX_CKPT_PER_CYCLE-1:0]            o_ckpt_wr_seq,
    output ftag_t   [MAX_CKPT_PER_CYCLE-1:0]            o_ckpt_wr_ftag,
    output logic    [MAX_CKPT_PER_CYCLE-1:0][OCC_W-1:0] o_ckpt_wr_int,
    output logic    [MAX_CKPT_PER_CYCLE-1:0][OCC_W-1:0] o_ckpt_wr_fp,
    output logic    [MAX_CKPT_PER_CYCLE-1:0][OCC_W-1:0] o_ckpt_wr_lq,
    output logic    [MAX_CKPT_PER_CYCLE-1:0][OCC_W-1:0] o_ckpt_wr_sq,

    // outcome per thread
    output logic [NUM_THREADS-1:0]                 o_cap_fail,
    output logic [NUM_THREADS-1:0][NUM_STALLS-1:0] o_stall
);

  localparam int SUM_W = OCC_W + 1;
  localparam int ENTRIES = NUM_THREADS * RENAME_WIDTH;
  localparam int PLACES = NUM_THREADS + NUM_THREADS * NUM_THREADS * RENAME_WIDTH;

  typedef logic [SLOT_CNT_W-1:0] count_t;
  typedef logic [ROB_BANK_W-1:0] bank_t;
  typedef logic [RENAME_WIDTH:0] room_t;
  typedef logic [SLOT_IDX_W-1:0] index_t;

  // A slot takes some fields from its queue entry and the others from its place in the group.
  // Each kind of source leaves the other's fields zero, so the two selections are ORed.
  typedef struct packed {
    r1_slot_t                      r1;
    logic [MAX_CKPT_PER_CYCLE-1:0] ckpt_wr;
    logic [OCC_W-1:0]              snap_int;
    logic [OCC_W-1:0]              snap_fp;
    logic [OCC_W-1:0]              snap_lq;
    logic [OCC_W-1:0]              snap_sq;
  } source_t;

  // per-entry needs
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] need_int;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] need_fp;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] need_load;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] need_store;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] need_sched;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] need_ckpt;
  bank_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0] bank;
  source_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0] entry;

  // demand of the first n entries, n = 0 to RENAME_WIDTH
  count_t [NUM_THREADS-1:0][RENAME_WIDTH:0][NUM_RES-1:0] demand;

  // headroom from registered state, bit d set when d more still fit
  room_t [NUM_THREADS-1:0][NUM_RES-1:0] cap_room;
  room_t int_room;
  room_t fp_room;
  room_t ckpt_room;
  room_t sched_room;
  room_t lq_room;
  room_t sq_room;
  logic [ROB_BANKS-1:0][1:0] rows_avail;

  // own checks of the prefix ending at entry k
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] cap_hit;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] ckpt_cap_hit;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] ckpt_pool_hit;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] pool_hit;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] own_ok;
  logic [NUM_THREADS-1:0][RENAME_WIDTH:0] own_len;
  logic [NUM_THREADS-1:0][RENAME_WIDTH:0][ROB_BANKS-1:0] lead_banks;

  // second share behind every first thread f and first share length m
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0][RENAME_WIDTH-1:0][RENAME_WIDTH-1:0] joint_ckpt_hit;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0][RENAME_WIDTH-1:0][RENAME_WIDTH-1:0] joint_run;

  // thread choice
  logic [NUM_THREADS-1:0] first_oh;
  logic [NUM_THREADS-1:0] second_oh;
  logic [NUM_THREADS-1:0][RENAME_WIDTH:0] first_len;
  logic [RENAME_WIDTH-1:0] first_run;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] second_ok;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] second_joint_ckpt;
  logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] take_run;
  logic [NUM_THREADS-1:0][RENAME_WIDTH:0] take_len;

  // slot sources
  logic [RENAME_WIDTH-1:0][ENTRIES-1:0] entry_sel;
  logic [RENAME_WIDTH-1:0][PLACES-1:0] place_sel;
  source_t [RENAME_WIDTH-1:0][PLACES-1:0] place;
  source_t [RENAME_WIDTH-1:0] slot;

  function automatic count_t count_ones(logic [RENAME_WIDTH-1:0] bits);
    count_t sum;
    sum = '0;
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      sum = sum + count_t'(bits[i]);
    end
    return sum;
  endfunction

  function automatic room_t cap_headroom(logic [OCC_W-1:0] used, logic [OCC_W-1:0] limit);
    logic  [SUM_W-1:0] diff;
    room_t             room;
    diff = SUM_W'(limit) - SUM_W'(used);
    for (int d = 0; d <= RENAME_WIDTH; d++) begin
      room[d] = !diff[SUM_W-1] && diff[SUM_W-2:0] >= OCC_W'(d);
    end
    return room;
  endfunction

  function automatic room_t pool_headroom(logic [OCC_W-1:0] free);
    room_t room;
    for (int d = 0; d <= RENAME_WIDTH; d++) begin
      room[d] = free >= OCC_W'(d);
    end
    return room;
  endfunction

  // the candidates are one-hot, so an OR tree selects
  // Queue entries are the first ENTRIES candidates with the rest zero, which synthesis removes.
  function automatic source_t pick(logic [PLACES-1:0] sel, source_t [PLACES-1:0] cand);
    source_t [PLACES-1:0] node;
    for (int i = 0; i < PLACES; i++) begin
      node[i] = cand[i] & {$bits(source_t) {sel[i]}};
    end
    for (int step = 1; step < PLACES; step = 2 * step) begin
      for (int i = 0; i + step < PLACES; i = i + 2 * step) begin
        node[i] = node[i] | node[i+step];
      end
    end
    return node[0];
  endfunction

  // entry needs and prefix demands
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        logic clean;
        clean = !i_head_uop[t][k].exc;
        need_int[t][k]   = clean && i_head_uop[t][k].dst.valid && !i_head_uop[t][k].dst.fp
            && i_head_uop[t][k].dst.areg != '0;
        need_fp[t][k] = clean && i_head_uop[t][k].dst.valid && i_head_uop[t][k].dst.fp;
        need_load[t][k] = clean && class_is_load(i_head_uop[t][k].uop_class);
        need_store[t][k] = clean && class_is_store(i_head_uop[t][k].uop_class);
        need_sched[t][k] = clean;
        need_ckpt[t][k] = clean && i_head_uop[t][k].ckpt;
        bank[t][k] = bank_t'(i_seq_next[t] + seq_t'(k));
      end

      demand[t][0] = '0;
      for (int n = 1; n <= RENAME_WIDTH; n++) begin
        demand[t][n]            = demand[t][n-1];
        demand[t][n][RES_INT]   = demand[t][n-1][RES_INT] + count_t'(need_int[t][n-1]);
        demand[t][n][RES_FP]    = demand[t][n-1][RES_FP] + count_t'(need_fp[t][n-1]);
        demand[t][n][RES_ROB]   = count_t'(n);
        demand[t][n][RES_SCHED] = demand[t][n-1][RES_SCHED] + count_t'(need_sched[t][n-1]);
        demand[t][n][RES_LQ]    = demand[t][n-1][RES_LQ] + count_t'(need_load[t][n-1]);
        demand[t][n][RES_SQ]    = demand[t][n-1][RES_SQ] + count_t'(need_store[t][n-1]);
        demand[t][n][RES_CKPT]  = demand[t][n-1][RES_CKPT] + count_t'(need_ckpt[t][n-1]);
      end

      // checkpoint snapshots count the entry itself
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        entry[t][k]                = '0;
        entry[t][k].r1.thread      = thread_t'(t);
        entry[t][k].r1.seq         = i_seq_next[t] + seq_t'(k);
        entry[t][k].r1.uop         = i_head_uop[t][k];
        entry[t][k].r1.int_dst     = need_int[t][k];
        entry[t][k].r1.fp_dst      = need_fp[t][k];
        entry[t][k].r1.is_load     = need_load[t][k];
        entry[t][k].r1.is_store    = need_store[t][k];
        entry[t][k].r1.needs_sched = need_sched[t][k];
        entry[t][k].r1.takes_ckpt  = need_ckpt[t][k];
        entry[t][k].snap_int       = i_int_alloc[t] + OCC_W'(demand[t][k+1][RES_INT]);
        entry[t][k].snap_fp        = i_fp_alloc[t] + OCC_W'(demand[t][k+1][RES_FP]);
        entry[t][k].snap_lq        = i_lq_alloc[t] + OCC_W'(demand[t][k+1][RES_LQ]);
        entry[t][k].snap_sq        = i_sq_alloc[t] + OCC_W'(demand[t][k+1][RES_SQ]);
      end
    end
  end

  // headroom, off the path from the queue heads
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        cap_room[t][r] = cap_headroom(i_occ[t][r], i_cap[t][r]);
      end
    end
    int_room   = pool_headroom(OCC_W'(count_ones(i_int_pre_valid)));
    fp_room    = pool_headroom(OCC_W'(count_ones(i_fp_pre_valid)));
    ckpt_room  = pool_headroom(OCC_W'(count_ones(i_ckpt_pre_valid)));
    sched_room = pool_headroom(i_sched_free);
    lq_room    = pool_headroom(i_lq_free);
    sq_room    = pool_headroom(i_sq_free);
    for (int b = 0; b < ROB_BANKS; b++) begin
      rows_avail[b] = {i_rob_pre_valid[b][1] && i_rob_pre_valid[b][0], i_rob_pre_valid[b][0]};
    end
  end

  // own fit of every prefix, all threads and lengths in parallel
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic run;
      run = 1'b1;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        count_t [NUM_RES-1:0] need;
        logic   [NUM_RES-1:0] over;
        need = demand[t][k+1];
        for (int r = 0; r < NUM_RES; r++) begin
          over[r] = !cap_room[t][r][need[r]];
        end

        cap_hit[t][k] = i_capped[t] && (over & ~(NUM_RES'(1) << RES_CKPT)) != '0;
        ckpt_cap_hit[t][k] = need_ckpt[t][k] && i_capped[t] && over[RES_CKPT];
        ckpt_pool_hit[t][k] = need_ckpt[t][k] && !ckpt_room[need[RES_CKPT]];
        pool_hit[t][k] = !int_room[need[RES_INT]] || !fp_room[need[RES_FP]]
            || !sched_room[need[RES_SCHED]] || !lq_room[need[RES_LQ]] || !sq_room[need[RES_SQ]]
            || !rows_avail[bank[t][k]][0];

        run = run && i_head_valid[t][k] && !cap_hit[t][k] && !ckpt_cap_hit[t][k]
            && !ckpt_pool_hit[t][k] && !pool_hit[t][k];
        own_ok[t][k] = run;
      end

      own_len[t][0] = !own_ok[t][0];
      for (int n = 1; n < RENAME_WIDTH; n++) begin
        own_len[t][n] = own_ok[t][n-1] && !own_ok[t][n];
      end
      own_len[t][RENAME_WIDTH] = own_ok[t][RENAME_WIDTH-1];

      lead_banks[t][0] = '0;
      for (int n = 1; n <= RENAME_WIDTH; n++) begin
        lead_banks[t][n] = lead_banks[t][n-1] | (ROB_BANKS'(1) << bank[t][n-1]);
      end
    end
  end

  // second share checks for every first thread and first length, from the
  // queue heads only, so the first thread's choice just selects among them
  always_comb begin
    joint_ckpt_hit = '0;
    joint_run      = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int f = 0; f < NUM_THREADS; f++) begin
        for (int m = 1; m < RENAME_WIDTH; m++) begin
          logic run;
          run = (f != t);
          for (int k = 0; k + m < RENAME_WIDTH; k++) begin
            count_t total_int;
            count_t total_fp;
            count_t total_sched;
            count_t total_lq;
            count_t total_sq;
            count_t total_ckpt;
            logic   pool_over;
            total_int = demand[f][m][RES_INT] + demand[t][k+1][RES_INT];
            total_fp = demand[f][m][RES_FP] + demand[t][k+1][RES_FP];
            total_sched = demand[f][m][RES_SCHED] + demand[t][k+1][RES_SCHED];
            total_lq = demand[f][m][RES_LQ] + demand[t][k+1][RES_LQ];
            total_sq = demand[f][m][RES_SQ] + demand[t][k+1][RES_SQ];
            total_ckpt = demand[f][m][RES_CKPT] + demand[t][k+1][RES_CKPT];
            joint_ckpt_hit[t][f][m][k] = need_ckpt[t][k] && !ckpt_room[total_ckpt];
            pool_over = !int_room[total_int] || !fp_room[total_fp] || !sched_room[total_sched]
                || !lq_room[total_lq] || !sq_room[total_sq]
                || (lead_banks[f][m][bank[t][k]] && !rows_avail[bank[t][k]][1]);
            run = run && !joint_ckpt_hit[t][f][m][k] && !pool_over;
            joint_run[t][f][m][k] = run;
          end
        end
      end
    end
  end

  // first and second thread in priority order
  always_comb begin
    logic [NUM_THREADS-1:0] found;
    first_oh  = '0;
    second_oh = '0;
    found     = '0;
    for (int p = 0; p < NUM_THREADS; p++) begin
      thread_t t;
      t = i_prio_order[p];
      if (i_eligible[t] && own_ok[t][0]) begin
        if (found == '0) begin
          first_oh[t] = 1'b1;
        end else if (second_oh == '0) begin
          second_oh[t] = 1'b1;
        end
        found[t] = 1'b1;
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      first_len[t] = own_len[t] & {(RENAME_WIDTH + 1) {first_oh[t]}};
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      logic [NUM_THREADS-1:0] lead;
      for (int t = 0; t < NUM_THREADS; t++) begin
        lead[t] = first_oh[t] && own_ok[t][k];
      end
      first_run[k] = lead != '0;
    end
  end

  // second share, selected by the first thread and its length
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] fit;
        logic [NUM_THREADS-1:0][RENAME_WIDTH-1:0] ckpt_end;
        fit      = '0;
        ckpt_end = '0;
        for (int f = 0; f < NUM_THREADS; f++) begin
          for (int m = 1; m + k < RENAME_WIDTH; m++) begin
            fit[f][m]      = first_len[f][m] && joint_run[t][f][m][k];
            ckpt_end[f][m] = first_len[f][m] && joint_ckpt_hit[t][f][m][k];
          end
        end
        second_ok[t][k] = own_ok[t][k] && fit != '0;
        second_joint_ckpt[t][k] = ckpt_end != '0;
      end
    end
  end

  // takes and used resources
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      take_run[t] = (own_ok[t] & {RENAME_WIDTH{first_oh[t]}})
          | (second_ok[t] & {RENAME_WIDTH{second_oh[t]}});
      take_len[t][0] = !take_run[t][0];
      for (int n = 1; n < RENAME_WIDTH; n++) begin
        take_len[t][n] = take_run[t][n-1] && !take_run[t][n];
      end
      take_len[t][RENAME_WIDTH] = take_run[t][RENAME_WIDTH-1];

      o_take[t] = '0;
      o_used[t] = '0;
      for (int n = 1; n <= RENAME_WIDTH; n++) begin
        o_take[t] = o_take[t] | (count_t'(n) & {SLOT_CNT_W{take_len[t][n]}});
        for (int r = 0; r < NUM_RES; r++) begin
          o_used[t][r] = o_used[t][r] | (demand[t][n][r] & {SLOT_CNT_W{take_len[t][n]}});
        end
      end
    end
  end

  // every source a slot can take, with its place in the group worked out
  // ahead of the thread choice
  function automatic source_t place_of(int t, int k, index_t int_ahead, index_t fp_ahead,
                                       index_t ckpt_ahead, logic second,
                                       logic [ROB_BANKS-1:0] banks_ahead);
    source_t source;
    bank_t   slot_bank;
    source           = '0;
    source.r1.second = second;
    if (need_int[t][k]) begin
      source.r1.preg  = i_int_pre[int_ahead];
      source.r1.offer = int_ahead;
    end else if (need_fp[t][k]) begin
      source.r1.preg  = i_fp_pre[fp_ahead];
      source.r1.offer = fp_ahead;
    end

    // the second thread takes row 1 only in a bank the first thread also uses
    slot_bank     = bank[t][k];
    source.r1.rob = {i_rob_pre_row[slot_bank][second&&banks_ahead[slot_bank]], slot_bank};

    if (need_ckpt[t][k]) begin
      source.r1.ckpt = i_ckpt_pre[ckpt_ahead];
      source.ckpt_wr = MAX_CKPT_PER_CYCLE'(1) << ckpt_ahead;
    end
    return source;
  endfunction

  always_comb begin
    place_sel = '0;
    entry_sel = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      for (int c = 0; c < PLACES; c++) place[s][c] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        // first share
        place_sel[s][t] = first_oh[t] && own_ok[t][s];
        place[s][t] = place_of(
          t,
          s,
          index_t'(demand[t][s][RES_INT]),
          index_t'(demand[t][s][RES_FP]),
          index_t'(demand[t][s][RES_CKPT]),
          1'b0,
          '0
        );
        entry_sel[s][t*RENAME_WIDTH+s] = place_sel[s][t];

        // second share behind first thread f with m entries
        for (int f = 0; f < NUM_THREADS; f++) begin
          for (int m = 1; m <= s; m++) begin
            if (f != t) begin
              int     c;
              int     k;
              index_t int_ahead;
              index_t fp_ahead;
              index_t ckpt_ahead;
              k = s - m;
              c = NUM_THREADS + (t * NUM_THREADS + f) * RENAME_WIDTH + m;
              int_ahead = index_t'(demand[f][m][RES_INT] + demand[t][k][RES_INT]);
              fp_ahead = index_t'(demand[f][m][RES_FP] + demand[t][k][RES_FP]);
              ckpt_ahead = index_t'(demand[f][m][RES_CKPT] + demand[t][k][RES_CKPT]);
              place_sel[s][c] = second_oh[t] && own_ok[t][k] && first_len[f][m]
                  && joint_run[t][f][m][k];
              place[s][c] = place_of(t, k, int_ahead, fp_ahead, ckpt_ahead, 1'b1, lead_banks[f][m]);
              entry_sel[s][t*RENAME_WIDTH+k] = entry_sel[s][t*RENAME_WIDTH+k] || place_sel[s][c];
            end
          end
        end
      end
    end
  end

  // group assembly
  always_comb begin
    o_ckpt_wr_valid = '0;
    o_ckpt_wr_owner = '0;
    o_ckpt_wr_seq   = '0;
    o_ckpt_wr_ftag  = '0;
    o_ckpt_wr_int   = '0;
    o_ckpt_wr_fp    = '0;
    o_ckpt_wr_lq    = '0;
    o_ckpt_wr_sq    = '0;

    for (int s = 0; s < RENAME_WIDTH; s++) begin
      slot[s] = pick(PLACES'(entry_sel[s]), (PLACES * $bits(source_t))'(entry)) |
          pick(place_sel[s], place[s]);
      o_r1[s] = slot[s].r1;
      o_r1[s].valid = entry_sel[s] != '0;
    end

    // checkpoint indices are distinct within the group
    for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        logic hit;
        hit                = slot[s].ckpt_wr[j];
        o_ckpt_wr_valid[j] = o_ckpt_wr_valid[j] || hit;
        o_ckpt_wr_owner[j] = o_ckpt_wr_owner[j] | (slot[s].r1.thread & {THREAD_W{hit}});
        o_ckpt_wr_seq[j]   = o_ckpt_wr_seq[j] | (slot[s].r1.seq & {SEQ_W{hit}});
        o_ckpt_wr_ftag[j]  = o_ckpt_wr_ftag[j] | (slot[s].r1.uop.ftag & {FTAG_W{hit}});
        o_ckpt_wr_int[j]   = o_ckpt_wr_int[j] | (slot[s].snap_int & {OCC_W{hit}});
        o_ckpt_wr_fp[j]    = o_ckpt_wr_fp[j] | (slot[s].snap_fp & {OCC_W{hit}});
        o_ckpt_wr_lq[j]    = o_ckpt_wr_lq[j] | (slot[s].snap_lq & {OCC_W{hit}});
        o_ckpt_wr_sq[j]    = o_ckpt_wr_sq[j] | (slot[s].snap_sq & {OCC_W{hit}});
      end
    end
  end

  // stall cause and cap failure
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic left;
      logic own_end;
      logic joint_end;
      logic ckpt_hit;
      logic any_cap_hit;
      logic own_cap_end;

      left        = 1'b0;
      own_end     = 1'b0;
      joint_end   = 1'b0;
      ckpt_hit    = 1'b0;
      any_cap_hit = 1'b0;
      own_cap_end = 1'b0;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        logic own_stop;
        own_stop = !own_ok[t][k];
        if (take_len[t][k]) begin
          left = i_head_valid[t][k];
          own_end = own_stop;
          joint_end = second_oh[t] && own_ok[t][k] && !first_run[RENAME_WIDTH-1-k];
          ckpt_hit = own_stop ? ckpt_cap_hit[t][k] || ckpt_pool_hit[t][k] : second_joint_ckpt[t][k];
          any_cap_hit = cap_hit[t][k];
        end
        if (own_len[t][k]) begin
          own_cap_end = i_head_valid[t][k] && (cap_hit[t][k] || ckpt_cap_hit[t][k]);
        end
      end

      o_cap_fail[t] = i_eligible[t] && own_cap_end;

      o_stall[t] = '0;
      if (i_eligible[t] && left) begin
        if ((own_end || joint_end) && ckpt_hit) begin
          o_stall[t][STALL_CKPT] = 1'b1;
        end else if (own_end && any_cap_hit) begin
          o_stall[t][STALL_CAP] = 1'b1;
        end else if (own_end || joint_end) begin
          o_stall[t][STALL_POOL] = 1'b1;
        end else begin
          o_stall[t][STALL_SLOT] = 1'b1;
        end
      end
    end
  end

endmodule
