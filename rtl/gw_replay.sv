module gw_replay
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // loads selected this cycle
    output logic   [       PHASE_W-1:0]                  o_phase,
    input  logic   [NUM_LOAD_PORTS-1:0]                  i_load_sel_valid,
    input  logic   [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] i_load_sel_entry,
    input  issue_t [NUM_LOAD_PORTS-1:0]                  i_load_sel,

    // LSU status
    input logic        [NUM_LOAD_PORTS-1:0] i_lsu_valid,
    input lsu_status_e [NUM_LOAD_PORTS-1:0] i_lsu_status,

    // outcome inside the engine
    output poison_t                                          o_clear_mask,
    output poison_t                                          o_cancel_mask,
    output logic       [NUM_LOAD_PORTS-1:0]                  o_load_release_valid,
    output logic       [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] o_load_release_entry,
    output logic       [NUM_LOAD_PORTS-1:0]                  o_load_retry_valid,
    output logic       [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] o_load_retry_entry,
    output miss_mark_t [NUM_LOAD_PORTS-1:0]                  o_miss,

    input flush_ctl_t [NUM_THREADS-1:0] i_flush,

    // announced to the execution units and the LSU
    output poison_t o_spec_cancel,
    output poison_t o_spec_clear,

    // slots held by a live load, for the poison checks of the other units
    output poison_t o_slot_live
);

  localparam int STATUS_DELAY = 4;
  localparam int SHADOW_IDX_W = $clog2(NUM_SLOTS);

  typedef logic [SHADOW_IDX_W-1:0] shadow_idx_t;
  typedef logic [SCHED_IDX_W-1:0] sched_idx_t;

  typedef struct packed {
    thread_t    thread;
    seq_t       seq;
    rob_idx_t   rob;
    sched_idx_t entry;
    poison_t    poison;
  } shadow_t;

  logic        [       PHASE_W-1:0] phase_r;
  logic        [       PHASE_W-1:0] phase_nxt;
  logic        [       PHASE_W-1:0] report_phase;
  logic        [     NUM_SLOTS-1:0] held_r;
  logic        [     NUM_SLOTS-1:0] held_nxt;
  logic        [     NUM_SLOTS-1:0] live_r;
  logic        [     NUM_SLOTS-1:0] live_nxt;
  shadow_t     [     NUM_SLOTS-1:0] shadow_r;
  shadow_t     [     NUM_SLOTS-1:0] shadow_nxt;
  logic        [     NUM_SLOTS-1:0] slot_flushed;
  logic        [NUM_LOAD_PORTS-1:0] sel_flushed;
  poison_t                          clear_mask;
  poison_t                          cancel_mask;
  poison_t                          spec_cancel_r;
  poison_t                          spec_clear_r;

  shadow_idx_t [NUM_LOAD_PORTS-1:0] write_slot;
  shadow_idx_t [NUM_LOAD_PORTS-1:0] report_slot;
  shadow_t     [NUM_LOAD_PORTS-1:0] report;
  logic        [NUM_LOAD_PORTS-1:0] report_open;
  logic        [NUM_LOAD_PORTS-1:0] report_live;
  logic        [NUM_LOAD_PORTS-1:0] status_hit;
  logic        [NUM_LOAD_PORTS-1:0] status_miss;
  logic        [NUM_LOAD_PORTS-1:0] status_conflict;
  poison_t     [NUM_LOAD_PORTS-1:0] early_cancel;

  function automatic logic killed_by(logic valid, logic full, seq_t boundary, seq_t seq);
    return valid && (full || seq_younger(seq, boundary));
  endfunction

  // phase counter
  always_comb begin
    phase_nxt = phase_r + PHASE_W'(1);
    if (phase_r == PHASE_W'(SHADOW_DEPTH - 1)) phase_nxt = '0;

    if (phase_r >= PHASE_W'(STATUS_DELAY)) begin
      report_phase = phase_r - PHASE_W'(STATUS_DELAY);
    end else begin
      report_phase = phase_r + PHASE_W'(SHADOW_DEPTH - STATUS_DELAY);
    end
  end

  assign o_phase = phase_r;

  // flush kill
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_flushed[s] = killed_by(
        i_flush[shadow_r[s].thread].valid,
        i_flush[shadow_r[s].thread].full,
        i_flush[shadow_r[s].thread].seq,
        shadow_r[s].seq
      );
    end
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      sel_flushed[p] = killed_by(
        i_flush[i_load_sel[p].thread].valid,
        i_flush[i_load_sel[p].thread].full,
        i_flush[i_load_sel[p].thread].seq,
        i_load_sel[p].seq
      );
    end
  end

  // status of the loads selected four cycles ago
  always_comb begin
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      write_slot[p] = shadow_idx_t'(SHADOW_DEPTH * p) + shadow_idx_t'(phase_r);
      report_slot[p] = shadow_idx_t'(SHADOW_DEPTH * p) + shadow_idx_t'(report_phase);
      report[p] = shadow_r[report_slot[p]];
      report_open[p] = i_lsu_valid[p] && live_r[report_slot[p]] && !slot_flushed[report_slot[p]];
      status_hit[p] = i_lsu_status[p] == LSU_HIT;
      status_miss[p] = i_lsu_status[p] == LSU_MISS;
      status_conflict[p] = !status_hit[p] && !status_miss[p];
    end

    // a load whose poison names another slot reporting in the same cycle is dead for its own
    // status. Only the other ports' unfiltered cancels are used, so no loop runs through the ports.
    early_cancel = '0;
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      for (int q = 0; q < NUM_LOAD_PORTS; q++) begin
        if (q != p && report_open[q] && !status_hit[q]) begin
          early_cancel[p][report_slot[q]] = 1'b1;
        end
      end
    end

    clear_mask  = '0;
    cancel_mask = '0;
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      report_live[p] = report_open[p] && !(|(report[p].poison & early_cancel[p]));
      if (report_live[p]) begin
        if (status_hit[p]) clear_mask[report_slot[p]] = 1'b1;
        else cancel_mask[report_slot[p]] = 1'b1;
      end
    end
  end

  assign o_clear_mask  = clear_mask;
  assign o_cancel_mask = cancel_mask;

  // outcome to the scheduler and the reorder buffer
  always_comb begin
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      o_load_release_valid[p] = report_live[p] && (status_hit[p] || status_miss[p]);
      o_load_release_entry[p] = o_load_release_valid[p] ? report[p].entry : '0;
      o_load_retry_valid[p]   = report_live[p] && status_conflict[p];
      o_load_retry_entry[p]   = o_load_retry_valid[p] ? report[p].entry : '0;
      o_miss[p]               = '0;
      if (report_live[p] && status_miss[p]) begin
        o_miss[p].valid  = 1'b1;
        o_miss[p].thread = report[p].thread;
        o_miss[p].rob    = report[p].rob;
        o_miss[p].seq    = report[p].seq;
      end
    end
  end

  // shadow slots
  always_comb begin
    held_nxt   = held_r;
    shadow_nxt = shadow_r;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      live_nxt[s] = live_r[s] && !slot_flushed[s] && !(|(shadow_r[s].poison & cancel_mask));
    end

    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      held_nxt[report_slot[p]] = 1'b0;
      live_nxt[report_slot[p]] = 1'b0;
    end

    // this cycle's cancel is checked against the poison as selected, because the scheduler
    // applies it to the entry only at this edge. Clears are not applied to the stored poison,
    // since a slot cleared while this one is held reports again only after this one's status.
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      if (i_load_sel_valid[p]) begin
        held_nxt[write_slot[p]] = 1'b1;
        live_nxt[write_slot[p]] = !sel_flushed[p] && !(|(i_load_sel[p].poison & cancel_mask));
        shadow_nxt[write_slot[p]].thread = i_load_sel[p].thread;
        shadow_nxt[write_slot[p]].seq = i_load_sel[p].seq;
        shadow_nxt[write_slot[p]].rob = i_load_sel[p].rob;
        shadow_nxt[write_slot[p]].entry = i_load_sel_entry[p];
        shadow_nxt[write_slot[p]].poison = i_load_sel[p].poison;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= '0;
      held_r        <= '0;
      live_r        <= '0;
      spec_cancel_r <= '0;
      spec_clear_r  <= '0;
    end else begin
      phase_r       <= phase_nxt;
      held_r        <= held_nxt;
      live_r        <= live_nxt;
      spec_cancel_r <= cancel_mask;
      spec_clear_r  <= clear_mask;
    end
  end

  // slot contents are qualified by held_r
  always_ff @(posedge i_clk) begin
    shadow_r <= shadow_nxt;
  end

  assign o_slot_live   = held_r & live_r;
  assign o_spec_cancel = spec_cancel_r & {NUM_SLOTS{i_rst_n}};
  assign o_spec_clear  = spec_clear_r & {NUM_SLOTS{i_rst_n}};

`ifndef SYNTHESIS

  // assertions
  for (genvar p = 0; p < NUM_LOAD_PORTS; p++) begin : g_port_checks
    a_status_when_selected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lsu_valid[p] == held_r[report_slot[p]]);

    a_status_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lsu_valid[p] |-> (status_hit[p] || status_miss[p] || i_lsu_status[p] == LSU_CONFLICT));

    a_slot_free_on_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_sel_valid[p] |-> !held_r[write_slot[p]]);

    a_poison_names_live_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_sel_valid[p] |-> (i_load_sel[p].poison & ~(held_r & live_r)) == '0);

    a_selected_is_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_sel_valid[p] |-> i_load_sel[p].uop_class == CLASS_LOAD);
  end

  a_masks_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (clear_mask & cancel_mask) == '0);

  a_live_is_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_r & ~held_r) == '0);

  for (genvar a = 0; a < NUM_SLOTS; a++) begin : g_entry_checks
    for (genvar b = a + 1; b < NUM_SLOTS; b++) begin : g_pair
      a_live_entries_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_r[a] && live_r[b] |-> shadow_r[a].entry != shadow_r[b].entry);
    end
  end

`endif

endmodule
