module gw_capctl
  import gw_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  input  csr_cfg_t                                     i_cfg,
  input  commit_t    [COMMIT_WIDTH-1:0]                i_commit,
  input  logic       [NUM_THREADS-1:0]                 i_park_active,

  output level_t     [NUM_THREADS-1:0]                 o_level,
  output cap_t       [NUM_THREADS-1:0][NUM_RES-1:0]    o_cap,
  output cap_t       [NUM_RES-1:0]                     o_miss_cap
);

endmodule
