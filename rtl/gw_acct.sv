module gw_acct
  import gw_pkg::*;
(
  input  logic                                             i_clk,
  input  logic                                             i_rst_n,

  // queue heads and thread order from gw_tsel
  input  logic       [NUM_THREADS-1:0][RENAME_WIDTH-1:0]   i_head_valid,
  input  dec_uop_t   [NUM_THREADS-1:0][RENAME_WIDTH-1:0]   i_head_uop,
  input  thread_t    [NUM_THREADS-1:0]                     i_prio_order,
  input  logic       [NUM_THREADS-1:0]                     i_eligible,

  // rename group
  output logic       [NUM_THREADS-1:0][SLOT_CNT_W-1:0]     o_take,
  output r1_slot_t   [RENAME_WIDTH-1:0]                    o_r1,

  // pre-selected resources
  input  logic       [RENAME_WIDTH-1:0]                    i_int_pre_valid,
  input  preg_t      [RENAME_WIDTH-1:0]                    i_int_pre,
  input  logic       [RENAME_WIDTH-1:0]                    i_fp_pre_valid,
  input  preg_t      [RENAME_WIDTH-1:0]                    i_fp_pre,
  input  logic       [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0] i_rob_pre_valid,
  input  logic       [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0] i_rob_pre_row,

  // caps
  input  cap_t       [NUM_THREADS-1:0][NUM_RES-1:0]        i_cap,
  input  cap_t       [NUM_RES-1:0]                         i_miss_cap,
  input  csr_cfg_t                                         i_cfg,
  input  logic       [NUM_THREADS-1:0]                     i_head_missed,
  input  logic       [NUM_THREADS-1:0]                     i_park_active,

  // returns
  input  commit_t    [COMMIT_WIDTH-1:0]                    i_commit,
  input  logic       [NUM_THREADS-1:0][SCHED_CNT_W-1:0]    i_sched_release,
  input  logic       [NUM_THREADS-1:0][SCHED_CNT_W-1:0]    i_sched_kill,
  input  logic       [NUM_THREADS-1:0][SLOT_CNT_W:0]       i_ds_kill,
  input  logic                                             i_st_release_valid,
  input  thread_t                                          i_st_release_thread,
  input  logic       [STORE_RELEASE_W-1:0]                 i_st_release_count,

  // resolution and recovery
  input  logic       [NUM_RESOLVE-1:0]                     i_resolve_valid,
  input  resolve_t   [NUM_RESOLVE-1:0]                     i_resolve,
  input  flush_ctl_t [NUM_THREADS-1:0]                     i_flush,

  // checkpoint table
  output logic       [NUM_CHECKPOINTS-1:0]                 o_ckpt_valid,
  output thread_t    [NUM_CHECKPOINTS-1:0]                 o_ckpt_owner,
  output seq_t       [NUM_CHECKPOINTS-1:0]                 o_ckpt_seq,
  output ftag_t      [NUM_CHECKPOINTS-1:0]                 o_ckpt_ftag,

  // pointers and status
  output seq_t       [NUM_THREADS-1:0]                     o_seq_next,
  output logic       [NUM_THREADS-1:0][NUM_RES-1:0][OCC_W-1:0] o_occ,
  output logic       [NUM_THREADS-1:0]                     o_thread_empty,
  output logic       [NUM_THREADS-1:0]                     o_cap_fail,
  output logic       [NUM_THREADS-1:0][NUM_STALLS-1:0]     o_stall
);

endmodule
