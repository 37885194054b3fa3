# worst path from the input ports PATH_FROM to every end bus, with no input budget
set report $::env(REPORT)
define_corners WC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach netlist $::env(NETLIST) {
  read_verilog $netlist
}
link_design $::env(TOP)
read_sdc $::env(SDC)
set_disable_timing [get_ports i_rst_n]

source [file join [file dirname [info script]] sta_procs.tcl]

# the input delay of the SDC is what the neighbor is allowed, left out here
set from [get_ports $::env(PATH_FROM)]
set_input_delay -max 0 -clock core_clock -reference_pin $ref_pin $from

set groups [dict create]
set order {}
foreach path_end [find_timing_paths -from $from -path_delay max -corner WC \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack] {
  set pins [[$path_end path] pins]
  set end [bus_name [lindex $pins 0]]
  set arrival [expr {[$path_end data_arrival_time] * 1e12}]
  if {[dict exists $groups $end]} {
    if {$arrival > [dict get $groups $end arrival]} {
      dict set groups $end arrival $arrival
      dict set groups $end levels [logic_levels $pins]
    }
    dict set groups $end slack [expr {min([dict get $groups $end slack], [$path_end slack] * 1e12)}]
    continue
  }
  lappend order $end
  dict set groups $end [dict create arrival $arrival levels [logic_levels $pins] \
    slack [expr {[$path_end slack] * 1e12}]]
}

set out [open $report w]
puts $out [format "%-10s %-7s %-10s %s" arrival levels slack endpoint]
foreach end [lsort -command {apply {{a b} {
  upvar groups groups
  expr {[dict get $groups $b arrival] > [dict get $groups $a arrival] ? 1 : -1}
}}} $order] {
  set group [dict get $groups $end]
  puts $out [format "%-10.1f %-7d %-10.1f %s" [dict get $group arrival] [dict get $group levels] \
    [dict get $group slack] $end]
}
close $out
