module gw_capctl_caps
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // the shared configuration also carries fields of other units
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input level_t   [NUM_THREADS-1:0] i_level,

    output level_t [NUM_THREADS-1:0]              o_level,
    output cap_t   [NUM_THREADS-1:0][NUM_RES-1:0] o_cap,
    output cap_t   [    NUM_RES-1:0]              o_miss_cap
);

  localparam int PRODUCT_W = LEVEL_W + RATIO_W;

  // caps are level times ratio in eighths, limited to the structure size and never 0
  function automatic cap_t scale(level_t level, logic [RATIO_W-1:0] ratio, cap_t size);
    logic [PRODUCT_W-1:0] product;
    logic [PRODUCT_W-1:0] scaled;
    product = PRODUCT_W'(level) * PRODUCT_W'(ratio);
    scaled  = product >> 3;
    if (scaled > PRODUCT_W'(size)) begin
      return size;
    end
    if (scaled == '0) begin
      return cap_t'(1);
    end
    return cap_t'(scaled);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_level <= {NUM_THREADS{CFG_RESET.init_level}};
      for (int r = 0; r < NUM_RES; r++) begin
        o_miss_cap[r] <= scale(CFG_RESET.miss_level, CFG_RESET.ratio[r], cap_t'(RES_SIZE[r]));
        for (int t = 0; t < NUM_THREADS; t++) begin
          o_cap[t][r] <= scale(CFG_RESET.init_level, CFG_RESET.ratio[r], cap_t'(RES_SIZE[r]));
        end
      end
    end else begin
      o_level <= i_level;
      for (int r = 0; r < NUM_RES; r++) begin
        o_miss_cap[r] <= scale(i_cfg.miss_level, i_cfg.ratio[r], cap_t'(RES_SIZE[r]));
        for (int t = 0; t < NUM_THREADS; t++) begin
          o_cap[t][r] <= scale(i_level[t], i_cfg.ratio[r], cap_t'(RES_SIZE[r]));
        end
      end
    end
  end

`ifndef SYNTHESIS
  // caps lie between 1 and the structure size
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_cap_size
    for (genvar r = 0; r < NUM_RES; r++) begin : g_res
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cap[t][r] <= cap_t'(RES_SIZE[r]) && o_cap[t][r] != '0);
    end
  end
  for (genvar r = 0; r < NUM_RES; r++) begin : g_miss_cap
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_miss_cap[r] <= cap_t'(RES_SIZE[r]) && o_miss_cap[r] != '0);
  end
`endif

endmodule
