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

  localparam int FILES = 2;
  localparam int WRITERS = NUM_PORTS + NUM_LATE + RENAME_WIDTH;
  localparam int LOW_W = PREG_W / 2;
  localparam int HIGH_W = PREG_W - LOW_W;
  localparam int FP_SRC = 2;
  localparam int TABLE = NUM_PORTS;

  // file 0 is the integer file, file 1 the FP file
  logic    [FILES-1:0][PREG_MAX-1:0] ready_r;
  poison_t [FILES-1:0][PREG_MAX-1:0] poison_r;

  logic    [NUM_PORTS-1:0] wake_live;
  poison_t [NUM_PORTS-1:0] wake_bits;
  logic    [ NUM_LATE-1:0] late_live;

  logic [NUM_SLOTS-1:0][NUM_PORTS-1:0] wake_bit_columns;

  // Lookup terms without the cancel mask are kept as nets, because the mapper sees no input
  // arrival times and would otherwise bury the late mask under the table read and the tag
  // compares. Each lookup tests its own copy of the bus poison to avoid a shared cancel test per
  // bus and the buffer tree that carries it to every lookup.
  (* keep *) logic [RENAME_WIDTH-1:0][NUM_SRCS-1:0] lookup_fixed;
  (* keep *) logic [RENAME_WIDTH-1:0][NUM_SRCS-1:0][NUM_PORTS:0] lookup_found;
  (* keep *) poison_t [RENAME_WIDTH-1:0][NUM_SRCS-1:0][NUM_PORTS:0] lookup_poison;

  logic  [FILES-1:0][WRITERS-1:0] writer_valid;
  preg_t [WRITERS-1:0] writer_preg;
  logic  [WRITERS-1:0][2**LOW_W-1:0] writer_low;
  logic  [FILES-1:0][WRITERS-1:0][2**HIGH_W-1:0] writer_high;

  function automatic logic in_file(tag_t tag);
    return tag.fp ? (int'(tag.preg) < FP_PREGS) : (int'(tag.preg) < INT_PREGS);
  endfunction

  // buses after this cycle's clears and cancels
  always_comb begin
    for (int b = 0; b < NUM_PORTS; b++) begin
      wake_live[b] = i_wake_valid[b] && !(|(i_wake_poison[b] & i_cancel_mask)) &&
          in_file(i_wake_tag[b]);
      wake_bits[b] = i_wake_poison[b] & ~i_clear_mask;
      for (int i = 0; i < NUM_SLOTS; i++) wake_bit_columns[i][b] = wake_bits[b][i];
    end
    for (int l = 0; l < NUM_LATE; l++) begin
      late_live[l] = i_late_valid[l] && i_late[l].tag_valid && in_file(i_late[l].tag);
    end
  end

  // writers in order: scheduled buses, late buses, allocations
  always_comb begin
    for (int b = 0; b < NUM_PORTS; b++) begin
      writer_valid[0][b] = wake_live[b] && !i_wake_tag[b].fp;
      writer_valid[1][b] = wake_live[b] && i_wake_tag[b].fp;
      writer_preg[b]     = i_wake_tag[b].preg;
    end
    for (int l = 0; l < NUM_LATE; l++) begin
      writer_valid[0][NUM_PORTS+l] = late_live[l] && !i_late[l].tag.fp;
      writer_valid[1][NUM_PORTS+l] = late_live[l] && i_late[l].tag.fp;
      writer_preg[NUM_PORTS+l]     = i_late[l].tag.preg;
    end
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      writer_valid[0][NUM_PORTS+NUM_LATE+s] = i_r1[s].valid && i_r1[s].int_dst;
      writer_valid[1][NUM_PORTS+NUM_LATE+s] = i_r1[s].valid && i_r1[s].fp_dst;
      writer_preg[NUM_PORTS+NUM_LATE+s]     = i_r1[s].preg;
    end
  end

  // tag predecode, the two halves of the register number one-hot
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      for (int i = 0; i < 2 ** LOW_W; i++) begin
        writer_low[w][i] = writer_preg[w][LOW_W-1:0] == LOW_W'(i);
      end
      for (int i = 0; i < 2 ** HIGH_W; i++) begin
        for (int f = 0; f < FILES; f++) begin
          writer_high[f][w][i] = writer_valid[f][w] && writer_preg[w][PREG_W-1:LOW_W] == HIGH_W'(i);
        end
      end
    end
  end

  // table update
  for (genvar f = 0; f < FILES; f++) begin : g_file
    for (genvar r = 0; r < PREG_MAX; r++) begin : g_reg
      if (r >= (f == 0 ? INT_PREGS : FP_PREGS)) begin : g_absent
        assign ready_r[f][r]  = 1'b0;
        assign poison_r[f][r] = '0;
      end else if (f == 0 && r == ZERO_PREG) begin : g_zero
        assign ready_r[f][r]  = 1'b1;
        assign poison_r[f][r] = '0;
      end else begin : g_entry
        logic    [  WRITERS-1:0] hit;
        logic    [NUM_PORTS-1:0] wake_hit;
        logic                    woken;
        logic                    late;
        logic                    allocated;
        logic                    kept;
        logic                    ready_nxt;
        poison_t                 poison_nxt;

        // Scheduled buses are merged with an OR, which is exact only because no two live ones
        // carry the same tag (a_wake_distinct). A late bus then clears the poison, and
        // allocation wins over both.
        always_comb begin
          for (int w = 0; w < WRITERS; w++) begin
            hit[w] = writer_high[f][w][r>>LOW_W] && writer_low[w][r%(2**LOW_W)];
          end
          wake_hit = hit[NUM_PORTS-1:0];
          woken = |wake_hit;
          late = |hit[NUM_PORTS+NUM_LATE-1:NUM_PORTS];
          allocated = |hit[WRITERS-1:NUM_PORTS+NUM_LATE];
          kept = ready_r[f][r] && !(|(poison_r[f][r] & i_cancel_mask)) && !woken;

          ready_nxt = !allocated && (kept || woken || late);
          for (int i = 0; i < NUM_SLOTS; i++) begin
            poison_nxt[i] = !late && !allocated && (|(wake_hit & wake_bit_columns[i])
                || kept && poison_r[f][r][i] && !i_clear_mask[i]);
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            ready_r[f][r]  <= 1'b1;
            poison_r[f][r] <= '0;
          end else begin
            ready_r[f][r]  <= ready_nxt;
            poison_r[f][r] <= poison_nxt;
          end
        end
      end
    end
  end

  // dispatch lookup, terms without the cancel mask
  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        tag_t tag;
        logic late_match;

        tag = i_ds[s].src_tag[k];

        // Source 2 is always an FP register, so it reads the FP table alone and takes its file
        // bit as set (a_source2_fp).
        lookup_found[s][k][TABLE] = 1'b0;
        lookup_poison[s][k][TABLE] = '0;
        if (k == FP_SRC) begin
          if (int'(tag.preg) < FP_PREGS) begin
            lookup_found[s][k][TABLE]  = ready_r[1][tag.preg];
            lookup_poison[s][k][TABLE] = poison_r[1][tag.preg];
          end
        end else if (in_file(tag)) begin
          if (tag.fp) begin
            lookup_found[s][k][TABLE]  = ready_r[1][tag.preg];
            lookup_poison[s][k][TABLE] = poison_r[1][tag.preg];
          end else begin
            lookup_found[s][k][TABLE]  = ready_r[0][tag.preg];
            lookup_poison[s][k][TABLE] = poison_r[0][tag.preg];
          end
        end

        for (int b = 0; b < NUM_PORTS; b++) begin
          lookup_found[s][k][b] = i_wake_valid[b] && in_file(i_wake_tag[b]) &&
              (k == FP_SRC ? i_wake_tag[b].fp && i_wake_tag[b].preg == tag.preg :
               i_wake_tag[b] == tag);
          lookup_poison[s][k][b] = lookup_found[s][k][b] ? i_wake_poison[b] : '0;
        end

        late_match = 1'b0;
        for (int l = 0; l < NUM_LATE; l++) begin
          late_match |= late_live[l] && (k == FP_SRC
              ? i_late[l].tag.fp && i_late[l].tag.preg == tag.preg : i_late[l].tag == tag);
        end
        lookup_fixed[s][k] = late_match || !i_ds[s].valid || !i_ds[s].src_valid[k]
            || (k != FP_SRC && !tag.fp && tag.preg == preg_t'(ZERO_PREG));
      end
    end
  end

  // dispatch lookup, cancel and bus priority
  // The result equals a table read overridden by each scheduled bus in turn, then by the late
  // buses, invalid sources and register 0.
  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        logic    [NUM_PORTS:0] live;
        logic    [NUM_PORTS:0] pick;
        poison_t               poison;

        for (int j = 0; j <= NUM_PORTS; j++) begin
          live[j] = lookup_found[s][k][j] && !(|(lookup_poison[s][k][j] & i_cancel_mask));
        end

        // higher buses first, the table last
        for (int b = 0; b < NUM_PORTS; b++) begin
          pick[b] = live[b] && !(|(live[NUM_PORTS-1:0] >> (b + 1)));
        end
        pick[TABLE] = live[TABLE] && !(|live[NUM_PORTS-1:0]);

        poison = '0;
        for (int j = 0; j <= NUM_PORTS; j++) begin
          if (pick[j]) poison |= lookup_poison[s][k][j];
        end

        o_src_ready[s][k]  = lookup_fixed[s][k] || (|live);
        o_src_poison[s][k] = lookup_fixed[s][k] ? '0 : poison & ~i_clear_mask;
      end
    end
  end

`ifndef SYNTHESIS

  // assertions
  logic stale_poison;

  always_comb begin
    stale_poison = 1'b0;
    for (int f = 0; f < FILES; f++) begin
      for (int r = 0; r < PREG_MAX; r++) begin
        stale_poison |= !ready_r[f][r] && poison_r[f][r] != '0;
      end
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
      int_poison_dead[r] = !i_int_free[r] && (poison_r[0][r] & ~i_slot_live) != '0;
    end
    for (int r = 0; r < FP_PREGS; r++) begin
      fp_poison_dead[r] = !i_fp_free[r] && (poison_r[1][r] & ~i_slot_live) != '0;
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

    a_source2_fp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ds[s].valid && i_ds[s].src_valid[FP_SRC] |-> i_ds[s].src_tag[FP_SRC].fp)
    else $error("slot %0d source 2 names integer register %0d", s, i_ds[s].src_tag[FP_SRC].preg);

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
