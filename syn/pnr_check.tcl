set report_dir $::env(REPORT_DIR)
set corners {WC BC}
set failures {}
set lines {}

proc fail {message} {
  global failures
  lappend failures $message
}

proc note {message} {
  global lines
  lappend lines $message
}

# design and constraints
if {![file readable $::env(ODB)]} {
  fail "routed database $::env(ODB) is missing"
} elseif {![file readable $::env(RCX_RULES)]} {
  fail "extraction rules $::env(RCX_RULES) are missing"
} else {
  read_db $::env(ODB)
  define_corners {*}$corners
  foreach corner $corners {
    foreach lib $::env(${corner}_LIB_FILES) {
      read_liberty -corner $corner $lib
    }
  }
  read_sdc $::env(SDC)
  set_propagated_clock [all_clocks]
  set block [ord::get_db_block]
  set design [$block getName]

  # routing
  set unrouted 0
  set signal_nets 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  set cells 0
  foreach instance [$block getInsts] {
    if {[[$instance getMaster] getType] eq "CORE"} {
      incr cells
    }
  }
  note "cells $cells"
  note [format "cell area %.1f um2" [expr {[rsz::design_area] * 1e12}]]
  note "signal nets $signal_nets"
  note "unrouted nets $unrouted"
  if {$signal_nets == 0 || $unrouted != 0} {
    fail "$unrouted of $signal_nets signal nets are not routed"
  }

  # router DRC, from its report and from the flow metrics, which must agree
  if {![file readable $::env(DRC_REPORT)]} {
    fail "router DRC report $::env(DRC_REPORT) is missing"
  } elseif {![file readable $::env(ROUTE_METRICS)]} {
    fail "route metrics $::env(ROUTE_METRICS) are missing"
  } else {
    set file [open $::env(DRC_REPORT)]
    set violations [regexp -all -line {^\s*violation type:} [read $file]]
    close $file
    set file [open $::env(ROUTE_METRICS)]
    set metrics [read $file]
    close $file
    note "router DRC violations $violations"
    if {![regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $metrics -> counted]} {
      fail "no final DRC count in $::env(ROUTE_METRICS)"
    } elseif {$counted != $violations} {
      fail "router reported $counted DRC violations, its report lists $violations"
    } elseif {$violations != 0} {
      fail "$violations router DRC violations"
    }
  }

  # parasitics from the routed wires
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $report_dir/route.spef
  read_spef $report_dir/route.spef

  # clock, port delays and endpoints, listed in constraints.txt
  source [file join [file dirname [info script]] constraint_checks.tcl]
  if {[catch clock_period period]} {
    fail "clock cannot be checked: $period"
    set period none
  }
  note "clock period $period ps"
  if {![info exists ::env(CLOCK_PERIOD_PS)] || ![string is double -strict $::env(CLOCK_PERIOD_PS)]} {
    fail "no required clock period in CLOCK_PERIOD_PS"
  } elseif {$period eq "none"} {
    fail "no clock $check_clock on $check_clock_port alone"
  } elseif {$period != $::env(CLOCK_PERIOD_PS)} {
    fail "clock period is $period ps, not $::env(CLOCK_PERIOD_PS) ps"
  }
  set listing [open $report_dir/constraints.txt w]
  foreach {check command} {
    "port delay problems" {port_delay_problems $report_dir/constraints.sdc}
    "unconstrained endpoints" unconstrained_endpoints
  } {
    if {[catch $command found]} {
      fail "$check cannot be checked: $found"
      continue
    }
    note "$check [llength $found]"
    foreach item $found {
      puts $listing "$check: $item"
    }
    if {[llength $found] != 0} {
      fail "[llength $found] $check in constraints.txt, first [lindex $found 0]"
    }
  }
  close $listing

  # timing at both corners
  foreach corner $corners {
    foreach {check min_max} {setup max hold min} {
      set slack [sta::worst_slack -$min_max -corner $corner]
      if {![string is double -strict $slack] || abs($slack) > 1e6} {
        fail "$check slack at $corner is not a number ($slack)"
        continue
      }
      note [format "%s slack %s %.1f ps" $check $corner $slack]
      if {$slack < 0} {
        fail [format "%s slack at %s is %.1f ps" $check $corner $slack]
      }
    }
  }
  report_checks -path_delay max -corner WC -group_path_count 5 > $report_dir/route_setup_WC.rpt
  report_checks -path_delay min -corner BC -group_path_count 5 > $report_dir/route_hold_BC.rpt

  write_verilog $::env(NETLIST_OUT)
}

set out [open $report_dir/pnr_check.txt w]
foreach line $lines {
  puts $out "$::env(UNIT): $line"
}
foreach failure $failures {
  puts $out "$::env(UNIT): FAIL $failure"
}
if {[llength $failures] == 0} {
  puts $out "$::env(UNIT): PASS"
}
close $out
exit [expr {[llength $failures] != 0}]
