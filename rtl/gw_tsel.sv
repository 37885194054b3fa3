module gw_tsel
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // decode lanes
    input  logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] i_dec_valid,
    input  dec_uop_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0] i_dec_uop,
    output logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] o_dec_ready,

    // registered queue heads for R1
    output logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] o_head_valid,
    output dec_uop_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0] o_head_uop,
    output thread_t  [NUM_THREADS-1:0]                   o_prio_order,
    output logic     [NUM_THREADS-1:0]                   o_eligible,

    // R1 outcome
    input logic [NUM_THREADS-1:0][SLOT_CNT_W-1:0] i_take,
    input logic [NUM_THREADS-1:0]                 i_cap_fail,

    // priority and gating inputs
    input logic     [NUM_THREADS-1:0][SCHED_CNT_W-1:0] i_sched_occ,
    input logic     [NUM_THREADS-1:0]                  i_head_missed,
    // only starve_limit and gate_miss_en are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t                                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // recovery and park
    // only the valid bit of a flush matters to the queues
    /* verilator lint_off UNUSEDSIGNAL */
    input flush_ctl_t [NUM_THREADS-1:0] i_flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NUM_THREADS-1:0] i_flush_pend,
    input logic       [NUM_THREADS-1:0] i_park,
    input logic       [NUM_THREADS-1:0] i_park_active,

    output logic [NUM_THREADS-1:0] o_fetch_gate
);

  localparam logic [STARVE_W-1:0] AGE_MAX = '1;

  // rename queues, entry 0 is the head
  dec_uop_t [NUM_THREADS-1:0][    RQ_DEPTH-1:0] rq_uop_r;
  dec_uop_t [NUM_THREADS-1:0][    RQ_DEPTH-1:0] rq_uop_nxt;
  logic     [NUM_THREADS-1:0][    RQ_CNT_W-1:0] rq_cnt_r;
  logic     [NUM_THREADS-1:0][    RQ_CNT_W-1:0] rq_cnt_nxt;
  logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] ready_r;
  logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] ready_nxt;
  logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] transfer;

  // priority state
  logic     [NUM_THREADS-1:0][    STARVE_W-1:0] age_r;
  logic     [NUM_THREADS-1:0][    STARVE_W-1:0] age_nxt;
  logic     [NUM_THREADS-1:0]                   starved_r;
  logic     [NUM_THREADS-1:0]                   recover_r;
  logic     [NUM_THREADS-1:0]                   recover_nxt;
  logic     [NUM_THREADS-1:0][ NUM_THREADS-1:0] occ_less_r;
  thread_t                                      rr_ptr_r;
  thread_t                                      rr_ptr_nxt;
  logic     [NUM_THREADS-1:0][ NUM_THREADS-1:0] rr_before;
  logic     [NUM_THREADS-1:0][ NUM_THREADS-1:0] ahead;
  logic     [NUM_THREADS-1:0]                   cap_fail_r;

  // decode handshake
  // ready is gated by reset so that it is low in the reset cycle and high in the first cycle after
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_dec_ready[t] = ready_r[t] & {RENAME_WIDTH{i_rst_n}};
      transfer[t]    = i_dec_valid[t] & o_dec_ready[t];
    end
  end

  // queue update
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [RQ_CNT_W-1:0] remain;
      logic [RQ_CNT_W-1:0] enq;

      remain = rq_cnt_r[t] - RQ_CNT_W'(i_take[t]);
      enq    = '0;
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        enq = enq + RQ_CNT_W'(transfer[t][s]);
      end

      for (int i = 0; i < RQ_DEPTH; i++) begin
        rq_uop_nxt[t][i] = rq_uop_r[t][i];
        if (RQ_CNT_W'(i) < remain) begin
          for (int n = 0; n <= RENAME_WIDTH; n++) begin
            if (i + n < RQ_DEPTH && i_take[t] == SLOT_CNT_W'(n)) begin
              rq_uop_nxt[t][i] = rq_uop_r[t][i+n];
            end
          end
        end else begin
          for (int s = 0; s < RENAME_WIDTH; s++) begin
            if (transfer[t][s] && RQ_CNT_W'(i) == remain + RQ_CNT_W'(s)) begin
              rq_uop_nxt[t][i] = i_dec_uop[t][s];
            end
          end
        end
      end

      rq_cnt_nxt[t] = i_flush[t].valid ? '0 : remain + enq;

      for (int s = 0; s < RENAME_WIDTH; s++) begin
        ready_nxt[t][s] = (RQ_CNT_W'(RQ_DEPTH) - rq_cnt_nxt[t] > RQ_CNT_W'(s)) && !i_park[t];
      end
    end
  end

  // Only the entries that R1 reads are reset. A netlist started from X would
  // otherwise carry their unknown value through the R1 grant into the pool counts.
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < RQ_DEPTH; i++) begin
        if (!i_rst_n && i < RENAME_WIDTH) begin
          rq_uop_r[t][i] <= '0;
        end else begin
          rq_uop_r[t][i] <= rq_uop_nxt[t][i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_cnt_r <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        ready_r[t] <= {RENAME_WIDTH{!i_park[t]}};
      end
    end else begin
      rq_cnt_r <= rq_cnt_nxt;
      ready_r  <= ready_nxt;
    end
  end

  // heads to R1
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        o_head_valid[t][k] = rq_cnt_r[t] > RQ_CNT_W'(k);
        o_head_uop[t][k]   = rq_uop_r[t][k];
      end
      o_eligible[t] = o_head_valid[t][0] && !i_flush_pend[t] && !i_park_active[t];
    end
  end

  // starvation age
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_flush[t].valid || i_take[t] != '0) begin
        age_nxt[t] = '0;
      end else if (o_eligible[t] && age_r[t] != AGE_MAX) begin
        age_nxt[t] = age_r[t] + 1'b1;
      end else begin
        age_nxt[t] = age_r[t];
      end
    end
  end

  // a thread goes ahead of the occupancy order from its flush until it renames
  // again, so that recovery is not held up by busy neighbors
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_flush[t].valid) begin
        recover_nxt[t] = 1'b1;
      end else if (i_take[t] != '0) begin
        recover_nxt[t] = 1'b0;
      end else begin
        recover_nxt[t] = recover_r[t];
      end
    end
  end

  // round-robin pointer moves past the first thread served
  always_comb begin
    logic served;
    served     = 1'b0;
    rr_ptr_nxt = rr_ptr_r;
    for (int p = 0; p < NUM_THREADS; p++) begin
      if (!served && i_take[o_prio_order[p]] != '0) begin
        served = 1'b1;
        if (32'(o_prio_order[p]) == NUM_THREADS - 1) begin
          rr_ptr_nxt = '0;
        end else begin
          rr_ptr_nxt = o_prio_order[p] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r      <= '0;
      recover_r  <= '0;
      starved_r  <= '0;
      occ_less_r <= '0;
      rr_ptr_r   <= '0;
      cap_fail_r <= '0;
    end else begin
      age_r      <= age_nxt;
      recover_r  <= recover_nxt;
      rr_ptr_r   <= rr_ptr_nxt;
      cap_fail_r <= i_cap_fail;
      for (int a = 0; a < NUM_THREADS; a++) begin
        starved_r[a] <= age_nxt[a] >= i_cfg.starve_limit;
        for (int b = 0; b < NUM_THREADS; b++) begin
          occ_less_r[a][b] <= i_sched_occ[a] < i_sched_occ[b];
        end
      end
    end
  end

  // thread order
  // every term comes from flops, so the order is ready at the start of R1
  always_comb begin
    for (int a = 0; a < NUM_THREADS; a++) begin
      for (int b = 0; b < NUM_THREADS; b++) begin
        int dist_a;
        int dist_b;
        dist_a = (a >= int'(rr_ptr_r)) ? a - int'(rr_ptr_r) : a + NUM_THREADS - int'(rr_ptr_r);
        dist_b = (b >= int'(rr_ptr_r)) ? b - int'(rr_ptr_r) : b + NUM_THREADS - int'(rr_ptr_r);
        rr_before[a][b] = dist_a < dist_b;
      end
    end

    for (int a = 0; a < NUM_THREADS; a++) begin
      for (int b = 0; b < NUM_THREADS; b++) begin
        if (a == b) begin
          ahead[a][b] = 1'b0;
        end else if (starved_r[a] != starved_r[b]) begin
          ahead[a][b] = starved_r[a];
        end else if (starved_r[a]) begin
          ahead[a][b] = rr_before[a][b];
        end else if (recover_r[a] != recover_r[b]) begin
          ahead[a][b] = recover_r[a];
        end else begin
          ahead[a][b] = occ_less_r[a][b] || (!occ_less_r[b][a] && rr_before[a][b]);
        end
      end
    end

    o_prio_order = '0;
    for (int a = 0; a < NUM_THREADS; a++) begin
      logic [THREAD_W:0] rank;
      rank = '0;
      for (int b = 0; b < NUM_THREADS; b++) begin
        rank = rank + (THREAD_W + 1)'(ahead[b][a]);
      end
      for (int p = 0; p < NUM_THREADS; p++) begin
        if (rank == (THREAD_W + 1)'(p)) begin
          o_prio_order[p] = thread_t'(a);
        end
      end
    end
  end

  // fetch gating
  // held low in reset, when the other units' flops may not be reset yet
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_fetch_gate[t] = i_rst_n && (i_park_active[t] || i_flush_pend[t] || cap_fail_r[t]
          || (i_cfg.gate_miss_en && i_head_missed[t]));
    end
  end

`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    for (genvar s = 1; s < RENAME_WIDTH; s++) begin : g_slot
      a_dec_valid_prefix :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dec_valid[t][s] |-> i_dec_valid[t][s-1]);

      a_dec_ready_prefix :
      assert property (@(posedge i_clk) o_dec_ready[t][s] |-> o_dec_ready[t][s-1]);
    end

    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_cnt_r[t] <= RQ_CNT_W'(RQ_DEPTH));

    a_take_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take[t] != '0 |-> o_eligible[t] && rq_cnt_r[t] >= RQ_CNT_W'(i_take[t]));

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_flush[t].valid |-> 32'(rq_cnt_r[t] - RQ_CNT_W'(i_take[t])) + $countones(
        transfer[t]
    ) <= RQ_DEPTH);

    a_quiet_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |-> o_dec_ready[t] == '0 && !o_fetch_gate[t]);

    a_parked_not_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_park[t]
    ) && $past(
        i_rst_n
    ) |-> o_dec_ready[t] == '0);

    a_flush_empties :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush[t].valid |=> rq_cnt_r[t] == '0);
  end

  logic [NUM_THREADS-1:0] order_mask;

  always_comb begin
    order_mask = '0;
    for (int p = 0; p < NUM_THREADS; p++) begin
      order_mask[o_prio_order[p]] = 1'b1;
    end
  end

  a_order_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &order_mask);
`endif

endmodule
