module gw_replay_cover
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       [     NUM_SLOTS-1:0] live_r,
    input logic       [     NUM_SLOTS-1:0] held_r,
    input logic       [     NUM_SLOTS-1:0] slot_flushed,
    input poison_t                         clear_mask,
    input poison_t                         cancel_mask,
    input poison_t    [NUM_LOAD_PORTS-1:0] early_cancel,
    input logic       [NUM_LOAD_PORTS-1:0] i_load_sel_valid,
    input issue_t     [NUM_LOAD_PORTS-1:0] i_load_sel,
    input logic       [NUM_LOAD_PORTS-1:0] o_load_retry_valid,
    input miss_mark_t [NUM_LOAD_PORTS-1:0] o_miss
);

  logic sel_on_status;
  logic miss;

  always_comb begin
    sel_on_status = 1'b0;
    miss          = 1'b0;
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      if (i_load_sel_valid[p] && |(i_load_sel[p].poison & (clear_mask | cancel_mask)))
        sel_on_status = 1'b1;
      if (o_miss[p].valid) miss = 1'b1;
    end
  end

  c_load_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) miss);
  c_dr09_killed_load_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(live_r & slot_flushed));
  c_dr09_slot_held_dead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(held_r & ~live_r));
  c_dr11_conflict_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |o_load_retry_valid);
  c_dr14_select_on_status :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sel_on_status);
  c_two_port_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) early_cancel != '0);

endmodule

module gw_busy_cover
  import gw_pkg::*;
#(
    parameter int FILES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input ds_slot_t [RENAME_WIDTH-1:0]               i_ds,
    input poison_t  [       FILES-1:0][PREG_MAX-1:0] poison_r,
    input poison_t                                   i_clear_mask,
    input poison_t                                   i_cancel_mask
);

  // a dispatch lookup reads a poison bit that this cycle's status clears or cancels
  logic lookup_on_status;

  always_comb begin
    lookup_on_status = 1'b0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        if (i_ds[s].valid && i_ds[s].src_valid[k]
            && |(poison_r[i_ds[s].src_tag[k].fp || k == 2][i_ds[s].src_tag[k].preg]
                 & (i_clear_mask | i_cancel_mask))) begin
          lookup_on_status = 1'b1;
        end
      end
    end
  end

  c_dr04_lookup_on_status :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lookup_on_status);

endmodule

module gw_acct_cover
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_THREADS-1:0] held_r
);

  // explicit threads, because Verilator merges the cover points of a generate loop
  c_dr10_hold_on_t0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(held_r[0]));
  c_dr10_hold_off_t0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(held_r[0]));
  c_dr10_hold_on_t1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(held_r[1]));
  c_dr10_hold_off_t1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(held_r[1]));
  if (NUM_THREADS > 2) begin : g_upper
    c_dr10_hold_on_t2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(held_r[2]));
    c_dr10_hold_off_t2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(held_r[2]));
    c_dr10_hold_on_t3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(held_r[3]));
    c_dr10_hold_off_t3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(held_r[3]));
  end

endmodule

module gw_tsel_cover
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_THREADS-1:0][RQ_CNT_W-1:0] rq_cnt_r,
    input logic [NUM_THREADS-1:0]               starved_r
);

  logic [NUM_THREADS-1:0] queue_full;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) queue_full[t] = int'(rq_cnt_r[t]) == RQ_DEPTH;
  end

  c_dr06_queue_full_t0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queue_full[0]);
  c_starved_t0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starved_r[0]);
  c_dr06_queue_full_t1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queue_full[1]);
  c_starved_t1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starved_r[1]);
  if (NUM_THREADS > 2) begin : g_upper
    c_dr06_queue_full_t2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) queue_full[2]);
    c_starved_t2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) starved_r[2]);
    c_dr06_queue_full_t3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) queue_full[3]);
    c_starved_t3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) starved_r[3]);
  end

endmodule


bind gw_replay gw_replay_cover u_replay_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .live_r            (live_r),
    .held_r            (held_r),
    .slot_flushed      (slot_flushed),
    .clear_mask        (clear_mask),
    .cancel_mask       (cancel_mask),
    .early_cancel      (early_cancel),
    .i_load_sel_valid  (i_load_sel_valid),
    .i_load_sel        (i_load_sel),
    .o_load_retry_valid(o_load_retry_valid),
    .o_miss            (o_miss)
);

bind gw_busy gw_busy_cover #(
    .FILES(FILES)
) u_busy_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ds         (i_ds),
    .poison_r     (poison_r),
    .i_clear_mask (i_clear_mask),
    .i_cancel_mask(i_cancel_mask)
);

bind gw_acct gw_acct_cover u_acct_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .held_r (held_r)
);

bind gw_tsel gw_tsel_cover u_tsel_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .rq_cnt_r (rq_cnt_r),
    .starved_r(starved_r)
);
