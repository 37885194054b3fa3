set report_dir $::env(REPORT_DIR)
set corners {WC BC}

define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# The reset net is not buffered before placement and loads every flop. Its
# port is disabled so that neither its paths nor its slew reach the data pins.
set_disable_timing [get_ports i_rst_n]

set clock_ports {}
foreach source [get_property [get_clocks *] sources] {
  lappend clock_ports [get_full_name $source]
}

proc picoseconds {seconds} {
  return [format %.1f [expr {$seconds * 1e12}]]
}

# yosys register names carry the bit and a cell-type suffix
proc bus_name {pin} {
  set name [get_full_name $pin]
  regsub {\$_[A-Z0-9_]+_/[A-Z]+$} $name {} name
  regsub {/[A-Z0-9]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# combinational cells between launch and capture
proc logic_levels {pins} {
  global clock_ports
  set seen [dict create]
  foreach pin $pins {
    if {[$pin is_top_level_port]} {
      continue
    }
    dict incr seen [get_full_name [$pin instance]]
  }
  set levels 0
  dict for {instance count} $seen {
    if {$count >= 2} {
      incr levels
    }
  }
  if {[lsearch -exact $clock_ports [get_full_name [lindex $pins end]]] >= 0} {
    incr levels -1
  }
  return $levels
}

proc path_table {corner min_max file count} {
  global clock_ports
  set out [open $file w]
  puts $out [format "%-9s %-6s %-60s %-60s %s" slack levels startpoint endpoint endpoints]
  set groups [dict create]
  set order {}
  set path_ends [find_timing_paths -path_delay $min_max -corner $corner \
    -group_path_count $count -endpoint_path_count 1 -sort_by_slack -slack_max 0]
  foreach path_end $path_ends {
    set pins [[$path_end path] pins]
    set start [lindex $pins end]
    if {[lsearch -exact $clock_ports [get_full_name $start]] >= 0} {
      set start [lindex $pins end-2]
    }
    set key "[bus_name $start] [bus_name [lindex $pins 0]]"
    if {[dict exists $groups $key]} {
      dict set groups $key count [expr {[dict get $groups $key count] + 1}]
      continue
    }
    lappend order $key
    dict set groups $key [dict create slack [picoseconds [$path_end slack]] \
      levels [logic_levels $pins] count 1]
  }
  foreach key $order {
    set group [dict get $groups $key]
    puts $out [format "%-9s %-6s %-60s %-60s %s" [dict get $group slack] \
      [dict get $group levels] [lindex $key 0] [lindex $key 1] [dict get $group count]]
  }
  close $out
  return [llength $path_ends]
}

set summary [open $report_dir/summary.txt w]
foreach corner $corners {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack -$min_max -corner $corner]
    puts $summary [format "%s_%s_worst %.1f" $check $corner $slack]
    set failing [path_table $corner $min_max $report_dir/${check}_$corner.txt 2000]
    puts $summary [format "%s_%s_failing_endpoints %d" $check $corner $failing]
  }
}
close $summary

report_checks -path_delay max -corner WC -group_path_count 5 -fields {fanout cap slew} \
  > $report_dir/setup_WC_paths.rpt
report_checks -path_delay min -corner BC -group_path_count 5 > $report_dir/hold_BC_paths.rpt
