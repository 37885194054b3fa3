module gw_rob
  import gw_pkg::*;
(
  input  logic                                                      i_clk,
  input  logic                                                      i_rst_n,

  // allocation in R1
  output logic       [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0]        o_pre_valid,
  output logic       [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0] o_pre_row,
  input  r1_slot_t   [RENAME_WIDTH-1:0]                             i_r1,
  input  seq_t       [NUM_THREADS-1:0]                              i_seq_next,

  // entry write in DS
  input  ds_slot_t   [RENAME_WIDTH-1:0]                             i_ds,

  // completion
  input  logic       [NUM_PORTS-1:0]                                i_cmp_valid,
  input  complete_t  [NUM_PORTS-1:0]                                i_cmp,
  input  logic       [NUM_LATE-1:0]                                 i_late_valid,
  input  late_t      [NUM_LATE-1:0]                                 i_late,
  input  miss_mark_t [NUM_LOAD_PORTS-1:0]                           i_miss,

  // commit
  output commit_t    [COMMIT_WIDTH-1:0]                             o_commit,
  output trap_req_t  [NUM_THREADS-1:0]                              o_trap_req,
  output logic       [NUM_THREADS-1:0]                              o_head_missed,
  output logic       [NUM_THREADS-1:0]                              o_head_valid,
  output seq_t       [NUM_THREADS-1:0]                              o_head_seq,
  output ftag_t      [NUM_THREADS-1:0]                              o_head_ftag,

  // recovery
  input  flush_ctl_t [NUM_THREADS-1:0]                              i_flush,
  input  logic       [NUM_THREADS-1:0]                              i_flush_pend
);

endmodule
