module gw_sched_release
  import gw_pkg::*;
  import gw_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // entry contents and source state
    input entry_t     [SCHED_ENTRIES-1:0] i_entry,
    input poison_t    [SCHED_ENTRIES-1:0] i_poison,
    input entry_vec_t                     i_cancel,
    input poison_t                        i_clear_mask,

    // write, select and load status
    input entry_vec_t                                         i_write,
    input logic       [     NUM_PORTS-1:0][SCHED_ENTRIES-1:0] i_grant,
    input logic       [NUM_LOAD_PORTS-1:0]                    i_load_release_valid,
    input logic       [NUM_LOAD_PORTS-1:0][  SCHED_IDX_W-1:0] i_load_release_entry,
    input logic       [NUM_LOAD_PORTS-1:0]                    i_load_retry_valid,
    input logic       [NUM_LOAD_PORTS-1:0][  SCHED_IDX_W-1:0] i_load_retry_entry,
    input flush_ctl_t [   NUM_THREADS-1:0]                    i_flush,

    // entry state
    output entry_vec_t o_valid,
    output entry_vec_t o_waiting,
    output entry_vec_t o_release,
    output entry_vec_t o_kill
);

  function automatic logic killed(thread_t thread, seq_t seq);
    return i_flush[thread].valid && (i_flush[thread].full || seq_younger(seq, i_flush[thread].seq));
  endfunction

  entry_vec_t valid_r;
  entry_vec_t issued_r;
  entry_vec_t valid_nxt;
  entry_vec_t issued_nxt;
  entry_vec_t is_load;
  entry_vec_t kill;
  entry_vec_t selected;
  entry_vec_t release_entry;
  entry_vec_t load_done;
  entry_vec_t load_retry;

  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      is_load[e] = i_entry[e].uop_class == CLASS_LOAD;
      kill[e] = valid_r[e] && killed(i_entry[e].thread, i_entry[e].seq);
    end
  end

  // entry release, cancel and kill
  always_comb begin
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      load_done[e]  = 1'b0;
      load_retry[e] = 1'b0;
      for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
        load_done[e]  = load_done[e]
                        || (i_load_release_valid[l] && i_load_release_entry[l] == SCHED_IDX_W'(e));
        load_retry[e] = load_retry[e]
                        || (i_load_retry_valid[l] && i_load_retry_entry[l] == SCHED_IDX_W'(e));
      end
    end

    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      logic active;
      logic poison_left;
      logic stay;
      selected[e] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        selected[e] = selected[e] || i_grant[p][e];
      end
      active = issued_r[e] || selected[e];
      poison_left = |(i_poison[e] & ~i_clear_mask);
      release_entry[e] = valid_r[e] && !kill[e]
                         && (load_done[e]
                             || (active && !i_cancel[e] && !is_load[e] && !poison_left));
      stay = valid_r[e] && !kill[e] && !release_entry[e];
      valid_nxt[e] = i_write[e] || stay;
      issued_nxt[e] = !i_write[e] && stay && active && !i_cancel[e] && !load_retry[e];
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      issued_r <= '0;
    end else begin
      valid_r  <= valid_nxt;
      issued_r <= issued_nxt;
    end
  end

  assign o_valid   = valid_r;
  assign o_waiting = valid_r & ~issued_r;
  assign o_release = release_entry;
  assign o_kill    = kill;

`ifndef SYNTHESIS
  for (genvar l = 0; l < NUM_LOAD_PORTS; l++) begin : g_load_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_release_valid[l] |-> valid_r[i_load_release_entry[l]]
                                  && issued_r[i_load_release_entry[l]]
                                  && is_load[i_load_release_entry[l]])
    else $error("load release for entry %0d, not an issued load", i_load_release_entry[l]);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_retry_valid[l] |-> valid_r[i_load_retry_entry[l]]
                                && issued_r[i_load_retry_entry[l]]
                                && is_load[i_load_retry_entry[l]])
    else $error("load retry for entry %0d, not an issued load", i_load_retry_entry[l]);
  end
`endif

endmodule
