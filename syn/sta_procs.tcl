set clock_ports {}
foreach source [get_property [get_clocks *] sources] {
  lappend clock_ports [get_full_name $source]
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
