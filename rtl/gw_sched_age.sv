module gw_sched_age
  import gw_pkg::*;
#(
    parameter int ENTRIES = SCHED_ENTRIES,
    parameter int PORTS   = NUM_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries written this cycle, younger the higher they are
    input logic [ENTRIES-1:0] i_write,

    // pickers
    input  logic [PORTS-1:0][ENTRIES-1:0] i_request,
    output logic [PORTS-1:0][ENTRIES-1:0] o_grant,

    // older stores of the same thread
    input  thread_t [ENTRIES-1:0] i_thread,
    input  logic    [ENTRIES-1:0] i_store,
    input  logic    [ENTRIES-1:0] i_load,
    output logic    [ENTRIES-1:0] o_store_block,

    // older[i][j] is set when entry j is older than entry i
    output logic [ENTRIES-1:0][ENTRIES-1:0] o_older
);

  // one flop per pair of entries
  // The bit of pair (i, j), i < j, is set when j is older than i. The mirror
  // bit is its complement, so the order is antisymmetric by construction.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_row
    assign o_older[i][i] = 1'b0;

    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_col
      logic j_older_r;

      always_ff @(posedge i_clk) begin
        if (i_write[i] || i_write[j]) begin
          j_older_r <= !i_write[j];
        end
      end

      assign o_older[i][j] = j_older_r;
      assign o_older[j][i] = ~j_older_r;
    end
  end

  // oldest request wins
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        o_grant[p][e] = i_request[p][e] && !(|(i_request[p] & o_older[e]));
      end
    end
  end

  // store-to-load order
  logic [NUM_THREADS-1:0][ENTRIES-1:0] thread_store;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        thread_store[t][e] = i_store[e] && (i_thread[e] == thread_t'(t));
      end
    end

    for (int e = 0; e < ENTRIES; e++) begin
      o_store_block[e] = i_load[e] && |(o_older[e] & thread_store[i_thread[e]]);
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < PORTS; p++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant[p]))
    else $error("more than one grant on port %0d", p);

    // a cycle in the order would leave a request set without a winner
    assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_request[p] |-> $onehot(o_grant[p]))
    else $error("requests on port %0d without a grant", p);
  end
`endif

endmodule
