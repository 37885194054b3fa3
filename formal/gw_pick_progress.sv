module gw_pick_progress
  import gw_pkg::*;
(
    input logic i_clk,

    input logic [SCHED_ENTRIES-1:0] i_write,
    input logic [SCHED_ENTRIES-1:0] i_request,
    input logic [SCHED_ENTRIES-1:0] i_release
);

  localparam int WAIT_W = $clog2(SCHED_ENTRIES + 1);

  logic rst_n;

  gw_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  logic [SCHED_ENTRIES-1:0]                    valid_r;
  logic [SCHED_ENTRIES-1:0]                    granted_r;
  logic [SCHED_ENTRIES-1:0]                    write;
  logic [SCHED_ENTRIES-1:0]                    request;
  logic [SCHED_ENTRIES-1:0]                    grant;
  logic [SCHED_ENTRIES-1:0][SCHED_ENTRIES-1:0] older;
  logic [SCHED_ENTRIES-1:0][       WAIT_W-1:0] waited_r;

  gw_sched_age #(
      .PORTS(1)
  ) u_age (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_write      (write),
      .i_request    (request),
      .o_grant      (grant),
      .i_thread     ('0),
      .i_store      ('0),
      .i_load       ('0),
      .o_store_block(),
      .o_older      (older)
  );

  // Entries are written when free and request while valid. A granted entry has issued and does
  // not request again, as the execution units complete it, until it is released and written anew.
  assign write   = rst_n ? i_write & ~valid_r : '0;
  assign request = i_request & valid_r & ~granted_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      valid_r   <= '0;
      granted_r <= '0;
      waited_r  <= '0;
    end else begin
      valid_r   <= (valid_r & ~(i_release & granted_r)) | write;
      granted_r <= (granted_r | grant) & ~write & ~(i_release & granted_r);
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        if (request[e] && !grant[e]) waited_r[e] <= waited_r[e] + 1'b1;
        else waited_r[e] <= '0;
      end
    end
  end

  // an entry that keeps requesting waits at most one cycle for each older entry
  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        assert (int'(waited_r[e]) < SCHED_ENTRIES);
      end
    end
  end

  // Strengthening for induction: the order of valid entries is transitive, and every cycle an
  // entry has waited took one older entry out of the requesters for good.
  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < SCHED_ENTRIES; e++) begin
        for (int j = 0; j < SCHED_ENTRIES; j++) begin
          for (int k = 0; k < SCHED_ENTRIES; k++) begin
            assert (!(valid_r[e] && valid_r[j] && valid_r[k] && older[e][j] && older[j][k]) ||
                    older[e][k]);
          end
        end
        assert (waited_r[e] == '0 || (valid_r[e] && !granted_r[e] && int'(waited_r[e]) + $countones(
            older[e] & valid_r & ~granted_r
        ) < SCHED_ENTRIES));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (int'(waited_r[0]) == SCHED_ENTRIES - 1);
    end
  end

endmodule
