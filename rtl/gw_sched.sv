module gw_sched
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // dispatch
    input ds_slot_t [RENAME_WIDTH-1:0]               i_ds,
    input logic     [RENAME_WIDTH-1:0][NUM_SRCS-1:0] i_src_ready,
    input poison_t  [RENAME_WIDTH-1:0][NUM_SRCS-1:0] i_src_poison,

    // issue
    output logic   [NUM_PORTS-1:0] o_iss_valid,
    output issue_t [NUM_PORTS-1:0] o_iss,
    input  logic                   i_div_busy,
    input  logic                   i_fdiv_busy,

    // tag buses
    output logic    [NUM_PORTS-1:0] o_wake_valid,
    output tag_t    [NUM_PORTS-1:0] o_wake_tag,
    output poison_t [NUM_PORTS-1:0] o_wake_poison,
    input  logic    [ NUM_LATE-1:0] i_late_valid,
    input  late_t   [ NUM_LATE-1:0] i_late,

    // load replay
    input  logic    [       PHASE_W-1:0]                  i_phase,
    output logic    [NUM_LOAD_PORTS-1:0]                  o_load_sel_valid,
    output logic    [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] o_load_sel_entry,
    output issue_t  [NUM_LOAD_PORTS-1:0]                  o_load_sel,
    input  poison_t                                       i_clear_mask,
    input  poison_t                                       i_cancel_mask,
    input  logic    [NUM_LOAD_PORTS-1:0]                  i_load_release_valid,
    input  logic    [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] i_load_release_entry,
    input  logic    [NUM_LOAD_PORTS-1:0]                  i_load_retry_valid,
    input  logic    [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] i_load_retry_entry,

    // recovery and accounting
    input  flush_ctl_t [NUM_THREADS-1:0]                  i_flush,
    output logic       [NUM_THREADS-1:0][SCHED_CNT_W-1:0] o_release,
    output logic       [NUM_THREADS-1:0][SCHED_CNT_W-1:0] o_kill,

    // assertions only
    input poison_t i_slot_live
);

  localparam int DELAY_DEPTH = 3;
  localparam int DELAY_W = $clog2(DELAY_DEPTH + 1);
  localparam int MUL_DELAY = 2;
  localparam int LONG_DELAY = 3;
  localparam int UNIT_HOLD = 2;
  localparam int NUM_BUSES = NUM_PORTS + NUM_LATE;
  localparam int BIND_CNT_W = $clog2(SCHED_ENTRIES + RENAME_WIDTH + 1);
  localparam int BIND_DIFF_W = BIND_CNT_W + 2;
  localparam int BIND_RANK_W = $clog2(NUM_PORTS * RENAME_WIDTH + 1);
  localparam int NUM_CLASSES = 2 ** $bits(uop_class_e);
  localparam int PICK_SIDE = (RENAME_WIDTH + 1) / 2;
  localparam logic [NUM_PORTS-1:0] ALU_PORTS = class_ports(CLASS_ALU);
  localparam logic [NUM_PORTS-1:0] BRANCH_PORTS = class_ports(CLASS_BRANCH);
  localparam logic [NUM_PORTS-1:0] SELECT_WAKE_PORTS = ALU_PORTS | BRANCH_PORTS;
  localparam logic [NUM_PORTS-1:0] LOAD_PORTS = class_ports(CLASS_LOAD);
  localparam int CLASS_W = $bits(uop_class_e);
  localparam int SRC_ADDEND = NUM_SRCS - 1;

  typedef logic [DELAY_W-1:0] delay_t;
  typedef logic [SCHED_ENTRIES-1:0] entry_vec_t;
  typedef logic [BIND_CNT_W-1:0] bind_count_t;
  typedef logic [RENAME_WIDTH-1:0][NUM_PORTS-1:0] bind_order_t;

  typedef struct packed {
    thread_t              thread;
    rob_idx_t             rob;
    seq_t                 seq;
    uop_class_e           uop_class;
    logic [NUM_SRCS-1:0]  src_valid;
    tag_t [NUM_SRCS-1:0]  src_tag;
    logic                 dst_valid;
    tag_t                 dst_tag;
    ckpt_idx_t            ckpt;
    logic [PAYLOAD_W-1:0] payload;
  } entry_t;

  // class properties
  function automatic logic class_wakes(uop_class_e c);
    return !(c inside {CLASS_DIV, CLASS_FDIV, CLASS_STORE});
  endfunction

  function automatic delay_t class_delay(uop_class_e c);
    case (c)
      CLASS_MUL:             return delay_t'(MUL_DELAY);
      CLASS_LOAD, CLASS_FPU: return delay_t'(LONG_DELAY);
      default:               return '0;
    endcase
  endfunction

  function automatic logic class_long_unit(uop_class_e c);
    return c inside {CLASS_DIV, CLASS_FDIV};
  endfunction

  function automatic logic [NUM_PORTS-1:0][DELAY_W-1:0] port_depths();
    logic [NUM_PORTS-1:0][DELAY_W-1:0] depth;
    depth = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (class_ports(
                uop_class_e'(c)
            ) [p] && class_wakes(
                uop_class_e'(c)
            ) && class_delay(
                uop_class_e'(c)
            ) > depth[p]) begin
          depth[p] = class_delay(uop_class_e'(c));
        end
      end
    end
    return depth;
  endfunction

  localparam logic [NUM_PORTS-1:0][DELAY_W-1:0] PORT_DEPTH = port_depths();

  // operand rules of the decode interface
  localparam logic [NUM_CLASSES-1:0] CKPT_CLASSES = NUM_CLASSES'(1) << CLASS_BRANCH;
  localparam logic [NUM_CLASSES-1:0] ADDEND_CLASSES = (NUM_CLASSES'(1) << CLASS_FPU)
      | (NUM_CLASSES'(1) << CLASS_FDIV);
  localparam logic [NUM_CLASSES-1:0] INT_DST_CLASSES = (NUM_CLASSES'(1) << CLASS_ALU)
      | (NUM_CLASSES'(1) << CLASS_BRANCH) | (NUM_CLASSES'(1) << CLASS_MUL)
      | (NUM_CLASSES'(1) << CLASS_DIV);

  function automatic logic [NUM_PORTS-1:0] ports_of(logic [NUM_CLASSES-1:0] classes);
    logic [NUM_PORTS-1:0] ports;
    ports = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (classes[c]) ports = ports | class_ports(uop_class_e'(c));
    end
    return ports;
  endfunction

  // class bits set in every class of a port, and in any class of it
  function automatic logic [NUM_PORTS-1:0][CLASS_W-1:0] port_class_all();
    logic [NUM_PORTS-1:0][CLASS_W-1:0] bits;
    bits = '1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (class_ports(uop_class_e'(c)) [p]) bits[p] = bits[p] & CLASS_W'(c);
      end
    end
    return bits;
  endfunction

  function automatic logic [NUM_PORTS-1:0][CLASS_W-1:0] port_class_any();
    logic [NUM_PORTS-1:0][CLASS_W-1:0] bits;
    bits = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (class_ports(uop_class_e'(c)) [p]) bits[p] = bits[p] | CLASS_W'(c);
      end
    end
    return bits;
  endfunction

  // fields read out per port
  localparam logic [NUM_PORTS-1:0] CKPT_PORTS = ports_of(CKPT_CLASSES);
  localparam logic [NUM_PORTS-1:0] ADDEND_PORTS = ports_of(ADDEND_CLASSES);
  localparam logic [NUM_PORTS-1:0] FP_DST_PORTS = ports_of(~INT_DST_CLASSES);
  localparam logic [NUM_PORTS-1:0][CLASS_W-1:0] CLASS_FIXED = port_class_all();
  localparam logic [NUM_PORTS-1:0][CLASS_W-1:0] CLASS_VARY = port_class_any() ^ port_class_all();

  function automatic entry_t [NUM_PORTS-1:0] port_fields();
    entry_t [NUM_PORTS-1:0] fields;
    fields = '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      fields[p].uop_class = uop_class_e'(CLASS_VARY[p]);
      if (!CKPT_PORTS[p]) begin
        fields[p].ckpt = '0;
      end
      if (!ADDEND_PORTS[p]) begin
        fields[p].src_valid[SRC_ADDEND] = 1'b0;
        fields[p].src_tag[SRC_ADDEND]   = '0;
      end
      fields[p].src_tag[SRC_ADDEND].fp = 1'b0;
      if (!FP_DST_PORTS[p]) begin
        fields[p].dst_tag.fp = 1'b0;
      end
    end
    return fields;
  endfunction

  localparam entry_t [NUM_PORTS-1:0] PORT_FIELDS = port_fields();

  // the addend is never woken by a bus that carries only integer tags
  function automatic logic [NUM_SRCS-1:0][NUM_BUSES-1:0] source_buses();
    logic [NUM_SRCS-1:0][NUM_BUSES-1:0] buses;
    buses = '1;
    buses[SRC_ADDEND] = {{NUM_LATE{1'b1}}, FP_DST_PORTS};
    return buses;
  endfunction

  localparam logic [NUM_SRCS-1:0][NUM_BUSES-1:0] SOURCE_BUSES = source_buses();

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

  function automatic logic killed(thread_t thread, seq_t seq);
    return i_flush[thread].valid && (i_flush[thread].full || seq_younger(seq, i_flush[thread].seq));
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

  // adder tree, so the counts do not ripple through every entry
  function automatic logic [SCHED_CNT_W-1:0] count_ones(entry_vec_t v);
    logic [SCHED_ENTRIES-1:0][SCHED_CNT_W-1:0] sum;
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      sum[e] = SCHED_CNT_W'(v[e]);
    end
    for (int width = 1; width < SCHED_ENTRIES; width = width * 2) begin
      for (int e = 0; e + width < SCHED_ENTRIES; e = e + 2 * width) begin
        sum[e] = sum[e] + sum[e+width];
      end
    end
    return sum[0];
  endfunction

  function automatic logic [SCHED_IDX_W-1:0] encode(entry_vec_t one_hot);
    logic [SCHED_IDX_W-1:0] index;
    index = '0;
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      index = index | ({SCHED_IDX_W{one_hot[e]}} & SCHED_IDX_W'(e));
    end
    return index;
  endfunction

  // entry state
  entry_vec_t                                    valid_r;
  entry_vec_t                                    issued_r;
  entry_t     [SCHED_ENTRIES-1:0]                entry_r;
  logic       [SCHED_ENTRIES-1:0][NUM_PORTS-1:0] port_r;
  entry_vec_t                                    valid_nxt;
  entry_vec_t                                    issued_nxt;

  logic       [SCHED_ENTRIES-1:0][ NUM_SRCS-1:0] src_ready;
  poison_t    [SCHED_ENTRIES-1:0]                entry_poison;
  entry_vec_t                                    entry_cancel;
  tag_t       [SCHED_ENTRIES-1:0][ NUM_SRCS-1:0] src_tag;

  thread_t    [SCHED_ENTRIES-1:0]                entry_thread;
  entry_vec_t                                    is_load;
  entry_vec_t                                    is_store;
  entry_vec_t                                    select_wake;
  entry_vec_t                                    waiting;
  entry_vec_t                                    kill;
  entry_vec_t                                    selected;
  entry_vec_t                                    release_entry;
  entry_vec_t                                    release_r;
  entry_vec_t                                    kill_r;
  entry_vec_t                                    load_done;
  entry_vec_t                                    load_retry;

  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      is_load[e] = entry_r[e].uop_class == CLASS_LOAD;
      is_store[e] = entry_r[e].uop_class == CLASS_STORE;
      select_wake[e] = entry_r[e].dst_valid && class_wakes(entry_r[e].uop_class) &&
          class_delay(entry_r[e].uop_class) == '0;
      waiting[e] = valid_r[e] && !issued_r[e];
      kill[e] = valid_r[e] && killed(entry_r[e].thread, entry_r[e].seq);
      entry_thread[e] = entry_r[e].thread;
      src_tag[e] = entry_r[e].src_tag;
      src_tag[e][SRC_ADDEND].fp = 1'b1;
    end
  end

  // dispatch slots that take an entry, and the slots written below and above each
  logic [RENAME_WIDTH-1:0]                 slot_write;
  logic [RENAME_WIDTH-1:0][SLOT_CNT_W-1:0] slot_below;
  logic [RENAME_WIDTH-1:0][SLOT_CNT_W-1:0] slot_above;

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
    rest_low  = ~valid_r;
    rest_high = ~valid_r;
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
        bound[e] = waiting[e] && port_r[e][p];
      end
      bind_count_nxt[p] = BIND_CNT_W'(count_ones(bound));
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        bind_count_nxt[p] = bind_count_nxt[p] + BIND_CNT_W'(slot_write[k] && slot_port[k][p]);
      end
    end
  end

  // unit busy and issue spacing of DIV and FDIV
  logic [NUM_PORTS-1:0]                unit_busy_r;
  logic [NUM_PORTS-1:0][UNIT_HOLD-1:0] unit_recent_r;
  logic [NUM_PORTS-1:0]                unit_hold;
  logic [NUM_PORTS-1:0]                long_sel;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      unit_hold[p] = unit_busy_r[p] || |unit_recent_r[p];
    end
  end

  // picker requests, all from flops
  logic       [    NUM_PORTS-1:0][  DELAY_DEPTH-1:0] reserved;
  entry_vec_t                                        store_block;
  logic       [    NUM_PORTS-1:0][SCHED_ENTRIES-1:0] request;
  logic       [    NUM_PORTS-1:0][SCHED_ENTRIES-1:0] grant;
  logic       [SCHED_ENTRIES-1:0][SCHED_ENTRIES-1:0] older;

  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      delay_t delay;
      logic   wakes;
      delay = class_delay(entry_r[e].uop_class);
      // the bus slot is held with or without a destination, because the completion
      // of a fixed-latency micro-op uses it too
      wakes = class_wakes(entry_r[e].uop_class);
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic bus_taken;
        logic unit_held;
        logic load_held;
        bus_taken = 1'b0;
        for (int d = 0; d < DELAY_DEPTH; d++) begin
          bus_taken = bus_taken || (wakes && int'(delay) == d && reserved[p][d]);
        end
        unit_held = class_long_unit(entry_r[e].uop_class) && unit_hold[p];
        // the store check is kept off the ports whose picks broadcast at select
        load_held = LOAD_PORTS[p] && store_block[e];
        request[p][e] = waiting[e] && port_r[e][p] && &src_ready[e] && !bus_taken && !unit_held
            && !load_held;
      end
    end
  end

  gw_sched_age u_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (write),
      .i_request    (request),
      .o_grant      (grant),
      .i_thread     (entry_thread),
      .i_store      (valid_r & is_store),
      .i_load       (is_load),
      .o_store_block(store_block),
      .o_older      (older)
  );

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      long_sel[p] = 1'b0;
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        long_sel[p] = long_sel[p] || (grant[p][e] && class_long_unit(entry_r[e].uop_class));
      end
    end
  end

  // ALU and branch results go out in the select cycle. This tag mux and the compare in
  // gw_sched_wakeup close the one-cycle wakeup loop.
  logic    [NUM_PORTS-1:0] fast_valid;
  tag_t    [NUM_PORTS-1:0] fast_tag;
  poison_t [NUM_PORTS-1:0] fast_poison;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fast_valid[p]  = 1'b0;
      fast_tag[p]    = '0;
      fast_poison[p] = '0;
      if (SELECT_WAKE_PORTS[p]) begin
        for (int e = 0; e < SCHED_ENTRIES; e++) begin
          logic hit;
          hit = grant[p][e] && select_wake[e];
          fast_valid[p] = fast_valid[p] || hit;
          fast_tag[p] = fast_tag[p] | ({TAG_W{hit}} & entry_r[e].dst_tag & PORT_FIELDS[p].dst_tag);
          fast_poison[p] = fast_poison[p] | ({NUM_SLOTS{hit}} & entry_poison[e]);
        end
      end
    end
  end

  // delayed broadcasts
  logic    [NUM_PORTS-1:0] delay_write;
  logic    [NUM_PORTS-1:0] delay_write_wake;
  delay_t  [NUM_PORTS-1:0] delay_of_write;
  poison_t [NUM_PORTS-1:0] delay_write_poison;
  logic    [NUM_PORTS-1:0] delay_valid;
  tag_t    [NUM_PORTS-1:0] delay_tag;
  poison_t [NUM_PORTS-1:0] delay_poison;
  tag_t    [NUM_PORTS-1:0] delay_write_tag;
  thread_t [NUM_PORTS-1:0] delay_write_thread;
  seq_t    [NUM_PORTS-1:0] delay_write_seq;
  logic    [NUM_PORTS-1:0] iss_valid_nxt;
  issue_t  [NUM_PORTS-1:0] iss_nxt;

  gw_sched_delay #(
      .DEPTH     (DELAY_DEPTH),
      .PORT_DEPTH(PORT_DEPTH)
  ) u_delay (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (delay_write),
      .i_write_delay (delay_of_write),
      .i_write_wake  (delay_write_wake),
      .i_write_tag   (delay_write_tag),
      .i_write_poison(delay_write_poison),
      .i_write_thread(delay_write_thread),
      .i_write_seq   (delay_write_seq),
      .i_clear_mask  (i_clear_mask),
      .i_cancel_mask (i_cancel_mask),
      .i_flush       (i_flush),
      .i_slot_live   (i_slot_live),
      .o_bus_valid   (delay_valid),
      .o_bus_tag     (delay_tag),
      .o_bus_poison  (delay_poison),
      .o_reserved    (reserved)
  );

  // The buses leave raw. Every receiver ignores a broadcast with a cancelled bit and
  // strips the cleared bits.
  logic    [NUM_BUSES-1:0] bus_valid;
  tag_t    [NUM_BUSES-1:0] bus_tag;
  poison_t [NUM_BUSES-1:0] bus_poison;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bus_valid[p]  = fast_valid[p] || delay_valid[p];
      bus_tag[p]    = fast_tag[p] | delay_tag[p];
      bus_poison[p] = fast_poison[p] | delay_poison[p];
    end
    for (int k = 0; k < NUM_LATE; k++) begin
      bus_valid[NUM_PORTS+k]  = i_late_valid[k] && i_late[k].tag_valid;
      bus_tag[NUM_PORTS+k]    = i_late[k].tag;
      bus_poison[NUM_PORTS+k] = '0;
    end
  end

  assign o_wake_valid  = bus_valid[NUM_PORTS-1:0];
  assign o_wake_tag    = bus_tag[NUM_PORTS-1:0];
  assign o_wake_poison = bus_poison[NUM_PORTS-1:0];

  // source operand state, settled per slot before the entry write
  logic    [  RENAME_WIDTH-1:0][NUM_SRCS-1:0] slot_ready;
  poison_t [  RENAME_WIDTH-1:0][NUM_SRCS-1:0] slot_poison;
  logic    [SCHED_ENTRIES-1:0][NUM_SRCS-1:0] write_ready;
  poison_t [SCHED_ENTRIES-1:0][NUM_SRCS-1:0] write_poison;

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      for (int s = 0; s < NUM_SRCS; s++) begin
        slot_ready[k][s]  = !i_ds[k].src_valid[s] || i_src_ready[k][s];
        slot_poison[k][s] = (i_ds[k].src_valid[s] && i_src_ready[k][s]) ? i_src_poison[k][s] : '0;
      end
    end
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      write_ready[e]  = slot_ready[write_slot[e]];
      write_poison[e] = slot_poison[write_slot[e]];
    end
  end

  gw_sched_wakeup #(
      .SOURCE_BUSES(SOURCE_BUSES)
  ) u_wakeup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bus_valid   (bus_valid),
      .i_bus_tag     (bus_tag),
      .i_bus_poison  (bus_poison),
      .i_clear_mask  (i_clear_mask),
      .i_cancel_mask (i_cancel_mask),
      .i_src_tag     (src_tag),
      .i_write       (write),
      .i_write_ready (write_ready),
      .i_write_poison(write_poison),
      .o_ready       (src_ready),
      .o_poison      (entry_poison),
      .o_cancel      (entry_cancel)
  );

  // selected micro-ops
  entry_t [NUM_PORTS-1:0] sel_entry;
  logic   [NUM_PORTS-1:0] sel_kill;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      poison_t poison;
      sel_entry[p] = '0;
      poison       = '0;
      sel_kill[p]  = |(grant[p] & kill);
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        sel_entry[p] = sel_entry[p] |
            ({$bits(entry_t) {grant[p][e]}} & entry_r[e] & PORT_FIELDS[p]);
        poison = poison | ({NUM_SLOTS{grant[p][e]}} & entry_poison[e]);
      end
      sel_entry[p].uop_class = uop_class_e'(sel_entry[p].uop_class | CLASS_FIXED[p]);
      sel_entry[p].src_tag[SRC_ADDEND].fp = ADDEND_PORTS[p];
      poison = poison & ~i_clear_mask;

      iss_valid_nxt[p] = |grant[p] && !sel_kill[p];
      iss_nxt[p].thread = sel_entry[p].thread;
      iss_nxt[p].rob = sel_entry[p].rob;
      iss_nxt[p].seq = sel_entry[p].seq;
      iss_nxt[p].uop_class = sel_entry[p].uop_class;
      iss_nxt[p].src_valid = sel_entry[p].src_valid;
      iss_nxt[p].src_tag = sel_entry[p].src_tag;
      iss_nxt[p].dst_valid = sel_entry[p].dst_valid;
      iss_nxt[p].dst_tag = sel_entry[p].dst_tag;
      iss_nxt[p].ckpt = sel_entry[p].ckpt;
      iss_nxt[p].poison = poison;
      iss_nxt[p].payload = sel_entry[p].payload;

      delay_of_write[p] = class_delay(sel_entry[p].uop_class);
      delay_write_tag[p] = sel_entry[p].dst_tag;
      delay_write_thread[p] = sel_entry[p].thread;
      delay_write_seq[p] = sel_entry[p].seq;
      delay_write[p] = iss_valid_nxt[p] && class_wakes(sel_entry[p].uop_class) &&
          delay_of_write[p] != '0;
      delay_write_wake[p] = sel_entry[p].dst_valid;

      // a load's broadcast also carries its own shadow slot
      delay_write_poison[p] = poison;
      for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
        if (p == PORT_LOAD0 + l && sel_entry[p].uop_class == CLASS_LOAD) begin
          delay_write_poison[p][SHADOW_DEPTH*l+int'(i_phase)] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      o_load_sel_valid[l] = iss_valid_nxt[PORT_LOAD0+l]
                            && sel_entry[PORT_LOAD0+l].uop_class == CLASS_LOAD;
      o_load_sel_entry[l] = encode(grant[PORT_LOAD0+l]);
      o_load_sel[l] = iss_nxt[PORT_LOAD0+l];
    end
  end

  // entry release, cancel and kill
  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      load_done[e]  = 1'b0;
      load_retry[e] = 1'b0;
      for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
        load_done[e]  = load_done[e]
                        || (i_load_release_valid[l] && i_load_release_entry[l] == SCHED_IDX_W'(e));
        load_retry[e] = load_retry[e]
                        || (i_load_retry_valid[l] && i_load_retry_entry[l] == SCHED_IDX_W'(e));
      end
    end

    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      logic active;
      logic poison_left;
      logic stay;
      selected[e] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        selected[e] = selected[e] || grant[p][e];
      end
      active = issued_r[e] || selected[e];
      poison_left = |(entry_poison[e] & ~i_clear_mask);
      release_entry[e] = valid_r[e] && !kill[e]
                         && (load_done[e]
                             || (active && !entry_cancel[e] && !is_load[e] && !poison_left));
      stay = valid_r[e] && !kill[e] && !release_entry[e];
      valid_nxt[e] = write[e] || stay;
      issued_nxt[e] = !write[e] && stay && active && !entry_cancel[e] && !load_retry[e];
    end
  end

  // releases and kills per thread, a cycle late
  // The freed entries are registered and counted in the next cycle to keep the popcounts off the
  // flush and replay path. A freed entry is invalid in that cycle and written no earlier, so
  // entry_r still holds the thread it was freed from.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      entry_vec_t of_thread;
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        of_thread[e] = entry_r[e].thread == thread_t'(t);
      end
      o_release[t] = count_ones(release_r & of_thread);
      o_kill[t]    = count_ones(kill_r & of_thread);
    end
  end

  // registers
  // the port valid is low in every reset cycle, the first one included
  logic [NUM_PORTS-1:0] iss_valid_r;
  assign o_iss_valid = iss_valid_r & {NUM_PORTS{i_rst_n}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      issued_r      <= '0;
      unit_busy_r   <= '0;
      unit_recent_r <= '0;
      iss_valid_r   <= '0;
      bind_count_r  <= '0;
      release_r     <= '0;
      kill_r        <= '0;
    end else begin
      valid_r      <= valid_nxt;
      issued_r     <= issued_nxt;
      release_r    <= release_entry;
      kill_r       <= kill;
      iss_valid_r  <= iss_valid_nxt;
      bind_count_r <= bind_count_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        unit_busy_r[p]   <= (p == PORT_MUL && i_div_busy) || (p == PORT_FP && i_fdiv_busy);
        unit_recent_r[p] <= {unit_recent_r[p][UNIT_HOLD-2:0], long_sel[p]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_iss <= iss_nxt;
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      if (write[e]) begin
        entry_r[e] <= ds_entry(i_ds[write_slot[e]]);
        port_r[e]  <= slot_port[write_slot[e]];
      end
    end
  end

`ifndef SYNTHESIS
  int unsigned                    write_count;
  int unsigned                    slot_count;
  int unsigned                    free_count;
  logic                           age_ok;
  logic        [ NUM_THREADS-1:0] count_ok;
  logic        [   NUM_PORTS-1:0] grant_ok;
  entry_vec_t                     port_ok;
  logic        [RENAME_WIDTH-1:0] operand_ok;
  logic                           order_ok;
  entry_vec_t                     valid_last_r;

  always_ff @(posedge i_clk) begin
    valid_last_r <= i_rst_n ? valid_r : '0;
  end

  always_comb begin
    write_count = $countones(write);
    slot_count = $countones(slot_write);
    free_count = $countones(~valid_r);

    // antisymmetric, and program order within a thread
    age_ok = 1'b1;
    for (int i = 0; i < SCHED_ENTRIES; i++) begin
      for (int j = 0; j < SCHED_ENTRIES; j++) begin
        if (i != j && valid_r[i] && valid_r[j]) begin
          if (older[i][j] == older[j][i]) begin
            age_ok = 1'b0;
          end
          if (entry_r[i].thread == entry_r[j].thread && older[i][j] != seq_younger(
                  entry_r[i].seq, entry_r[j].seq
              )) begin
            age_ok = 1'b0;
          end
        end
      end
    end

    // the counts are of entries held in the previous cycle
    for (int t = 0; t < NUM_THREADS; t++) begin
      int unsigned held;
      held = 0;
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        held += int'(valid_last_r[e] && entry_r[e].thread == thread_t'(t));
      end
      count_ok[t] = int'(o_release[t]) + int'(o_kill[t]) <= held;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_ok[p] = $onehot0(grant[p]);
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        if (grant[p][e] && !(waiting[e] && &src_ready[e] && port_r[e][p])) begin
          grant_ok[p] = 1'b0;
        end
        if (grant[p][e] && class_long_unit(entry_r[e].uop_class) && unit_hold[p]) begin
          grant_ok[p] = 1'b0;
        end
      end
    end

    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      port_ok[e] = !valid_r[e] ||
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
    write_count == slot_count && !(|(write & valid_r)))
  else $error("dispatch write lost or written over a valid entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) &grant_ok)
  else $error("port select not unique, not ready, not bound or unit held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) &port_ok)
  else $error("entry bound to a port its class cannot use");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) age_ok)
  else $error("age matrix out of order");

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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) &count_ok)
  else $error("releases and kills exceed a thread's entries");

  // The late count reads the thread of each freed entry, which holds because a freed entry is
  // invalid in the counting cycle and so not written before it.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_last_r & ~valid_r) == (release_r | kill_r) && !(|(release_r & kill_r)))
  else $error("freed entries and counted entries differ");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bus_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fast_valid[p] && delay_valid[p]))
    else $error("two broadcasts on bus %0d", p);
  end

  for (genvar l = 0; l < NUM_LOAD_PORTS; l++) begin : g_load_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_release_valid[l] |-> valid_r[i_load_release_entry[l]]
                                  && issued_r[i_load_release_entry[l]]
                                  && is_load[i_load_release_entry[l]])
    else $error("load release for entry %0d, not an issued load", i_load_release_entry[l]);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_retry_valid[l] |-> valid_r[i_load_retry_entry[l]]
                                && issued_r[i_load_retry_entry[l]]
                                && is_load[i_load_retry_entry[l]])
    else $error("load retry for entry %0d, not an issued load", i_load_retry_entry[l]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(i_clear_mask & i_cancel_mask)))
  else $error("slot cleared and cancelled in one cycle");

  // every poison bit of a held entry names a slot held by a live load
  for (genvar e = 0; e < SCHED_ENTRIES; e++) begin : g_poison_check
    a_poison_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[e] |-> (entry_poison[e] & ~i_slot_live) == '0)
    else $error("entry %0d holds poison %b, live slots %b", e, entry_poison[e], i_slot_live);
  end
`endif

endmodule
