module gw_flush
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // events
    input logic      [NUM_RESOLVE-1:0] i_resolve_valid,
    input resolve_t  [NUM_RESOLVE-1:0] i_resolve,
    input trap_req_t [NUM_THREADS-1:0] i_trap_req,
    input logic      [NUM_THREADS-1:0] i_park,

    // state read for validity and restart point
    input logic    [NUM_CHECKPOINTS-1:0] i_ckpt_valid,
    input thread_t [NUM_CHECKPOINTS-1:0] i_ckpt_owner,
    input seq_t    [NUM_CHECKPOINTS-1:0] i_ckpt_seq,
    input ftag_t   [NUM_CHECKPOINTS-1:0] i_ckpt_ftag,
    input logic    [    NUM_THREADS-1:0] i_rob_head_valid,
    input seq_t    [    NUM_THREADS-1:0] i_rob_head_seq,
    input ftag_t   [    NUM_THREADS-1:0] i_rob_head_ftag,
    input logic    [    NUM_THREADS-1:0] i_rq_head_valid,
    input ftag_t   [    NUM_THREADS-1:0] i_rq_head_ftag,
    input seq_t    [    NUM_THREADS-1:0] i_seq_next,
    input logic    [    NUM_THREADS-1:0] i_thread_empty,

    // recovery commands inside the engine
    output flush_ctl_t [       NUM_THREADS-1:0] o_flush,
    output restore_t   [RESTORES_PER_CYCLE-1:0] o_restore,
    output logic       [       NUM_THREADS-1:0] o_flush_pend,
    output logic       [       NUM_THREADS-1:0] o_park_active,

    // ports
    output logic        [NUM_THREADS-1:0] o_flush_valid,
    output flush_port_t [NUM_THREADS-1:0] o_flush_port,
    output logic        [NUM_THREADS-1:0] o_trap_valid,
    output trap_port_t  [NUM_THREADS-1:0] o_trap,
    output logic        [NUM_THREADS-1:0] o_parked
);

  // mispredict held for the flush cycle
  typedef struct packed {
    logic                valid;
    thread_t             thread;
    seq_t                seq;
    ckpt_idx_t           ckpt;
    logic [TARGET_W-1:0] target;
  } mispredict_t;

  mispredict_t [NUM_RESOLVE-1:0]                  mispredict_r;
  mispredict_t [NUM_RESOLVE-1:0]                  mispredict_nxt;
  logic        [NUM_RESOLVE-1:0]                  match_r;
  logic        [NUM_RESOLVE-1:0]                  match_nxt;
  logic        [NUM_RESOLVE-1:0][NUM_RESOLVE-1:0] beaten_r;
  logic        [NUM_RESOLVE-1:0][NUM_RESOLVE-1:0] beaten_nxt;
  trap_req_t   [NUM_THREADS-1:0]                  trap_r;
  logic        [NUM_THREADS-1:0]                  park_r;
  logic        [NUM_THREADS-1:0]                  park_seen_r;
  logic        [NUM_THREADS-1:0]                  park_defer_r;
  logic        [NUM_THREADS-1:0]                  park_defer_nxt;
  logic        [NUM_THREADS-1:0]                  parking_r;
  logic        [NUM_THREADS-1:0]                  parking_nxt;
  logic        [NUM_THREADS-1:0]                  parked_r;
  logic        [NUM_THREADS-1:0]                  parked_nxt;

  logic        [NUM_RESOLVE-1:0]                  mispredict_live;
  logic        [NUM_RESOLVE-1:0]                  mispredict_win;
  logic        [NUM_THREADS-1:0]                  trap_go;
  logic        [NUM_THREADS-1:0]                  park_go;
  logic        [NUM_THREADS-1:0]                  park_flush;
  logic        [NUM_THREADS-1:0]                  mispredict_go;
  mispredict_t [NUM_THREADS-1:0]                  mispredict_sel;
  logic        [NUM_THREADS-1:0]                  pend;
  seq_t        [NUM_THREADS-1:0]                  oldest_seq;

  // event capture
  always_comb begin
    for (int r = 0; r < NUM_RESOLVE; r++) begin
      mispredict_nxt[r].valid  = i_resolve_valid[r] && i_resolve[r].mispredict;
      mispredict_nxt[r].thread = i_resolve[r].thread;
      mispredict_nxt[r].seq    = i_resolve[r].seq;
      mispredict_nxt[r].ckpt   = i_resolve[r].ckpt;
      mispredict_nxt[r].target = i_resolve[r].target;
    end
  end

  // checkpoint owner and order compared at capture
  // The flush cycle then reads only the valid bit of the checkpoint, to keep the flush decision,
  // which fans out to every entry of the window, a few gates deep. A checkpoint is rewritten
  // only after a free, and a free in the capture cycle reaches the pre-selection a cycle later,
  // so a branch that holds its checkpoint at capture sees the same owner and sequence number in
  // the flush cycle.
  always_comb begin
    for (int r = 0; r < NUM_RESOLVE; r++) begin
      match_nxt[r] = i_ckpt_owner[i_resolve[r].ckpt] == i_resolve[r].thread &&
          i_ckpt_seq[i_resolve[r].ckpt] == i_resolve[r].seq;
      for (int o = 0; o < NUM_RESOLVE; o++) begin
        beaten_nxt[r][o] = o != r && i_resolve[o].thread == i_resolve[r].thread &&
            (seq_younger(i_resolve[r].seq, i_resolve[o].seq) ||
             (i_resolve[r].seq == i_resolve[o].seq && o < r));
      end
    end
  end

  // mispredicts whose checkpoint still names the branch
  always_comb begin
    for (int r = 0; r < NUM_RESOLVE; r++) begin
      mispredict_live[r] = mispredict_r[r].valid && match_r[r] &&
          i_ckpt_valid[mispredict_r[r].ckpt];
    end

    // of two live mispredicts of one thread the older wins
    for (int r = 0; r < NUM_RESOLVE; r++) begin
      mispredict_win[r] = mispredict_live[r];
      for (int o = 0; o < NUM_RESOLVE; o++) begin
        if (mispredict_live[o] && beaten_r[r][o]) begin
          mispredict_win[r] = 1'b0;
        end
      end
    end
  end

  // one event per thread: trap, then park, then mispredict
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic mispredict_any;
      mispredict_any    = 1'b0;
      mispredict_sel[t] = '0;
      pend[t]           = 1'b0;
      for (int r = 0; r < NUM_RESOLVE; r++) begin
        if (mispredict_r[r].valid && mispredict_r[r].thread == thread_t'(t)) pend[t] = 1'b1;
        if (mispredict_win[r] && mispredict_r[r].thread == thread_t'(t)) begin
          mispredict_any    = 1'b1;
          mispredict_sel[t] = mispredict_r[r];
        end
      end

      park_go[t]       = park_r[t] && (!park_seen_r[t] || park_defer_r[t]);
      trap_go[t]       = trap_r[t].valid;
      park_flush[t]    = park_go[t] && !trap_go[t];
      mispredict_go[t] = mispredict_any && !trap_go[t] && !park_go[t];
      pend[t]          = pend[t] || trap_go[t] || park_go[t];
      oldest_seq[t]    = i_rob_head_valid[t] ? i_rob_head_seq[t] : i_seq_next[t];
    end
  end

  // park sequencing
  // a park that loses to a trap is applied in the next cycle, when the thread is already empty
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      park_defer_nxt[t] = park_go[t] && trap_go[t];
      parked_nxt[t]     = i_park[t] && (parked_r[t] || (parking_r[t] && i_thread_empty[t]));
      parking_nxt[t]    = i_park[t] && !parked_nxt[t] && (parking_r[t] || park_flush[t]);
    end
  end

  // recovery commands
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_flush[t].valid = trap_go[t] || park_go[t] || mispredict_go[t];
      o_flush[t].full  = trap_go[t] || park_go[t];
      o_flush[t].seq   = mispredict_go[t] ? mispredict_sel[t].seq : oldest_seq[t];
      o_flush[t].ckpt  = mispredict_go[t] ? mispredict_sel[t].ckpt : '0;
      o_flush_pend[t]  = pend[t];
    end

    // one resolution port per restore port
    o_restore = '0;
    for (int r = 0; r < NUM_RESOLVE; r++) begin
      o_restore[r].valid  = mispredict_win[r] && !o_flush[mispredict_r[r].thread].full;
      o_restore[r].thread = mispredict_r[r].thread;
      o_restore[r].ckpt   = mispredict_r[r].ckpt;
    end
  end

  // flush and trap ports
  // only the valids that leave the engine are gated with reset, because every unit that reads
  // the flush and restore commands is in reset itself in that cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_flush_valid[t]         = o_flush[t].valid && i_rst_n;
      o_flush_port[t].kind     = FLUSH_MISPREDICT;
      o_flush_port[t].seq      = '0;
      o_flush_port[t].ftag     = '0;
      o_flush_port[t].redirect = 1'b0;
      o_flush_port[t].target   = '0;
      if (trap_go[t]) begin
        o_flush_port[t].kind     = FLUSH_TRAP;
        o_flush_port[t].seq      = trap_r[t].seq;
        o_flush_port[t].ftag     = trap_r[t].ftag;
        o_flush_port[t].redirect = 1'b1;
      end else if (park_go[t]) begin
        o_flush_port[t].kind = FLUSH_PARK;
        o_flush_port[t].seq  = oldest_seq[t];
        if (i_rob_head_valid[t]) begin
          o_flush_port[t].ftag     = i_rob_head_ftag[t];
          o_flush_port[t].redirect = 1'b1;
        end else if (i_rq_head_valid[t]) begin
          o_flush_port[t].ftag     = i_rq_head_ftag[t];
          o_flush_port[t].redirect = 1'b1;
        end
      end else if (mispredict_go[t]) begin
        o_flush_port[t].seq      = mispredict_sel[t].seq;
        o_flush_port[t].ftag     = i_ckpt_ftag[mispredict_sel[t].ckpt];
        o_flush_port[t].redirect = 1'b1;
        o_flush_port[t].target   = mispredict_sel[t].target;
      end

      o_trap_valid[t]  = trap_go[t] && i_rst_n;
      o_trap[t].ftag   = trap_go[t] ? trap_r[t].ftag : '0;
      o_trap[t].cause  = trap_go[t] ? trap_r[t].cause : '0;
      o_park_active[t] = park_r[t];
      o_parked[t]      = parked_r[t] && i_rst_n;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mispredict_r <= '0;
      match_r      <= '0;
      beaten_r     <= '0;
      trap_r       <= '0;
      park_r       <= '0;
      park_seen_r  <= '0;
      park_defer_r <= '0;
      parking_r    <= '0;
      parked_r     <= '0;
    end else begin
      mispredict_r <= mispredict_nxt;
      match_r      <= match_nxt;
      beaten_r     <= beaten_nxt;
      trap_r       <= i_trap_req;
      park_r       <= i_park;
      park_seen_r  <= park_r;
      park_defer_r <= park_defer_nxt;
      parking_r    <= parking_nxt;
      parked_r     <= parked_nxt;
    end
  end

`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    a_one_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {trap_go[t], park_flush[t], mispredict_go[t]}
    ));
    a_pend_covers_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush[t].valid |-> o_flush_pend[t]);
    a_trap_is_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trap_valid[t] |-> o_flush_valid[t] && o_flush[t].full);
    a_parked_while_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_parked[t] |-> o_park_active[t]);
  end

  // the early compare agrees with the table as it stands in the flush cycle
  for (genvar r = 0; r < NUM_RESOLVE; r++) begin : g_resolve_checks
    a_live_as_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mispredict_live[r] == (mispredict_r[r].valid && i_ckpt_valid[mispredict_r[r].ckpt] &&
        i_ckpt_owner[mispredict_r[r].ckpt] == mispredict_r[r].thread &&
        i_ckpt_seq[mispredict_r[r].ckpt] == mispredict_r[r].seq));
  end

  // each resolution port drives its own restore port
  initial assert (NUM_RESOLVE <= RESTORES_PER_CYCLE);

  for (genvar r = 0; r < RESTORES_PER_CYCLE; r++) begin : g_restore_checks
    a_restore_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_restore[r].valid |->
        i_ckpt_valid[o_restore[r].ckpt] && i_ckpt_owner[o_restore[r].ckpt] == o_restore[r].thread);
    a_restore_flushes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_restore[r].valid |->
        o_flush[o_restore[r].thread].valid && !o_flush[o_restore[r].thread].full &&
        o_flush[o_restore[r].thread].ckpt == o_restore[r].ckpt);
    for (genvar o = r + 1; o < RESTORES_PER_CYCLE; o++) begin : g_pair
      a_restore_threads_differ :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_restore[r].valid && o_restore[o].valid |-> o_restore[r].thread != o_restore[o].thread);
    end
  end
`endif

endmodule
