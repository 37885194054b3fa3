module gw_rat_ckpt
  import gw_pkg::*;
#(
    parameter int WIDTH  = 1,
    parameter int WRITES = 1,
    parameter int READS  = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      [WRITES-1:0]            i_wr_en,
    input ckpt_idx_t [WRITES-1:0]            i_wr_idx,
    input logic      [WRITES-1:0][WIDTH-1:0] i_wr_data,

    input  ckpt_idx_t [READS-1:0]            i_rd_idx,
    output logic      [READS-1:0][WIDTH-1:0] o_rd_data
);

  // snapshots are only read after their branch has written them, so the
  // array needs no reset
  logic [WIDTH-1:0] snap_r[NUM_CHECKPOINTS];

  // the last write port wins
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < WRITES; p++) begin
      if (i_wr_en[p]) snap_r[i_wr_idx[p]] <= i_wr_data[p];
    end
  end

  always_comb begin
    for (int p = 0; p < READS; p++) begin
      o_rd_data[p] = snap_r[i_rd_idx[p]];
    end
  end

`ifndef SYNTHESIS
  logic write_clash;

  always_comb begin
    write_clash = 1'b0;
    for (int p = 0; p < WRITES; p++) begin
      for (int q = p + 1; q < WRITES; q++) begin
        if (i_wr_en[p] && i_wr_en[q] && i_wr_idx[p] == i_wr_idx[q]) begin
          write_clash = 1'b1;
        end
      end
    end
  end

  a_no_write_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_clash);
`endif

endmodule
