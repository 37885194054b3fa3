module gw_sched_wakeup
  import gw_pkg::*;
#(
    parameter int ENTRIES = SCHED_ENTRIES,
    parameter int BUSES = NUM_PORTS + NUM_LATE,
    // buses that can carry the tag of each source
    parameter logic [NUM_SRCS-1:0][BUSES-1:0] SOURCE_BUSES = '1
) (
    input logic i_clk,
    input logic i_rst_n,

    // tag buses of this cycle, poison as broadcast
    input logic    [BUSES-1:0] i_bus_valid,
    input tag_t    [BUSES-1:0] i_bus_tag,
    input poison_t [BUSES-1:0] i_bus_poison,
    input poison_t             i_clear_mask,
    input poison_t             i_cancel_mask,

    // source tags held by the entries
    input tag_t [ENTRIES-1:0][NUM_SRCS-1:0] i_src_tag,

    // dispatch write, already corrected by the ready lookup, no poison unless ready
    input logic    [ENTRIES-1:0]               i_write,
    input logic    [ENTRIES-1:0][NUM_SRCS-1:0] i_write_ready,
    input poison_t [ENTRIES-1:0][NUM_SRCS-1:0] i_write_poison,

    output logic    [ENTRIES-1:0][NUM_SRCS-1:0] o_ready,
    output poison_t [ENTRIES-1:0]               o_poison,
    output logic    [ENTRIES-1:0]               o_cancel
);

  logic    [ENTRIES-1:0][NUM_SRCS-1:0] ready_r;
  poison_t [ENTRIES-1:0][NUM_SRCS-1:0] poison_r;
  logic    [ENTRIES-1:0][NUM_SRCS-1:0] ready_nxt;
  poison_t [ENTRIES-1:0][NUM_SRCS-1:0] poison_nxt;
  logic    [ENTRIES-1:0][NUM_SRCS-1:0] cancelled;

  // broadcasts carrying a cancelled bit wake nothing
  logic    [  BUSES-1:0]               bus_live;
  poison_t [  BUSES-1:0]               bus_kept;

  always_comb begin
    for (int b = 0; b < BUSES; b++) begin
      bus_live[b] = i_bus_valid[b] && !(|(i_bus_poison[b] & i_cancel_mask));
      bus_kept[b] = i_bus_poison[b] & ~i_clear_mask;
    end
  end

  // compare and next state
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int s = 0; s < NUM_SRCS; s++) begin
        logic    keep;
        logic    woken;
        poison_t woken_poison;

        woken        = 1'b0;
        woken_poison = '0;
        for (int b = 0; b < BUSES; b++) begin
          if (SOURCE_BUSES[s][b] && bus_live[b] && i_bus_tag[b] == i_src_tag[e][s]) begin
            woken        = 1'b1;
            woken_poison = woken_poison | bus_kept[b];
          end
        end

        cancelled[e][s] = ready_r[e][s] && |(poison_r[e][s] & i_cancel_mask);
        keep            = ready_r[e][s] && !cancelled[e][s];

        if (i_write[e]) begin
          ready_nxt[e][s]  = i_write_ready[e][s];
          poison_nxt[e][s] = i_write_poison[e][s];
        end else if (keep) begin
          ready_nxt[e][s]  = 1'b1;
          poison_nxt[e][s] = poison_r[e][s] & ~i_clear_mask;
        end else if (woken) begin
          ready_nxt[e][s]  = 1'b1;
          poison_nxt[e][s] = woken_poison;
        end else begin
          ready_nxt[e][s]  = 1'b0;
          poison_nxt[e][s] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      ready_r <= ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    poison_r <= poison_nxt;
  end

  // entry view
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      o_poison[e] = '0;
      for (int s = 0; s < NUM_SRCS; s++) begin
        o_poison[e] = o_poison[e] | poison_r[e][s];
      end
      o_cancel[e] = |cancelled[e];
    end
  end

  assign o_ready = ready_r;

`ifndef SYNTHESIS
  // a source never ends a cycle ready with a cancelled bit, nor with a cleared bit
  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    for (genvar s = 0; s < NUM_SRCS; s++) begin : g_src
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(ready_nxt[e][s] && |(poison_nxt[e][s] & i_cancel_mask)))
      else $error("entry %0d source %0d ready with a cancelled bit", e, s);

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(|(poison_nxt[e][s] & i_clear_mask)))
      else $error("entry %0d source %0d keeps a cleared bit", e, s);

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_write[e] && !i_write_ready[e][s] |-> i_write_poison[e][s] == '0)
      else $error("entry %0d source %0d written not ready with poison", e, s);
    end
  end
`endif

endmodule
