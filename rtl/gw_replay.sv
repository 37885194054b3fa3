module gw_replay
  import gw_pkg::*;
(
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,

  // loads selected this cycle
  output logic       [PHASE_W-1:0]                        o_phase,
  input  logic       [NUM_LOAD_PORTS-1:0]                 i_load_sel_valid,
  input  logic       [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] i_load_sel_entry,
  input  issue_t     [NUM_LOAD_PORTS-1:0]                 i_load_sel,

  // LSU status
  input  logic       [NUM_LOAD_PORTS-1:0]                 i_lsu_valid,
  input  lsu_status_e [NUM_LOAD_PORTS-1:0]                i_lsu_status,

  // outcome inside the engine
  output poison_t                                         o_clear_mask,
  output poison_t                                         o_cancel_mask,
  output logic       [NUM_LOAD_PORTS-1:0]                 o_load_release_valid,
  output logic       [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] o_load_release_entry,
  output logic       [NUM_LOAD_PORTS-1:0]                 o_load_retry_valid,
  output logic       [NUM_LOAD_PORTS-1:0][SCHED_IDX_W-1:0] o_load_retry_entry,
  output miss_mark_t [NUM_LOAD_PORTS-1:0]                 o_miss,

  input  flush_ctl_t [NUM_THREADS-1:0]                    i_flush,

  // announced to the execution units and the LSU
  output poison_t                                         o_spec_cancel,
  output poison_t                                         o_spec_clear
);

endmodule
