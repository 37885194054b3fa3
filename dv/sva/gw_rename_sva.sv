module gw_rename_sva
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // maps as [thread][int, fp][architectural register], the integer map above
    input preg_t [NUM_THREADS-1:0][1:0][ARCH_REGS-1:0] i_cmt,
    input preg_t [NUM_THREADS-1:0][1:0][ARCH_REGS-1:0] i_spec,

    input logic [NUM_THREADS-1:0][INT_PREGS-1:0] i_int_inflight,
    input logic [NUM_THREADS-1:0][FP_PREGS-1:0] i_fp_inflight,
    input logic [NUM_CHECKPOINTS-1:0][INT_PREGS-1:0] i_int_mask,
    input logic [NUM_CHECKPOINTS-1:0][FP_PREGS-1:0] i_fp_mask,
    input logic [RENAME_WIDTH-1:0] i_int_pre_valid,
    input preg_t [RENAME_WIDTH-1:0] i_int_pre,
    input logic [RENAME_WIDTH-1:0] i_fp_pre_valid,
    input preg_t [RENAME_WIDTH-1:0] i_fp_pre,

    input logic    [NUM_CHECKPOINTS-1:0] i_ckpt_valid,
    input thread_t [NUM_CHECKPOINTS-1:0] i_ckpt_owner
);

  localparam int INT = 1;
  localparam int FP = 0;

  logic cmt_range_bad;
  logic spec_range_bad;
  logic spec_owned_bad;
  logic pre_range_bad;
  logic mask_inflight_bad;

  // maps in range, integer x0 alone on register 0
  always_comb begin
    cmt_range_bad  = 1'b0;
    spec_range_bad = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      cmt_range_bad  = cmt_range_bad || i_cmt[t][INT][0] != preg_t'(ZERO_PREG);
      spec_range_bad = spec_range_bad || i_spec[t][INT][0] != preg_t'(ZERO_PREG);
      for (int a = 0; a < ARCH_REGS; a++) begin
        cmt_range_bad  = cmt_range_bad || int'(i_cmt[t][FP][a]) >= FP_PREGS;
        spec_range_bad = spec_range_bad || int'(i_spec[t][FP][a]) >= FP_PREGS;
        if (a != 0) begin
          cmt_range_bad = cmt_range_bad || int'(i_cmt[t][INT][a]) >= INT_PREGS ||
              i_cmt[t][INT][a] == preg_t'(ZERO_PREG);
          spec_range_bad = spec_range_bad || int'(i_spec[t][INT][a]) >= INT_PREGS ||
              i_spec[t][INT][a] == preg_t'(ZERO_PREG);
        end
      end
    end
  end

  // a speculative mapping is the committed one or in flight on its own thread
  always_comb begin
    spec_owned_bad = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        if (a != 0 && i_spec[t][INT][a] != i_cmt[t][INT][a] && int'(i_spec[t][INT][a]) < INT_PREGS) begin
          spec_owned_bad = spec_owned_bad || !i_int_inflight[t][i_spec[t][INT][a]];
        end
        if (i_spec[t][FP][a] != i_cmt[t][FP][a] && int'(i_spec[t][FP][a]) < FP_PREGS) begin
          spec_owned_bad = spec_owned_bad || !i_fp_inflight[t][i_spec[t][FP][a]];
        end
      end
    end
  end

  // offers in range, and a live checkpoint's allocation mask inside its owner's in-flight mask
  always_comb begin
    pre_range_bad = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      pre_range_bad = pre_range_bad || (i_int_pre_valid[k] && int'(i_int_pre[k]) >= INT_PREGS) ||
          (i_fp_pre_valid[k] && int'(i_fp_pre[k]) >= FP_PREGS);
    end

    mask_inflight_bad = 1'b0;
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      if (i_ckpt_valid[k]) begin
        mask_inflight_bad = mask_inflight_bad ||
            (i_int_mask[k] & ~i_int_inflight[i_ckpt_owner[k]]) != '0 ||
            (i_fp_mask[k] & ~i_fp_inflight[i_ckpt_owner[k]]) != '0;
      end
    end
  end

  a_cmt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cmt_range_bad);

  a_spec_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !spec_range_bad);

  a_spec_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !spec_owned_bad);

  a_pre_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pre_range_bad);

  a_mask_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mask_inflight_bad);

endmodule
