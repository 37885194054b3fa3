module gw_poison_live
  import gw_pkg::*;
#(
    parameter  int DEPTH   = 3,
    localparam int DELAY_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,

    // loads selected on the two load ports
    input logic    [NUM_LOAD_PORTS-1:0] i_load,
    input thread_t [NUM_LOAD_PORTS-1:0] i_load_thread,
    input seq_t    [NUM_LOAD_PORTS-1:0] i_load_seq,
    input poison_t [NUM_LOAD_PORTS-1:0] i_load_poison,

    // other micro-ops selected with a delayed broadcast
    input logic    [NUM_PORTS-1:0] i_write,
    input thread_t [NUM_PORTS-1:0] i_write_thread,
    input seq_t    [NUM_PORTS-1:0] i_write_seq,
    input poison_t [NUM_PORTS-1:0] i_write_poison,

    // LSU status and recovery
    input lsu_status_e [NUM_LOAD_PORTS-1:0] i_status,
    input logic        [   NUM_THREADS-1:0] i_flush,
    input logic        [   NUM_THREADS-1:0] i_full,
    input seq_t        [   NUM_THREADS-1:0] i_flush_seq,

    // oldest sequence number of each thread's window, taken in the reset cycle
    input seq_t [NUM_THREADS-1:0] i_base
);

  localparam int SHADOW_IDX_W = $clog2(NUM_SLOTS);

  logic rst_n;

  gw_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  logic       [NUM_LOAD_PORTS-1:0]              sel_valid;
  issue_t     [NUM_LOAD_PORTS-1:0]              sel;
  logic       [NUM_LOAD_PORTS-1:0]              lsu_valid;
  flush_ctl_t [   NUM_THREADS-1:0]              flush;
  poison_t                                      clear_mask;
  poison_t                                      cancel_mask;
  poison_t                                      slot_live;
  logic       [       PHASE_W-1:0]              phase;
  logic       [     NUM_PORTS-1:0]              write;
  poison_t    [     NUM_PORTS-1:0]              write_poison;
  thread_t    [     NUM_PORTS-1:0]              write_thread;
  seq_t       [     NUM_PORTS-1:0]              write_seq;
  logic       [     NUM_PORTS-1:0][DELAY_W-1:0] write_delay;
  logic       [     NUM_PORTS-1:0]              bus_valid;
  poison_t    [     NUM_PORTS-1:0]              bus_poison;
  logic       [     NUM_PORTS-1:0][  DEPTH-1:0] reserved;

  gw_replay u_replay (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .o_phase             (phase),
      .i_load_sel_valid    (sel_valid),
      .i_load_sel_entry    ('0),
      .i_load_sel          (sel),
      .i_lsu_valid         (lsu_valid),
      .i_lsu_status        (i_status),
      .o_clear_mask        (clear_mask),
      .o_cancel_mask       (cancel_mask),
      .o_load_release_valid(),
      .o_load_release_entry(),
      .o_load_retry_valid  (),
      .o_load_retry_entry  (),
      .o_miss              (),
      .i_flush             (flush),
      .o_spec_cancel       (),
      .o_spec_clear        (),
      .o_slot_live         (slot_live)
  );

  // depths as gw_sched sets them: MUL on P2, loads and FP on P3 to P5
  localparam logic [NUM_PORTS-1:0][DELAY_W-1:0] PORT_DEPTH = {
    DELAY_W'(3), DELAY_W'(3), DELAY_W'(3), DELAY_W'(2), DELAY_W'(0), DELAY_W'(0)
  };

  gw_sched_delay #(
      .DEPTH     (DEPTH),
      .PORT_DEPTH(PORT_DEPTH)
  ) u_delay (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_write       (write),
      .i_write_delay (write_delay),
      .i_write_wake  ('1),
      .i_write_tag   ('0),
      .i_write_poison(write_poison),
      .i_write_thread(write_thread),
      .i_write_seq   (write_seq),
      .i_clear_mask  (clear_mask),
      .i_cancel_mask (cancel_mask),
      .i_flush       (flush),
      .i_slot_live   (slot_live),
      .o_bus_valid   (bus_valid),
      .o_bus_tag     (),
      .o_bus_poison  (bus_poison),
      .o_reserved    (reserved)
  );

  // Sequence numbers stay in one window per thread, so the modulo age compare is always defined.
  seq_t [NUM_THREADS-1:0] base_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) base_r <= i_base;
  end

  function automatic logic in_window(thread_t thread, seq_t seq);
    return seq_t'(seq - base_r[thread]) < seq_t'(ROB_ENTRIES);
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush[t] = '0;
      flush[t].valid = rst_n &&
          (i_full[t] || (i_flush[t] && in_window(thread_t'(t), i_flush_seq[t])));
      flush[t].full = i_full[t];
      flush[t].seq = i_flush_seq[t];
    end
  end

  // Poison a micro-op can carry: live slots of older loads of its own thread, with the bits each
  // of those loads carried, as the scheduler's wakeup union gives them.
  function automatic poison_t carried(poison_t want, thread_t thread, seq_t seq);
    poison_t bits;
    poison_t closure;
    for (int q = 0; q < NUM_SLOTS; q++) begin
      bits[q] = want[q] && slot_live[q] && u_replay.shadow_r[q].thread == thread &&
          seq_younger(seq, u_replay.shadow_r[q].seq);
    end
    closure = bits;
    for (int q = 0; q < NUM_SLOTS; q++) begin
      if (bits[q]) closure = closure | (u_replay.shadow_r[q].poison & slot_live);
    end
    for (int q = 0; q < NUM_SLOTS; q++) begin
      closure[q] = closure[q] && u_replay.shadow_r[q].thread == thread &&
          seq_younger(seq, u_replay.shadow_r[q].seq);
    end
    return closure;
  endfunction

  // LSU status exactly four cycles after each load issue
  always_comb begin
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      logic [SHADOW_IDX_W-1:0] write_slot;
      logic [SHADOW_IDX_W-1:0] report_slot;
      write_slot = SHADOW_IDX_W'(SHADOW_DEPTH * l) + SHADOW_IDX_W'(phase);
      report_slot = u_replay.report_slot[l];
      lsu_valid[l] = rst_n && u_replay.held_r[report_slot];
      sel_valid[l] = rst_n && i_load[l] && !u_replay.held_r[write_slot] &&
          in_window(i_load_thread[l], i_load_seq[l]);
      sel[l] = '0;
      sel[l].thread = i_load_thread[l];
      sel[l].seq = i_load_seq[l];
      sel[l].uop_class = CLASS_LOAD;
      sel[l].poison = carried(i_load_poison[l], i_load_thread[l], i_load_seq[l]);
    end
  end

  // A load broadcasts its own slot bit three cycles on, MUL and FP results at their fixed delays.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      write[p]        = 1'b0;
      write_delay[p]  = PORT_DEPTH[p];
      write_thread[p] = i_write_thread[p];
      write_seq[p]    = i_write_seq[p];
      write_poison[p] = carried(i_write_poison[p], i_write_thread[p], i_write_seq[p]);
      if (p == PORT_LOAD0 || p == PORT_LOAD1) begin
        int l;
        l                                                                   = p - PORT_LOAD0;
        write[p]                                                            = sel_valid[l];
        write_delay[p]                                                      = DELAY_W'(DEPTH);
        write_thread[p]                                                     = sel[l].thread;
        write_seq[p]                                                        = sel[l].seq;
        write_poison[p]                                                     = sel[l].poison;
        write_poison[p][SHADOW_IDX_W'(SHADOW_DEPTH*l)+SHADOW_IDX_W'(phase)] = 1'b1;
      end else begin
        write[p] = rst_n && i_write[p] && PORT_DEPTH[p] != '0 &&
            in_window(i_write_thread[p], i_write_seq[p]);
      end
    end
  end

  // every poison bit in a delay stage and on a bus names a live shadow slot
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int d = 0; d < DEPTH; d++) begin
          assert (!u_delay.stage_r[p][d].valid || (u_delay.stage_r[p][d].poison & ~slot_live) == '0);
        end
        assert (!bus_valid[p] || (bus_poison[p] & ~slot_live) == '0);
      end
      for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
        assert (!sel_valid[l] || (sel[l].poison & ~slot_live) == '0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (cancel_mask != '0 && bus_valid[PORT_ALU0]);
      cover (clear_mask != '0 && cancel_mask != '0);
    end
  end

endmodule
