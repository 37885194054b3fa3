# 384 MHz, in picoseconds
set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Port delays are taken against the clock at one register of the block, so a
# unit laid out alone sees its neighbors launch and capture behind the same
# insertion delay as its own registers. With ideal clocks the reference is
# the clock edge itself.
set ref_pin [lindex [all_registers -clock_pins] 0]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]

# Default neighbor budgets, a quarter of the cycle on each side. They hold
# for the ports of the engine and for unit ports without a budget below.
set_input_delay -max [expr {$clk_period * 0.25}] -clock core_clock -reference_pin $ref_pin $data_inputs
set_output_delay -max [expr {$clk_period * 0.25}] -clock core_clock -reference_pin $ref_pin [all_outputs]

# Minimum delays are set for the fast corner, where hold binds. An input is
# credited with 25 ps, a little below the fastest BC clock-to-output of the
# library's flops (about 30 ps for DFFHQNx1), less 30 ps of skew between the
# reference register and the receiving one. An output must hold for a
# receiver on the same tree, which needs its hold time (at most about 14 ps,
# at WC) and the same skew.
set min_input_delay -5
set min_output_delay -45
set_input_delay -min $min_input_delay -clock core_clock -reference_pin $ref_pin [all_inputs -no_clocks]
set_output_delay -min $min_output_delay -clock core_clock -reference_pin $ref_pin [all_outputs]

# The synchronous reset is timed like any input once the flow has buffered
# it. Timing of the netlist before placement leaves it out (syn/sta.tcl).
set_input_delay -max [expr {$clk_period * 0.25}] -clock core_clock -reference_pin $ref_pin [get_ports i_rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]

# Maximum delays of a unit laid out as its own top. An input gets the latest
# arrival of its driver in the whole small engine, an output the time that
# its receivers still need, each plus 100 ps for the wire between the units.
# A path through a unit is then charged that wire twice. The lines below are
# written by make port-budgets (syn/port_budgets.tcl) from the engine of commit
# 7208d5d, which keeps every budget that this file held before where that is
# the larger, so a budget is never lowered. The comment above each line names
# the neighbor that sets the budget and its arrival or required time. Ports
# without a timed neighbor keep the default.
switch -- [current_design] {
  gw_flush {
    # engine ports need 651 ps, earlier budget kept
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_flush_valid[*]}]
    # gw_acct, gw_freelist, gw_rat, gw_replay, gw_rob, gw_sched, gw_tsel need 1534 ps
    set_output_delay -max 1635 -clock core_clock -reference_pin $ref_pin [get_ports {o_flush[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_trap_valid[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_trap[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_park[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_parked[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_resolve_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_resolve[*]}]
    # from gw_acct at 111 ps
    set_input_delay -max 211 -clock core_clock -reference_pin $ref_pin [get_ports {i_ckpt_valid[*]}]
    # from gw_acct at 123 ps
    set_input_delay -max 223 -clock core_clock -reference_pin $ref_pin [get_ports {i_ckpt_owner[*]}]
    # from gw_acct at 121 ps
    set_input_delay -max 221 -clock core_clock -reference_pin $ref_pin [get_ports {i_seq_next[*]}]
    # from gw_rob at 674 ps, earlier budget kept
    set_input_delay -max 818 -clock core_clock -reference_pin $ref_pin [get_ports {i_trap_req[*]}]
    # from gw_acct at 109 ps
    set_input_delay -max 210 -clock core_clock -reference_pin $ref_pin [get_ports {i_ckpt_seq[*]}]
    # from gw_acct at 103 ps
    set_input_delay -max 203 -clock core_clock -reference_pin $ref_pin [get_ports {i_ckpt_ftag[*]}]
    # from gw_rob at 435 ps, earlier budget kept
    set_input_delay -max 567 -clock core_clock -reference_pin $ref_pin [get_ports {i_rob_head_valid[*]}]
    # from gw_rob at 139 ps
    set_input_delay -max 239 -clock core_clock -reference_pin $ref_pin [get_ports {i_rob_head_seq[*]}]
    # from gw_rob at 645 ps, earlier budget kept
    set_input_delay -max 790 -clock core_clock -reference_pin $ref_pin [get_ports {i_rob_head_ftag[*]}]
    # from gw_tsel at 234 ps, earlier budget kept
    set_input_delay -max 376 -clock core_clock -reference_pin $ref_pin [get_ports {i_rq_head_valid[*]}]
    # from gw_tsel at 133 ps
    set_input_delay -max 233 -clock core_clock -reference_pin $ref_pin [get_ports {i_rq_head_ftag[*]}]
    # from gw_acct at 374 ps
    set_input_delay -max 474 -clock core_clock -reference_pin $ref_pin [get_ports {i_thread_empty[*]}]
    # gw_rat needs 417 ps
    set_output_delay -max 517 -clock core_clock -reference_pin $ref_pin [get_ports {o_restore[*]}]
    # gw_rob, gw_tsel need 1463 ps, earlier budget kept
    set_output_delay -max 1592 -clock core_clock -reference_pin $ref_pin [get_ports {o_flush_pend[*]}]
    # gw_acct, gw_capctl, gw_tsel need 1515 ps
    set_output_delay -max 1615 -clock core_clock -reference_pin $ref_pin [get_ports {o_park_active[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_flush_port[*]}]
  }
  gw_replay {
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_spec_cancel[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_spec_clear[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_lsu_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_lsu_status[*]}]
    # from gw_flush at 695 ps
    set_input_delay -max 795 -clock core_clock -reference_pin $ref_pin [get_ports {i_flush[*]}]
    # gw_sched needs 385 ps
    set_output_delay -max 486 -clock core_clock -reference_pin $ref_pin [get_ports {o_phase[*]}]
    # from gw_sched at 1215 ps
    set_input_delay -max 1316 -clock core_clock -reference_pin $ref_pin [get_ports {i_load_sel_valid[*]}]
    # from gw_sched at 920 ps
    set_input_delay -max 1021 -clock core_clock -reference_pin $ref_pin [get_ports {i_load_sel_entry[*]}]
    # from gw_sched at 1456 ps
    set_input_delay -max 1557 -clock core_clock -reference_pin $ref_pin [get_ports {i_load_sel[*]}]
    # gw_busy, gw_sched need 635 ps, earlier budget kept
    set_output_delay -max 742 -clock core_clock -reference_pin $ref_pin [get_ports {o_clear_mask[*]}]
    # gw_busy, gw_sched need 880 ps
    set_output_delay -max 980 -clock core_clock -reference_pin $ref_pin [get_ports {o_cancel_mask[*]}]
    # gw_sched needs 265 ps
    set_output_delay -max 365 -clock core_clock -reference_pin $ref_pin [get_ports {o_load_release_valid[*]}]
    # gw_sched needs 275 ps
    set_output_delay -max 376 -clock core_clock -reference_pin $ref_pin [get_ports {o_load_release_entry[*]}]
    # gw_sched needs 236 ps
    set_output_delay -max 337 -clock core_clock -reference_pin $ref_pin [get_ports {o_load_retry_valid[*]}]
    # gw_sched needs 258 ps
    set_output_delay -max 358 -clock core_clock -reference_pin $ref_pin [get_ports {o_load_retry_entry[*]}]
    # gw_rob needs 655 ps
    set_output_delay -max 756 -clock core_clock -reference_pin $ref_pin [get_ports {o_miss[*]}]
  }
  gw_csr {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports i_psel]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports i_penable]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports i_pwrite]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_paddr[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_pwdata[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_pstrb[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_pprot[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_prdata[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports o_pready]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports o_pslverr]
    # from gw_rob at 137 ps
    set_input_delay -max 237 -clock core_clock -reference_pin $ref_pin [get_ports {i_commit[*]}]
    # gw_acct, gw_capctl, gw_tsel need 1306 ps
    set_output_delay -max 1407 -clock core_clock -reference_pin $ref_pin [get_ports {o_cfg[*]}]
    # from gw_capctl at 100 ps
    set_input_delay -max 201 -clock core_clock -reference_pin $ref_pin [get_ports {i_level[*]}]
    # from gw_acct at 119 ps
    set_input_delay -max 220 -clock core_clock -reference_pin $ref_pin [get_ports {i_occ[*]}]
    # from gw_acct at 1255 ps, earlier budget kept
    set_input_delay -max 1360 -clock core_clock -reference_pin $ref_pin [get_ports {i_stall[*]}]
  }
  gw_capctl {
    # from gw_csr at 112 ps
    set_input_delay -max 213 -clock core_clock -reference_pin $ref_pin [get_ports {i_cfg[*]}]
    # from gw_flush at 111 ps
    set_input_delay -max 212 -clock core_clock -reference_pin $ref_pin [get_ports {i_park_active[*]}]
    # from gw_rob at 137 ps
    set_input_delay -max 237 -clock core_clock -reference_pin $ref_pin [get_ports {i_commit[*]}]
    # gw_csr needs 883 ps, earlier budget kept
    set_output_delay -max 1002 -clock core_clock -reference_pin $ref_pin [get_ports {o_level[*]}]
    # gw_acct needs 1732 ps
    set_output_delay -max 1832 -clock core_clock -reference_pin $ref_pin [get_ports {o_cap[*]}]
    # gw_acct needs 1763 ps
    set_output_delay -max 1863 -clock core_clock -reference_pin $ref_pin [get_ports {o_miss_cap[*]}]
  }
  gw_freelist {
    # from gw_flush at 695 ps
    set_input_delay -max 795 -clock core_clock -reference_pin $ref_pin [get_ports {i_flush[*]}]
    # from gw_rob at 137 ps
    set_input_delay -max 237 -clock core_clock -reference_pin $ref_pin [get_ports {i_commit[*]}]
    # from gw_acct at 1266 ps
    set_input_delay -max 1367 -clock core_clock -reference_pin $ref_pin [get_ports {i_r1[*]}]
    # from gw_acct at 111 ps
    set_input_delay -max 211 -clock core_clock -reference_pin $ref_pin [get_ports {i_ckpt_valid[*]}]
    # from gw_acct at 123 ps
    set_input_delay -max 223 -clock core_clock -reference_pin $ref_pin [get_ports {i_ckpt_owner[*]}]
    # gw_acct needs 1553 ps
    set_output_delay -max 1654 -clock core_clock -reference_pin $ref_pin [get_ports {o_int_pre_valid[*]}]
    # gw_acct needs 674 ps
    set_output_delay -max 775 -clock core_clock -reference_pin $ref_pin [get_ports {o_int_pre[*]}]
    # gw_acct needs 1584 ps
    set_output_delay -max 1684 -clock core_clock -reference_pin $ref_pin [get_ports {o_fp_pre_valid[*]}]
    # gw_acct needs 672 ps
    set_output_delay -max 772 -clock core_clock -reference_pin $ref_pin [get_ports {o_fp_pre[*]}]
  }
  gw_acct {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_resolve_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_resolve[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports i_st_release_valid]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports i_st_release_thread]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_st_release_count[*]}]
    # from gw_rob at 641 ps
    set_input_delay -max 742 -clock core_clock -reference_pin $ref_pin [get_ports {i_head_missed[*]}]
    # from gw_csr at 112 ps
    set_input_delay -max 213 -clock core_clock -reference_pin $ref_pin [get_ports {i_cfg[*]}]
    # from gw_flush at 695 ps
    set_input_delay -max 795 -clock core_clock -reference_pin $ref_pin [get_ports {i_flush[*]}]
    # from gw_flush at 111 ps
    set_input_delay -max 212 -clock core_clock -reference_pin $ref_pin [get_ports {i_park_active[*]}]
    # from gw_tsel at 252 ps, earlier budget kept
    set_input_delay -max 376 -clock core_clock -reference_pin $ref_pin [get_ports {i_head_valid[*]}]
    # from gw_tsel at 145 ps
    set_input_delay -max 245 -clock core_clock -reference_pin $ref_pin [get_ports {i_head_uop[*]}]
    # from gw_tsel at 304 ps
    set_input_delay -max 404 -clock core_clock -reference_pin $ref_pin [get_ports {i_prio_order[*]}]
    # from gw_tsel at 542 ps
    set_input_delay -max 643 -clock core_clock -reference_pin $ref_pin [get_ports {i_eligible[*]}]
    # gw_tsel needs 618 ps
    set_output_delay -max 719 -clock core_clock -reference_pin $ref_pin [get_ports {o_take[*]}]
    # gw_busy, gw_freelist, gw_rat, gw_rob need 630 ps
    set_output_delay -max 731 -clock core_clock -reference_pin $ref_pin [get_ports {o_r1[*]}]
    # from gw_freelist at 111 ps
    set_input_delay -max 212 -clock core_clock -reference_pin $ref_pin [get_ports {i_int_pre_valid[*]}]
    # from gw_freelist at 115 ps
    set_input_delay -max 216 -clock core_clock -reference_pin $ref_pin [get_ports {i_int_pre[*]}]
    # from gw_freelist at 112 ps
    set_input_delay -max 212 -clock core_clock -reference_pin $ref_pin [get_ports {i_fp_pre_valid[*]}]
    # from gw_freelist at 115 ps
    set_input_delay -max 216 -clock core_clock -reference_pin $ref_pin [get_ports {i_fp_pre[*]}]
    # from gw_rob at 112 ps
    set_input_delay -max 213 -clock core_clock -reference_pin $ref_pin [get_ports {i_rob_pre_valid[*]}]
    # from gw_rob at 107 ps
    set_input_delay -max 208 -clock core_clock -reference_pin $ref_pin [get_ports {i_rob_pre_row[*]}]
    # from gw_capctl at 99 ps
    set_input_delay -max 200 -clock core_clock -reference_pin $ref_pin [get_ports {i_cap[*]}]
    # from gw_capctl at 100 ps
    set_input_delay -max 201 -clock core_clock -reference_pin $ref_pin [get_ports {i_miss_cap[*]}]
    # from gw_rob at 137 ps
    set_input_delay -max 237 -clock core_clock -reference_pin $ref_pin [get_ports {i_commit[*]}]
    # from gw_top at 434 ps
    set_input_delay -max 535 -clock core_clock -reference_pin $ref_pin [get_ports {i_sched_release[*]}]
    # from gw_top at 449 ps
    set_input_delay -max 550 -clock core_clock -reference_pin $ref_pin [get_ports {i_sched_kill[*]}]
    # from gw_rat at 859 ps, earlier budget kept
    set_input_delay -max 994 -clock core_clock -reference_pin $ref_pin [get_ports {i_ds_kill[*]}]
    # gw_flush, gw_freelist need 1938 ps, earlier budget kept
    set_output_delay -max 2053 -clock core_clock -reference_pin $ref_pin [get_ports {o_ckpt_valid[*]}]
    # gw_flush, gw_freelist need 395 ps
    set_output_delay -max 496 -clock core_clock -reference_pin $ref_pin [get_ports {o_ckpt_owner[*]}]
    # gw_flush needs 242 ps, earlier budget kept
    set_output_delay -max 376 -clock core_clock -reference_pin $ref_pin [get_ports {o_ckpt_seq[*]}]
    # gw_flush needs 814 ps
    set_output_delay -max 915 -clock core_clock -reference_pin $ref_pin [get_ports {o_ckpt_ftag[*]}]
    # gw_flush, gw_rob need 2003 ps
    set_output_delay -max 2104 -clock core_clock -reference_pin $ref_pin [get_ports {o_seq_next[*]}]
    # gw_csr, gw_tsel need 947 ps, earlier budget kept
    set_output_delay -max 1051 -clock core_clock -reference_pin $ref_pin [get_ports {o_occ[*]}]
    # gw_flush needs 76 ps
    set_output_delay -max 176 -clock core_clock -reference_pin $ref_pin [get_ports {o_thread_empty[*]}]
    # gw_tsel needs 46 ps
    set_output_delay -max 147 -clock core_clock -reference_pin $ref_pin [get_ports {o_cap_fail[*]}]
    # gw_csr needs 419 ps, earlier budget kept
    set_output_delay -max 556 -clock core_clock -reference_pin $ref_pin [get_ports {o_stall[*]}]
  }
  gw_tsel {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_dec_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_dec_uop[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_dec_ready[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_fetch_gate[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_park[*]}]
    # gw_acct, gw_flush need 1462 ps, earlier budget kept
    set_output_delay -max 1564 -clock core_clock -reference_pin $ref_pin [get_ports {o_head_valid[*]}]
    # gw_acct, gw_flush need 1716 ps
    set_output_delay -max 1816 -clock core_clock -reference_pin $ref_pin [get_ports {o_head_uop[*]}]
    # gw_acct needs 1299 ps
    set_output_delay -max 1400 -clock core_clock -reference_pin $ref_pin [get_ports {o_prio_order[*]}]
    # gw_acct needs 1375 ps, earlier budget kept
    set_output_delay -max 1484 -clock core_clock -reference_pin $ref_pin [get_ports {o_eligible[*]}]
    # from gw_acct at 1159 ps
    set_input_delay -max 1259 -clock core_clock -reference_pin $ref_pin [get_ports {i_take[*]}]
    # from gw_acct at 1078 ps
    set_input_delay -max 1178 -clock core_clock -reference_pin $ref_pin [get_ports {i_cap_fail[*]}]
    # from gw_acct at 119 ps
    set_input_delay -max 220 -clock core_clock -reference_pin $ref_pin [get_ports {i_sched_occ[*]}]
    # from gw_rob at 641 ps
    set_input_delay -max 742 -clock core_clock -reference_pin $ref_pin [get_ports {i_head_missed[*]}]
    # from gw_csr at 112 ps
    set_input_delay -max 213 -clock core_clock -reference_pin $ref_pin [get_ports {i_cfg[*]}]
    # from gw_flush at 695 ps
    set_input_delay -max 795 -clock core_clock -reference_pin $ref_pin [get_ports {i_flush[*]}]
    # from gw_flush at 425 ps
    set_input_delay -max 526 -clock core_clock -reference_pin $ref_pin [get_ports {i_flush_pend[*]}]
    # from gw_flush at 111 ps
    set_input_delay -max 212 -clock core_clock -reference_pin $ref_pin [get_ports {i_park_active[*]}]
  }
  gw_rat {
    # from gw_flush at 695 ps
    set_input_delay -max 795 -clock core_clock -reference_pin $ref_pin [get_ports {i_flush[*]}]
    # from gw_rob at 137 ps
    set_input_delay -max 237 -clock core_clock -reference_pin $ref_pin [get_ports {i_commit[*]}]
    # from gw_acct at 1266 ps
    set_input_delay -max 1367 -clock core_clock -reference_pin $ref_pin [get_ports {i_r1[*]}]
    # gw_busy, gw_rob, gw_sched need 923 ps, earlier budget kept
    set_output_delay -max 1049 -clock core_clock -reference_pin $ref_pin [get_ports {o_ds[*]}]
    # from gw_flush at 431 ps, earlier budget kept
    set_input_delay -max 558 -clock core_clock -reference_pin $ref_pin [get_ports {i_restore[*]}]
    # gw_acct needs 657 ps
    set_output_delay -max 757 -clock core_clock -reference_pin $ref_pin [get_ports {o_ds_kill[*]}]
  }
  gw_busy {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_late_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_late[*]}]
    # from gw_acct at 1266 ps
    set_input_delay -max 1367 -clock core_clock -reference_pin $ref_pin [get_ports {i_r1[*]}]
    # from gw_rat at 870 ps, earlier budget kept
    set_input_delay -max 1013 -clock core_clock -reference_pin $ref_pin [get_ports {i_ds[*]}]
    # gw_sched needs 387 ps
    set_output_delay -max 487 -clock core_clock -reference_pin $ref_pin [get_ports {o_src_ready[*]}]
    # gw_sched needs 321 ps, earlier budget kept
    set_output_delay -max 435 -clock core_clock -reference_pin $ref_pin [get_ports {o_src_poison[*]}]
    # from gw_sched at 696 ps
    set_input_delay -max 796 -clock core_clock -reference_pin $ref_pin [get_ports {i_wake_valid[*]}]
    # from gw_sched at 682 ps
    set_input_delay -max 782 -clock core_clock -reference_pin $ref_pin [get_ports {i_wake_tag[*]}]
    # from gw_sched at 703 ps
    set_input_delay -max 803 -clock core_clock -reference_pin $ref_pin [get_ports {i_wake_poison[*]}]
    # from gw_replay at 1335 ps
    set_input_delay -max 1436 -clock core_clock -reference_pin $ref_pin [get_ports {i_clear_mask[*]}]
    # from gw_replay at 1339 ps
    set_input_delay -max 1439 -clock core_clock -reference_pin $ref_pin [get_ports {i_cancel_mask[*]}]
    # from gw_replay at 133 ps
    set_input_delay -max 234 -clock core_clock -reference_pin $ref_pin [get_ports {i_slot_live[*]}]
    # from gw_freelist at 102 ps
    set_input_delay -max 202 -clock core_clock -reference_pin $ref_pin [get_ports {i_int_free[*]}]
    # from gw_freelist at 102 ps
    set_input_delay -max 203 -clock core_clock -reference_pin $ref_pin [get_ports {i_fp_free[*]}]
  }
  gw_rob {
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_cmp_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_cmp[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_late_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_late[*]}]
    # gw_flush needs 1782 ps
    set_output_delay -max 1883 -clock core_clock -reference_pin $ref_pin [get_ports {o_head_valid[*]}]
    # from gw_flush at 695 ps
    set_input_delay -max 795 -clock core_clock -reference_pin $ref_pin [get_ports {i_flush[*]}]
    # from gw_flush at 425 ps
    set_input_delay -max 526 -clock core_clock -reference_pin $ref_pin [get_ports {i_flush_pend[*]}]
    # from gw_acct at 1266 ps
    set_input_delay -max 1367 -clock core_clock -reference_pin $ref_pin [get_ports {i_r1[*]}]
    # gw_acct needs 1565 ps
    set_output_delay -max 1665 -clock core_clock -reference_pin $ref_pin [get_ports {o_pre_valid[*]}]
    # gw_acct needs 760 ps, earlier budget kept
    set_output_delay -max 866 -clock core_clock -reference_pin $ref_pin [get_ports {o_pre_row[*]}]
    # from gw_acct at 121 ps
    set_input_delay -max 221 -clock core_clock -reference_pin $ref_pin [get_ports {i_seq_next[*]}]
    # from gw_rat at 870 ps, earlier budget kept
    set_input_delay -max 1013 -clock core_clock -reference_pin $ref_pin [get_ports {i_ds[*]}]
    # from gw_replay at 1373 ps
    set_input_delay -max 1473 -clock core_clock -reference_pin $ref_pin [get_ports {i_miss[*]}]
    # engine ports, gw_acct, gw_capctl, gw_csr, gw_freelist, gw_rat, gw_top need 1261 ps
    set_output_delay -max 1361 -clock core_clock -reference_pin $ref_pin [get_ports {o_commit[*]}]
    # gw_flush needs 49 ps
    set_output_delay -max 150 -clock core_clock -reference_pin $ref_pin [get_ports {o_trap_req[*]}]
    # gw_acct, gw_tsel need 728 ps
    set_output_delay -max 828 -clock core_clock -reference_pin $ref_pin [get_ports {o_head_missed[*]}]
    # gw_flush needs 1715 ps
    set_output_delay -max 1816 -clock core_clock -reference_pin $ref_pin [get_ports {o_head_seq[*]}]
    # gw_flush needs 858 ps
    set_output_delay -max 959 -clock core_clock -reference_pin $ref_pin [get_ports {o_head_ftag[*]}]
  }
  gw_sched {
    # from gw_flush at 695 ps
    set_input_delay -max 795 -clock core_clock -reference_pin $ref_pin [get_ports {i_flush[*]}]
    # from gw_rat at 870 ps, earlier budget kept
    set_input_delay -max 1013 -clock core_clock -reference_pin $ref_pin [get_ports {i_ds[*]}]
    # from gw_busy at 1830 ps
    set_input_delay -max 1931 -clock core_clock -reference_pin $ref_pin [get_ports {i_src_ready[*]}]
    # from gw_busy at 1873 ps
    set_input_delay -max 1973 -clock core_clock -reference_pin $ref_pin [get_ports {i_src_poison[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports i_div_busy]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports i_fdiv_busy]
    # from gw_replay at 1335 ps
    set_input_delay -max 1436 -clock core_clock -reference_pin $ref_pin [get_ports {i_clear_mask[*]}]
    # from gw_replay at 1339 ps
    set_input_delay -max 1439 -clock core_clock -reference_pin $ref_pin [get_ports {i_cancel_mask[*]}]
    # from gw_replay at 133 ps
    set_input_delay -max 234 -clock core_clock -reference_pin $ref_pin [get_ports {i_slot_live[*]}]
    # engine ports need 651 ps
    set_output_delay -max 752 -clock core_clock -reference_pin $ref_pin [get_ports {o_iss_valid[*]}]
    # engine ports need 651 ps
    set_output_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {o_iss[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_late_valid[*]}]
    # from engine ports at 651 ps
    set_input_delay -max 751 -clock core_clock -reference_pin $ref_pin [get_ports {i_late[*]}]
    # from gw_replay at 143 ps
    set_input_delay -max 243 -clock core_clock -reference_pin $ref_pin [get_ports {i_phase[*]}]
    # gw_replay needs 314 ps
    set_output_delay -max 414 -clock core_clock -reference_pin $ref_pin [get_ports {o_load_sel_valid[*]}]
    # gw_replay needs 138 ps
    set_output_delay -max 239 -clock core_clock -reference_pin $ref_pin [get_ports {o_load_sel_entry[*]}]
    # gw_replay needs 593 ps
    set_output_delay -max 693 -clock core_clock -reference_pin $ref_pin [get_ports {o_load_sel[*]}]
    # gw_busy needs 783 ps
    set_output_delay -max 883 -clock core_clock -reference_pin $ref_pin [get_ports {o_wake_valid[*]}]
    # gw_busy needs 866 ps
    set_output_delay -max 967 -clock core_clock -reference_pin $ref_pin [get_ports {o_wake_tag[*]}]
    # gw_busy needs 874 ps
    set_output_delay -max 974 -clock core_clock -reference_pin $ref_pin [get_ports {o_wake_poison[*]}]
    # from gw_replay at 1252 ps
    set_input_delay -max 1352 -clock core_clock -reference_pin $ref_pin [get_ports {i_load_release_valid[*]}]
    # from gw_replay at 1293 ps
    set_input_delay -max 1394 -clock core_clock -reference_pin $ref_pin [get_ports {i_load_release_entry[*]}]
    # from gw_replay at 1276 ps
    set_input_delay -max 1377 -clock core_clock -reference_pin $ref_pin [get_ports {i_load_retry_valid[*]}]
    # from gw_replay at 1322 ps
    set_input_delay -max 1422 -clock core_clock -reference_pin $ref_pin [get_ports {i_load_retry_entry[*]}]
    # gw_acct needs 746 ps
    set_output_delay -max 846 -clock core_clock -reference_pin $ref_pin [get_ports {o_release[*]}]
    # gw_acct needs 746 ps
    set_output_delay -max 846 -clock core_clock -reference_pin $ref_pin [get_ports {o_kill[*]}]
  }
}
