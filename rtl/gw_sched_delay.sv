module gw_sched_delay
  import gw_pkg::*;
#(
    parameter  int                                DEPTH      = 3,
    localparam int                                DELAY_W    = $clog2(DEPTH + 1),
    // longest delay written on each port, so that unused stages are left out
    parameter  logic [NUM_PORTS-1:0][DELAY_W-1:0] PORT_DEPTH = {NUM_PORTS{DELAY_W'(DEPTH)}}
) (
    input logic i_clk,
    input logic i_rst_n,

    // micro-ops selected this cycle with a delayed broadcast
    input logic    [NUM_PORTS-1:0]              i_write,
    input logic    [NUM_PORTS-1:0][DELAY_W-1:0] i_write_delay,
    input logic    [NUM_PORTS-1:0]              i_write_wake,
    input tag_t    [NUM_PORTS-1:0]              i_write_tag,
    input poison_t [NUM_PORTS-1:0]              i_write_poison,
    input thread_t [NUM_PORTS-1:0]              i_write_thread,
    input seq_t    [NUM_PORTS-1:0]              i_write_seq,

    input poison_t                      i_clear_mask,
    input poison_t                      i_cancel_mask,
    input flush_ctl_t [NUM_THREADS-1:0] i_flush,

    // assertions only
    input poison_t i_slot_live,

    // broadcast of this cycle, zero when not valid
    output logic    [NUM_PORTS-1:0] o_bus_valid,
    output tag_t    [NUM_PORTS-1:0] o_bus_tag,
    output poison_t [NUM_PORTS-1:0] o_bus_poison,

    // bus of port p taken d cycles from now
    output logic [NUM_PORTS-1:0][DEPTH-1:0] o_reserved
);

  typedef struct packed {
    logic    valid;
    logic    wake;
    tag_t    tag;
    poison_t poison;
    thread_t thread;
    seq_t    seq;
  } stage_t;

  // stage d broadcasts d cycles from now
  stage_t [NUM_PORTS-1:0][DEPTH-1:0] stage_r;
  stage_t [NUM_PORTS-1:0][DEPTH-1:0] stage_nxt;

  function automatic logic killed(thread_t thread, seq_t seq);
    return i_flush[thread].valid && (i_flush[thread].full || seq_younger(seq, i_flush[thread].seq));
  endfunction

  // shift, insert, then clear and cancel every stage including the new one
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int d = 0; d < DEPTH; d++) begin
        stage_t st;

        if (d + 1 < DEPTH) begin
          st = stage_r[p][d+1];
        end else begin
          st = '0;
        end

        if (i_write[p] && int'(i_write_delay[p]) == d + 1) begin
          st.valid  = 1'b1;
          st.wake   = i_write_wake[p];
          st.tag    = i_write_tag[p];
          st.poison = i_write_poison[p];
          st.thread = i_write_thread[p];
          st.seq    = i_write_seq[p];
        end

        if (killed(st.thread, st.seq) || |(st.poison & i_cancel_mask)) begin
          st.valid = 1'b0;
        end
        st.poison = st.poison & ~i_clear_mask;

        stage_nxt[p][d] = (d < int'(PORT_DEPTH[p])) ? st : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= stage_nxt;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_bus_valid[p]  = stage_r[p][0].valid && stage_r[p][0].wake;
      o_bus_tag[p]    = o_bus_valid[p] ? stage_r[p][0].tag : '0;
      o_bus_poison[p] = o_bus_valid[p] ? stage_r[p][0].poison : '0;
      for (int d = 0; d < DEPTH; d++) begin
        o_reserved[p][d] = stage_r[p][d].valid;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write[p] |-> i_write_delay[p] != '0 && int'(i_write_delay[p]) <= int'(PORT_DEPTH[p]))
    else $error("port %0d delay line written with delay %0d", p, i_write_delay[p]);

    for (genvar d = 0; d < DEPTH; d++) begin : g_stage
      a_poison_live :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_r[p][d].valid |-> (stage_r[p][d].poison & ~i_slot_live) == '0)
      else
        $error(
            "port %0d stage %0d holds poison %b, live slots %b",
            p,
            d,
            stage_r[p][d].poison,
            i_slot_live
        );
    end

    // the reservation must have kept the target cycle free
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write[p] && int'(i_write_delay[p]) < DEPTH |-> !stage_r[p][i_write_delay[p]].valid)
    else $error("port %0d delay line written over a reserved cycle", p);
  end
`endif

endmodule
