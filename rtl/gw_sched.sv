module gw_sched
  import gw_pkg::*;
  import gw_sched_pkg::*;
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

  entry_t     [SCHED_ENTRIES-1:0]                entry_r;
  logic       [SCHED_ENTRIES-1:0][NUM_PORTS-1:0] port_r;
  entry_vec_t                                    valid_r;
  entry_vec_t                                    waiting;
  entry_vec_t                                    write;
  logic       [SCHED_ENTRIES-1:0][ NUM_SRCS-1:0] write_ready;
  poison_t    [SCHED_ENTRIES-1:0][ NUM_SRCS-1:0] write_poison;

  gw_sched_write u_write (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ds          (i_ds),
      .i_src_ready   (i_src_ready),
      .i_src_poison  (i_src_poison),
      .i_flush       (i_flush),
      .i_valid       (valid_r),
      .i_waiting     (waiting),
      .o_write       (write),
      .o_write_ready (write_ready),
      .o_write_poison(write_poison),
      .o_entry       (entry_r),
      .o_port        (port_r)
  );

  logic       [    NUM_PORTS-1:0][SCHED_ENTRIES-1:0] request;
  logic       [    NUM_PORTS-1:0][SCHED_ENTRIES-1:0] grant;
  logic       [    NUM_PORTS-1:0][  DELAY_DEPTH-1:0] reserved;
  entry_vec_t                                        store_block;
  poison_t    [SCHED_ENTRIES-1:0]                    entry_poison;
  entry_vec_t                                        entry_cancel;
  logic       [    NUM_BUSES-1:0]                    bus_valid;
  tag_t       [    NUM_BUSES-1:0]                    bus_tag;
  poison_t    [    NUM_BUSES-1:0]                    bus_poison;


  gw_sched_ready u_ready (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_entry       (entry_r),
      .i_port        (port_r),
      .i_valid       (valid_r),
      .i_waiting     (waiting),
      .i_write       (write),
      .i_write_ready (write_ready),
      .i_write_poison(write_poison),
      .i_bus_valid   (bus_valid),
      .i_bus_tag     (bus_tag),
      .i_bus_poison  (bus_poison),
      .i_clear_mask  (i_clear_mask),
      .i_cancel_mask (i_cancel_mask),
      .i_div_busy    (i_div_busy),
      .i_fdiv_busy   (i_fdiv_busy),
      .i_reserved    (reserved),
      .i_store_block (store_block),
      .i_grant       (grant),
      .o_request     (request),
      .o_poison      (entry_poison),
      .o_cancel      (entry_cancel),
      .i_slot_live   (i_slot_live)
  );

  entry_vec_t kill;

  gw_sched_select u_select (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_entry         (entry_r),
      .i_poison        (entry_poison),
      .i_valid         (valid_r),
      .i_write         (write),
      .i_kill          (kill),
      .i_request       (request),
      .o_grant         (grant),
      .o_store_block   (store_block),
      .o_reserved      (reserved),
      .o_bus_valid     (bus_valid),
      .o_bus_tag       (bus_tag),
      .o_bus_poison    (bus_poison),
      .i_late_valid    (i_late_valid),
      .i_late          (i_late),
      .o_iss_valid     (o_iss_valid),
      .o_iss           (o_iss),
      .i_phase         (i_phase),
      .o_load_sel_valid(o_load_sel_valid),
      .o_load_sel_entry(o_load_sel_entry),
      .o_load_sel      (o_load_sel),
      .i_clear_mask    (i_clear_mask),
      .i_cancel_mask   (i_cancel_mask),
      .i_flush         (i_flush),
      .i_slot_live     (i_slot_live)
  );

  assign o_wake_valid  = bus_valid[NUM_PORTS-1:0];
  assign o_wake_tag    = bus_tag[NUM_PORTS-1:0];
  assign o_wake_poison = bus_poison[NUM_PORTS-1:0];

  entry_vec_t release_entry;

  gw_sched_release u_release (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_entry             (entry_r),
      .i_poison            (entry_poison),
      .i_cancel            (entry_cancel),
      .i_clear_mask        (i_clear_mask),
      .i_write             (write),
      .i_grant             (grant),
      .i_load_release_valid(i_load_release_valid),
      .i_load_release_entry(i_load_release_entry),
      .i_load_retry_valid  (i_load_retry_valid),
      .i_load_retry_entry  (i_load_retry_entry),
      .i_flush             (i_flush),
      .o_valid             (valid_r),
      .o_waiting           (waiting),
      .o_release           (release_entry),
      .o_kill              (kill)
  );

  // releases and kills per thread, a cycle late
  // The freed entries are registered and counted in the next cycle to keep the popcounts off the
  // flush and replay path. A freed entry is invalid in that cycle and written no earlier, so
  // entry_r still holds the thread it was freed from.
  entry_vec_t release_r;
  entry_vec_t kill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= '0;
      kill_r    <= '0;
    end else begin
      release_r <= release_entry;
      kill_r    <= kill;
    end
  end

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

`ifndef SYNTHESIS
  logic       [NUM_THREADS-1:0] count_ok;
  entry_vec_t                   valid_last_r;

  always_ff @(posedge i_clk) begin
    valid_last_r <= i_rst_n ? valid_r : '0;
  end

  // the counts are of entries held in the previous cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      int unsigned held;
      held = 0;
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        held += int'(valid_last_r[e] && entry_r[e].thread == thread_t'(t));
      end
      count_ok[t] = int'(o_release[t]) + int'(o_kill[t]) <= held;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) &count_ok)
  else $error("releases and kills exceed a thread's entries");

  // The late count reads the thread of each freed entry, which holds because a freed entry is
  // invalid in the counting cycle and so not written before it.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_last_r & ~valid_r) == (release_r | kill_r) && !(|(release_r & kill_r)))
  else $error("freed entries and counted entries differ");
`endif

endmodule
