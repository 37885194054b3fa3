module gw_csr
  import gw_pkg::*;
(
  input  logic                                                   i_clk,
  input  logic                                                   i_rst_n,

  // APB4 slave
  input  logic                                                   i_psel,
  input  logic                                                   i_penable,
  input  logic                                                   i_pwrite,
  input  logic       [APB_ADDR_W-1:0]                            i_paddr,
  input  logic       [APB_DATA_W-1:0]                            i_pwdata,
  input  logic       [APB_STRB_W-1:0]                            i_pstrb,
  input  logic       [2:0]                                       i_pprot,
  output logic       [APB_DATA_W-1:0]                            o_prdata,
  output logic                                                   o_pready,
  output logic                                                   o_pslverr,

  output csr_cfg_t                                               o_cfg,

  // status
  input  level_t     [NUM_THREADS-1:0]                           i_level,
  input  logic       [NUM_THREADS-1:0][NUM_RES-1:0][OCC_W-1:0]   i_occ,
  input  commit_t    [COMMIT_WIDTH-1:0]                          i_commit,
  input  logic       [NUM_THREADS-1:0][NUM_STALLS-1:0]           i_stall
);

endmodule
