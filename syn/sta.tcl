set report_dir $::env(REPORT_DIR)
set corners {WC BC}

# placed database in OpenROAD, or netlists before placement in OpenSTA
set placed [info exists ::env(ODB)]
if {$placed} {
  read_db $::env(ODB)
}
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
if {!$placed} {
  foreach netlist $::env(NETLIST) {
    read_verilog $netlist
  }
  link_design $::env(TOP)
}
read_sdc $::env(SDC)

# The reset net is not buffered before placement and loads every flop. Its
# port is disabled there, so that neither its paths nor its slew reach the
# data pins. After placement it is buffered and timed like any input.
if {$placed} {
  source $::env(SET_RC)
  estimate_parasitics -placement
} else {
  set_disable_timing [get_ports i_rst_n]
}

# clock, port delays and endpoints, listed in constraints.txt
source [file join [file dirname [info script]] constraint_checks.tcl]
set listing [open $report_dir/constraints.txt w]
if {[catch clock_period period]} {
  puts $listing "clock cannot be checked: $period"
  set period none
} elseif {$period eq "none"} {
  puts $listing "clock $check_clock is not on $check_clock_port alone"
}
set constraint_figures [list clock_period_ps $period]
foreach {key command} {
  port_delay_problems {port_delay_problems $report_dir/constraints.sdc}
  unconstrained_endpoints unconstrained_endpoints
} {
  if {[catch $command found]} {
    puts $listing "$key cannot be checked: $found"
    lappend constraint_figures $key none
    continue
  }
  foreach item $found {
    puts $listing "$key $item"
  }
  lappend constraint_figures $key [llength $found]
}
close $listing

source [file join [file dirname [info script]] sta_procs.tcl]

proc picoseconds {seconds} {
  return [format %.1f [expr {$seconds * 1e12}]]
}

# Kept modules appear as hierarchy (u_sched/...), flattened ones as a name
# prefix (u_acct.u_share...). Cells that abc created in gw_top itself, and
# the ports, have no unit.
proc unit_of {name} {
  set name [string trimleft $name \\]
  if {[regexp {^(u_[A-Za-z0-9_]+)\\?[./]} $name -> unit]} {
    return $unit
  }
  return top
}

proc pin_unit {pin} {
  if {[$pin is_top_level_port]} {
    return port
  }
  return [unit_of [get_full_name $pin]]
}

proc start_pin {pins} {
  global clock_ports
  set start [lindex $pins end]
  if {[lsearch -exact $clock_ports [get_full_name $start]] >= 0} {
    set start [lindex $pins end-2]
  }
  return $start
}

proc lookup {dictionary key default} {
  if {[dict exists $dictionary $key]} {
    return [dict get $dictionary $key]
  }
  return $default
}

proc path_ends {corner min_max count args} {
  return [find_timing_paths -path_delay $min_max -corner $corner \
    -group_path_count $count -endpoint_path_count 1 -sort_by_slack {*}$args]
}

# Paths are grouped by start and end register bus. The table holds every
# failing group, or the worst groups when fewer than ten fail.
proc path_table {corner min_max file args} {
  global endpoint_count
  set failing [llength [path_ends $corner $min_max $endpoint_count -slack_max 0 {*}$args]]
  set count [expr {max($failing, 2000)}]
  set groups [dict create]
  set order {}
  foreach path_end [path_ends $corner $min_max $count {*}$args] {
    set pins [[$path_end path] pins]
    set start [start_pin $pins]
    set end [lindex $pins 0]
    set key "[bus_name $start] [bus_name $end]"
    set fail [expr {[$path_end slack] < 0}]
    if {[dict exists $groups $key]} {
      dict set groups $key endpoints [expr {[dict get $groups $key endpoints] + 1}]
      dict set groups $key failing_endpoints \
        [expr {[dict get $groups $key failing_endpoints] + $fail}]
      continue
    }
    lappend order $key
    dict set groups $key [dict create slack [picoseconds [$path_end slack]] \
      levels [logic_levels $pins] endpoints 1 failing_endpoints $fail \
      start_unit [pin_unit $start] end_unit [pin_unit $end]]
  }

  set out [open $file w]
  puts $out [format "%-9s %-6s %-11s %-11s %-9s %-60s %s" slack levels start_unit end_unit \
    failing startpoint endpoint]
  set shown 0
  foreach key $order {
    set group [dict get $groups $key]
    if {[dict get $group failing_endpoints] == 0 && $shown >= 10} {
      break
    }
    puts $out [format "%-9s %-6s %-11s %-11s %-9s %-60s %s" [dict get $group slack] \
      [dict get $group levels] [dict get $group start_unit] [dict get $group end_unit] \
      [dict get $group failing_endpoints] [lindex $key 0] [lindex $key 1]]
    incr shown
  }
  close $out

  # the same paths by start and end unit
  set pairs [dict create]
  foreach key $order {
    set group [dict get $groups $key]
    set pair "[dict get $group start_unit] [dict get $group end_unit]"
    if {![dict exists $pairs $pair]} {
      dict set pairs $pair [dict create slack [dict get $group slack] \
        levels [dict get $group levels] failing 0 groups 0]
    }
    dict set pairs $pair failing \
      [expr {[dict get $pairs $pair failing] + [dict get $group failing_endpoints]}]
    dict set pairs $pair groups [expr {[dict get $pairs $pair groups] + 1}]
  }
  set out [open [file rootname $file]_units.txt w]
  puts $out [format "%-9s %-6s %-11s %-11s %-9s %s" slack levels start_unit end_unit failing groups]
  dict for {pair info} $pairs {
    puts $out [format "%-9s %-6s %-11s %-11s %-9s %s" [dict get $info slack] \
      [dict get $info levels] [lindex $pair 0] [lindex $pair 1] [dict get $info failing] \
      [dict get $info groups]]
  }
  close $out
  return $failing
}

# cells, flops and area per unit
set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
set units [dict create]
set flops [dict create]
set area [dict create]
foreach inst [get_cells -hierarchical *] {
  set lib_cell [$inst liberty_cell]
  if {$lib_cell eq "NULL"} {
    continue
  }
  set name [get_full_name $inst]
  set unit [unit_of $name]
  dict incr units $unit
  dict set area $unit [expr {[lookup $area $unit 0.0] + [get_property $lib_cell area]}]
  dict incr flops $unit [dict exists $registers $name]
}

# capture pins per unit, outputs under port
set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend endpoints [pin_unit $pin] $pin
}
dict set endpoints port [all_outputs]
set endpoint_count 0
dict for {unit pins} $endpoints {
  incr endpoint_count [llength $pins]
}

# A check without a timed path gets the infinity of OpenSTA (1e30 s) as its
# worst slack, so anything past 1e6 ps is written as none and fails.
set summary [open $report_dir/summary.txt w]
foreach {key value} $constraint_figures {
  puts $summary "$key $value"
}
foreach corner $corners {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack -$min_max -corner $corner]
    if {[string is double -strict $slack] && abs($slack) <= 1e6} {
      set slack [format %.1f $slack]
    } else {
      set slack none
    }
    puts $summary "${check}_${corner}_worst $slack"
    set failing [path_table $corner $min_max $report_dir/${check}_$corner.txt]
    puts $summary [format "%s_%s_failing_endpoints %d" $check $corner $failing]
  }
}

# Once the reset is timed, its paths lead the tables, so the paths that
# start at a flop are given on their own as well.
if {$placed} {
  foreach {corner check min_max} {WC setup max BC hold min} {
    path_table $corner $min_max $report_dir/${check}_${corner}_registers.txt \
      -from [all_registers -clock_pins]
  }
}

# a unit's slack is that of the worst path captured in it
set unit_file [open $report_dir/units.txt w]
puts $unit_file [format "%-12s %9s %7s %11s %9s %9s %9s %9s" unit cells flops area_um2 \
  setup_WC setup_BC hold_WC hold_BC]
foreach unit [lsort [dict keys $endpoints]] {
  set line [format "%-12s %9d %7d %11.1f" $unit [lookup $units $unit 0] \
    [lookup $flops $unit 0] [lookup $area $unit 0.0]]
  foreach {corner min_max} {WC max BC max WC min BC min} {
    set worst [path_ends $corner $min_max 1 -to [dict get $endpoints $unit]]
    if {[llength $worst] == 0} {
      append line [format " %9s" none]
    } else {
      append line [format " %9s" [picoseconds [[lindex $worst 0] slack]]]
    }
  }
  puts $unit_file $line
}
foreach unit [lsort [dict keys $units]] {
  if {![dict exists $endpoints $unit]} {
    puts $unit_file [format "%-12s %9d %7d %11.1f %9s %9s %9s %9s" $unit [dict get $units $unit] \
      [lookup $flops $unit 0] [dict get $area $unit] none none none none]
  }
}
close $unit_file

set cells 0
set flop_total 0
set area_total 0.0
dict for {unit count} $units {
  incr cells $count
  incr flop_total [dict get $flops $unit]
  set area_total [expr {$area_total + [dict get $area $unit]}]
}
puts $summary "cells $cells"
puts $summary "flops $flop_total"
puts $summary [format "area_um2 %.1f" $area_total]
close $summary

report_checks -path_delay max -corner WC -group_path_count 5 -fields {fanout cap slew} \
  > $report_dir/setup_WC_paths.rpt
report_checks -path_delay min -corner BC -group_path_count 5 > $report_dir/hold_BC_paths.rpt
