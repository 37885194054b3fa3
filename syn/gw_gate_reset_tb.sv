`timescale 1ns / 1ps

module gw_gate_reset_tb;

  parameter int NUM_THREADS = 2;

  localparam int RENAME_WIDTH = 4;
  localparam int COMMIT_WIDTH = 4;
  localparam int NUM_PORTS = 6;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 20;
  localparam int PARK_TIMEOUT = 16;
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
  logic [               NUM_PORTS-1:0] iss_valid;
  logic [            COMMIT_WIDTH-1:0] cmt_valid;
  logic [             NUM_THREADS-1:0] flush_valid;
  logic [             NUM_THREADS-1:0] trap_valid;
  logic [             NUM_THREADS-1:0] parked;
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
      .o_fetch_gate       (),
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
      .o_spec_cancel      (),
      .o_spec_clear       (),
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
      $display("  o_dec_ready %b o_iss_valid %b o_cmt_valid %b o_flush_valid %b", dec_ready,
               iss_valid, cmt_valid, flush_valid);
      $display("  o_trap_valid %b o_parked %b o_pready %b", trap_valid, parked, pready);
    end
  endtask

  logic controls_known;
  assign controls_known = !$isunknown(
      {dec_ready, iss_valid, cmt_valid, flush_valid, trap_valid, parked, pready}
  );

  task automatic check_idle(input string phase, input bit in_reset);
    check(controls_known, {phase, ": a control output is unknown"});
    check(iss_valid == '0, {phase, ": o_iss_valid asserted"});
    check(cmt_valid == '0, {phase, ": o_cmt_valid asserted"});
    check(flush_valid == '0, {phase, ": o_flush_valid asserted"});
    check(trap_valid == '0, {phase, ": o_trap_valid asserted"});
    check(parked == '0, {phase, ": o_parked asserted"});
    if (in_reset) begin
      check(dec_ready == '0, {phase, ": o_dec_ready asserted"});
      check(pready == 1'b0, {phase, ": o_pready asserted"});
    end else begin
      check(dec_ready == '1, {phase, ": o_dec_ready not asserted on every slot"});
    end
  endtask

  // outputs are sampled at the falling edge, inputs change there too
  task automatic apb_read(input logic [11:0] address, input logic [31:0] expected, input bit error);
    @(negedge clk);
    psel  = 1'b1;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    #0.1;
    check(controls_known, "APB access: a control output is unknown");
    check(pready === 1'b1, $sformatf("APB read of 0x%03h: o_pready not high", address));
    check(pslverr === error, $sformatf("APB read of 0x%03h: o_pslverr is %b", address, pslverr));
    check(prdata === expected, $sformatf(
          "APB read of 0x%03h: 0x%08h, expected 0x%08h", address, prdata, expected));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    bit flushed;
    int wait_cycles;

    rst_n   = 1'b0;
    park    = '0;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = '0;

    // reset from unknown flops
    @(posedge clk);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_idle("reset", 1'b1);
    end
    rst_n = 1'b1;

    // idle after reset
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_idle("idle", 1'b0);
    end

    // register block
    apb_read(ADDR_ID, ID_VALUE, 1'b0);
    apb_read(ADDR_LEVEL_LOW, LEVEL_LOW_RESET, 1'b0);
    apb_read(ADDR_UNMAPPED, 32'h0, 1'b1);

    // park of an idle thread
    park[0] = 1'b1;
    flushed = 1'b0;
    wait_cycles = 0;
    do begin
      @(negedge clk);
      wait_cycles++;
      check(controls_known, "park: a control output is unknown");
      check(flush_valid[NUM_THREADS-1:1] == '0, "park: flush on another thread");
      flushed |= flush_valid[0];
    end while (!parked[0] && wait_cycles < PARK_TIMEOUT);
    check(flushed, "park: no flush reported for thread 0");
    check(parked == 1, "park: thread 0 not parked");
    check(dec_ready[RENAME_WIDTH-1:0] == '0, "park: decode ready of thread 0 still high");
    park[0] = 1'b0;
    repeat (2) @(negedge clk);
    check(parked == '0, "unpark: o_parked still high");
    check(controls_known, "unpark: a control output is unknown");

    $display("gate reset: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
