package gw_sched_pkg;
  import gw_pkg::*;

  localparam int DELAY_DEPTH = 3;
  localparam int DELAY_W = $clog2(DELAY_DEPTH + 1);
  localparam int MUL_DELAY = 2;
  localparam int LONG_DELAY = 3;
  localparam int NUM_BUSES = NUM_PORTS + NUM_LATE;
  localparam int NUM_CLASSES = 2 ** $bits(uop_class_e);
  localparam int CLASS_W = $bits(uop_class_e);
  localparam int SRC_ADDEND = NUM_SRCS - 1;

  typedef logic [DELAY_W-1:0] delay_t;
  typedef logic [SCHED_ENTRIES-1:0] entry_vec_t;

  typedef struct packed {
    thread_t              thread;
    rob_idx_t             rob;
    seq_t                 seq;
    uop_class_e           uop_class;
    logic [NUM_SRCS-1:0]  src_valid;
    tag_t [NUM_SRCS-1:0]  src_tag;
    logic                 dst_valid;
    tag_t                 dst_tag;
    ckpt_idx_t            ckpt;
    logic [PAYLOAD_W-1:0] payload;
  } entry_t;

  // class properties
  function automatic logic class_wakes(uop_class_e c);
    return !(c inside {CLASS_DIV, CLASS_FDIV, CLASS_STORE});
  endfunction

  function automatic delay_t class_delay(uop_class_e c);
    case (c)
      CLASS_MUL:             return delay_t'(MUL_DELAY);
      CLASS_LOAD, CLASS_FPU: return delay_t'(LONG_DELAY);
      default:               return '0;
    endcase
  endfunction

  function automatic logic class_long_unit(uop_class_e c);
    return c inside {CLASS_DIV, CLASS_FDIV};
  endfunction

  // operand rules of the decode interface
  localparam logic [NUM_CLASSES-1:0] CKPT_CLASSES = NUM_CLASSES'(1) << CLASS_BRANCH;
  localparam logic [NUM_CLASSES-1:0] ADDEND_CLASSES = (NUM_CLASSES'(1) << CLASS_FPU)
      | (NUM_CLASSES'(1) << CLASS_FDIV);
  localparam logic [NUM_CLASSES-1:0] INT_DST_CLASSES = (NUM_CLASSES'(1) << CLASS_ALU)
      | (NUM_CLASSES'(1) << CLASS_BRANCH) | (NUM_CLASSES'(1) << CLASS_MUL)
      | (NUM_CLASSES'(1) << CLASS_DIV);

  function automatic logic [NUM_PORTS-1:0] ports_of(logic [NUM_CLASSES-1:0] classes);
    logic [NUM_PORTS-1:0] ports;
    ports = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (classes[c]) ports = ports | class_ports(uop_class_e'(c));
    end
    return ports;
  endfunction

  localparam logic [NUM_PORTS-1:0] ADDEND_PORTS = ports_of(ADDEND_CLASSES);
  localparam logic [NUM_PORTS-1:0] FP_DST_PORTS = ports_of(~INT_DST_CLASSES);

  // adder tree, so the counts do not ripple through every entry
  function automatic logic [SCHED_CNT_W-1:0] count_ones(entry_vec_t v);
    logic [SCHED_ENTRIES-1:0][SCHED_CNT_W-1:0] sum;
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      sum[e] = SCHED_CNT_W'(v[e]);
    end
    for (int width = 1; width < SCHED_ENTRIES; width = width * 2) begin
      for (int e = 0; e + width < SCHED_ENTRIES; e = e + 2 * width) begin
        sum[e] = sum[e] + sum[e+width];
      end
    end
    return sum[0];
  endfunction

  function automatic logic [SCHED_IDX_W-1:0] encode(entry_vec_t one_hot);
    logic [SCHED_IDX_W-1:0] index;
    index = '0;
    for (int e = 0; e < SCHED_ENTRIES; e++) begin
      index = index | ({SCHED_IDX_W{one_hot[e]}} & SCHED_IDX_W'(e));
    end
    return index;
  endfunction

endpackage
