`include "gw_cfg.svh"

// not every unit or build uses every shared constant
/* verilator lint_off UNUSEDPARAM */
package gw_pkg;

  // build sizes
  localparam int NUM_THREADS = `GW_NUM_THREADS;
  localparam int ARCH_REGS = `GW_ARCH_REGS;
  localparam int INT_PREGS = `GW_INT_PREGS;
  localparam int FP_PREGS = `GW_FP_PREGS;
  localparam int ROB_ENTRIES = `GW_ROB_ENTRIES;
  localparam int SCHED_ENTRIES = `GW_SCHED_ENTRIES;
  localparam int NUM_CHECKPOINTS = `GW_NUM_CHECKPOINTS;
  localparam int LQ_ENTRIES = `GW_LQ_ENTRIES;
  localparam int SQ_ENTRIES = `GW_SQ_ENTRIES;
  localparam int SEQ_W = `GW_SEQ_WIDTH;

  // fixed by the pipeline
  localparam int RENAME_WIDTH = 4;
  localparam int COMMIT_WIDTH = 4;
  localparam int RQ_DEPTH = 8;
  localparam int NUM_SRCS = 3;
  localparam int NUM_PORTS = 6;
  localparam int NUM_LOAD_PORTS = 2;
  localparam int SHADOW_DEPTH = 5;
  localparam int NUM_SLOTS = NUM_LOAD_PORTS * SHADOW_DEPTH;
  localparam int NUM_LATE = 2;
  localparam int NUM_RESOLVE = 2;
  localparam int MAX_SHARE_THREADS = 2;
  localparam int MAX_CKPT_PER_CYCLE = RENAME_WIDTH;
  localparam int RESTORES_PER_CYCLE = NUM_RESOLVE;
  localparam int ROB_BANKS = 4;
  localparam int ROB_ROWS = ROB_ENTRIES / ROB_BANKS;
  localparam int ROB_BANK_PRESELECT = 2;

  // port numbers
  localparam int PORT_ALU0 = 0;
  localparam int PORT_ALU1 = 1;
  localparam int PORT_MUL = 2;
  localparam int PORT_LOAD0 = 3;
  localparam int PORT_LOAD1 = 4;
  localparam int PORT_FP = 5;
  localparam int LATE_FILL = 0;
  localparam int LATE_LONG = 1;

  // payload widths seen at the ports
  localparam int FTAG_W = 16;
  localparam int PAYLOAD_W = 32;
  localparam int CAUSE_W = 6;
  localparam int TARGET_W = 64;
  localparam int STORE_RELEASE_W = 3;

  // derived widths
  localparam int THREAD_W = (NUM_THREADS > 1) ? $clog2(NUM_THREADS) : 1;
  localparam int AREG_W = $clog2(ARCH_REGS);
  localparam int PREG_MAX = (INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS;
  localparam int PREG_W = $clog2(PREG_MAX);
  localparam int TAG_W = PREG_W + 1;
  localparam int ROB_BANK_W = $clog2(ROB_BANKS);
  localparam int ROB_ROW_W = $clog2(ROB_ROWS);
  localparam int ROB_IDX_W = ROB_ROW_W + ROB_BANK_W;
  localparam int SCHED_IDX_W = $clog2(SCHED_ENTRIES);
  localparam int CKPT_IDX_W = $clog2(NUM_CHECKPOINTS);
  localparam int RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int SLOT_CNT_W = $clog2(RENAME_WIDTH + 1);
  localparam int SLOT_IDX_W = $clog2(RENAME_WIDTH);
  localparam int PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int PHASE_W = $clog2(SHADOW_DEPTH);
  // level fields stay 9 bits wide in the small build, so the register map is the same
  localparam int LEVEL_W = ($clog2(INT_PREGS + 1) > 9) ? $clog2(INT_PREGS + 1) : 9;
  localparam int CAP_W = LEVEL_W;
  localparam int OCC_W = LEVEL_W;
  localparam int SCHED_CNT_W = $clog2(SCHED_ENTRIES + 1);
  localparam int ROB_CNT_W = $clog2(ROB_ENTRIES + 1);
  localparam int CKPT_CNT_W = $clog2(NUM_CHECKPOINTS + 1);

  // integer physical register 0 is the hard-wired zero
  localparam int ZERO_PREG = 0;

  // register block
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int COUNTER_W = 32;
  localparam int RATIO_W = 8;
  localparam int GRACE_W = 8;
  localparam int GUARD_SHIFT_W = 5;
  localparam int GUARD_SLACK_W = 16;
  localparam int GUARD_SLACK_LSB = 16;
  localparam int PAIRS_W = 4;
  localparam int BAR_SHIFT_W = 5;
  localparam int BAR_SHIFT_LSB = 8;
  localparam int HOLD_W = 16;
  localparam int STARVE_W = 8;

  // shared structures under a cap
  typedef enum logic [2:0] {
    RES_INT   = 3'd0,
    RES_FP    = 3'd1,
    RES_ROB   = 3'd2,
    RES_SCHED = 3'd3,
    RES_LQ    = 3'd4,
    RES_SQ    = 3'd5,
    RES_CKPT  = 3'd6
  } res_e;
  localparam int NUM_RES = 7;

  localparam int RES_SIZE[NUM_RES] = '{
      INT_PREGS - 1 - NUM_THREADS * (ARCH_REGS - 1),
      FP_PREGS - NUM_THREADS * ARCH_REGS,
      ROB_ENTRIES,
      SCHED_ENTRIES,
      LQ_ENTRIES,
      SQ_ENTRIES,
      NUM_CHECKPOINTS
  };

  typedef enum logic [2:0] {
    CLASS_ALU    = 3'd0,
    CLASS_BRANCH = 3'd1,
    CLASS_MUL    = 3'd2,
    CLASS_DIV    = 3'd3,
    CLASS_LOAD   = 3'd4,
    CLASS_STORE  = 3'd5,
    CLASS_FPU    = 3'd6,
    CLASS_FDIV   = 3'd7
  } uop_class_e;

  typedef enum logic [1:0] {
    FLUSH_MISPREDICT = 2'd0,
    FLUSH_TRAP       = 2'd1,
    FLUSH_PARK       = 2'd2
  } flush_kind_e;

  typedef enum logic [1:0] {
    LSU_HIT      = 2'd0,
    LSU_MISS     = 2'd1,
    LSU_CONFLICT = 2'd2
  } lsu_status_e;

  typedef enum logic [1:0] {
    CAP_MODE_FIXED  = 2'd0,
    CAP_MODE_GLOBAL = 2'd1,
    CAP_MODE_THREAD = 2'd2
  } cap_mode_e;

  // cap controller climber
  localparam int REFUSALS_MAX = 2 * NUM_THREADS;
  localparam int REFUSALS_W = $clog2(REFUSALS_MAX + 1);
  localparam int RUN_W = $clog2(NUM_THREADS + 1);

  typedef enum logic {
    DIR_DOWN = 1'b0,
    DIR_UP   = 1'b1
  } cap_dir_e;

  typedef enum logic {
    CAP_EPOCH_REF   = 1'b0,
    CAP_EPOCH_TRIAL = 1'b1
  } cap_epoch_e;

  typedef enum logic {
    CAP_PHASE_THREAD = 1'b0,
    CAP_PHASE_JOINT  = 1'b1
  } cap_phase_e;

  typedef enum logic [1:0] {
    CAP_TRIAL_THREAD = 2'd0,
    CAP_TRIAL_JOINT  = 2'd1,
    CAP_TRIAL_FAR    = 2'd2
  } cap_trial_e;

  typedef enum logic [1:0] {
    CAP_FAR_DOWN = 2'd0,
    CAP_FAR_UP   = 2'd1,
    CAP_FAR_NONE = 2'd2
  } cap_far_e;

  // stall causes counted per thread
  typedef enum logic [1:0] {
    STALL_CAP  = 2'd0,
    STALL_POOL = 2'd1,
    STALL_CKPT = 2'd2,
    STALL_SLOT = 2'd3
  } stall_e;
  localparam int NUM_STALLS = 4;

  typedef logic [THREAD_W-1:0] thread_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [ROB_IDX_W-1:0] rob_idx_t;
  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [AREG_W-1:0] areg_t;
  typedef logic [CKPT_IDX_W-1:0] ckpt_idx_t;
  typedef logic [FTAG_W-1:0] ftag_t;
  typedef logic [NUM_SLOTS-1:0] poison_t;
  typedef logic [CAP_W-1:0] cap_t;
  typedef logic [LEVEL_W-1:0] level_t;

  // physical register tag: file bit above the register number
  typedef struct packed {
    logic  fp;
    preg_t preg;
  } tag_t;

  typedef struct packed {
    logic  valid;
    logic  fp;
    areg_t areg;
  } aref_t;

  // micro-op as decode delivers it
  typedef struct packed {
    ftag_t                ftag;
    uop_class_e           uop_class;
    aref_t [NUM_SRCS-1:0] src;
    aref_t                dst;
    logic                 ckpt;
    logic                 exc;
    logic [CAUSE_W-1:0]   cause;
    logic [PAYLOAD_W-1:0] payload;
  } dec_uop_t;

  // issue bundle leaving the engine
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
    poison_t              poison;
    logic [PAYLOAD_W-1:0] payload;
  } issue_t;

  typedef struct packed {
    thread_t            thread;
    rob_idx_t           rob;
    seq_t               seq;
    logic               exc;
    logic [CAUSE_W-1:0] cause;
  } complete_t;

  typedef struct packed {
    thread_t             thread;
    rob_idx_t            rob;
    seq_t                seq;
    ckpt_idx_t           ckpt;
    logic                mispredict;
    logic [TARGET_W-1:0] target;
  } resolve_t;

  // late bus: wakeup with completion (fills, DIV and FDIV)
  typedef struct packed {
    thread_t            thread;
    rob_idx_t           rob;
    seq_t               seq;
    logic               exc;
    logic [CAUSE_W-1:0] cause;
    logic               tag_valid;
    tag_t               tag;
  } late_t;

  typedef struct packed {
    thread_t  thread;
    rob_idx_t rob;
    seq_t     seq;
    ftag_t    ftag;
    logic     dst_valid;
    logic     dst_fp;
    areg_t    dst_areg;
    preg_t    dst_preg;
    logic     is_load;
    logic     is_store;
  } commit_port_t;

  typedef struct packed {
    flush_kind_e         kind;
    seq_t                seq;
    ftag_t               ftag;
    logic                redirect;
    logic [TARGET_W-1:0] target;
  } flush_port_t;

  typedef struct packed {
    ftag_t              ftag;
    logic [CAUSE_W-1:0] cause;
  } trap_port_t;

  // ---------------------------------------------------------------------------
  // internal bundles

  // one slot of the rename group at the end of R1
  typedef struct packed {
    logic                  valid;
    thread_t               thread;
    logic                  second;
    seq_t                  seq;
    dec_uop_t              uop;
    logic                  int_dst;
    logic                  fp_dst;
    logic                  is_load;
    logic                  is_store;
    logic                  needs_sched;
    logic                  takes_ckpt;
    ckpt_idx_t             ckpt;
    preg_t                 preg;
    // entry of the file's pre-selection that preg came from
    logic [SLOT_IDX_W-1:0] offer;
    rob_idx_t              rob;
  } r1_slot_t;

  // one slot entering dispatch
  typedef struct packed {
    logic                 valid;
    thread_t              thread;
    seq_t                 seq;
    rob_idx_t             rob;
    ftag_t                ftag;
    uop_class_e           uop_class;
    logic [NUM_SRCS-1:0]  src_valid;
    tag_t [NUM_SRCS-1:0]  src_tag;
    logic                 dst_valid;
    areg_t                dst_areg;
    tag_t                 dst_tag;
    preg_t                old_preg;
    logic                 is_load;
    logic                 is_store;
    logic                 needs_sched;
    logic                 takes_ckpt;
    ckpt_idx_t            ckpt;
    logic                 exc;
    logic [CAUSE_W-1:0]   cause;
    logic [PAYLOAD_W-1:0] payload;
  } ds_slot_t;

  // one slot of the apply stage of commit
  typedef struct packed {
    logic     valid;
    thread_t  thread;
    seq_t     seq;
    rob_idx_t rob;
    ftag_t    ftag;
    logic     dst_valid;
    logic     dst_fp;
    areg_t    dst_areg;
    preg_t    dst_preg;
    preg_t    old_preg;
    logic     is_load;
    logic     is_store;
  } commit_t;

  // per-thread recovery command, valid in the flush cycle
  typedef struct packed {
    logic      valid;
    logic      full;
    seq_t      seq;
    ckpt_idx_t ckpt;
  } flush_ctl_t;

  // checkpoint snapshot read port for a mispredict restore
  typedef struct packed {
    logic      valid;
    thread_t   thread;
    ckpt_idx_t ckpt;
  } restore_t;

  // trap candidate raised by the commit decide stage
  typedef struct packed {
    logic               valid;
    seq_t               seq;
    ftag_t              ftag;
    logic [CAUSE_W-1:0] cause;
  } trap_req_t;

  // missed-load report from replay to the reorder buffer
  typedef struct packed {
    logic     valid;
    thread_t  thread;
    rob_idx_t rob;
    seq_t     seq;
  } miss_mark_t;

  // register block configuration
  typedef struct packed {
    cap_mode_e                           mode;
    logic                                gate_miss_en;
    logic                                miss_hold_en;
    level_t                              low;
    level_t                              high;
    level_t                              step;
    level_t                              init_level;
    logic [COUNTER_W-1:0]                epoch;
    logic [COUNTER_W-1:0]                threshold;
    logic [GRACE_W-1:0]                  grace;
    logic [COUNTER_W-1:0]                settle;
    logic [GUARD_SHIFT_W-1:0]            guard_shift;
    logic [GUARD_SLACK_W-1:0]            guard_slack;
    logic [PAIRS_W-1:0]                  pairs;
    logic [BAR_SHIFT_W-1:0]              bar_shift;
    logic [NUM_RES-1:0][RATIO_W-1:0]     ratio;
    level_t                              miss_level;
    logic [HOLD_W-1:0]                   miss_hold;
    logic [HOLD_W-1:0]                   miss_delay;
    logic [STARVE_W-1:0]                 starve_limit;
    logic [NUM_THREADS-1:0][LEVEL_W-1:0] fixed_level;
  } csr_cfg_t;


  // register block reset values
  localparam csr_cfg_t CFG_RESET = '{
      mode: CAP_MODE_THREAD,
      gate_miss_en: 1'b1,
      miss_hold_en: 1'b1,
      low: level_t'(8),
      high: level_t'(128),
      step: level_t'(8),
      init_level: level_t'(40),
      epoch: COUNTER_W'(4096),
      threshold: COUNTER_W'(300),
      grace: GRACE_W'(5),
      settle: COUNTER_W'(1024),
      guard_shift: GUARD_SHIFT_W'(3),
      guard_slack: GUARD_SLACK_W'(384),
      pairs: PAIRS_W'(2),
      bar_shift: BAR_SHIFT_W'(6),
      ratio: {
        RATIO_W'(1), RATIO_W'(3), RATIO_W'(4), RATIO_W'(4), RATIO_W'(12), RATIO_W'(4), RATIO_W'(8)
      },
      miss_level: level_t'(8),
      miss_hold: HOLD_W'(64),
      miss_delay: HOLD_W'(48),
      starve_limit: STARVE_W'(16),
      fixed_level: {NUM_THREADS{level_t'(40)}}
  };

  // ---------------------------------------------------------------------------
  // helpers

  // a is younger than b within one thread's live window
  function automatic logic seq_younger(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  function automatic cap_dir_e flip_dir(cap_dir_e dir);
    return (dir == DIR_UP) ? DIR_DOWN : DIR_UP;
  endfunction

  function automatic logic class_is_load(uop_class_e c);
    return c == CLASS_LOAD;
  endfunction

  function automatic logic class_is_store(uop_class_e c);
    return c == CLASS_STORE;
  endfunction

  // legal ports of a class
  function automatic logic [NUM_PORTS-1:0] class_ports(uop_class_e c);
    case (c)
      CLASS_ALU:    return NUM_PORTS'(6'b000111);
      CLASS_BRANCH: return NUM_PORTS'(6'b000011);
      CLASS_MUL:    return NUM_PORTS'(6'b000100);
      CLASS_DIV:    return NUM_PORTS'(6'b000100);
      CLASS_LOAD:   return NUM_PORTS'(6'b011000);
      CLASS_STORE:  return NUM_PORTS'(6'b010000);
      default:      return NUM_PORTS'(6'b100000);
    endcase
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
