module gw_sched
  import gw_pkg::*;
(
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,

  // dispatch
  input  ds_slot_t   [RENAME_WIDTH-1:0]                   i_ds,
  input  logic       [RENAME_WIDTH-1:0][NUM_SRCS-1:0]     i_src_ready,
  input  poison_t    [RENAME_WIDTH-1:0][NUM_SRCS-1:0]     i_src_poison,

  // issue
  output logic       [NUM_PORTS-1:0]                      o_iss_valid,
  output issue_t     [NUM_PORTS-1:0]                      o_iss,
  input  logic                                            i_div_busy,
  input  logic                                            i_fdiv_busy,

  // tag buses
  output logic       [NUM_PORTS-1:0]                      o_wake_valid,
  output tag_t       [NUM_PORTS-1:0]                      o_wake_tag,
  output poison_t    [NUM_PORTS-1:0]                      o_wake_poison,
  input  logic       [NUM_LATE-1:0]                       i_late_valid,
  input  late_t      [NUM_LATE-1:0]                       i_late,

  // load replay
  input  logic       [PHASE_W-1:0]                        i_phase,
  output logic       [NUM_LOAD_PORTS-1:0]                 o_load_sel_valid,
  output logic       [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] o_load_sel_entry,
  output issue_t     [NUM_LOAD_PORTS-1:0]                 o_load_sel,
  input  poison_t                                         i_clear_mask,
  input  poison_t                                         i_cancel_mask,
  input  logic       [NUM_LOAD_PORTS-1:0]                 i_load_release_valid,
  input  logic       [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] i_load_release_entry,
  input  logic       [NUM_LOAD_PORTS-1:0]                 i_load_retry_valid,
  input  logic       [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] i_load_retry_entry,

  // recovery and accounting
  input  flush_ctl_t [NUM_THREADS-1:0]                    i_flush,
  output logic       [NUM_THREADS-1:0][SCHED_CNT_W-1:0]   o_release,
  output logic       [NUM_THREADS-1:0][SCHED_CNT_W-1:0]   o_kill
);

endmodule
