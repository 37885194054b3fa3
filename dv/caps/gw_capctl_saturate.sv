module gw_capctl_saturate
  import gw_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [COUNTER_W-1:0] i_epoch,
    input  logic                 i_commit_all,
    output level_t               o_level
);

  csr_cfg_t                                 cfg;
  commit_t  [COMMIT_WIDTH-1:0]              commit;
  level_t   [ NUM_THREADS-1:0]              level;
  /* verilator lint_off UNUSEDSIGNAL */
  cap_t     [ NUM_THREADS-1:0][NUM_RES-1:0] cap;
  cap_t     [     NUM_RES-1:0]              miss_cap;
  /* verilator lint_on UNUSEDSIGNAL */

  // global mode counting from the first cycle, every improvement steps
  always_comb begin
    cfg           = CFG_RESET;
    cfg.mode      = CAP_MODE_GLOBAL;
    cfg.epoch     = i_epoch;
    cfg.settle    = '0;
    cfg.threshold = '0;
    commit        = '0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      commit[c].valid  = i_commit_all;
      commit[c].thread = '0;
    end
  end

  gw_capctl u_capctl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_commit     (commit),
      .i_park_active('0),
      .o_level      (level),
      .o_cap        (cap),
      .o_miss_cap   (miss_cap)
  );

  assign o_level = level[0];

endmodule
