module gw_top_sva
  import gw_pkg::*;
#(
    parameter int HEAD_BOUND = 4 + 32 * SCHED_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      [   NUM_PORTS-1:0]               i_iss_valid,
    input issue_t    [   NUM_PORTS-1:0]               i_iss,
    input logic      [   NUM_PORTS-1:0]               i_wake_valid,
    input poison_t   [   NUM_PORTS-1:0]               i_wake_poison,
    input r1_slot_t  [RENAME_WIDTH-1:0]               i_r1,
    input ds_slot_t  [RENAME_WIDTH-1:0]               i_ds,
    input poison_t   [RENAME_WIDTH-1:0][NUM_SRCS-1:0] i_src_poison,
    input poison_t                                    i_slot_live,
    input poison_t                                    i_spec_cancel,
    input poison_t                                    i_spec_clear,
    input logic                                       i_div_busy,
    input logic                                       i_fdiv_busy,
    input logic      [     PHASE_W-1:0]               i_phase,
    input logic      [   NUM_PORTS-1:0]               i_cmp_valid,
    input complete_t [   NUM_PORTS-1:0]               i_cmp,
    input logic      [    NUM_LATE-1:0]               i_late_valid,
    input late_t     [    NUM_LATE-1:0]               i_late,

    input logic     [NUM_THREADS-1:0] i_park,
    input logic     [NUM_THREADS-1:0] i_flush_valid,
    input logic     [NUM_THREADS-1:0] i_flush_pend,
    input logic     [NUM_THREADS-1:0] i_head_valid,
    input seq_t     [NUM_THREADS-1:0] i_head_seq,
    input logic     [ROB_ENTRIES-1:0] i_rob_complete,
    input rob_idx_t [NUM_THREADS-1:0] i_head_idx,
    input logic     [NUM_THREADS-1:0] i_head_missed
);

  // Poison bits name live shadow slots. An issue reaches the port a cycle after its select, so one
  // carrying a slot cancelled at that edge is dropped by the units and left out.
  logic poison_dead;

  always_comb begin
    poison_dead = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      poison_dead = poison_dead || (i_iss_valid[p] && (i_iss[p].poison & i_spec_cancel) == '0 &&
          (i_iss[p].poison & ~i_slot_live) != '0) ||
          (i_wake_valid[p] && (i_wake_poison[p] & ~i_slot_live) != '0);
    end
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRCS; i++) begin
        poison_dead = poison_dead || (i_ds[s].valid && (i_src_poison[s][i] & ~i_slot_live) != '0);
      end
    end
  end

  a_poison_names_live_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !poison_dead);

  // The head of an unparked thread issues within HEAD_BOUND cycles of becoming the head or of its own
  // cancel. Only cycles in which it waits on the engine are counted, so a head whose issue is out, not
  // cancelled and not yet reported, a missed load at the head, and a DIV or FDIV kept off its port by
  // the unit busy of two cycles before are not. Once its completion is reported the head waits on the
  // engine again.
  seq_t                         seq_r         [NUM_THREADS];
  int                           waited_r      [NUM_THREADS];
  logic       [            1:0] div_busy_r;
  logic       [            1:0] fdiv_busy_r;
  logic       [    PHASE_W-1:0] phase_r;
  poison_t                      own_slot      [  NUM_PORTS];
  logic       [NUM_THREADS-1:0] eligible;
  logic       [NUM_THREADS-1:0] in_flight;
  logic       [NUM_THREADS-1:0] kept_off;
  logic       [NUM_THREADS-1:0] stuck;

  // issue state of every reorder buffer entry
  thread_t                      entry_thread_r[ROB_ENTRIES];
  seq_t                         entry_seq_r   [ROB_ENTRIES];
  uop_class_e                   entry_class_r [ROB_ENTRIES];
  logic                         entry_issued_r[ROB_ENTRIES];
  poison_t                      entry_poison_r[ROB_ENTRIES];

  function automatic logic entry_holds(rob_idx_t entry, thread_t thread, seq_t seq);
    return entry_thread_r[entry] == thread && entry_seq_r[entry] == seq;
  endfunction

  // A load's bundle does not carry its own slot, but a conflict cancels the load by it, so the slot is
  // added to what the issue carries. The issue leaves a cycle after its select, which took the slot of
  // that cycle's phase.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      own_slot[p] = '0;
      if ((p == PORT_LOAD0 || p == PORT_LOAD1) && i_iss[p].uop_class == CLASS_LOAD) begin
        own_slot[p][SHADOW_DEPTH*(p-PORT_LOAD0)+int'(phase_r)] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_idx_t entry;
      logic     known;
      entry = i_head_idx[t];
      known = entry_holds(entry, thread_t'(t), i_head_seq[t]);
      in_flight[t] = known && entry_issued_r[entry] && (entry_poison_r[entry] & i_spec_cancel) == '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_iss_valid[p] && i_iss[p].thread == thread_t'(t) && i_iss[p].seq == i_head_seq[t]) begin
          in_flight[t] = ((i_iss[p].poison | own_slot[p]) & i_spec_cancel) == '0;
        end
      end
      kept_off[t] = known && ((entry_class_r[entry] == CLASS_DIV && div_busy_r[1]) ||
          (entry_class_r[entry] == CLASS_FDIV && fdiv_busy_r[1]));
      eligible[t] = i_head_valid[t] && !i_rob_complete[entry] && !i_head_missed[t] && !i_park[t] &&
          !i_flush_valid[t] && !i_flush_pend[t];
      stuck[t] = waited_r[t] > HEAD_BOUND;
    end
  end

  always_ff @(posedge i_clk) begin
    phase_r <= i_phase;
    if (!i_rst_n) begin
      div_busy_r  <= '0;
      fdiv_busy_r <= '0;
    end else begin
      div_busy_r  <= {div_busy_r[0], i_div_busy};
      fdiv_busy_r <= {fdiv_busy_r[0], i_fdiv_busy};
    end
  end

  // masks, issues, completion reports, then allocation in R1
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      if (!i_rst_n || (entry_poison_r[e] & i_spec_cancel) != '0) begin
        entry_issued_r[e] <= 1'b0;
        entry_poison_r[e] <= '0;
      end else begin
        entry_poison_r[e] <= entry_poison_r[e] & ~i_spec_clear;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_iss_valid[p] && entry_holds(i_iss[p].rob, i_iss[p].thread, i_iss[p].seq)) begin
        entry_issued_r[i_iss[p].rob] <= ((i_iss[p].poison | own_slot[p]) & i_spec_cancel) == '0;
        entry_poison_r[i_iss[p].rob] <= (i_iss[p].poison | own_slot[p]) & ~i_spec_clear & ~i_spec_cancel;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_cmp_valid[p] && entry_holds(i_cmp[p].rob, i_cmp[p].thread, i_cmp[p].seq)) begin
        entry_issued_r[i_cmp[p].rob] <= 1'b0;
        entry_poison_r[i_cmp[p].rob] <= '0;
      end
    end
    for (int l = 0; l < NUM_LATE; l++) begin
      if (i_late_valid[l] && entry_holds(i_late[l].rob, i_late[l].thread, i_late[l].seq)) begin
        entry_issued_r[i_late[l].rob] <= 1'b0;
        entry_poison_r[i_late[l].rob] <= '0;
      end
    end
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (i_r1[s].valid) begin
        entry_thread_r[i_r1[s].rob] <= i_r1[s].thread;
        entry_seq_r[i_r1[s].rob]    <= i_r1[s].seq;
        entry_class_r[i_r1[s].rob]  <= i_r1[s].uop.uop_class;
        entry_issued_r[i_r1[s].rob] <= 1'b0;
        entry_poison_r[i_r1[s].rob] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      seq_r[t] <= i_head_seq[t];
      if (!i_rst_n || !eligible[t] || i_head_seq[t] != seq_r[t] || in_flight[t]) begin
        waited_r[t] <= 0;
      end else if (!kept_off[t]) begin
        waited_r[t] <= waited_r[t] + 1;
      end
    end
  end

  a_head_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stuck == '0);

endmodule
