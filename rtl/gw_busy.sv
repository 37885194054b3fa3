module gw_busy
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // allocation clears ready at the end of R1
    input r1_slot_t [RENAME_WIDTH-1:0] i_r1,

    // dispatch lookup
    input  ds_slot_t [RENAME_WIDTH-1:0]               i_ds,
    output logic     [RENAME_WIDTH-1:0][NUM_SRCS-1:0] o_src_ready,
    output poison_t  [RENAME_WIDTH-1:0][NUM_SRCS-1:0] o_src_poison,

    // tag buses
    input logic    [NUM_PORTS-1:0] i_wake_valid,
    input tag_t    [NUM_PORTS-1:0] i_wake_tag,
    input poison_t [NUM_PORTS-1:0] i_wake_poison,
    input logic    [ NUM_LATE-1:0] i_late_valid,
    input late_t   [ NUM_LATE-1:0] i_late,

    // load status outcome of this cycle
    input poison_t i_clear_mask,
    input poison_t i_cancel_mask,

    // assertions only
    input poison_t                 i_slot_live,
    input logic    [INT_PREGS-1:0] i_int_free,
    input logic    [ FP_PREGS-1:0] i_fp_free
);

  logic    [INT_PREGS-1:0] int_ready_r;
  logic    [INT_PREGS-1:0] int_ready_nxt;
  poison_t [INT_PREGS-1:0] int_poison_r;
  poison_t [INT_PREGS-1:0] int_poison_nxt;
  logic    [ FP_PREGS-1:0] fp_ready_r;
  logic    [ FP_PREGS-1:0] fp_ready_nxt;
  poison_t [ FP_PREGS-1:0] fp_poison_r;
  poison_t [ FP_PREGS-1:0] fp_poison_nxt;

  logic    [NUM_PORTS-1:0] wake_live;
  poison_t [NUM_PORTS-1:0] wake_bits;
  logic    [ NUM_LATE-1:0] late_live;

  function automatic logic in_file(tag_t tag);
    return tag.fp ? (int'(tag.preg) < FP_PREGS) : (int'(tag.preg) < INT_PREGS);
  endfunction

  // buses after this cycle's clears and cancels
  always_comb begin
    for (int b = 0; b < NUM_PORTS; b++) begin
      wake_live[b] = i_wake_valid[b] && !(|(i_wake_poison[b] & i_cancel_mask)) &&
          in_file(i_wake_tag[b]);
      wake_bits[b] = i_wake_poison[b] & ~i_clear_mask;
    end
    for (int l = 0; l < NUM_LATE; l++) begin
      late_live[l] = i_late_valid[l] && i_late[l].tag_valid && in_file(i_late[l].tag);
    end
  end

  // table update
  always_comb begin
    for (int r = 0; r < INT_PREGS; r++) begin
      int_ready_nxt[r]  = int_ready_r[r] && !(|(int_poison_r[r] & i_cancel_mask));
      int_poison_nxt[r] = int_ready_nxt[r] ? int_poison_r[r] & ~i_clear_mask : '0;
    end
    for (int r = 0; r < FP_PREGS; r++) begin
      fp_ready_nxt[r]  = fp_ready_r[r] && !(|(fp_poison_r[r] & i_cancel_mask));
      fp_poison_nxt[r] = fp_ready_nxt[r] ? fp_poison_r[r] & ~i_clear_mask : '0;
    end

    for (int b = 0; b < NUM_PORTS; b++) begin
      if (wake_live[b]) begin
        if (i_wake_tag[b].fp) begin
          fp_ready_nxt[i_wake_tag[b].preg]  = 1'b1;
          fp_poison_nxt[i_wake_tag[b].preg] = wake_bits[b];
        end else begin
          int_ready_nxt[i_wake_tag[b].preg]  = 1'b1;
          int_poison_nxt[i_wake_tag[b].preg] = wake_bits[b];
        end
      end
    end

    for (int l = 0; l < NUM_LATE; l++) begin
      if (late_live[l]) begin
        if (i_late[l].tag.fp) begin
          fp_ready_nxt[i_late[l].tag.preg]  = 1'b1;
          fp_poison_nxt[i_late[l].tag.preg] = '0;
        end else begin
          int_ready_nxt[i_late[l].tag.preg]  = 1'b1;
          int_poison_nxt[i_late[l].tag.preg] = '0;
        end
      end
    end

    // allocation wins, so a stray broadcast for a killed micro-op in the cycle its register is
    // handed out again cannot leave the new destination ready
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (i_r1[s].valid && i_r1[s].int_dst && int'(i_r1[s].preg) < INT_PREGS) begin
        int_ready_nxt[i_r1[s].preg]  = 1'b0;
        int_poison_nxt[i_r1[s].preg] = '0;
      end
      if (i_r1[s].valid && i_r1[s].fp_dst && int'(i_r1[s].preg) < FP_PREGS) begin
        fp_ready_nxt[i_r1[s].preg]  = 1'b0;
        fp_poison_nxt[i_r1[s].preg] = '0;
      end
    end

    int_ready_nxt[ZERO_PREG]  = 1'b1;
    int_poison_nxt[ZERO_PREG] = '0;
  end

  // every register is ready after reset, and a free one is cleared again when allocated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_ready_r  <= '1;
      int_poison_r <= '0;
      fp_ready_r   <= '1;
      fp_poison_r  <= '0;
    end else begin
      int_ready_r  <= int_ready_nxt;
      int_poison_r <= int_poison_nxt;
      fp_ready_r   <= fp_ready_nxt;
      fp_poison_r  <= fp_poison_nxt;
    end
  end

  // dispatch lookup
  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        tag_t    tag;
        logic    ready;
        poison_t poison;

        tag    = i_ds[s].src_tag[k];
        ready  = 1'b0;
        poison = '0;

        // table
        if (in_file(tag)) begin
          if (tag.fp) begin
            ready  = fp_ready_r[tag.preg];
            poison = fp_poison_r[tag.preg];
          end else begin
            ready  = int_ready_r[tag.preg];
            poison = int_poison_r[tag.preg];
          end
        end
        ready  = ready && !(|(poison & i_cancel_mask));
        poison = poison & ~i_clear_mask;

        // same-cycle bypass
        for (int b = 0; b < NUM_PORTS; b++) begin
          if (wake_live[b] && i_wake_tag[b] == tag) begin
            ready  = 1'b1;
            poison = wake_bits[b];
          end
        end
        for (int l = 0; l < NUM_LATE; l++) begin
          if (late_live[l] && i_late[l].tag == tag) begin
            ready  = 1'b1;
            poison = '0;
          end
        end

        if (!i_ds[s].valid || !i_ds[s].src_valid[k]
            || (!tag.fp && tag.preg == preg_t'(ZERO_PREG))) begin
          ready  = 1'b1;
          poison = '0;
        end
        if (!ready) poison = '0;

        o_src_ready[s][k]  = ready;
        o_src_poison[s][k] = poison;
      end
    end
  end

`ifndef SYNTHESIS

  // assertions
  a_zero_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int_ready_r[ZERO_PREG] && int_poison_r[ZERO_PREG] == '0);

  logic stale_poison;

  always_comb begin
    stale_poison = 1'b0;
    for (int r = 0; r < INT_PREGS; r++) begin
      stale_poison |= !int_ready_r[r] && int_poison_r[r] != '0;
    end
    for (int r = 0; r < FP_PREGS; r++) begin
      stale_poison |= !fp_ready_r[r] && fp_poison_r[r] != '0;
    end
  end

  a_not_ready_no_poison :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stale_poison);

  // A free register can keep the bits of a load killed by a flush, because a dead slot's status
  // clears nothing. It is cleared again when allocated, so only held registers are checked.
  logic [INT_PREGS-1:0] int_poison_dead;
  logic [ FP_PREGS-1:0] fp_poison_dead;

  always_comb begin
    for (int r = 0; r < INT_PREGS; r++) begin
      int_poison_dead[r] = !i_int_free[r] && (int_poison_r[r] & ~i_slot_live) != '0;
    end
    for (int r = 0; r < FP_PREGS; r++) begin
      fp_poison_dead[r] = !i_fp_free[r] && (fp_poison_r[r] & ~i_slot_live) != '0;
    end
  end

  a_poison_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int_poison_dead == '0 && fp_poison_dead == '0)
  else
    $error(
        "held registers with poison of a slot not live: int %h fp %h, live slots %b",
        int_poison_dead,
        fp_poison_dead,
        i_slot_live
    );

  for (genvar s = 0; s < RENAME_WIDTH; s++) begin : g_lookup_checks
    for (genvar k = 0; k < NUM_SRCS; k++) begin : g_src
      a_lookup_poison_live :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_src_poison[s][k] & ~i_slot_live) == '0);
    end
  end

  a_masks_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_clear_mask & i_cancel_mask) == '0);

  for (genvar s = 0; s < RENAME_WIDTH; s++) begin : g_slot_checks
    a_alloc_not_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r1[s].valid && i_r1[s].int_dst |-> i_r1[s].preg != preg_t'(ZERO_PREG));

    a_alloc_one_file :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r1[s].valid |-> !(i_r1[s].int_dst && i_r1[s].fp_dst));

    a_alloc_in_file :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r1[s].valid && (i_r1[s].int_dst || i_r1[s].fp_dst)
      |-> in_file(
        tag_t'{fp: i_r1[s].fp_dst, preg: i_r1[s].preg}
    ));

    for (genvar k = 0; k < NUM_SRCS; k++) begin : g_src
      a_source_in_file :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ds[s].valid && i_ds[s].src_valid[k] |-> in_file(
          i_ds[s].src_tag[k]
      ));
    end

    for (genvar u = s + 1; u < RENAME_WIDTH; u++) begin : g_pair
      a_alloc_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_r1[s].valid && i_r1[u].valid
        && (i_r1[s].int_dst && i_r1[u].int_dst || i_r1[s].fp_dst && i_r1[u].fp_dst)
        |-> i_r1[s].preg != i_r1[u].preg);
    end

    // no broadcast names a register that is being allocated
    for (genvar b = 0; b < NUM_PORTS; b++) begin : g_wake
      a_wake_not_allocated :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_r1[s].valid && (i_r1[s].int_dst || i_r1[s].fp_dst) && i_wake_valid[b]
        |-> !(i_wake_tag[b].fp == i_r1[s].fp_dst && i_wake_tag[b].preg == i_r1[s].preg));
    end
    for (genvar l = 0; l < NUM_LATE; l++) begin : g_late
      a_late_not_allocated :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_r1[s].valid && (i_r1[s].int_dst || i_r1[s].fp_dst)
        && i_late_valid[l] && i_late[l].tag_valid
        |-> !(i_late[l].tag.fp == i_r1[s].fp_dst && i_late[l].tag.preg == i_r1[s].preg));
    end
  end

  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_bus_checks
    a_wake_in_file :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wake_valid[b] |-> in_file(
        i_wake_tag[b]
    ));

    for (genvar c = b + 1; c < NUM_PORTS; c++) begin : g_pair
      a_wake_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wake_live[b] && wake_live[c] |-> i_wake_tag[b] != i_wake_tag[c]);
    end
  end

`endif

endmodule
