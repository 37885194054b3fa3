# 384 MHz, in picoseconds
set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]

# Default neighbor budgets, a quarter of the cycle on each side. They hold
# for the ports of the engine and for unit ports without a budget below.
set_input_delay -max [expr {$clk_period * 0.25}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.25}] -clock core_clock [all_outputs]

# The neighbors hang on the same clock tree, so their earliest launch is their
# own insertion delay plus a clock-to-output, taken as a tenth of the cycle.
# Against the ideal clock alone, every input needs hold buffers that only
# make up for the insertion delay of this block. The unit budgets below keep
# these minimum delays, because the whole engine is timed with ideal clocks and
# its earliest arrivals leave out that insertion delay.
set_input_delay -min [expr {$clk_period * 0.10}] -clock core_clock $data_inputs
set_output_delay -min [expr {$clk_period * 0.02}] -clock core_clock [all_outputs]

# The synchronous reset is timed like any input once the flow has buffered
# it. Timing of the netlist before placement leaves it out (syn/sta.tcl).
set_input_delay -max [expr {$clk_period * 0.25}] -clock core_clock [get_ports i_rst_n]
set_input_delay -min [expr {$clk_period * 0.10}] -clock core_clock [get_ports i_rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]

# Maximum delays of a unit laid out as its own top. An input gets the latest
# arrival of its driver in the whole small engine, an output the time that
# its receivers still need, each plus 100 ps for the wire between the units.
# A path through a unit is then charged that wire twice. The lines below are
# written by make port-budgets (syn/port_budgets.tcl) from the engine of commit
# 7f12961 and copied here unchanged.
switch -- [current_design] {
  gw_flush {
    # engine ports need 651 ps
    set_output_delay -max 751 -clock core_clock [get_ports {o_flush_valid[*]}]
    # gw_acct, gw_freelist, gw_rat, gw_replay, gw_rob, gw_sched, gw_tsel need 1515 ps
    set_output_delay -max 1616 -clock core_clock [get_ports {o_flush[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_trap_valid[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_trap[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_park[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_parked[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_resolve_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_resolve[*]}]
    # from gw_acct at 111 ps
    set_input_delay -max 211 -clock core_clock [get_ports {i_ckpt_valid[*]}]
    # from gw_acct at 124 ps
    set_input_delay -max 224 -clock core_clock [get_ports {i_ckpt_owner[*]}]
    # from gw_acct at 117 ps
    set_input_delay -max 218 -clock core_clock [get_ports {i_seq_next[*]}]
    # from gw_rob at 702 ps
    set_input_delay -max 803 -clock core_clock [get_ports {i_trap_req[*]}]
    # from gw_acct at 112 ps
    set_input_delay -max 213 -clock core_clock [get_ports {i_ckpt_seq[*]}]
    # from gw_acct at 102 ps
    set_input_delay -max 203 -clock core_clock [get_ports {i_ckpt_ftag[*]}]
    # from gw_rob at 471 ps
    set_input_delay -max 572 -clock core_clock [get_ports {i_rob_head_valid[*]}]
    # from gw_rob at 147 ps
    set_input_delay -max 247 -clock core_clock [get_ports {i_rob_head_seq[*]}]
    # from gw_rob at 674 ps
    set_input_delay -max 775 -clock core_clock [get_ports {i_rob_head_ftag[*]}]
    # from gw_tsel at 232 ps
    set_input_delay -max 332 -clock core_clock [get_ports {i_rq_head_valid[*]}]
    # from gw_tsel at 135 ps
    set_input_delay -max 235 -clock core_clock [get_ports {i_rq_head_ftag[*]}]
    # from gw_acct at 373 ps
    set_input_delay -max 474 -clock core_clock [get_ports {i_thread_empty[*]}]
    # gw_rat needs 425 ps
    set_output_delay -max 525 -clock core_clock [get_ports {o_restore[*]}]
    # gw_rob, gw_tsel need 1415 ps
    set_output_delay -max 1516 -clock core_clock [get_ports {o_flush_pend[*]}]
    # gw_acct, gw_capctl, gw_tsel need 1471 ps
    set_output_delay -max 1572 -clock core_clock [get_ports {o_park_active[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_flush_port[*]}]
  }
  gw_replay {
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_spec_cancel[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_spec_clear[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_lsu_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_lsu_status[*]}]
    # from gw_flush at 744 ps
    set_input_delay -max 845 -clock core_clock [get_ports {i_flush[*]}]
    # gw_sched needs 404 ps
    set_output_delay -max 505 -clock core_clock [get_ports {o_phase[*]}]
    # from gw_sched at 1486 ps
    set_input_delay -max 1587 -clock core_clock [get_ports {i_load_sel_valid[*]}]
    # from gw_sched at 944 ps
    set_input_delay -max 1045 -clock core_clock [get_ports {i_load_sel_entry[*]}]
    # from gw_sched at 1553 ps
    set_input_delay -max 1653 -clock core_clock [get_ports {i_load_sel[*]}]
    # gw_busy, gw_sched need 605 ps
    set_output_delay -max 706 -clock core_clock [get_ports {o_clear_mask[*]}]
    # gw_busy, gw_sched need 860 ps
    set_output_delay -max 960 -clock core_clock [get_ports {o_cancel_mask[*]}]
    # gw_sched needs 235 ps
    set_output_delay -max 335 -clock core_clock [get_ports {o_load_release_valid[*]}]
    # gw_sched needs 244 ps
    set_output_delay -max 345 -clock core_clock [get_ports {o_load_release_entry[*]}]
    # gw_sched needs 219 ps
    set_output_delay -max 319 -clock core_clock [get_ports {o_load_retry_valid[*]}]
    # gw_sched needs 233 ps
    set_output_delay -max 333 -clock core_clock [get_ports {o_load_retry_entry[*]}]
    # gw_rob needs 671 ps
    set_output_delay -max 772 -clock core_clock [get_ports {o_miss[*]}]
  }
  gw_csr {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports i_psel]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports i_penable]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports i_pwrite]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_paddr[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_pwdata[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_pstrb[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_pprot[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_prdata[*]}]
    # engine ports need 651 ps
    set_output_delay -max 751 -clock core_clock [get_ports o_pready]
    # engine ports need 651 ps
    set_output_delay -max 751 -clock core_clock [get_ports o_pslverr]
    # from gw_rob at 183 ps
    set_input_delay -max 284 -clock core_clock [get_ports {i_commit[*]}]
    # gw_acct, gw_capctl, gw_tsel need 1557 ps
    set_output_delay -max 1658 -clock core_clock [get_ports {o_cfg[*]}]
    # from gw_capctl at 100 ps
    set_input_delay -max 201 -clock core_clock [get_ports {i_level[*]}]
    # from gw_acct at 118 ps
    set_input_delay -max 219 -clock core_clock [get_ports {i_occ[*]}]
    # from gw_acct at 1234 ps
    set_input_delay -max 1334 -clock core_clock [get_ports {i_stall[*]}]
  }
  gw_capctl {
    # from gw_csr at 111 ps
    set_input_delay -max 212 -clock core_clock [get_ports {i_cfg[*]}]
    # from gw_flush at 114 ps
    set_input_delay -max 214 -clock core_clock [get_ports {i_park_active[*]}]
    # from gw_rob at 183 ps
    set_input_delay -max 284 -clock core_clock [get_ports {i_commit[*]}]
    # gw_csr needs 893 ps
    set_output_delay -max 993 -clock core_clock [get_ports {o_level[*]}]
    # gw_acct needs 1706 ps
    set_output_delay -max 1806 -clock core_clock [get_ports {o_cap[*]}]
    # gw_acct needs 1731 ps
    set_output_delay -max 1832 -clock core_clock [get_ports {o_miss_cap[*]}]
  }
  gw_freelist {
    # from gw_flush at 744 ps
    set_input_delay -max 845 -clock core_clock [get_ports {i_flush[*]}]
    # from gw_rob at 183 ps
    set_input_delay -max 284 -clock core_clock [get_ports {i_commit[*]}]
    # from gw_acct at 1236 ps
    set_input_delay -max 1336 -clock core_clock [get_ports {i_r1[*]}]
    # from gw_acct at 111 ps
    set_input_delay -max 211 -clock core_clock [get_ports {i_ckpt_valid[*]}]
    # from gw_acct at 124 ps
    set_input_delay -max 224 -clock core_clock [get_ports {i_ckpt_owner[*]}]
    # gw_acct needs 1628 ps
    set_output_delay -max 1729 -clock core_clock [get_ports {o_int_pre_valid[*]}]
    # gw_acct needs 665 ps
    set_output_delay -max 765 -clock core_clock [get_ports {o_int_pre[*]}]
    # gw_acct needs 1619 ps
    set_output_delay -max 1720 -clock core_clock [get_ports {o_fp_pre_valid[*]}]
    # gw_acct needs 624 ps
    set_output_delay -max 725 -clock core_clock [get_ports {o_fp_pre[*]}]
  }
  gw_acct {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_resolve_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_resolve[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports i_st_release_valid]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports i_st_release_thread]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_st_release_count[*]}]
    # from gw_rob at 637 ps
    set_input_delay -max 737 -clock core_clock [get_ports {i_head_missed[*]}]
    # from gw_csr at 111 ps
    set_input_delay -max 212 -clock core_clock [get_ports {i_cfg[*]}]
    # from gw_flush at 744 ps
    set_input_delay -max 845 -clock core_clock [get_ports {i_flush[*]}]
    # from gw_flush at 114 ps
    set_input_delay -max 214 -clock core_clock [get_ports {i_park_active[*]}]
    # from gw_tsel at 251 ps
    set_input_delay -max 351 -clock core_clock [get_ports {i_head_valid[*]}]
    # from gw_tsel at 139 ps
    set_input_delay -max 240 -clock core_clock [get_ports {i_head_uop[*]}]
    # from gw_tsel at 317 ps
    set_input_delay -max 418 -clock core_clock [get_ports {i_prio_order[*]}]
    # from gw_tsel at 573 ps
    set_input_delay -max 674 -clock core_clock [get_ports {i_eligible[*]}]
    # gw_tsel needs 581 ps
    set_output_delay -max 682 -clock core_clock [get_ports {o_take[*]}]
    # gw_busy, gw_freelist, gw_rat, gw_rob need 613 ps
    set_output_delay -max 713 -clock core_clock [get_ports {o_r1[*]}]
    # from gw_freelist at 111 ps
    set_input_delay -max 212 -clock core_clock [get_ports {i_int_pre_valid[*]}]
    # from gw_freelist at 116 ps
    set_input_delay -max 216 -clock core_clock [get_ports {i_int_pre[*]}]
    # from gw_freelist at 113 ps
    set_input_delay -max 214 -clock core_clock [get_ports {i_fp_pre_valid[*]}]
    # from gw_freelist at 116 ps
    set_input_delay -max 217 -clock core_clock [get_ports {i_fp_pre[*]}]
    # from gw_rob at 111 ps
    set_input_delay -max 212 -clock core_clock [get_ports {i_rob_pre_valid[*]}]
    # from gw_rob at 106 ps
    set_input_delay -max 207 -clock core_clock [get_ports {i_rob_pre_row[*]}]
    # from gw_capctl at 99 ps
    set_input_delay -max 200 -clock core_clock [get_ports {i_cap[*]}]
    # from gw_capctl at 100 ps
    set_input_delay -max 201 -clock core_clock [get_ports {i_miss_cap[*]}]
    # from gw_rob at 183 ps
    set_input_delay -max 284 -clock core_clock [get_ports {i_commit[*]}]
    # from gw_sched at 643 ps
    set_input_delay -max 744 -clock core_clock [get_ports {i_sched_release[*]}]
    # from gw_sched at 507 ps
    set_input_delay -max 608 -clock core_clock [get_ports {i_sched_kill[*]}]
    # from gw_rat at 777 ps
    set_input_delay -max 878 -clock core_clock [get_ports {i_ds_kill[*]}]
    # gw_flush, gw_freelist need 1965 ps
    set_output_delay -max 2066 -clock core_clock [get_ports {o_ckpt_valid[*]}]
    # gw_flush, gw_freelist need 440 ps
    set_output_delay -max 541 -clock core_clock [get_ports {o_ckpt_owner[*]}]
    # gw_flush needs 274 ps
    set_output_delay -max 374 -clock core_clock [get_ports {o_ckpt_seq[*]}]
    # gw_flush needs 815 ps
    set_output_delay -max 915 -clock core_clock [get_ports {o_ckpt_ftag[*]}]
    # gw_flush, gw_rob need 1973 ps
    set_output_delay -max 2073 -clock core_clock [get_ports {o_seq_next[*]}]
    # gw_csr, gw_tsel need 932 ps
    set_output_delay -max 1032 -clock core_clock [get_ports {o_occ[*]}]
    # gw_flush needs 76 ps
    set_output_delay -max 176 -clock core_clock [get_ports {o_thread_empty[*]}]
    # gw_tsel needs 46 ps
    set_output_delay -max 146 -clock core_clock [get_ports {o_cap_fail[*]}]
    # gw_csr needs 435 ps
    set_output_delay -max 535 -clock core_clock [get_ports {o_stall[*]}]
  }
  gw_tsel {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_dec_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_dec_uop[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_dec_ready[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_fetch_gate[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_park[*]}]
    # gw_acct, gw_flush need 1492 ps
    set_output_delay -max 1592 -clock core_clock [get_ports {o_head_valid[*]}]
    # gw_acct, gw_flush need 1691 ps
    set_output_delay -max 1791 -clock core_clock [get_ports {o_head_uop[*]}]
    # gw_acct needs 1329 ps
    set_output_delay -max 1429 -clock core_clock [get_ports {o_prio_order[*]}]
    # gw_acct needs 1303 ps
    set_output_delay -max 1403 -clock core_clock [get_ports {o_eligible[*]}]
    # from gw_acct at 1182 ps
    set_input_delay -max 1283 -clock core_clock [get_ports {i_take[*]}]
    # from gw_acct at 982 ps
    set_input_delay -max 1082 -clock core_clock [get_ports {i_cap_fail[*]}]
    # from gw_acct at 118 ps
    set_input_delay -max 219 -clock core_clock [get_ports {i_sched_occ[*]}]
    # from gw_rob at 637 ps
    set_input_delay -max 737 -clock core_clock [get_ports {i_head_missed[*]}]
    # from gw_csr at 111 ps
    set_input_delay -max 212 -clock core_clock [get_ports {i_cfg[*]}]
    # from gw_flush at 744 ps
    set_input_delay -max 845 -clock core_clock [get_ports {i_flush[*]}]
    # from gw_flush at 458 ps
    set_input_delay -max 559 -clock core_clock [get_ports {i_flush_pend[*]}]
    # from gw_flush at 114 ps
    set_input_delay -max 214 -clock core_clock [get_ports {i_park_active[*]}]
  }
  gw_rat {
    # from gw_flush at 744 ps
    set_input_delay -max 845 -clock core_clock [get_ports {i_flush[*]}]
    # from gw_rob at 183 ps
    set_input_delay -max 284 -clock core_clock [get_ports {i_commit[*]}]
    # from gw_acct at 1236 ps
    set_input_delay -max 1336 -clock core_clock [get_ports {i_r1[*]}]
    # gw_busy, gw_rob, gw_sched need 993 ps
    set_output_delay -max 1093 -clock core_clock [get_ports {o_ds[*]}]
    # from gw_flush at 449 ps
    set_input_delay -max 550 -clock core_clock [get_ports {i_restore[*]}]
    # gw_acct needs 657 ps
    set_output_delay -max 758 -clock core_clock [get_ports {o_ds_kill[*]}]
  }
  gw_busy {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_late_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_late[*]}]
    # from gw_acct at 1236 ps
    set_input_delay -max 1336 -clock core_clock [get_ports {i_r1[*]}]
    # from gw_rat at 797 ps
    set_input_delay -max 898 -clock core_clock [get_ports {i_ds[*]}]
    # gw_sched needs 392 ps
    set_output_delay -max 493 -clock core_clock [get_ports {o_src_ready[*]}]
    # gw_sched needs 304 ps
    set_output_delay -max 404 -clock core_clock [get_ports {o_src_poison[*]}]
    # from gw_sched at 743 ps
    set_input_delay -max 844 -clock core_clock [get_ports {i_wake_valid[*]}]
    # from gw_sched at 747 ps
    set_input_delay -max 847 -clock core_clock [get_ports {i_wake_tag[*]}]
    # from gw_sched at 764 ps
    set_input_delay -max 865 -clock core_clock [get_ports {i_wake_poison[*]}]
    # from gw_replay at 1392 ps
    set_input_delay -max 1493 -clock core_clock [get_ports {i_clear_mask[*]}]
    # from gw_replay at 1395 ps
    set_input_delay -max 1496 -clock core_clock [get_ports {i_cancel_mask[*]}]
    # from gw_replay at 133 ps
    set_input_delay -max 234 -clock core_clock [get_ports {i_slot_live[*]}]
    # from gw_freelist at 102 ps
    set_input_delay -max 203 -clock core_clock [get_ports {i_int_free[*]}]
    # from gw_freelist at 102 ps
    set_input_delay -max 202 -clock core_clock [get_ports {i_fp_free[*]}]
  }
  gw_rob {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_cmp_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_cmp[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_late_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_late[*]}]
    # gw_flush needs 1771 ps
    set_output_delay -max 1871 -clock core_clock [get_ports {o_head_valid[*]}]
    # from gw_flush at 744 ps
    set_input_delay -max 845 -clock core_clock [get_ports {i_flush[*]}]
    # from gw_flush at 458 ps
    set_input_delay -max 559 -clock core_clock [get_ports {i_flush_pend[*]}]
    # from gw_acct at 1236 ps
    set_input_delay -max 1336 -clock core_clock [get_ports {i_r1[*]}]
    # gw_acct needs 1614 ps
    set_output_delay -max 1715 -clock core_clock [get_ports {o_pre_valid[*]}]
    # gw_acct needs 780 ps
    set_output_delay -max 881 -clock core_clock [get_ports {o_pre_row[*]}]
    # from gw_acct at 117 ps
    set_input_delay -max 218 -clock core_clock [get_ports {i_seq_next[*]}]
    # from gw_rat at 797 ps
    set_input_delay -max 898 -clock core_clock [get_ports {i_ds[*]}]
    # from gw_replay at 1409 ps
    set_input_delay -max 1509 -clock core_clock [get_ports {i_miss[*]}]
    # engine ports, gw_acct, gw_capctl, gw_csr, gw_freelist, gw_rat need 1594 ps
    set_output_delay -max 1694 -clock core_clock [get_ports {o_commit[*]}]
    # gw_flush needs 49 ps
    set_output_delay -max 150 -clock core_clock [get_ports {o_trap_req[*]}]
    # gw_acct, gw_tsel need 728 ps
    set_output_delay -max 828 -clock core_clock [get_ports {o_head_missed[*]}]
    # gw_flush needs 1713 ps
    set_output_delay -max 1813 -clock core_clock [get_ports {o_head_seq[*]}]
    # gw_flush needs 847 ps
    set_output_delay -max 947 -clock core_clock [get_ports {o_head_ftag[*]}]
  }
  gw_sched {
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock [get_ports {o_iss_valid[*]}]
    # engine ports need 651 ps
    set_output_delay -max 751 -clock core_clock [get_ports {o_iss[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports i_div_busy]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports i_fdiv_busy]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_late_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock [get_ports {i_late[*]}]
    # from gw_flush at 744 ps
    set_input_delay -max 845 -clock core_clock [get_ports {i_flush[*]}]
    # from gw_rat at 797 ps
    set_input_delay -max 898 -clock core_clock [get_ports {i_ds[*]}]
    # from gw_replay at 1392 ps
    set_input_delay -max 1493 -clock core_clock [get_ports {i_clear_mask[*]}]
    # from gw_replay at 1395 ps
    set_input_delay -max 1496 -clock core_clock [get_ports {i_cancel_mask[*]}]
    # from gw_replay at 133 ps
    set_input_delay -max 234 -clock core_clock [get_ports {i_slot_live[*]}]
    # from gw_busy at 1911 ps
    set_input_delay -max 2011 -clock core_clock [get_ports {i_src_ready[*]}]
    # from gw_busy at 1939 ps
    set_input_delay -max 2040 -clock core_clock [get_ports {i_src_poison[*]}]
    # gw_busy needs 767 ps
    set_output_delay -max 868 -clock core_clock [get_ports {o_wake_valid[*]}]
    # gw_busy needs 819 ps
    set_output_delay -max 920 -clock core_clock [get_ports {o_wake_tag[*]}]
    # gw_busy needs 845 ps
    set_output_delay -max 946 -clock core_clock [get_ports {o_wake_poison[*]}]
    # from gw_replay at 143 ps
    set_input_delay -max 243 -clock core_clock [get_ports {i_phase[*]}]
    # gw_replay needs 314 ps
    set_output_delay -max 415 -clock core_clock [get_ports {o_load_sel_valid[*]}]
    # gw_replay needs 138 ps
    set_output_delay -max 239 -clock core_clock [get_ports {o_load_sel_entry[*]}]
    # gw_replay needs 593 ps
    set_output_delay -max 694 -clock core_clock [get_ports {o_load_sel[*]}]
    # from gw_replay at 1287 ps
    set_input_delay -max 1388 -clock core_clock [get_ports {i_load_release_valid[*]}]
    # from gw_replay at 1332 ps
    set_input_delay -max 1432 -clock core_clock [get_ports {i_load_release_entry[*]}]
    # from gw_replay at 1326 ps
    set_input_delay -max 1426 -clock core_clock [get_ports {i_load_retry_valid[*]}]
    # from gw_replay at 1367 ps
    set_input_delay -max 1468 -clock core_clock [get_ports {i_load_retry_entry[*]}]
    # gw_acct needs 745 ps
    set_output_delay -max 846 -clock core_clock [get_ports {o_release[*]}]
    # gw_acct needs 746 ps
    set_output_delay -max 846 -clock core_clock [get_ports {o_kill[*]}]
  }
}
