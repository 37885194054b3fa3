module gw_sched_select
  import gw_pkg::*;
  import gw_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // entry state
    input entry_t     [SCHED_ENTRIES-1:0] i_entry,
    input poison_t    [SCHED_ENTRIES-1:0] i_poison,
    input entry_vec_t                     i_valid,
    input entry_vec_t                     i_write,
    input entry_vec_t                     i_kill,

    // pickers
    input  logic       [NUM_PORTS-1:0][SCHED_ENTRIES-1:0] i_request,
    output logic       [NUM_PORTS-1:0][SCHED_ENTRIES-1:0] o_grant,
    output entry_vec_t                                    o_store_block,
    output logic       [NUM_PORTS-1:0][  DELAY_DEPTH-1:0] o_reserved,

    // tag buses
    output logic    [NUM_BUSES-1:0] o_bus_valid,
    output tag_t    [NUM_BUSES-1:0] o_bus_tag,
    output poison_t [NUM_BUSES-1:0] o_bus_poison,
    input  logic    [ NUM_LATE-1:0] i_late_valid,
    input  late_t   [ NUM_LATE-1:0] i_late,

    // issue
    output logic   [NUM_PORTS-1:0] o_iss_valid,
    output issue_t [NUM_PORTS-1:0] o_iss,

    // load replay
    input  logic    [       PHASE_W-1:0]                  i_phase,
    output logic    [NUM_LOAD_PORTS-1:0]                  o_load_sel_valid,
    output logic    [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] o_load_sel_entry,
    output issue_t  [NUM_LOAD_PORTS-1:0]                  o_load_sel,
    input  poison_t                                       i_clear_mask,
    input  poison_t                                       i_cancel_mask,

    input flush_ctl_t [NUM_THREADS-1:0] i_flush,

    // assertions only
    input poison_t i_slot_live
);

  localparam logic [NUM_PORTS-1:0] ALU_PORTS = class_ports(CLASS_ALU);
  localparam logic [NUM_PORTS-1:0] BRANCH_PORTS = class_ports(CLASS_BRANCH);
  localparam logic [NUM_PORTS-1:0] SELECT_WAKE_PORTS = ALU_PORTS | BRANCH_PORTS;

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

  // entry classes
  thread_t    [SCHED_ENTRIES-1:0] entry_thread;
  entry_vec_t                     is_load;
  entry_vec_t                     is_store;
  entry_vec_t                     select_wake;

  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      is_load[e] = i_entry[e].uop_class == CLASS_LOAD;
      is_store[e] = i_entry[e].uop_class == CLASS_STORE;
      select_wake[e] = i_entry[e].dst_valid && class_wakes(i_entry[e].uop_class) &&
          class_delay(i_entry[e].uop_class) == '0;
      entry_thread[e] = i_entry[e].thread;
    end
  end

  logic [NUM_PORTS-1:0][SCHED_ENTRIES-1:0] grant;
  logic [SCHED_ENTRIES-1:0][SCHED_ENTRIES-1:0] older;

  gw_sched_age u_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (i_write),
      .i_request    (i_request),
      .o_grant      (grant),
      .i_thread     (entry_thread),
      .i_store      (i_valid & is_store),
      .i_load       (is_load),
      .o_store_block(o_store_block),
      .o_older      (older)
  );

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
          fast_tag[p] = fast_tag[p] | ({TAG_W{hit}} & i_entry[e].dst_tag & PORT_FIELDS[p].dst_tag);
          fast_poison[p] = fast_poison[p] | ({NUM_SLOTS{hit}} & i_poison[e]);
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
      .o_reserved    (o_reserved)
  );

  // The buses leave raw. Every receiver ignores a broadcast with a cancelled bit and
  // strips the cleared bits.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_bus_valid[p]  = fast_valid[p] || delay_valid[p];
      o_bus_tag[p]    = fast_tag[p] | delay_tag[p];
      o_bus_poison[p] = fast_poison[p] | delay_poison[p];
    end
    for (int k = 0; k < NUM_LATE; k++) begin
      o_bus_valid[NUM_PORTS+k]  = i_late_valid[k] && i_late[k].tag_valid;
      o_bus_tag[NUM_PORTS+k]    = i_late[k].tag;
      o_bus_poison[NUM_PORTS+k] = '0;
    end
  end

  // selected micro-ops
  entry_t [NUM_PORTS-1:0] sel_entry;
  logic   [NUM_PORTS-1:0] sel_kill;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      poison_t poison;
      sel_entry[p] = '0;
      poison       = '0;
      sel_kill[p]  = |(grant[p] & i_kill);
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        sel_entry[p] = sel_entry[p] |
            ({$bits(entry_t) {grant[p][e]}} & i_entry[e] & PORT_FIELDS[p]);
        poison = poison | ({NUM_SLOTS{grant[p][e]}} & i_poison[e]);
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

  assign o_grant = grant;

  // issue register
  // the port valid is low in every reset cycle, the first one included
  logic [NUM_PORTS-1:0] iss_valid_r;
  assign o_iss_valid = iss_valid_r & {NUM_PORTS{i_rst_n}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_valid_r <= '0;
    end else begin
      iss_valid_r <= iss_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_iss <= iss_nxt;
  end

`ifndef SYNTHESIS
  logic age_ok;

  // antisymmetric, and program order within a thread
  always_comb begin
    age_ok = 1'b1;
    for (int i = 0; i < SCHED_ENTRIES; i++) begin
      for (int j = 0; j < SCHED_ENTRIES; j++) begin
        if (i != j && i_valid[i] && i_valid[j]) begin
          if (older[i][j] == older[j][i]) begin
            age_ok = 1'b0;
          end
          if (i_entry[i].thread == i_entry[j].thread && older[i][j] != seq_younger(
                  i_entry[i].seq, i_entry[j].seq
              )) begin
            age_ok = 1'b0;
          end
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) age_ok)
  else $error("age matrix out of order");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bus_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fast_valid[p] && delay_valid[p]))
    else $error("two broadcasts on bus %0d", p);
  end
`endif

endmodule
