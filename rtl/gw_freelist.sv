module gw_freelist
  import gw_pkg::*;
(
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,

  // pre-selected registers for R1
  output logic       [RENAME_WIDTH-1:0]              o_int_pre_valid,
  output preg_t      [RENAME_WIDTH-1:0]              o_int_pre,
  output logic       [RENAME_WIDTH-1:0]              o_fp_pre_valid,
  output preg_t      [RENAME_WIDTH-1:0]              o_fp_pre,

  // allocation, commit and recovery
  input  r1_slot_t   [RENAME_WIDTH-1:0]              i_r1,
  input  commit_t    [COMMIT_WIDTH-1:0]              i_commit,
  input  flush_ctl_t [NUM_THREADS-1:0]               i_flush,
  input  logic       [NUM_CHECKPOINTS-1:0]           i_ckpt_valid,
  input  thread_t    [NUM_CHECKPOINTS-1:0]           i_ckpt_owner,

  // committed mappings from gw_rat, for the ownership invariant
  input  logic       [INT_PREGS-1:0]                 i_int_mapped,
  input  logic       [FP_PREGS-1:0]                  i_fp_mapped,

  output logic       [INT_PREGS-1:0]                 o_int_free,
  output logic       [FP_PREGS-1:0]                  o_fp_free
);

endmodule
