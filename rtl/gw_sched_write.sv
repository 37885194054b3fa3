module gw_sched_write
  import gw_pkg::*;
  import gw_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // dispatch
    input ds_slot_t   [RENAME_WIDTH-1:0]               i_ds,
    input logic       [RENAME_WIDTH-1:0][NUM_SRCS-1:0] i_src_ready,
    input poison_t    [RENAME_WIDTH-1:0][NUM_SRCS-1:0] i_src_poison,
    input flush_ctl_t [ NUM_THREADS-1:0]               i_flush,

    // entry state
    input entry_vec_t i_valid,
    input entry_vec_t i_waiting,

    // entry write
    output entry_vec_t                                    o_write,
    output logic       [SCHED_ENTRIES-1:0][ NUM_SRCS-1:0] o_write_ready,
    output poison_t    [SCHED_ENTRIES-1:0][ NUM_SRCS-1:0] o_write_poison,
    output entry_t     [SCHED_ENTRIES-1:0]                o_entry,
    output logic       [SCHED_ENTRIES-1:0][NUM_PORTS-1:0] o_port
);

  localparam int BIND_CNT_W = $clog2(SCHED_ENTRIES + RENAME_WIDTH + 1);
  localparam int BIND_DIFF_W = BIND_CNT_W + 2;
  localparam int BIND_RANK_W = $clog2(NUM_PORTS * RENAME_WIDTH + 1);
  localparam int PICK_SIDE = (RENAME_WIDTH + 1) / 2;

  typedef logic [BIND_CNT_W-1:0] bind_count_t;
  typedef logic [RENAME_WIDTH-1:0][NUM_PORTS-1:0] bind_order_t;

  // the unused dispatch fields belong to the reorder buffer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t ds_entry(ds_slot_t ds);
    entry_t entry;
    entry.thread    = ds.thread;
    entry.rob       = ds.rob;
    entry.seq       = ds.seq;
    entry.uop_class = ds.uop_class;
    entry.src_valid = ds.src_valid;
    entry.src_tag   = ds.src_tag;
    entry.dst_valid = ds.dst_valid;
    entry.dst_tag   = ds.dst_tag;
    entry.ckpt      = ds.ckpt;
    entry.payload   = ds.payload;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Ports of the next RENAME_WIDTH micro-ops of one class, as if each were bound in turn to the
  // legal port with the fewest waiting and ties went to the lower port. Item m of port p is
  // the m-th micro-op added there, and its place in that sequence is the number of items of
  // the other ports that come before it.
  function automatic bind_order_t bind_order(logic [NUM_PORTS-1:0] legal,
                                             bind_count_t [NUM_PORTS-1:0] count);
    bind_order_t order;
    order = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int m = 0; m < RENAME_WIDTH; m++) begin
        logic [BIND_RANK_W-1:0] rank;
        rank = BIND_RANK_W'(m);
        for (int q = 0; q < NUM_PORTS; q++) begin
          logic signed [BIND_DIFF_W-1:0] ahead;
          ahead = $signed({2'b00, count[p]}) - $signed({2'b00, count[q]}) + BIND_DIFF_W'(m) +
              BIND_DIFF_W'(q < p);
          if (legal[q] && q != p && ahead > 0) begin
            rank = rank + ((ahead > BIND_DIFF_W'(RENAME_WIDTH)) ? BIND_RANK_W'(RENAME_WIDTH)
                                                               : BIND_RANK_W'(ahead));
          end
        end
        if (legal[p] && rank < BIND_RANK_W'(RENAME_WIDTH)) begin
          order[rank[SLOT_IDX_W-1:0]][p] = 1'b1;
        end
      end
    end
    return order;
  endfunction

  function automatic entry_vec_t lowest(entry_vec_t v);
    entry_vec_t one_hot;
    logic       found;
    one_hot = '0;
    found   = 1'b0;
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      one_hot[e] = v[e] && !found;
      found      = found || v[e];
    end
    return one_hot;
  endfunction

  function automatic entry_vec_t highest(entry_vec_t v);
    entry_vec_t one_hot;
    logic       found;
    one_hot = '0;
    found   = 1'b0;
    for (int e = SCHED_ENTRIES - 1; e >= 0; e--) begin
      one_hot[e] = v[e] && !found;
      found      = found || v[e];
    end
    return one_hot;
  endfunction

  entry_t [SCHED_ENTRIES-1:0]                 entry_r;
  logic   [SCHED_ENTRIES-1:0][ NUM_PORTS-1:0] port_r;

  // dispatch slots that take an entry, and the slots written below and above each
  logic   [ RENAME_WIDTH-1:0]                 slot_write;
  logic   [ RENAME_WIDTH-1:0][SLOT_CNT_W-1:0] slot_below;
  logic   [ RENAME_WIDTH-1:0][SLOT_CNT_W-1:0] slot_above;

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      slot_write[k] = i_ds[k].valid && i_ds[k].needs_sched && !i_flush[i_ds[k].thread].valid;
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      slot_below[k] = '0;
      slot_above[k] = '0;
      for (int i = 0; i < RENAME_WIDTH; i++) begin
        if (i < k) slot_below[k] = slot_below[k] + SLOT_CNT_W'(slot_write[i]);
        if (i > k) slot_above[k] = slot_above[k] + SLOT_CNT_W'(slot_write[i]);
      end
    end
  end

  // free entries
  // The lower half of the written slots takes the lowest free entries and the upper half the
  // highest, so entries written together rise in slot order and the age matrix needs no compare.
  entry_vec_t [PICK_SIDE-1:0]    free_low;
  entry_vec_t [PICK_SIDE-1:0]    free_high;
  entry_vec_t [RENAME_WIDTH-1:0] slot_entry;

  always_comb begin
    entry_vec_t rest_low;
    entry_vec_t rest_high;
    rest_low  = ~i_valid;
    rest_high = ~i_valid;
    for (int r = 0; r < PICK_SIDE; r++) begin
      free_low[r]  = lowest(rest_low);
      free_high[r] = highest(rest_high);
      rest_low     = rest_low & ~free_low[r];
      rest_high    = rest_high & ~free_high[r];
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      slot_entry[k] = '0;
      for (int r = 0; r < PICK_SIDE; r++) begin
        if (slot_below[k] <= slot_above[k] && int'(slot_below[k]) == r) begin
          slot_entry[k] = free_low[r];
        end
        if (slot_below[k] > slot_above[k] && int'(slot_above[k]) == r) begin
          slot_entry[k] = free_high[r];
        end
      end
    end
  end

  entry_vec_t                                     write;
  logic       [SCHED_ENTRIES-1:0][SLOT_IDX_W-1:0] write_slot;

  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      write[e]      = 1'b0;
      write_slot[e] = '0;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (slot_write[k] && slot_entry[k][e]) begin
          write[e]      = 1'b1;
          write_slot[e] = SLOT_IDX_W'(k);
        end
      end
    end
  end

  // port binding
  // The counts are the waiting entries of the previous cycle plus its binds, so that no
  // population count sits in front of the bind. Every slot is bound at once from them.
  bind_count_t [   NUM_PORTS-1:0]                bind_count_r;
  bind_count_t [   NUM_PORTS-1:0]                bind_count_nxt;
  bind_order_t [ NUM_CLASSES-1:0]                class_order;
  logic        [RENAME_WIDTH-1:0][NUM_PORTS-1:0] slot_port;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_order[c] = bind_order(class_ports(uop_class_e'(c)), bind_count_r);
    end

    for (int k = 0; k < RENAME_WIDTH; k++) begin
      logic [SLOT_IDX_W-1:0] index;
      index = '0;
      for (int i = 0; i < k; i++) begin
        index = index + SLOT_IDX_W'(i_ds[i].valid && i_ds[i].needs_sched
                                    && i_ds[i].uop_class == i_ds[k].uop_class);
      end
      slot_port[k] = class_order[i_ds[k].uop_class][index];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      entry_vec_t bound;
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        bound[e] = i_waiting[e] && port_r[e][p];
      end
      bind_count_nxt[p] = BIND_CNT_W'(count_ones(bound));
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        bind_count_nxt[p] = bind_count_nxt[p] + BIND_CNT_W'(slot_write[k] && slot_port[k][p]);
      end
    end
  end

  // source operand state, settled per slot before the entry write
  logic    [RENAME_WIDTH-1:0][NUM_SRCS-1:0] slot_ready;
  poison_t [RENAME_WIDTH-1:0][NUM_SRCS-1:0] slot_poison;

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      for (int s = 0; s < NUM_SRCS; s++) begin
        slot_ready[k][s]  = !i_ds[k].src_valid[s] || i_src_ready[k][s];
        slot_poison[k][s] = (i_ds[k].src_valid[s] && i_src_ready[k][s]) ? i_src_poison[k][s] : '0;
      end
    end
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      o_write_ready[e]  = slot_ready[write_slot[e]];
      o_write_poison[e] = slot_poison[write_slot[e]];
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bind_count_r <= '0;
    end else begin
      bind_count_r <= bind_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      if (write[e]) begin
        entry_r[e] <= ds_entry(i_ds[write_slot[e]]);
        port_r[e]  <= slot_port[write_slot[e]];
      end
    end
  end

  assign o_write = write;
  assign o_entry = entry_r;
  assign o_port  = port_r;

`ifndef SYNTHESIS
  int unsigned                    write_count;
  int unsigned                    slot_count;
  int unsigned                    free_count;
  entry_vec_t                     port_ok;
  logic        [RENAME_WIDTH-1:0] operand_ok;
  logic                           order_ok;

  always_comb begin
    write_count = $countones(write);
    slot_count  = $countones(slot_write);
    free_count  = $countones(~i_valid);

    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      port_ok[e] = !i_valid[e] ||
          ($onehot(port_r[e]) && |(port_r[e] & class_ports(entry_r[e].uop_class)));
    end

    // the read-out and the addend compare rely on these
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      operand_ok[k] = !(i_ds[k].valid && i_ds[k].needs_sched) ||
          ((!i_ds[k].takes_ckpt || CKPT_CLASSES[i_ds[k].uop_class]) &&
           (!i_ds[k].src_valid[SRC_ADDEND] ||
            (ADDEND_CLASSES[i_ds[k].uop_class] && i_ds[k].src_tag[SRC_ADDEND].fp)) &&
           (!i_ds[k].dst_valid || !INT_DST_CLASSES[i_ds[k].uop_class] || !i_ds[k].dst_tag.fp));
    end

    // the age matrix takes entries written together as older the lower they are
    order_ok = 1'b1;
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      for (int k = i + 1; k < RENAME_WIDTH; k++) begin
        if (slot_write[i] && slot_write[k] && encode(slot_entry[i]) >= encode(slot_entry[k])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_count <= free_count)
  else $error("dispatch of %0d micro-ops with %0d free entries", slot_count, free_count);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_count == slot_count && !(|(write & i_valid)))
  else $error("dispatch write lost or written over a valid entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) &port_ok)
  else $error("entry bound to a port its class cannot use");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok)
  else $error("entries of one dispatch group not in slot order");

  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_operand_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) operand_ok[k])
    else
      $error(
          "dispatch slot %0d: class %0d with a checkpoint, an addend or an FP destination it cannot have",
          k,
          i_ds[k].uop_class
      );
  end
`endif

endmodule
