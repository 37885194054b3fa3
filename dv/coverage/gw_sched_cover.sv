module gw_sched_cover
  import gw_pkg::*;
#(
    parameter int DELAY_DEPTH = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SCHED_ENTRIES-1:0]                    valid_r,
    input logic [SCHED_ENTRIES-1:0]                    issued_r,
    input logic [SCHED_ENTRIES-1:0]                    selected,
    input logic [SCHED_ENTRIES-1:0]                    write,
    input logic [SCHED_ENTRIES-1:0]                    kill,
    input logic [SCHED_ENTRIES-1:0]                    entry_cancel,
    input logic [SCHED_ENTRIES-1:0]                    load_retry,
    input logic [SCHED_ENTRIES-1:0]                    waiting,
    input logic [SCHED_ENTRIES-1:0][     NUM_SRCS-1:0] src_ready,
    input logic [SCHED_ENTRIES-1:0][    NUM_PORTS-1:0] port_r,
    input logic [    NUM_PORTS-1:0][SCHED_ENTRIES-1:0] request,
    input logic [    NUM_PORTS-1:0]                    unit_hold,
    input logic [    NUM_PORTS-1:0][  DELAY_DEPTH-1:0] reserved
);

  // entries sent back to wait after an issue, kept until the entry is written again
  logic [SCHED_ENTRIES-1:0] replay;
  logic [SCHED_ENTRIES-1:0] replayed_r;
  logic [SCHED_ENTRIES-1:0] held_off_p2;

  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      replay[e] = valid_r[e] && !kill[e] && (issued_r[e] || selected[e])
          && (entry_cancel[e] || load_retry[e]);
      held_off_p2[e] = waiting[e] && port_r[e][PORT_MUL] && &src_ready[e] && !request[PORT_MUL][e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replayed_r <= '0;
    end else begin
      replayed_r <= (replayed_r | replay) & ~write;
    end
  end

  c_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |replay);
  c_replay_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(replay & replayed_r));
  c_flush_with_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(kill & replayed_r & ~issued_r));
  c_load_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |load_retry);

  // P2 requests held off by the unit hold or by a result bus reservation
  c_dr07_unit_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    unit_hold[PORT_MUL] && reserved[PORT_MUL] == '0 && |held_off_p2);
  c_dr08_bus_reserved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !unit_hold[PORT_MUL] && |held_off_p2);

endmodule

bind gw_sched gw_sched_cover #(
    .DELAY_DEPTH(DELAY_DEPTH)
) u_sched_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .valid_r     (valid_r),
    .issued_r    (u_release.issued_r),
    .selected    (u_release.selected),
    .write       (write),
    .kill        (kill),
    .entry_cancel(entry_cancel),
    .load_retry  (u_release.load_retry),
    .waiting     (waiting),
    .src_ready   (u_ready.src_ready),
    .port_r      (port_r),
    .request     (request),
    .unit_hold   (u_ready.unit_hold),
    .reserved    (reserved)
);
