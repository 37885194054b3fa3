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

  typedef logic [SLOT_CNT_W-1:0] count_t;
  typedef logic [ROB_BANK_W-1:0] bank_t;

  // per-entry needs
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              need_int;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              need_fp;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              need_load;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              need_store;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              need_sched;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              need_ckpt;
  bank_t   [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              bank;

  // demand of the first n entries, n = 0 to RENAME_WIDTH
  count_t  [NUM_THREADS-1:0][  RENAME_WIDTH:0][NUM_RES-1:0] demand;

  // pools
  count_t                                                   int_avail;
  count_t                                                   fp_avail;
  count_t                                                   ckpt_avail;
  logic    [  ROB_BANKS-1:0][             1:0]              rows_avail;

  // own checks of the prefix ending at entry k
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              cap_hit;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              ckpt_cap_hit;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              ckpt_pool_hit;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              pool_hit;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              own_ok;
  count_t  [NUM_THREADS-1:0]                                share_max;
  count_t  [NUM_THREADS-1:0][     NUM_RES-1:0]              max_demand;
  logic    [NUM_THREADS-1:0][   ROB_BANKS-1:0]              max_banks;

  // thread choice
  logic    [NUM_THREADS-1:0]                                first_oh;
  logic    [NUM_THREADS-1:0]                                second_oh;
  thread_t                                                  first;
  thread_t                                                  second;
  count_t                                                   n1;
  count_t                                                   n2;
  count_t  [    NUM_RES-1:0]                                first_demand;
  logic    [  ROB_BANKS-1:0]                                first_banks;

  // checks of the second share against what the first one leaves
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              joint_ckpt_hit;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              joint_pool_hit;
  logic    [NUM_THREADS-1:0][RENAME_WIDTH-1:0]              second_ok;

  function automatic count_t count_ones(logic [RENAME_WIDTH-1:0] bits);
    count_t sum;
    sum = '0;
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      sum = sum + count_t'(bits[i]);
    end
    return sum;
  endfunction

  function automatic logic exceeds(logic [OCC_W-1:0] base, count_t more, logic [OCC_W-1:0] limit);
    return (SUM_W'(base) + SUM_W'(more)) > SUM_W'(limit);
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
    end
  end

  // pool sizes
  always_comb begin
    int_avail  = count_ones(i_int_pre_valid);
    fp_avail   = count_ones(i_fp_pre_valid);
    ckpt_avail = '0;
    for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
      ckpt_avail = ckpt_avail + count_t'(i_ckpt_pre_valid[j]);
    end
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
        need          = demand[t][k+1];

        cap_hit[t][k] = 1'b0;
        for (int r = 0; r < NUM_RES; r++) begin
          if (r != int'(RES_CKPT) && exceeds(i_occ[t][r], need[r], i_cap[t][r])) begin
            cap_hit[t][k] = i_capped[t];
          end
        end
        ckpt_cap_hit[t][k] = need_ckpt[t][k] && i_capped[t] &&
            exceeds(i_occ[t][RES_CKPT], need[RES_CKPT], i_cap[t][RES_CKPT]);
        ckpt_pool_hit[t][k] = need_ckpt[t][k] && need[RES_CKPT] > ckpt_avail;

        pool_hit[t][k] = need[RES_INT] > int_avail || need[RES_FP] > fp_avail
            || OCC_W'(need[RES_SCHED]) > i_sched_free || OCC_W'(need[RES_LQ]) > i_lq_free
            || OCC_W'(need[RES_SQ]) > i_sq_free || !rows_avail[bank[t][k]][0];

        run = run && i_head_valid[t][k] && !cap_hit[t][k] && !ckpt_cap_hit[t][k]
            && !ckpt_pool_hit[t][k] && !pool_hit[t][k];
        own_ok[t][k] = run;
      end

      share_max[t]  = count_ones(own_ok[t]);
      max_demand[t] = '0;
      for (int n = 0; n <= RENAME_WIDTH; n++) begin
        if (share_max[t] == count_t'(n)) begin
          max_demand[t] = demand[t][n];
        end
      end
      max_banks[t] = '0;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (own_ok[t][k]) begin
          max_banks[t][bank[t][k]] = 1'b1;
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

    first        = '0;
    second       = '0;
    n1           = '0;
    first_demand = '0;
    first_banks  = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (first_oh[t]) begin
        first        = thread_t'(t);
        n1           = share_max[t];
        first_demand = max_demand[t];
        first_banks  = max_banks[t];
      end
      if (second_oh[t]) begin
        second = thread_t'(t);
      end
    end
  end

  // second share against the pools left by the first
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic run;
      run = 1'b1;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        count_t total_int;
        count_t total_fp;
        count_t total_sched;
        count_t total_lq;
        count_t total_sq;
        count_t total_ckpt;
        total_int = first_demand[RES_INT] + demand[t][k+1][RES_INT];
        total_fp = first_demand[RES_FP] + demand[t][k+1][RES_FP];
        total_sched = first_demand[RES_SCHED] + demand[t][k+1][RES_SCHED];
        total_lq = first_demand[RES_LQ] + demand[t][k+1][RES_LQ];
        total_sq = first_demand[RES_SQ] + demand[t][k+1][RES_SQ];
        total_ckpt = first_demand[RES_CKPT] + demand[t][k+1][RES_CKPT];

        joint_ckpt_hit[t][k] = need_ckpt[t][k] && total_ckpt > ckpt_avail;
        joint_pool_hit[t][k] = total_int > int_avail || total_fp > fp_avail
            || OCC_W'(total_sched) > i_sched_free || OCC_W'(total_lq) > i_lq_free
            || OCC_W'(total_sq) > i_sq_free
            || (first_banks[bank[t][k]] && !rows_avail[bank[t][k]][1]);

        run = run && own_ok[t][k] && !joint_ckpt_hit[t][k] && !joint_pool_hit[t][k]
            && 32'(n1) + k < RENAME_WIDTH;
        second_ok[t][k] = run;
      end
    end

    n2 = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (second_oh[t]) begin
        n2 = count_ones(second_ok[t]);
      end
    end
  end

  // takes and used resources
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_take[t] = '0;
      o_used[t] = '0;
      if (first_oh[t]) begin
        o_take[t] = n1;
        o_used[t] = demand[t][n1];
      end else if (second_oh[t]) begin
        o_take[t] = n2;
        o_used[t] = demand[t][n2];
      end
    end
  end

  // group assembly
  always_comb begin
    o_r1            = '0;
    o_ckpt_wr_valid = '0;
    o_ckpt_wr_owner = '0;
    o_ckpt_wr_seq   = '0;
    o_ckpt_wr_ftag  = '0;
    o_ckpt_wr_int   = '0;
    o_ckpt_wr_fp    = '0;
    o_ckpt_wr_lq    = '0;
    o_ckpt_wr_sq    = '0;

    for (int s = 0; s < RENAME_WIDTH; s++) begin
      logic                     in_first;
      logic                     in_second;
      thread_t                  t;
      count_t                   k;
      count_t  [   NUM_RES-1:0] ahead;
      count_t                   through_int;
      count_t                   through_fp;
      count_t                   through_lq;
      count_t                   through_sq;
      logic    [SLOT_IDX_W-1:0] int_index;
      logic    [SLOT_IDX_W-1:0] fp_index;
      count_t                   ckpt_index;
      bank_t                    slot_bank;

      in_first    = count_t'(s) < n1;
      in_second   = !in_first && count_t'(s) < n1 + n2;
      t           = in_first ? first : second;
      k           = in_first ? count_t'(s) : count_t'(s) - n1;

      // group-wide counts of the slots before this one
      ahead       = in_second ? first_demand : '0;
      through_int = '0;
      through_fp  = '0;
      through_lq  = '0;
      through_sq  = '0;
      slot_bank   = '0;
      for (int n = 0; n < RENAME_WIDTH; n++) begin
        if (k == count_t'(n)) begin
          for (int r = 0; r < NUM_RES; r++) begin
            ahead[r] = ahead[r] + demand[t][n][r];
          end
          through_int = demand[t][n+1][RES_INT];
          through_fp  = demand[t][n+1][RES_FP];
          through_lq  = demand[t][n+1][RES_LQ];
          through_sq  = demand[t][n+1][RES_SQ];
        end
      end
      int_index  = SLOT_IDX_W'(ahead[RES_INT]);
      fp_index   = SLOT_IDX_W'(ahead[RES_FP]);
      ckpt_index = ahead[RES_CKPT];

      if (in_first || in_second) begin
        o_r1[s].valid       = 1'b1;
        o_r1[s].thread      = t;
        o_r1[s].second      = in_second;
        o_r1[s].seq         = i_seq_next[t] + seq_t'(k);
        o_r1[s].uop         = i_head_uop[t][SLOT_IDX_W'(k)];
        o_r1[s].int_dst     = need_int[t][SLOT_IDX_W'(k)];
        o_r1[s].fp_dst      = need_fp[t][SLOT_IDX_W'(k)];
        o_r1[s].is_load     = need_load[t][SLOT_IDX_W'(k)];
        o_r1[s].is_store    = need_store[t][SLOT_IDX_W'(k)];
        o_r1[s].needs_sched = need_sched[t][SLOT_IDX_W'(k)];
        o_r1[s].takes_ckpt  = need_ckpt[t][SLOT_IDX_W'(k)];

        if (o_r1[s].int_dst) begin
          o_r1[s].preg = i_int_pre[int_index];
        end else if (o_r1[s].fp_dst) begin
          o_r1[s].preg = i_fp_pre[fp_index];
        end

        // the second thread takes row 1 only in a bank the first thread also uses
        slot_bank = bank[t][SLOT_IDX_W'(k)];
        if (in_second && first_banks[slot_bank]) begin
          o_r1[s].rob = {i_rob_pre_row[slot_bank][1], slot_bank};
        end else begin
          o_r1[s].rob = {i_rob_pre_row[slot_bank][0], slot_bank};
        end

        if (o_r1[s].takes_ckpt) begin
          for (int j = 0; j < MAX_CKPT_PER_CYCLE; j++) begin
            if (ckpt_index == count_t'(j)) begin
              o_r1[s].ckpt       = i_ckpt_pre[j];
              o_ckpt_wr_valid[j] = 1'b1;
              o_ckpt_wr_owner[j] = t;
              o_ckpt_wr_seq[j]   = o_r1[s].seq;
              o_ckpt_wr_ftag[j]  = o_r1[s].uop.ftag;
              o_ckpt_wr_int[j]   = i_int_alloc[t] + OCC_W'(through_int);
              o_ckpt_wr_fp[j]    = i_fp_alloc[t] + OCC_W'(through_fp);
              o_ckpt_wr_lq[j]    = i_lq_alloc[t] + OCC_W'(through_lq);
              o_ckpt_wr_sq[j]    = i_sq_alloc[t] + OCC_W'(through_sq);
            end
          end
        end
      end
    end
  end

  // stall cause and cap failure
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic   left;
      logic   own_end;
      logic   joint_end;
      logic   ckpt_hit;
      logic   any_cap_hit;
      logic   own_cap_end;
      count_t taken;

      taken       = o_take[t];
      left        = 1'b0;
      own_end     = 1'b0;
      joint_end   = 1'b0;
      ckpt_hit    = 1'b0;
      any_cap_hit = 1'b0;
      own_cap_end = 1'b0;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (taken == count_t'(k)) begin
          left        = i_head_valid[t][k];
          own_end     = !own_ok[t][k];
          joint_end   = second_oh[t] && own_ok[t][k] && 32'(n1) + k < RENAME_WIDTH;
          ckpt_hit    = own_end ? ckpt_cap_hit[t][k] || ckpt_pool_hit[t][k] : joint_ckpt_hit[t][k];
          any_cap_hit = cap_hit[t][k];
        end
        if (share_max[t] == count_t'(k)) begin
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
