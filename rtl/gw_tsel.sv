module gw_tsel
  import gw_pkg::*;
(
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,

  // decode lanes
  input  logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0]   i_dec_valid,
  input  dec_uop_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0]   i_dec_uop,
  output logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0]   o_dec_ready,

  // registered queue heads for R1
  output logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0]   o_head_valid,
  output dec_uop_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0]   o_head_uop,
  output thread_t  [NUM_THREADS-1:0]                     o_prio_order,
  output logic     [NUM_THREADS-1:0]                     o_eligible,

  // R1 outcome
  input  logic     [NUM_THREADS-1:0][SLOT_CNT_W-1:0]     i_take,
  input  logic     [NUM_THREADS-1:0]                     i_cap_fail,

  // priority and gating inputs
  input  logic     [NUM_THREADS-1:0][SCHED_CNT_W-1:0]    i_sched_occ,
  input  logic     [NUM_THREADS-1:0]                     i_head_missed,
  input  csr_cfg_t                                       i_cfg,

  // recovery and park
  input  flush_ctl_t [NUM_THREADS-1:0]                   i_flush,
  input  logic     [NUM_THREADS-1:0]                     i_flush_pend,
  input  logic     [NUM_THREADS-1:0]                     i_park,
  input  logic     [NUM_THREADS-1:0]                     i_park_active,

  output logic     [NUM_THREADS-1:0]                     o_fetch_gate
);

endmodule
