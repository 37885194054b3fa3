module gw_rat
  import gw_pkg::*;
(
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,

  input  r1_slot_t   [RENAME_WIDTH-1:0]              i_r1,
  output ds_slot_t   [RENAME_WIDTH-1:0]              o_ds,

  input  commit_t    [COMMIT_WIDTH-1:0]              i_commit,
  input  flush_ctl_t [NUM_THREADS-1:0]               i_flush,
  input  restore_t   [MAX_CKPT_PER_CYCLE-1:0]        i_restore,

  output logic       [NUM_THREADS-1:0][SLOT_CNT_W:0] o_ds_kill,
  output logic       [INT_PREGS-1:0]                 o_int_mapped,
  output logic       [FP_PREGS-1:0]                  o_fp_mapped
);

endmodule
