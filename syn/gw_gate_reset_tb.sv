`timescale 1ns / 1ps

module gw_gate_reset_tb;

  parameter int NUM_THREADS = 2;

  localparam int RENAME_WIDTH = 4;
  localparam int COMMIT_WIDTH = 4;
  localparam int NUM_PORTS = 6;
  localparam int NUM_SLOTS = 10;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 20;
  localparam int PARK_TIMEOUT = 16;
  localparam int RELEASE_CYCLES = 2;
  localparam real CLOCK_PERIOD = 2.604;

  localparam logic [11:0] ADDR_LEVEL_LOW = 12'h004;
  localparam logic [11:0] ADDR_UNMAPPED = 12'h080;
  localparam logic [11:0] ADDR_ID = 12'h0fc;
  localparam logic [31:0] LEVEL_LOW_RESET = 32'd8;
  localparam logic [31:0] ID_VALUE = 32'h4757_0100;

  logic                                clk;
  logic                                rst_n;
  logic [             NUM_THREADS-1:0] park;
  logic                                psel;
  logic                                penable;
  logic [                        11:0] paddr;

  logic [NUM_THREADS*RENAME_WIDTH-1:0] dec_ready;
  logic [             NUM_THREADS-1:0] fetch_gate;
  logic [             NUM_THREADS-1:0] flush_valid;
  logic [             NUM_THREADS-1:0] trap_valid;
  logic [             NUM_THREADS-1:0] parked;
  logic [               NUM_PORTS-1:0] iss_valid;
  logic [               NUM_SLOTS-1:0] spec_cancel;
  logic [               NUM_SLOTS-1:0] spec_clear;
  logic [            COMMIT_WIDTH-1:0] cmt_valid;
  logic                                pready;
  logic                                pslverr;
  logic [                        31:0] prdata;

  int                                  checks;
  int                                  errors;

  // every input other than clock, reset, park and APB is held at zero
  gw_top dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dec_valid        ('0),
      .i_dec_uop          ('0),
      .o_dec_ready        (dec_ready),
      .o_fetch_gate       (fetch_gate),
      .o_flush_valid      (flush_valid),
      .o_flush            (),
      .o_trap_valid       (trap_valid),
      .o_trap             (),
      .i_park             (park),
      .o_parked           (parked),
      .o_iss_valid        (iss_valid),
      .o_iss              (),
      .i_div_busy         (1'b0),
      .i_fdiv_busy        (1'b0),
      .o_spec_cancel      (spec_cancel),
      .o_spec_clear       (spec_clear),
      .i_cmp_valid        ('0),
      .i_cmp              ('0),
      .i_resolve_valid    ('0),
      .i_resolve          ('0),
      .i_lsu_valid        ('0),
      .i_lsu_status       ('0),
      .i_late_valid       ('0),
      .i_late             ('0),
      .o_cmt_valid        (cmt_valid),
      .o_cmt              (),
      .i_st_release_valid (1'b0),
      .i_st_release_thread('0),
      .i_st_release_count ('0),
      .i_psel             (psel),
      .i_penable          (penable),
      .i_pwrite           (1'b0),
      .i_paddr            (paddr),
      .i_pwdata           ('0),
      .i_pstrb            ('0),
      .i_pprot            ('0),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr)
  );

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at %0t: %s", $time, message);
      $display("  o_dec_ready %b o_fetch_gate %b o_flush_valid %b o_trap_valid %b o_parked %b",
               dec_ready, fetch_gate, flush_valid, trap_valid, parked);
      $display("  o_iss_valid %b o_spec_cancel %b o_spec_clear %b o_cmt_valid %b", iss_valid,
               spec_cancel, spec_clear, cmt_valid);
      $display("  o_pready %b o_pslverr %b", pready, pslverr);
    end
  endtask

  logic controls_known;
  assign controls_known = !$isunknown(
      {
        dec_ready,
        fetch_gate,
        flush_valid,
        trap_valid,
        parked,
        iss_valid,
        spec_cancel,
        spec_clear,
        cmt_valid,
        pready,
        pslverr
      }
  );

  // No micro-op enters the engine, so only reset and park move its outputs.
  // Outside access phases o_pslverr, and o_pready after reset, have no defined
  // value and are only checked to be known.
  task automatic check_engine(input string phase, input bit in_reset,
                              input logic [NUM_THREADS-1:0] parking,
                              input logic [NUM_THREADS-1:0] flushing);
    logic [NUM_THREADS-1:0] parked_allowed;

    check(controls_known, {phase, ": a control output is unknown"});

    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [RENAME_WIDTH-1:0] ready_seen;
      logic [RENAME_WIDTH-1:0] ready_expected;
      ready_seen     = dec_ready[t*RENAME_WIDTH+:RENAME_WIDTH];
      ready_expected = (in_reset || parking[t]) ? '0 : '1;
      check(ready_seen === ready_expected, $sformatf(
            "%s: o_dec_ready[%0d] %b, expected %b", phase, t, ready_seen, ready_expected));
    end
    check(fetch_gate === parking, $sformatf(
          "%s: o_fetch_gate %b, expected %b", phase, fetch_gate, parking));
    check(flush_valid === flushing, $sformatf(
          "%s: o_flush_valid %b, expected %b", phase, flush_valid, flushing));
    check(trap_valid === '0, {phase, ": o_trap_valid asserted"});

    // o_parked of a parking thread may rise in any cycle once it holds nothing
    parked_allowed = in_reset ? '0 : parking;
    check((parked & ~parked_allowed) === '0, $sformatf(
          "%s: o_parked %b, allowed %b", phase, parked, parked_allowed));

    check(iss_valid === '0, {phase, ": o_iss_valid asserted"});
    check(spec_cancel === '0, {phase, ": o_spec_cancel not zero"});
    check(spec_clear === '0, {phase, ": o_spec_clear not zero"});
    check(cmt_valid === '0, {phase, ": o_cmt_valid asserted"});
    if (in_reset) begin
      check(pready === 1'b0, {phase, ": o_pready asserted"});
    end
  endtask

  // outputs are sampled at the falling edge, inputs change there too
  task automatic apb_read(input logic [11:0] address, input logic [31:0] expected, input bit error);
    @(negedge clk);
    psel  = 1'b1;
    paddr = address;
    #0.1;
    check_engine("APB setup", 1'b0, '0, '0);

    @(negedge clk);
    penable = 1'b1;
    #0.1;
    check_engine("APB access", 1'b0, '0, '0);
    check(pready === 1'b1, $sformatf("APB read of 0x%03h: o_pready not high", address));
    check(pslverr === error, $sformatf(
          "APB read of 0x%03h: o_pslverr %b, expected %b", address, pslverr, error));
    check(prdata === expected, $sformatf(
          "APB read of 0x%03h: 0x%08h, expected 0x%08h", address, prdata, expected));

    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    #0.1;
    check_engine("APB end", 1'b0, '0, '0);
  endtask

  initial begin
    int park_cycles;

    rst_n   = 1'b0;
    park    = '0;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = '0;

    // reset from unknown flops
    @(posedge clk);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_engine("reset", 1'b1, '0, '0);
    end
    rst_n = 1'b1;

    // idle after reset
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_engine("idle", 1'b0, '0, '0);
    end

    // register block
    apb_read(ADDR_ID, ID_VALUE, 1'b0);
    apb_read(ADDR_LEVEL_LOW, LEVEL_LOW_RESET, 1'b0);
    apb_read(ADDR_UNMAPPED, 32'h0, 1'b1);

    // park of an idle thread, flushed in the first cycle after the request
    park[0] = 1'b1;
    park_cycles = 0;
    do begin
      @(negedge clk);
      park_cycles++;
      check_engine("park", 1'b0, park, (park_cycles == 1) ? park : '0);
    end while (parked[0] !== 1'b1 && park_cycles < PARK_TIMEOUT);
    check(parked[0] === 1'b1, "park: thread 0 not parked");

    // release
    park[0] = 1'b0;
    repeat (RELEASE_CYCLES) begin
      @(negedge clk);
      check_engine("release", 1'b0, '0, '0);
    end

    $display("gate reset: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
