module gw_capctl_judge
  import gw_pkg::*;
(
    input logic i_clk,

    // the shared configuration also carries fields of other units
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t                                  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      i_snap,
    input logic                                      i_first,
    input logic                                      i_ref_epoch,
    input logic                                      i_floor_load,
    input logic     [NUM_THREADS-1:0][COUNTER_W-1:0] i_ref_sum,
    input logic     [  COUNTER_W-1:0]                i_ref_total,
    input logic     [NUM_THREADS-1:0][COUNTER_W-1:0] i_trial_sum,
    input logic     [  COUNTER_W-1:0]                i_trial_total,
    input logic     [NUM_THREADS-1:0]                i_guarded,

    output logic                   o_over_bar,
    output logic [NUM_THREADS-1:0] o_below_floor,
    output logic                   o_accept
);

  localparam int BAR_W = COUNTER_W + 1;

  // settings of the last cycle of the epoch
  logic [GUARD_SHIFT_W-1:0] shift_r;
  logic [GUARD_SLACK_W-1:0] slack_r;
  logic [  BAR_SHIFT_W-1:0] bar_shift_r;

  always_ff @(posedge i_clk) begin
    if (i_snap) begin
      shift_r     <= i_cfg.guard_shift;
      slack_r     <= i_cfg.guard_slack;
      bar_shift_r <= i_cfg.bar_shift;
    end
  end

  // bar and floor terms of a reference epoch, compares of a trial epoch
  logic [  COUNTER_W-1:0]                bar_margin;
  logic [      BAR_W-1:0]                bar_r;
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] shifted_r;
  logic [NUM_THREADS-1:0][  COUNTER_W:0] less_slack_r;
  logic [NUM_THREADS-1:0][COUNTER_W-1:0] floor_r;
  logic                                  over_bar_r;
  logic [NUM_THREADS-1:0]                above_floor_r;

  assign bar_margin = (bar_shift_r == '0) ? '0 : i_ref_total >> bar_shift_r;

  always_ff @(posedge i_clk) begin
    if (i_first) begin
      if (i_ref_epoch) begin
        bar_r <= {1'b0, i_ref_total} + {1'b0, bar_margin};
        for (int t = 0; t < NUM_THREADS; t++) begin
          shifted_r[t]    <= i_ref_sum[t] >> shift_r;
          less_slack_r[t] <= {1'b0, i_ref_sum[t]} - (COUNTER_W + 1)'(slack_r);
        end
      end else begin
        over_bar_r <= {1'b0, i_trial_total} > bar_r;
        for (int t = 0; t < NUM_THREADS; t++) begin
          above_floor_r[t] <= i_trial_sum[t] >= floor_r[t];
        end
      end
    end
  end

  // floors, saturating at zero
  always_ff @(posedge i_clk) begin
    if (i_floor_load) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (less_slack_r[t][COUNTER_W] || less_slack_r[t][COUNTER_W-1:0] < shifted_r[t]) begin
          floor_r[t] <= '0;
        end else begin
          floor_r[t] <= less_slack_r[t][COUNTER_W-1:0] - shifted_r[t];
        end
      end
    end
  end

  // every thread unparked at the choice is guarded
  assign o_over_bar    = over_bar_r;
  assign o_below_floor = i_guarded & ~above_floor_r;
  assign o_accept      = over_bar_r && o_below_floor == '0;

endmodule
