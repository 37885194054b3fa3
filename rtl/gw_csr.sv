module gw_csr
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    // protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output csr_cfg_t o_cfg,

    // status
    input level_t  [ NUM_THREADS-1:0]                            i_level,
    input logic    [ NUM_THREADS-1:0][   NUM_RES-1:0][OCC_W-1:0] i_occ,
    input commit_t [COMMIT_WIDTH-1:0]                            i_commit,
    input logic    [ NUM_THREADS-1:0][NUM_STALLS-1:0]            i_stall
);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_LOW = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_HIGH = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_STEP = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_INIT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPOCH = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_THRESHOLD = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_GRACE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISS_LEVEL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISS_HOLD = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISS_DELAY = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_STARVE_LIMIT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RATIO0 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_RATIO1 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_SETTLE = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_GUARD = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FIXED_LEVEL = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRIAL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h0FC;
  localparam logic [APB_ADDR_W-1:0] ADDR_THREAD_BASE = 12'h100;
  localparam int THREAD_STRIDE_W = 6;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4757_0100;

  // per-thread block word offsets
  localparam int WORD_LEVEL = 0;
  localparam int WORD_OCC = 1;
  localparam int WORD_COMMITTED = 8;
  localparam int WORD_STALL = 9;
  localparam int WORDS_USED = WORD_STALL + NUM_STALLS;

  localparam int CTRL_MODE_LSB = 0;
  localparam int CTRL_GATE_BIT = 4;
  localparam int CTRL_HOLD_BIT = 5;
  localparam int RATIO0_FIELDS = APB_DATA_W / RATIO_W;
  localparam int COMMIT_CNT_W = $clog2(COMMIT_WIDTH + 1);

  // APB phases
  logic access;
  logic write_access;
  assign access       = i_rst_n && i_psel && i_penable;
  assign write_access = access && i_pwrite;
  assign o_pready     = i_rst_n && i_psel && i_penable;

  // byte-enable merge of a write into a register image
  function automatic logic [APB_DATA_W-1:0] merge(
      logic [APB_DATA_W-1:0] old, logic [APB_DATA_W-1:0] data, logic [APB_STRB_W-1:0] strb);
    logic [APB_DATA_W-1:0] result;
    result = old;
    for (int b = 0; b < APB_STRB_W; b++) begin
      if (strb[b]) begin
        result[8*b+:8] = data[8*b+:8];
      end
    end
    return result;
  endfunction

  // configuration images
  csr_cfg_t cfg_r;
  csr_cfg_t cfg_nxt;
  assign o_cfg = cfg_r;

  logic [APB_DATA_W-1:0] ctrl_image;
  logic [APB_DATA_W-1:0] ratio0_image;
  logic [APB_DATA_W-1:0] ratio1_image;
  logic [APB_DATA_W-1:0] guard_image;
  logic [APB_DATA_W-1:0] trial_image;

  always_comb begin
    ctrl_image = '0;
    ctrl_image[CTRL_MODE_LSB+:2] = cfg_r.mode;
    ctrl_image[CTRL_GATE_BIT] = cfg_r.gate_miss_en;
    ctrl_image[CTRL_HOLD_BIT] = cfg_r.miss_hold_en;
    ratio0_image = '0;
    ratio1_image = '0;
    guard_image = '0;
    guard_image[GUARD_SHIFT_W-1:0] = cfg_r.guard_shift;
    guard_image[GUARD_SLACK_LSB+:GUARD_SLACK_W] = cfg_r.guard_slack;
    trial_image = '0;
    trial_image[PAIRS_W-1:0] = cfg_r.pairs;
    trial_image[BAR_SHIFT_LSB+:BAR_SHIFT_W] = cfg_r.bar_shift;
    for (int r = 0; r < NUM_RES; r++) begin
      if (r < RATIO0_FIELDS) begin
        ratio0_image[RATIO_W*r+:RATIO_W] = cfg_r.ratio[r];
      end else begin
        ratio1_image[RATIO_W*(r-RATIO0_FIELDS)+:RATIO_W] = cfg_r.ratio[r];
      end
    end
  end

  // address decode
  logic                  is_thread_block;
  logic [APB_ADDR_W-1:0] thread_offset;
  logic [  THREAD_W-1:0] block_thread;
  logic [APB_ADDR_W-1:0] block_word;
  logic                  block_hit;

  always_comb begin
    thread_offset = i_paddr - ADDR_THREAD_BASE;
    is_thread_block = (i_paddr >= ADDR_THREAD_BASE)
                      && (i_paddr < ADDR_THREAD_BASE + APB_ADDR_W'(NUM_THREADS << THREAD_STRIDE_W));
    block_thread = THREAD_W'(thread_offset >> THREAD_STRIDE_W);
    block_word = APB_ADDR_W'(thread_offset[THREAD_STRIDE_W-1:0] >> 2);
    block_hit       = is_thread_block && (i_paddr[1:0] == 2'b00)
                      && (block_word < APB_ADDR_W'(WORDS_USED));
  end

  logic fixed_hit;
  logic [THREAD_W-1:0] fixed_thread;
  assign fixed_hit = (i_paddr >= ADDR_FIXED_LEVEL)
                     && (i_paddr < ADDR_FIXED_LEVEL + APB_ADDR_W'(NUM_THREADS * 4))
                     && (i_paddr[1:0] == 2'b00);
  assign fixed_thread = THREAD_W'((i_paddr - ADDR_FIXED_LEVEL) >> 2);

  logic config_hit;
  always_comb begin
    case (i_paddr)
      ADDR_CTRL, ADDR_LEVEL_LOW, ADDR_LEVEL_HIGH, ADDR_LEVEL_STEP, ADDR_LEVEL_INIT, ADDR_EPOCH,
      ADDR_THRESHOLD, ADDR_GRACE, ADDR_MISS_LEVEL, ADDR_MISS_HOLD, ADDR_MISS_DELAY,
      ADDR_STARVE_LIMIT, ADDR_RATIO0, ADDR_RATIO1, ADDR_SETTLE, ADDR_GUARD, ADDR_TRIAL, ADDR_ID:
      config_hit = 1'b1;
      default: config_hit = 1'b0;
    endcase
  end

  logic mapped;
  assign mapped = config_hit || fixed_hit || block_hit;

  // configuration writes
  logic [APB_DATA_W-1:0] written;

  always_comb begin
    cfg_nxt = cfg_r;
    written = '0;
    if (write_access) begin
      case (i_paddr)
        ADDR_CTRL: begin
          written              = merge(ctrl_image, i_pwdata, i_pstrb);
          cfg_nxt.mode         = cap_mode_e'(written[CTRL_MODE_LSB+:2]);
          cfg_nxt.gate_miss_en = written[CTRL_GATE_BIT];
          cfg_nxt.miss_hold_en = written[CTRL_HOLD_BIT];
        end
        ADDR_LEVEL_LOW: begin
          written     = merge(APB_DATA_W'(cfg_r.low), i_pwdata, i_pstrb);
          cfg_nxt.low = written[LEVEL_W-1:0];
        end
        ADDR_LEVEL_HIGH: begin
          written      = merge(APB_DATA_W'(cfg_r.high), i_pwdata, i_pstrb);
          cfg_nxt.high = written[LEVEL_W-1:0];
        end
        ADDR_LEVEL_STEP: begin
          written      = merge(APB_DATA_W'(cfg_r.step), i_pwdata, i_pstrb);
          cfg_nxt.step = written[LEVEL_W-1:0];
        end
        ADDR_LEVEL_INIT: begin
          written            = merge(APB_DATA_W'(cfg_r.init_level), i_pwdata, i_pstrb);
          cfg_nxt.init_level = written[LEVEL_W-1:0];
        end
        ADDR_EPOCH:     cfg_nxt.epoch = merge(cfg_r.epoch, i_pwdata, i_pstrb);
        ADDR_THRESHOLD: cfg_nxt.threshold = merge(cfg_r.threshold, i_pwdata, i_pstrb);
        ADDR_GRACE: begin
          written       = merge(APB_DATA_W'(cfg_r.grace), i_pwdata, i_pstrb);
          cfg_nxt.grace = written[GRACE_W-1:0];
        end
        ADDR_SETTLE:    cfg_nxt.settle = merge(cfg_r.settle, i_pwdata, i_pstrb);
        ADDR_GUARD: begin
          written             = merge(guard_image, i_pwdata, i_pstrb);
          cfg_nxt.guard_shift = written[GUARD_SHIFT_W-1:0];
          cfg_nxt.guard_slack = written[GUARD_SLACK_LSB+:GUARD_SLACK_W];
        end
        ADDR_TRIAL: begin
          written           = merge(trial_image, i_pwdata, i_pstrb);
          cfg_nxt.pairs     = written[PAIRS_W-1:0];
          cfg_nxt.bar_shift = written[BAR_SHIFT_LSB+:BAR_SHIFT_W];
        end
        ADDR_MISS_LEVEL: begin
          written            = merge(APB_DATA_W'(cfg_r.miss_level), i_pwdata, i_pstrb);
          cfg_nxt.miss_level = written[LEVEL_W-1:0];
        end
        ADDR_MISS_HOLD: begin
          written           = merge(APB_DATA_W'(cfg_r.miss_hold), i_pwdata, i_pstrb);
          cfg_nxt.miss_hold = written[HOLD_W-1:0];
        end
        ADDR_MISS_DELAY: begin
          written            = merge(APB_DATA_W'(cfg_r.miss_delay), i_pwdata, i_pstrb);
          cfg_nxt.miss_delay = written[HOLD_W-1:0];
        end
        ADDR_STARVE_LIMIT: begin
          written              = merge(APB_DATA_W'(cfg_r.starve_limit), i_pwdata, i_pstrb);
          cfg_nxt.starve_limit = written[STARVE_W-1:0];
        end
        ADDR_RATIO0: begin
          written = merge(ratio0_image, i_pwdata, i_pstrb);
          for (int r = 0; r < NUM_RES; r++) begin
            if (r < RATIO0_FIELDS) begin
              cfg_nxt.ratio[r] = written[RATIO_W*r+:RATIO_W];
            end
          end
        end
        ADDR_RATIO1: begin
          written = merge(ratio1_image, i_pwdata, i_pstrb);
          for (int r = 0; r < NUM_RES; r++) begin
            if (r >= RATIO0_FIELDS) begin
              cfg_nxt.ratio[r] = written[RATIO_W*(r-RATIO0_FIELDS)+:RATIO_W];
            end
          end
        end
        default: begin
          if (fixed_hit) begin
            written = merge(APB_DATA_W'(cfg_r.fixed_level[fixed_thread]), i_pwdata, i_pstrb);
            cfg_nxt.fixed_level[fixed_thread] = written[LEVEL_W-1:0];
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  // per-thread counters
  logic [NUM_THREADS-1:0][   COUNTER_W-1:0]                committed_r;
  logic [NUM_THREADS-1:0][  NUM_STALLS-1:0][COUNTER_W-1:0] stall_count_r;
  logic [NUM_THREADS-1:0][COMMIT_CNT_W-1:0]                commit_count;

  always_comb begin
    commit_count = '0;
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      if (i_commit[c].valid) begin
        commit_count[i_commit[c].thread] += COMMIT_CNT_W'(1);
      end
    end
  end

  // a write clears, and wins over a count in the same cycle
  logic counter_write;
  assign counter_write = write_access && block_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r   <= '0;
      stall_count_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (counter_write && block_thread == THREAD_W'(t)
            && block_word == APB_ADDR_W'(WORD_COMMITTED)) begin
          committed_r[t] <= '0;
        end else begin
          committed_r[t] <= committed_r[t] + COUNTER_W'(commit_count[t]);
        end
        for (int c = 0; c < NUM_STALLS; c++) begin
          if (counter_write && block_thread == THREAD_W'(t)
              && block_word == APB_ADDR_W'(WORD_STALL + c)) begin
            stall_count_r[t][c] <= '0;
          end else if (i_stall[t][c]) begin
            stall_count_r[t][c] <= stall_count_r[t][c] + 1'b1;
          end
        end
      end
    end
  end

  // read data
  logic [APB_DATA_W-1:0] block_data;

  always_comb begin
    block_data = '0;
    if (block_word == APB_ADDR_W'(WORD_LEVEL)) begin
      block_data = APB_DATA_W'(i_level[block_thread]);
    end else if (block_word < APB_ADDR_W'(WORD_OCC + NUM_RES)) begin
      block_data = APB_DATA_W'(i_occ[block_thread][block_word-APB_ADDR_W'(WORD_OCC)]);
    end else if (block_word == APB_ADDR_W'(WORD_COMMITTED)) begin
      block_data = committed_r[block_thread];
    end else if (block_word < APB_ADDR_W'(WORDS_USED)) begin
      block_data = stall_count_r[block_thread][block_word-APB_ADDR_W'(WORD_STALL)];
    end
  end

  always_comb begin
    o_prdata = '0;
    if (access && !i_pwrite) begin
      case (i_paddr)
        ADDR_CTRL:         o_prdata = ctrl_image;
        ADDR_LEVEL_LOW:    o_prdata = APB_DATA_W'(cfg_r.low);
        ADDR_LEVEL_HIGH:   o_prdata = APB_DATA_W'(cfg_r.high);
        ADDR_LEVEL_STEP:   o_prdata = APB_DATA_W'(cfg_r.step);
        ADDR_LEVEL_INIT:   o_prdata = APB_DATA_W'(cfg_r.init_level);
        ADDR_EPOCH:        o_prdata = cfg_r.epoch;
        ADDR_THRESHOLD:    o_prdata = cfg_r.threshold;
        ADDR_GRACE:        o_prdata = APB_DATA_W'(cfg_r.grace);
        ADDR_MISS_LEVEL:   o_prdata = APB_DATA_W'(cfg_r.miss_level);
        ADDR_MISS_HOLD:    o_prdata = APB_DATA_W'(cfg_r.miss_hold);
        ADDR_MISS_DELAY:   o_prdata = APB_DATA_W'(cfg_r.miss_delay);
        ADDR_STARVE_LIMIT: o_prdata = APB_DATA_W'(cfg_r.starve_limit);
        ADDR_RATIO0:       o_prdata = ratio0_image;
        ADDR_RATIO1:       o_prdata = ratio1_image;
        ADDR_SETTLE:       o_prdata = cfg_r.settle;
        ADDR_GUARD:        o_prdata = guard_image;
        ADDR_TRIAL:        o_prdata = trial_image;
        ADDR_ID:           o_prdata = ID_VALUE;
        default: begin
          if (fixed_hit) begin
            o_prdata = APB_DATA_W'(cfg_r.fixed_level[fixed_thread]);
          end else if (block_hit) begin
            o_prdata = block_data;
          end
        end
      endcase
    end
  end

  assign o_pslverr = access && !mapped;

`ifndef SYNTHESIS
  // APB4 protocol
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && (!i_pwrite || ($stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ))));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  // zero wait states
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> o_pready);

  // error only in the access phase
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable);
`endif

endmodule
