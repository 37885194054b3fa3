module gw_freelist
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pre-selected registers for R1
    output logic  [RENAME_WIDTH-1:0] o_int_pre_valid,
    output preg_t [RENAME_WIDTH-1:0] o_int_pre,
    output logic  [RENAME_WIDTH-1:0] o_fp_pre_valid,
    output preg_t [RENAME_WIDTH-1:0] o_fp_pre,

    // allocation, commit and recovery
    input r1_slot_t   [   RENAME_WIDTH-1:0] i_r1,
    input commit_t    [   COMMIT_WIDTH-1:0] i_commit,
    input flush_ctl_t [    NUM_THREADS-1:0] i_flush,
    input logic       [NUM_CHECKPOINTS-1:0] i_ckpt_valid,
    input thread_t    [NUM_CHECKPOINTS-1:0] i_ckpt_owner,

    // committed mappings from gw_rat, for the ownership invariant
    input logic [INT_PREGS-1:0] i_int_mapped,
    input logic [ FP_PREGS-1:0] i_fp_mapped,

    output logic [INT_PREGS-1:0] o_int_free,
    output logic [ FP_PREGS-1:0] o_fp_free
);

  // integer register 0 stays mapped to x0 of every thread
  gw_freelist_file #(
      .NUM_REGS  (INT_PREGS),
      .FP        (1'b0),
      .FIRST_FREE(1 + NUM_THREADS * (ARCH_REGS - 1))
  ) u_int (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_pre_valid (o_int_pre_valid),
      .o_pre       (o_int_pre),
      .i_r1        (i_r1),
      .i_commit    (i_commit),
      .i_flush     (i_flush),
      .i_ckpt_valid(i_ckpt_valid),
      .i_ckpt_owner(i_ckpt_owner),
      .i_mapped    (i_int_mapped),
      .o_free      (o_int_free)
  );

  gw_freelist_file #(
      .NUM_REGS  (FP_PREGS),
      .FP        (1'b1),
      .FIRST_FREE(NUM_THREADS * ARCH_REGS)
  ) u_fp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_pre_valid (o_fp_pre_valid),
      .o_pre       (o_fp_pre),
      .i_r1        (i_r1),
      .i_commit    (i_commit),
      .i_flush     (i_flush),
      .i_ckpt_valid(i_ckpt_valid),
      .i_ckpt_owner(i_ckpt_owner),
      .i_mapped    (i_fp_mapped),
      .o_free      (o_fp_free)
  );

endmodule
