module gw_top
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // decode lanes
    input  logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] i_dec_valid,
    input  dec_uop_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0] i_dec_uop,
    output logic     [NUM_THREADS-1:0][RENAME_WIDTH-1:0] o_dec_ready,
    output logic     [NUM_THREADS-1:0]                   o_fetch_gate,

    // recovery
    output logic        [NUM_THREADS-1:0] o_flush_valid,
    output flush_port_t [NUM_THREADS-1:0] o_flush,
    output logic        [NUM_THREADS-1:0] o_trap_valid,
    output trap_port_t  [NUM_THREADS-1:0] o_trap,
    input  logic        [NUM_THREADS-1:0] i_park,
    output logic        [NUM_THREADS-1:0] o_parked,

    // issue
    output logic    [NUM_PORTS-1:0] o_iss_valid,
    output issue_t  [NUM_PORTS-1:0] o_iss,
    input  logic                    i_div_busy,
    input  logic                    i_fdiv_busy,
    output poison_t                 o_spec_cancel,
    output poison_t                 o_spec_clear,

    // results
    input logic        [     NUM_PORTS-1:0] i_cmp_valid,
    input complete_t   [     NUM_PORTS-1:0] i_cmp,
    input logic        [   NUM_RESOLVE-1:0] i_resolve_valid,
    input resolve_t    [   NUM_RESOLVE-1:0] i_resolve,
    input logic        [NUM_LOAD_PORTS-1:0] i_lsu_valid,
    input lsu_status_e [NUM_LOAD_PORTS-1:0] i_lsu_status,
    input logic        [      NUM_LATE-1:0] i_late_valid,
    input late_t       [      NUM_LATE-1:0] i_late,

    // commit
    output logic         [   COMMIT_WIDTH-1:0] o_cmt_valid,
    output commit_port_t [   COMMIT_WIDTH-1:0] o_cmt,
    input  logic                               i_st_release_valid,
    input  thread_t                            i_st_release_thread,
    input  logic         [STORE_RELEASE_W-1:0] i_st_release_count,

    // register block
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr
);

  // thread selection to R1
  logic       [       NUM_THREADS-1:0][      RENAME_WIDTH-1:0]                head_valid;
  dec_uop_t   [       NUM_THREADS-1:0][      RENAME_WIDTH-1:0]                head_uop;
  thread_t    [       NUM_THREADS-1:0]                                        prio_order;
  logic       [       NUM_THREADS-1:0]                                        eligible;
  logic       [       NUM_THREADS-1:0][        SLOT_CNT_W-1:0]                take;
  logic       [       NUM_THREADS-1:0]                                        cap_fail;
  logic       [       NUM_THREADS-1:0]                                        rq_head_valid;
  ftag_t      [       NUM_THREADS-1:0]                                        rq_head_ftag;

  // rename pipeline
  r1_slot_t   [      RENAME_WIDTH-1:0]                                        r1_slot;
  ds_slot_t   [      RENAME_WIDTH-1:0]                                        ds_slot;
  logic       [       NUM_THREADS-1:0][          SLOT_CNT_W:0]                ds_kill;

  // pre-selected resources
  logic       [      RENAME_WIDTH-1:0]                                        int_pre_valid;
  preg_t      [      RENAME_WIDTH-1:0]                                        int_pre;
  logic       [      RENAME_WIDTH-1:0]                                        fp_pre_valid;
  preg_t      [      RENAME_WIDTH-1:0]                                        fp_pre;
  logic       [         ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0]                rob_pre_valid;
  logic       [         ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0] rob_pre_row;
  logic       [         INT_PREGS-1:0]                                        int_mapped;
  logic       [          FP_PREGS-1:0]                                        fp_mapped;
  // free vectors are observed by the testbench and the poison assertions only
  logic       [         INT_PREGS-1:0]                                        int_free;
  logic       [          FP_PREGS-1:0]                                        fp_free;

  // accounting and caps
  cap_t       [       NUM_THREADS-1:0][           NUM_RES-1:0]                cap;
  cap_t       [           NUM_RES-1:0]                                        miss_cap;
  level_t     [       NUM_THREADS-1:0]                                        level;
  logic       [       NUM_THREADS-1:0][           NUM_RES-1:0][    OCC_W-1:0] occ;
  logic       [       NUM_THREADS-1:0][       SCHED_CNT_W-1:0]                sched_occ;
  logic       [       NUM_THREADS-1:0][        NUM_STALLS-1:0]                stall;
  logic       [       NUM_THREADS-1:0]                                        thread_empty;
  seq_t       [       NUM_THREADS-1:0]                                        seq_next;
  csr_cfg_t                                                                   cfg;

  // checkpoint table
  logic       [   NUM_CHECKPOINTS-1:0]                                        ckpt_valid;
  thread_t    [   NUM_CHECKPOINTS-1:0]                                        ckpt_owner;
  seq_t       [   NUM_CHECKPOINTS-1:0]                                        ckpt_seq;
  ftag_t      [   NUM_CHECKPOINTS-1:0]                                        ckpt_ftag;

  // window
  commit_t    [      COMMIT_WIDTH-1:0]                                        commit;
  trap_req_t  [       NUM_THREADS-1:0]                                        trap_req;
  logic       [       NUM_THREADS-1:0]                                        head_missed;
  logic       [       NUM_THREADS-1:0]                                        rob_head_valid;
  seq_t       [       NUM_THREADS-1:0]                                        rob_head_seq;
  ftag_t      [       NUM_THREADS-1:0]                                        rob_head_ftag;

  // recovery
  flush_ctl_t [       NUM_THREADS-1:0]                                        flush;
  restore_t   [RESTORES_PER_CYCLE-1:0]                                        restore;
  logic       [       NUM_THREADS-1:0]                                        flush_pend;
  logic       [       NUM_THREADS-1:0]                                        park_active;

  // schedule and replay
  logic       [      RENAME_WIDTH-1:0][          NUM_SRCS-1:0]                src_ready;
  poison_t    [      RENAME_WIDTH-1:0][          NUM_SRCS-1:0]                src_poison;
  logic       [         NUM_PORTS-1:0]                                        wake_valid;
  tag_t       [         NUM_PORTS-1:0]                                        wake_tag;
  poison_t    [         NUM_PORTS-1:0]                                        wake_poison;
  logic       [           PHASE_W-1:0]                                        shadow_phase;
  logic       [    NUM_LOAD_PORTS-1:0]                                        load_sel_valid;
  logic       [    NUM_LOAD_PORTS-1:0][       SCHED_IDX_W-1:0]                load_sel_entry;
  issue_t     [    NUM_LOAD_PORTS-1:0]                                        load_sel;
  poison_t                                                                    clear_mask;
  poison_t                                                                    cancel_mask;
  poison_t                                                                    slot_live;
  logic       [    NUM_LOAD_PORTS-1:0]                                        load_release_valid;
  logic       [    NUM_LOAD_PORTS-1:0][       SCHED_IDX_W-1:0]                load_release_entry;
  logic       [    NUM_LOAD_PORTS-1:0]                                        load_retry_valid;
  logic       [    NUM_LOAD_PORTS-1:0][       SCHED_IDX_W-1:0]                load_retry_entry;
  miss_mark_t [    NUM_LOAD_PORTS-1:0]                                        miss_mark;
  logic       [       NUM_THREADS-1:0][       SCHED_CNT_W-1:0]                sched_release;
  logic       [       NUM_THREADS-1:0][       SCHED_CNT_W-1:0]                sched_kill;

  // field views shared with the ports
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rq_head_valid[t] = head_valid[t][0];
      rq_head_ftag[t]  = head_uop[t][0].ftag;
      sched_occ[t]     = SCHED_CNT_W'(occ[t][RES_SCHED]);
    end
    // only the commit port is gated with reset, because every unit that reads commit is in
    // reset itself in that cycle
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      o_cmt_valid[c]     = commit[c].valid && i_rst_n;
      o_cmt[c].thread    = commit[c].thread;
      o_cmt[c].rob       = commit[c].rob;
      o_cmt[c].seq       = commit[c].seq;
      o_cmt[c].ftag      = commit[c].ftag;
      o_cmt[c].dst_valid = commit[c].dst_valid;
      o_cmt[c].dst_fp    = commit[c].dst_fp;
      o_cmt[c].dst_areg  = commit[c].dst_areg;
      o_cmt[c].dst_preg  = commit[c].dst_preg;
      o_cmt[c].is_load   = commit[c].is_load;
      o_cmt[c].is_store  = commit[c].is_store;
    end
  end

  gw_tsel u_tsel (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dec_valid  (i_dec_valid),
      .i_dec_uop    (i_dec_uop),
      .o_dec_ready  (o_dec_ready),
      .o_head_valid (head_valid),
      .o_head_uop   (head_uop),
      .o_prio_order (prio_order),
      .o_eligible   (eligible),
      .i_take       (take),
      .i_cap_fail   (cap_fail),
      .i_sched_occ  (sched_occ),
      .i_head_missed(head_missed),
      .i_cfg        (cfg),
      .i_flush      (flush),
      .i_flush_pend (flush_pend),
      .i_park       (i_park),
      .i_park_active(park_active),
      .o_fetch_gate (o_fetch_gate)
  );

  gw_acct u_acct (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_head_valid       (head_valid),
      .i_head_uop         (head_uop),
      .i_prio_order       (prio_order),
      .i_eligible         (eligible),
      .o_take             (take),
      .o_r1               (r1_slot),
      .i_int_pre_valid    (int_pre_valid),
      .i_int_pre          (int_pre),
      .i_fp_pre_valid     (fp_pre_valid),
      .i_fp_pre           (fp_pre),
      .i_rob_pre_valid    (rob_pre_valid),
      .i_rob_pre_row      (rob_pre_row),
      .i_cap              (cap),
      .i_miss_cap         (miss_cap),
      .i_cfg              (cfg),
      .i_head_missed      (head_missed),
      .i_park_active      (park_active),
      .i_commit           (commit),
      .i_sched_release    (sched_release),
      .i_sched_kill       (sched_kill),
      .i_ds_kill          (ds_kill),
      .i_st_release_valid (i_st_release_valid),
      .i_st_release_thread(i_st_release_thread),
      .i_st_release_count (i_st_release_count),
      .i_resolve_valid    (i_resolve_valid),
      .i_resolve          (i_resolve),
      .i_flush            (flush),
      .o_ckpt_valid       (ckpt_valid),
      .o_ckpt_owner       (ckpt_owner),
      .o_ckpt_seq         (ckpt_seq),
      .o_ckpt_ftag        (ckpt_ftag),
      .o_seq_next         (seq_next),
      .o_occ              (occ),
      .o_thread_empty     (thread_empty),
      .o_cap_fail         (cap_fail),
      .o_stall            (stall)
  );

  gw_freelist u_freelist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_int_pre_valid(int_pre_valid),
      .o_int_pre      (int_pre),
      .o_fp_pre_valid (fp_pre_valid),
      .o_fp_pre       (fp_pre),
      .i_r1           (r1_slot),
      .i_commit       (commit),
      .i_flush        (flush),
      .i_ckpt_valid   (ckpt_valid),
      .i_ckpt_owner   (ckpt_owner),
      .i_int_mapped   (int_mapped),
      .i_fp_mapped    (fp_mapped),
      .o_int_free     (int_free),
      .o_fp_free      (fp_free)
  );

  gw_rat u_rat (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_r1        (r1_slot),
      .o_ds        (ds_slot),
      .i_commit    (commit),
      .i_flush     (flush),
      .i_restore   (restore),
      .o_ds_kill   (ds_kill),
      .o_int_mapped(int_mapped),
      .o_fp_mapped (fp_mapped)
  );

  gw_rob u_rob (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_pre_valid  (rob_pre_valid),
      .o_pre_row    (rob_pre_row),
      .i_r1         (r1_slot),
      .i_seq_next   (seq_next),
      .i_ds         (ds_slot),
      .i_cmp_valid  (i_cmp_valid),
      .i_cmp        (i_cmp),
      .i_late_valid (i_late_valid),
      .i_late       (i_late),
      .i_miss       (miss_mark),
      .o_commit     (commit),
      .o_trap_req   (trap_req),
      .o_head_missed(head_missed),
      .o_head_valid (rob_head_valid),
      .o_head_seq   (rob_head_seq),
      .o_head_ftag  (rob_head_ftag),
      .i_flush      (flush),
      .i_flush_pend (flush_pend)
  );

  gw_flush u_flush (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_resolve_valid (i_resolve_valid),
      .i_resolve       (i_resolve),
      .i_trap_req      (trap_req),
      .i_park          (i_park),
      .i_ckpt_valid    (ckpt_valid),
      .i_ckpt_owner    (ckpt_owner),
      .i_ckpt_seq      (ckpt_seq),
      .i_ckpt_ftag     (ckpt_ftag),
      .i_rob_head_valid(rob_head_valid),
      .i_rob_head_seq  (rob_head_seq),
      .i_rob_head_ftag (rob_head_ftag),
      .i_rq_head_valid (rq_head_valid),
      .i_rq_head_ftag  (rq_head_ftag),
      .i_seq_next      (seq_next),
      .i_thread_empty  (thread_empty),
      .o_flush         (flush),
      .o_restore       (restore),
      .o_flush_pend    (flush_pend),
      .o_park_active   (park_active),
      .o_flush_valid   (o_flush_valid),
      .o_flush_port    (o_flush),
      .o_trap_valid    (o_trap_valid),
      .o_trap          (o_trap),
      .o_parked        (o_parked)
  );

  gw_busy u_busy (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_r1         (r1_slot),
      .i_ds         (ds_slot),
      .o_src_ready  (src_ready),
      .o_src_poison (src_poison),
      .i_wake_valid (wake_valid),
      .i_wake_tag   (wake_tag),
      .i_wake_poison(wake_poison),
      .i_late_valid (i_late_valid),
      .i_late       (i_late),
      .i_clear_mask (clear_mask),
      .i_cancel_mask(cancel_mask),
      .i_slot_live  (slot_live),
      .i_int_free   (int_free),
      .i_fp_free    (fp_free)
  );

  gw_sched u_sched (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ds                (ds_slot),
      .i_src_ready         (src_ready),
      .i_src_poison        (src_poison),
      .o_iss_valid         (o_iss_valid),
      .o_iss               (o_iss),
      .i_div_busy          (i_div_busy),
      .i_fdiv_busy         (i_fdiv_busy),
      .o_wake_valid        (wake_valid),
      .o_wake_tag          (wake_tag),
      .o_wake_poison       (wake_poison),
      .i_late_valid        (i_late_valid),
      .i_late              (i_late),
      .i_phase             (shadow_phase),
      .o_load_sel_valid    (load_sel_valid),
      .o_load_sel_entry    (load_sel_entry),
      .o_load_sel          (load_sel),
      .i_clear_mask        (clear_mask),
      .i_cancel_mask       (cancel_mask),
      .i_load_release_valid(load_release_valid),
      .i_load_release_entry(load_release_entry),
      .i_load_retry_valid  (load_retry_valid),
      .i_load_retry_entry  (load_retry_entry),
      .i_flush             (flush),
      .o_release           (sched_release),
      .o_kill              (sched_kill),
      .i_slot_live         (slot_live)
  );

  gw_replay u_replay (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .o_phase             (shadow_phase),
      .i_load_sel_valid    (load_sel_valid),
      .i_load_sel_entry    (load_sel_entry),
      .i_load_sel          (load_sel),
      .i_lsu_valid         (i_lsu_valid),
      .i_lsu_status        (i_lsu_status),
      .o_clear_mask        (clear_mask),
      .o_cancel_mask       (cancel_mask),
      .o_load_release_valid(load_release_valid),
      .o_load_release_entry(load_release_entry),
      .o_load_retry_valid  (load_retry_valid),
      .o_load_retry_entry  (load_retry_entry),
      .o_miss              (miss_mark),
      .i_flush             (flush),
      .o_spec_cancel       (o_spec_cancel),
      .o_spec_clear        (o_spec_clear),
      .o_slot_live         (slot_live)
  );

  gw_capctl u_capctl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_commit     (commit),
      .i_park_active(park_active),
      .o_level      (level),
      .o_cap        (cap),
      .o_miss_cap   (miss_cap)
  );

  gw_csr u_csr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .o_prdata (o_prdata),
      .o_pready (o_pready),
      .o_pslverr(o_pslverr),
      .o_cfg    (cfg),
      .i_level  (level),
      .i_occ    (occ),
      .i_commit (commit),
      .i_stall  (stall)
  );

endmodule
