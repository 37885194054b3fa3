read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
foreach netlist $::env(NETLIST) {
  read_verilog $netlist
}
link_design $::env(TOP)
read_sdc $::env(SDC)

# as in syn/sta.tcl, the unbuffered reset is not timed before placement
set_disable_timing [get_ports i_rst_n]
set_dont_use $::env(DONT_USE_CELLS)

proc slacks {} {
  set line {}
  foreach corner {WC BC} {
    foreach {check min_max} {setup max hold min} {
      lappend line [format "%s_%s %.1f ps" $check $corner [sta::worst_slack -$min_max -corner $corner]]
    }
  }
  return [join $line ", "]
}

proc cell_count {} {
  return [llength [[ord::get_db_block] getInsts]]
}

set report [open $::env(REPORT) w]
set before [cell_count]
puts $report "before: $before cells, [slacks]"

# Hold buffers go in with the margin of the layout flow and without
# parasitics, because nothing is placed yet. No buffer may cost a setup
# violation.
repair_timing -hold -hold_margin $::env(HOLD_MARGIN) -verbose

set after [cell_count]
puts $report "after: $after cells, [slacks]"
puts $report "hold buffers [expr {$after - $before}]"
close $report
write_verilog $::env(NETLIST_OUT)
