set wire $::env(WIRE_PS)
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
report_wns > /dev/null
set period [get_property [get_clocks core_clock] period]

proc unit_of {name} {
  set name [string trimleft $name \\]
  if {[regexp {^(u_[A-Za-z0-9_]+)\\?[./]} $name -> unit]} {
    return $unit
  }
  return top
}

# unconstrained pins read +-INF
proc number {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

# gw_freelist is dissolved by synthesis, its two register files remain
set instances [dict create]
foreach unit $::env(UNITS) {
  dict set instances $unit [list [string map {gw_ u_} $unit] {}]
}
if {[dict exists $instances gw_freelist]} {
  dict set instances gw_freelist [list u_freelist.u_int {o_pre_valid o_int_pre_valid o_pre o_int_pre \
    i_mapped i_int_mapped o_free o_int_free} u_freelist.u_fp {o_pre_valid o_fp_pre_valid \
    o_pre o_fp_pre i_mapped i_fp_mapped o_free o_fp_free}]
}

# worst arrival at the driver of an input, earliest required time of the
# receivers of an output outside the unit
set groups [dict create]
set order {}
dict for {unit pairs} $instances {
  set owner [string map {gw_ u_} $unit]
  foreach {instance renames} $pairs {
    foreach pin [get_pins $instance/*] {
      set pin_name [get_property $pin lib_pin_name]
      if {$pin_name eq ""} {
        set pin_name [lindex [split [get_full_name $pin] /] end]
      }
      set bus [regsub {\[[0-9]+\]$} $pin_name {}]
      if {$bus in {i_clk i_rst_n}} {
        continue
      }
      if {[dict exists $renames $bus]} {
        set bus [dict get $renames $bus]
      }
      set direction [get_property $pin direction]
      set key "$unit $bus"
      if {![dict exists $groups $key]} {
        lappend order $key
        dict set groups $key [dict create direction $direction bits 0 value -1e30 timed 0 \
          others {}]
      }
      set group [dict get $groups $key]
      dict incr group bits
      set iter [$pin connected_pin_iterator]
      while {[$iter has_next]} {
        set other [$iter next]
        set name [get_full_name $other]
        if {[$other is_top_level_port]} {
          set other_unit port
        } elseif {[$other is_leaf]} {
          set other_unit [unit_of $name]
        } else {
          continue
        }
        if {$other_unit eq $owner} {
          continue
        }
        if {$direction eq "input" && [$other is_driver]} {
          foreach rf {rise fall} {
            set arrival [get_property $other arrival_max_$rf]
            if {[number $arrival]} {
              dict set group value [expr {max([dict get $group value], $arrival)}]
              dict set group timed 1
            }
          }
        } elseif {$direction eq "output" && [$other is_load]} {
          foreach rf {rise fall} {
            set arrival [get_property $other arrival_max_$rf]
            set slack [get_property $other slack_max_$rf]
            if {[number $arrival] && [number $slack]} {
              set need [expr {$period - ($arrival + $slack)}]
              dict set group value [expr {max([dict get $group value], $need)}]
              dict set group timed 1
            }
          }
        } else {
          continue
        }
        if {$other_unit ni [dict get $group others]} {
          dict lappend group others $other_unit
        }
      }
      $iter finish
      dict set groups $key $group
    }
  }
}

foreach unit $::env(UNITS) {
  if {[lsearch -index 0 $order $unit] < 0} {
    puts "port_budgets: no port of $unit found in $::env(TOP)"
    exit 1
  }
}

# table, and the SDC lines of every unit
set table [open $::env(REPORT) w]
puts $table [format "%-12s %-24s %-6s %5s %9s %9s  %s" unit port dir bits ps max_ps neighbors]
set sdc [open $::env(SDC_OUT) w]
set current {}
foreach key $order {
  lassign $key unit bus
  set group [dict get $groups $key]
  set direction [dict get $group direction]
  set bits [dict get $group bits]
  set others [lsort [lmap other [dict get $group others] {
    expr {$other eq "port" ? "engine ports" : [string map {u_ gw_} $other]}
  }]]
  if {[dict get $group timed]} {
    set value [dict get $group value]
    set budget [expr {int(ceil($value + $wire))}]
    set shown [format %.1f $value]
  } else {
    set budget none
    set shown none
  }
  puts $table [format "%-12s %-24s %-6s %5d %9s %9s  %s" $unit $bus $direction $bits $shown \
    $budget [string map {{engine ports} port} [join $others ,]]]
  if {$budget eq "none"} {
    continue
  }
  if {$unit ne $current} {
    if {$current ne {}} {
      puts $sdc "  \}"
    }
    puts $sdc "  $unit \{"
    set current $unit
  }
  set ports [expr {$bits > 1 ? "\{$bus\[*\]\}" : $bus}]
  if {$direction eq "input"} {
    puts $sdc "    # from [join $others {, }] at [format %.0f $value] ps"
    puts $sdc "    set_input_delay -max $budget -clock core_clock \[get_ports $ports\]"
  } else {
    puts $sdc "    # [join $others {, }] [expr {[llength $others] > 1 || $others eq {{engine ports}} ? {need} : {needs}}] [format %.0f $value] ps"
    puts $sdc "    set_output_delay -max $budget -clock core_clock \[get_ports $ports\]"
  }
}
if {$current ne {}} {
  puts $sdc "  \}"
}
close $sdc
close $table
