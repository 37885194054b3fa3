module gw_flush
  import gw_pkg::*;
(
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,

  // events
  input  logic        [NUM_RESOLVE-1:0]               i_resolve_valid,
  input  resolve_t    [NUM_RESOLVE-1:0]               i_resolve,
  input  trap_req_t   [NUM_THREADS-1:0]               i_trap_req,
  input  logic        [NUM_THREADS-1:0]               i_park,

  // state read for validity and restart point
  input  logic        [NUM_CHECKPOINTS-1:0]           i_ckpt_valid,
  input  thread_t     [NUM_CHECKPOINTS-1:0]           i_ckpt_owner,
  input  seq_t        [NUM_CHECKPOINTS-1:0]           i_ckpt_seq,
  input  ftag_t       [NUM_CHECKPOINTS-1:0]           i_ckpt_ftag,
  input  logic        [NUM_THREADS-1:0]               i_rob_head_valid,
  input  seq_t        [NUM_THREADS-1:0]               i_rob_head_seq,
  input  ftag_t       [NUM_THREADS-1:0]               i_rob_head_ftag,
  input  logic        [NUM_THREADS-1:0]               i_rq_head_valid,
  input  ftag_t       [NUM_THREADS-1:0]               i_rq_head_ftag,
  input  seq_t        [NUM_THREADS-1:0]               i_seq_next,
  input  logic        [NUM_THREADS-1:0]               i_thread_empty,

  // recovery commands inside the engine
  output flush_ctl_t  [NUM_THREADS-1:0]               o_flush,
  output restore_t    [MAX_CKPT_PER_CYCLE-1:0]        o_restore,
  output logic        [NUM_THREADS-1:0]               o_flush_pend,
  output logic        [NUM_THREADS-1:0]               o_park_active,

  // ports
  output logic        [NUM_THREADS-1:0]               o_flush_valid,
  output flush_port_t [NUM_THREADS-1:0]               o_flush_port,
  output logic        [NUM_THREADS-1:0]               o_trap_valid,
  output trap_port_t  [NUM_THREADS-1:0]               o_trap,
  output logic        [NUM_THREADS-1:0]               o_parked
);

endmodule
