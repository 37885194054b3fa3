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

# Budgets already in the SDC are never lowered, so that a new derivation
# cannot relax a unit that was laid out against them.
set committed [dict create]
set file [open $::env(SDC)]
set block {}
while {[gets $file line] >= 0} {
  if {[regexp {^  (gw_[a-z_]+) \{$} $line -> block]} {
    continue
  }
  if {[regexp {^    set_(input|output)_delay -max ([0-9]+) .*\[get_ports \{?([A-Za-z0-9_]+)(?:\[\*\])?\}?\]$} \
      $line -> direction value bus]} {
    dict set committed [list $block $bus] $value
  }
}
close $file

# gw_freelist is dissolved by synthesis, its two register files remain
set instances [dict create]
set nets [dict create]
foreach unit $::env(UNITS) {
  dict set instances $unit [list [string map {gw_ u_} $unit] {}]
}
if {[dict exists $instances gw_freelist]} {
  dict set instances gw_freelist [list u_freelist.u_int {o_pre_valid o_int_pre_valid o_pre o_int_pre \
    i_mapped i_int_mapped o_free o_int_free} u_freelist.u_fp {o_pre_valid o_fp_pre_valid \
    o_pre o_fp_pre i_mapped i_fp_mapped o_free o_fp_free}]
}

# A dissolved gw_sched leaves its four parts. Their ports that are ports of
# gw_sched are listed, and the * entry drops the others. The release and
# kill counts come from its own logic, so they are followed by their nets.
if {[dict exists $instances gw_sched] && [llength [get_cells -quiet u_sched]] == 0} {
  dict set instances gw_sched [list \
    u_sched.u_write {i_ds i_ds i_src_ready i_src_ready i_src_poison i_src_poison \
      i_flush i_flush * {}} \
    u_sched.u_ready {i_div_busy i_div_busy i_fdiv_busy i_fdiv_busy i_clear_mask i_clear_mask \
      i_cancel_mask i_cancel_mask i_slot_live i_slot_live * {}} \
    u_sched.u_select {o_iss_valid o_iss_valid o_iss o_iss i_late_valid i_late_valid i_late i_late \
      i_phase i_phase o_load_sel_valid o_load_sel_valid o_load_sel_entry o_load_sel_entry \
      o_load_sel o_load_sel i_clear_mask i_clear_mask i_cancel_mask i_cancel_mask i_flush i_flush \
      i_slot_live i_slot_live o_bus_valid o_wake_valid o_bus_tag o_wake_tag \
      o_bus_poison o_wake_poison * {}} \
    u_sched.u_release {i_clear_mask i_clear_mask i_load_release_valid i_load_release_valid \
      i_load_release_entry i_load_release_entry i_load_retry_valid i_load_retry_valid \
      i_load_retry_entry i_load_retry_entry i_flush i_flush * {}}]
  dict set nets gw_sched {o_release sched_release o_kill sched_kill}
}

# worst arrival at the driver of an input, earliest required time of the
# receivers of an output outside the unit
proc follow {group pin direction owner {instance {}}} {
  global period
  set outside 0
  set sibling 0
  set iter [$pin connected_pin_iterator]
  while {[$iter has_next]} {
    set other [$iter next]
    if {[$other is_top_level_port]} {
      set other_unit port
    } elseif {[$other is_leaf]} {
      set other_unit [unit_of [get_full_name $other]]
    } else {
      continue
    }
    if {$other_unit eq $owner} {
      set name [string map {\\ {}} [get_full_name $other]]
      if {$instance ne {} && ![string match "$instance/*" $name]} {
        set sibling 1
      }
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
    set outside 1
    if {$other_unit ni [dict get $group others]} {
      dict lappend group others $other_unit
    }
  }
  $iter finish
  return [list $group $outside $sibling]
}

proc group_of {key direction} {
  global groups order
  if {![dict exists $groups $key]} {
    lappend order $key
    dict set groups $key [dict create direction $direction bits {} value -1e30 timed 0 \
      others {}]
  }
  return [dict get $groups $key]
}

# A port that feeds several parts of a dissolved unit is counted once per
# bit. A bit of a part that reaches only other parts of the unit is no port
# of the unit.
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
      set bit [regsub {^[^[]*} $pin_name {}]
      if {$bus in {i_clk i_rst_n}} {
        continue
      }
      if {[dict exists $renames $bus]} {
        set bus [dict get $renames $bus]
      } elseif {[dict exists $renames *]} {
        continue
      }
      set direction [get_property $pin direction]
      set key "$unit $bus"
      lassign [follow [group_of $key $direction] $pin $direction $owner $instance] \
        group outside sibling
      if {$outside || !$sibling} {
        dict set group bits [lsort -unique [concat [dict get $group bits] [list $bit]]]
      }
      dict set groups $key $group
    }
  }
}

dict for {unit ports} $nets {
  set owner [string map {gw_ u_} $unit]
  foreach {bus net} $ports {
    set found [get_nets -quiet "$net\[*\]"]
    if {[llength $found] == 0} {
      puts "port_budgets: no net $net for $bus of $unit in $::env(TOP)"
      exit 1
    }
    set key "$unit $bus"
    set group [group_of $key output]
    foreach bit_net $found {
      set pins [get_pins -quiet -of_objects $bit_net]
      if {[llength $pins] == 0} {
        continue
      }
      lassign [follow $group [lindex $pins 0] output $owner] group outside
      dict set group bits [lsort -unique [concat [dict get $group bits] \
        [list [regsub {^[^[]*} [get_full_name $bit_net] {}]]]]
    }
    dict set groups $key $group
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
puts $table [format "%-12s %-24s %-6s %5s %9s %9s %9s  %s" unit port dir bits ps max_ps sdc_ps neighbors]
set sdc [open $::env(SDC_OUT) w]
set current {}
set below {}
foreach key $order {
  lassign $key unit bus
  set group [dict get $groups $key]
  set direction [dict get $group direction]
  set bits [llength [dict get $group bits]]
  set others [lsort [lmap other [dict get $group others] {
    expr {$other eq "port" ? "engine ports" :
      $other eq "top" ? "gw_top" : [string map {u_ gw_} $other]}
  }]]
  set earlier none
  if {[dict exists $committed [list $unit $bus]]} {
    set earlier [dict get $committed [list $unit $bus]]
  }
  set kept 0
  if {[dict get $group timed]} {
    set value [dict get $group value]
    set budget [expr {int(ceil($value + $wire))}]
    set shown [format %.1f $value]
    if {$earlier eq "none" || $earlier < $budget} {
      lappend below "$unit $bus"
    } elseif {$earlier > $budget} {
      set budget $earlier
      set kept 1
    }
  } else {
    set budget $earlier
    set shown none
    set kept [expr {$earlier ne "none"}]
  }
  puts $table [format "%-12s %-24s %-6s %5d %9s %9s %9s  %s" $unit $bus $direction $bits $shown \
    $budget $earlier [string map {{engine ports} port} [join $others ,]]]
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
  if {$shown eq "none"} {
    set reason "no timed neighbor"
  } elseif {$direction eq "input"} {
    set reason "from [join $others {, }] at [format %.0f $value] ps"
  } else {
    set reason "[join $others {, }] [expr {[llength $others] > 1 || $others eq {{engine ports}} ? {need} : {needs}}] [format %.0f $value] ps"
  }
  if {$kept} {
    append reason ", earlier budget kept"
  }
  puts $sdc "    # $reason"
  puts $sdc "    set_${direction}_delay -max $budget -clock core_clock -reference_pin \$ref_pin \[get_ports $ports\]"
}
if {$current ne {}} {
  puts $sdc "  \}"
}
close $sdc

# ports whose SDC budget is missing or below the present engine's
puts $table "budgets below the engine: [llength $below]"
foreach port $below {
  puts $table "below: $port"
}
close $table
