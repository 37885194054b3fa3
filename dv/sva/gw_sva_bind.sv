bind gw_top gw_owner_sva u_owner_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_r1           (r1_slot),
    .i_ds           (ds_slot),
    .i_commit       (commit),
    .i_flush        (flush),
    .i_restore      (restore),
    .i_int_pre_valid(int_pre_valid),
    .i_int_pre      (int_pre),
    .i_fp_pre_valid (fp_pre_valid),
    .i_fp_pre       (fp_pre),
    .i_ckpt_valid   (ckpt_valid),
    .i_ckpt_owner   (ckpt_owner),
    .i_ckpt_seq     (ckpt_seq)
);

bind gw_rob gw_rob_sva #(
    .ENTRY_T(entry_data_t)
) u_rob_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (valid_r),
    .i_data    (entry_view),
    .i_head_seq(head_seq_r),
    .i_seq_next(i_seq_next),
    .i_head    (head_r),
    .i_tail    (tail_r)
);

bind gw_top gw_top_sva u_top_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_iss_valid   (o_iss_valid),
    .i_iss         (o_iss),
    .i_wake_valid  (wake_valid),
    .i_wake_poison (wake_poison),
    .i_r1          (r1_slot),
    .i_ds          (ds_slot),
    .i_src_poison  (src_poison),
    .i_slot_live   (slot_live),
    .i_spec_cancel (o_spec_cancel),
    .i_spec_clear  (o_spec_clear),
    .i_div_busy    (i_div_busy),
    .i_fdiv_busy   (i_fdiv_busy),
    .i_phase       (shadow_phase),
    .i_cmp_valid   (i_cmp_valid),
    .i_cmp         (i_cmp),
    .i_late_valid  (i_late_valid),
    .i_late        (i_late),
    .i_park        (i_park),
    .i_flush_valid (o_flush_valid),
    .i_flush_pend  (flush_pend),
    .i_head_valid  (rob_head_valid),
    .i_head_seq    (rob_head_seq),
    .i_rob_complete(u_rob.complete_r),
    .i_head_idx    (u_rob.oldest_idx),
    .i_head_missed (head_missed)
);

bind gw_top gw_rename_sva u_rename_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cmt          (u_rat.cmt_r),
    .i_spec         (u_rat.spec_r),
    .i_int_inflight (u_freelist.u_int.inflight_r),
    .i_fp_inflight  (u_freelist.u_fp.inflight_r),
    .i_int_mask     (u_freelist.u_int.mask_r),
    .i_fp_mask      (u_freelist.u_fp.mask_r),
    .i_int_pre_valid(int_pre_valid),
    .i_int_pre      (int_pre),
    .i_fp_pre_valid (fp_pre_valid),
    .i_fp_pre       (fp_pre),
    .i_ckpt_valid   (ckpt_valid),
    .i_ckpt_owner   (ckpt_owner)
);
