module gw_formal_reset (
    input  logic i_clk,
    output logic o_rst_n
);

  // reset held in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign o_rst_n = started_r;

endmodule
