set check_clock core_clock
set check_clock_port i_clk

# clock period, or none without the clock on its port alone
proc clock_period {} {
  global check_clock check_clock_port
  set clock [get_clocks -quiet $check_clock]
  if {[llength $clock] != 1} {
    return none
  }
  set sources {}
  foreach pin [get_property $clock sources] {
    lappend sources [get_full_name $pin]
  }
  if {$sources ne [list $check_clock_port]} {
    return none
  }
  return [get_property $clock period]
}

# OpenSTA has no command that lists port delays, so they are read back from
# the constraints as write_sdc gives them, one port per line. Every input other
# than the clock port needs a minimum and a maximum delay on both edges against
# the rising clock edge, with the minimum below the maximum, and so does every
# output. Note that write_sdc gives a port whose minimum equals its maximum on
# both edges as one line without -min or -max. Such a line sets both bounds and
# so fails. A delay against the falling clock edge and a line that cannot be
# read are problems as well.
proc port_delay_problems {sdc_file} {
  global check_clock check_clock_port
  write_sdc -no_timestamp $sdc_file
  set clock_option " -clock \[get_clocks {$check_clock}\]"
  set delays [dict create]
  set problems {}
  set file [open $sdc_file]
  set number 0
  while {[gets $file line] >= 0} {
    incr number
    if {![regexp {^set_(input|output)_delay\s} $line]} {
      continue
    }
    if {![regexp {^set_(input|output)_delay (\S+)((?: -clock \[get_clocks \{[^\}]+\}\])?)((?: -[a-z_]+)*)(?: -reference_pin \[get_pins \{[^\}]+\}\])? \[get_ports \{([^\}]+)\}\]$} \
        $line -> direction value clock flags port] || ![string is double -strict $value]} {
      lappend problems "line $number of $sdc_file cannot be read"
      continue
    }
    if {$clock ne $clock_option} {
      continue
    }
    set edges {rise fall}
    set bounds {min max}
    set clock_fall 0
    foreach flag $flags {
      switch -- $flag {
        -rise - -fall {
          set edges [list [string range $flag 1 end]]
        }
        -min - -max {
          set bounds [list [string range $flag 1 end]]
        }
        -clock_fall {
          set clock_fall 1
        }
        -add_delay - -network_latency_included - -source_latency_included {
        }
        default {
          lappend problems "line $number of $sdc_file has the unknown option $flag"
        }
      }
    }
    if {$clock_fall} {
      lappend problems "line $number of $sdc_file times $direction $port against the falling edge of $check_clock"
      continue
    }
    foreach edge $edges {
      foreach bound $bounds {
        dict set delays $direction $port "$edge $bound" $value
      }
    }
  }
  close $file

  set ports 0
  foreach direction {input output} {
    foreach port [all_${direction}s] {
      set name [get_full_name $port]
      if {$direction eq "input" && $name eq $check_clock_port} {
        continue
      }
      incr ports
      set missing {}
      foreach edge {rise fall} {
        set values {}
        foreach bound {min max} {
          if {[dict exists $delays $direction $name "$edge $bound"]} {
            lappend values [dict get $delays $direction $name "$edge $bound"]
          } else {
            lappend missing "$edge $bound"
          }
        }
        lassign $values min max
        if {[llength $values] == 2 && $min >= $max} {
          lappend problems "$direction $name has a $edge minimum delay of $min, not below its maximum of $max"
        }
      }
      if {[llength $missing] != 0} {
        lappend problems "$direction $name has no [join $missing {, }] delay against $check_clock"
      }
    }
  }
  if {$ports == 0} {
    lappend problems "the design has no ports"
  }
  return $problems
}

# check_setup -unconstrained_endpoints returns only pass or fail, so the
# command below it is called for the pins, and the count in its message must
# match them.
proc unconstrained_endpoints {} {
  set pins {}
  foreach error [sta::check_timing_cmd 0 0 0 0 1 0 0] {
    set message [lindex $error 0]
    if {![regexp {There (?:is|are) ([0-9]+) unconstrained endpoints?\.} $message -> count]
        || $count != [llength $error] - 1} {
      error "unexpected result of the endpoint check: $message"
    }
    lappend pins {*}[lrange $error 1 end]
  }
  return $pins
}
