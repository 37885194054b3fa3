module gw_sched_ready
  import gw_pkg::*;
  import gw_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // entry state
    input entry_t     [SCHED_ENTRIES-1:0]                i_entry,
    input logic       [SCHED_ENTRIES-1:0][NUM_PORTS-1:0] i_port,
    input entry_vec_t                                    i_valid,
    input entry_vec_t                                    i_waiting,

    // entry write
    input entry_vec_t                                   i_write,
    input logic       [SCHED_ENTRIES-1:0][NUM_SRCS-1:0] i_write_ready,
    input poison_t    [SCHED_ENTRIES-1:0][NUM_SRCS-1:0] i_write_poison,

    // tag buses
    input logic    [NUM_BUSES-1:0] i_bus_valid,
    input tag_t    [NUM_BUSES-1:0] i_bus_tag,
    input poison_t [NUM_BUSES-1:0] i_bus_poison,
    input poison_t                 i_clear_mask,
    input poison_t                 i_cancel_mask,

    // select conditions
    input logic                                          i_div_busy,
    input logic                                          i_fdiv_busy,
    input logic       [NUM_PORTS-1:0][  DELAY_DEPTH-1:0] i_reserved,
    input entry_vec_t                                    i_store_block,
    input logic       [NUM_PORTS-1:0][SCHED_ENTRIES-1:0] i_grant,

    output logic       [    NUM_PORTS-1:0][SCHED_ENTRIES-1:0] o_request,
    output poison_t    [SCHED_ENTRIES-1:0]                    o_poison,
    output entry_vec_t                                        o_cancel,

    // assertions only
    input poison_t i_slot_live
);

  localparam int UNIT_HOLD = 2;
  localparam logic [NUM_PORTS-1:0] LOAD_PORTS = class_ports(CLASS_LOAD);

  // the addend is never woken by a bus that carries only integer tags
  function automatic logic [NUM_SRCS-1:0][NUM_BUSES-1:0] source_buses();
    logic [NUM_SRCS-1:0][NUM_BUSES-1:0] buses;
    buses = '1;
    buses[SRC_ADDEND] = {{NUM_LATE{1'b1}}, FP_DST_PORTS};
    return buses;
  endfunction

  localparam logic [NUM_SRCS-1:0][NUM_BUSES-1:0] SOURCE_BUSES = source_buses();

  logic    [SCHED_ENTRIES-1:0][NUM_SRCS-1:0] src_ready;
  poison_t [SCHED_ENTRIES-1:0]               entry_poison;
  tag_t    [SCHED_ENTRIES-1:0][NUM_SRCS-1:0] src_tag;

  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      src_tag[e] = i_entry[e].src_tag;
      src_tag[e][SRC_ADDEND].fp = 1'b1;
    end
  end

  gw_sched_wakeup #(
      .SOURCE_BUSES(SOURCE_BUSES)
  ) u_wakeup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bus_valid   (i_bus_valid),
      .i_bus_tag     (i_bus_tag),
      .i_bus_poison  (i_bus_poison),
      .i_clear_mask  (i_clear_mask),
      .i_cancel_mask (i_cancel_mask),
      .i_src_tag     (src_tag),
      .i_write       (i_write),
      .i_write_ready (i_write_ready),
      .i_write_poison(i_write_poison),
      .o_ready       (src_ready),
      .o_poison      (entry_poison),
      .o_cancel      (o_cancel)
  );

  // unit busy and issue spacing of DIV and FDIV
  logic [NUM_PORTS-1:0]                unit_busy_r;
  logic [NUM_PORTS-1:0][UNIT_HOLD-1:0] unit_recent_r;
  logic [NUM_PORTS-1:0]                unit_hold;
  logic [NUM_PORTS-1:0]                long_sel;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      unit_hold[p] = unit_busy_r[p] || |unit_recent_r[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      long_sel[p] = 1'b0;
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        long_sel[p] = long_sel[p] || (i_grant[p][e] && class_long_unit(i_entry[e].uop_class));
      end
    end
  end

  // picker requests, all from flops
  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      delay_t delay;
      logic   wakes;
      delay = class_delay(i_entry[e].uop_class);
      // the bus slot is held with or without a destination, because the completion
      // of a fixed-latency micro-op uses it too
      wakes = class_wakes(i_entry[e].uop_class);
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic bus_taken;
        logic unit_held;
        logic load_held;
        bus_taken = 1'b0;
        for (int d = 0; d < DELAY_DEPTH; d++) begin
          bus_taken = bus_taken || (wakes && int'(delay) == d && i_reserved[p][d]);
        end
        unit_held = class_long_unit(i_entry[e].uop_class) && unit_hold[p];
        // the store check is kept off the ports whose picks broadcast at select
        load_held = LOAD_PORTS[p] && i_store_block[e];
        o_request[p][e] = i_waiting[e] && i_port[e][p] && &src_ready[e] && !bus_taken
            && !unit_held && !load_held;
      end
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_busy_r   <= '0;
      unit_recent_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        unit_busy_r[p]   <= (p == PORT_MUL && i_div_busy) || (p == PORT_FP && i_fdiv_busy);
        unit_recent_r[p] <= {unit_recent_r[p][UNIT_HOLD-2:0], long_sel[p]};
      end
    end
  end

  assign o_poison = entry_poison;

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] grant_ok;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_ok[p] = $onehot0(i_grant[p]);
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        if (i_grant[p][e] && !(i_waiting[e] && &src_ready[e] && i_port[e][p])) begin
          grant_ok[p] = 1'b0;
        end
        if (i_grant[p][e] && class_long_unit(i_entry[e].uop_class) && unit_hold[p]) begin
          grant_ok[p] = 1'b0;
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) &grant_ok)
  else $error("port select not unique, not ready, not bound or unit held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(i_clear_mask & i_cancel_mask)))
  else $error("slot cleared and cancelled in one cycle");

  // every poison bit of a held entry names a slot held by a live load
  for (genvar e = 0; e < SCHED_ENTRIES; e++) begin : g_poison_check
    a_poison_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[e] |-> (entry_poison[e] & ~i_slot_live) == '0)
    else $error("entry %0d holds poison %b, live slots %b", e, entry_poison[e], i_slot_live);
  end
`endif

endmodule
