+incdir+${GW_ROOT}/rtl/cfg/full
${GW_ROOT}/rtl/gw_pkg.sv
${GW_ROOT}/rtl/gw_tsel.sv
${GW_ROOT}/rtl/gw_acct_share.sv
${GW_ROOT}/rtl/gw_acct_ckpt.sv
${GW_ROOT}/rtl/gw_acct.sv
${GW_ROOT}/rtl/gw_freelist_file.sv
${GW_ROOT}/rtl/gw_freelist.sv
${GW_ROOT}/rtl/gw_rat_ckpt.sv
${GW_ROOT}/rtl/gw_rat.sv
${GW_ROOT}/rtl/gw_rob_commit.sv
${GW_ROOT}/rtl/gw_rob.sv
${GW_ROOT}/rtl/gw_flush.sv
${GW_ROOT}/rtl/gw_busy.sv
${GW_ROOT}/rtl/gw_sched_pkg.sv
${GW_ROOT}/rtl/gw_sched_age.sv
${GW_ROOT}/rtl/gw_sched_delay.sv
${GW_ROOT}/rtl/gw_sched_wakeup.sv
${GW_ROOT}/rtl/gw_sched_write.sv
${GW_ROOT}/rtl/gw_sched_ready.sv
${GW_ROOT}/rtl/gw_sched_select.sv
${GW_ROOT}/rtl/gw_sched_release.sv
${GW_ROOT}/rtl/gw_sched.sv
${GW_ROOT}/rtl/gw_replay.sv
${GW_ROOT}/rtl/gw_capctl_epoch.sv
${GW_ROOT}/rtl/gw_capctl_choice.sv
${GW_ROOT}/rtl/gw_capctl_judge.sv
${GW_ROOT}/rtl/gw_capctl_caps.sv
${GW_ROOT}/rtl/gw_capctl.sv
${GW_ROOT}/rtl/gw_csr.sv
${GW_ROOT}/rtl/gw_top.sv
