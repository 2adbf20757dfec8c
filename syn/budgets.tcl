# Arrival and required time of every unit boundary net at the slow corner
foreach lib $::env(SBD_WC_LIBS) { read_liberty $lib }
read_verilog $::env(SBD_NETLIST)
link_design $::env(SBD_TOP)
read_sdc $::env(SBD_SDC)

# The units time the reset from 1,400 ps, so the block's paths from it do too
if {$design eq "sbd_dpd" && [llength $reset_ports] > 0} {
  set_input_delay -clock clk -max [expr {$block_max + $reset_tree}] $reset_ports
}

# Pin properties crash OpenSTA until the timing is up to date
set start [clock milliseconds]
report_worst_slack -max

set unit_modules [dict create]
foreach module [split [string trim $::env(SBD_UNIT_MODULES)]] {
  dict set unit_modules $module 1
}

# Unit instances at any depth, by full name
set units [dict create]
proc find_units {instance} {
  set children [$instance child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    if {[$child is_leaf]} {
      continue
    }
    set module [lindex [split [get_name [$child cell]] "\$"] 0]
    if {[dict exists $::unit_modules $module]} {
      dict set ::units [get_full_name $child] [list $child $module]
    } else {
      find_units $child
    }
  }
  $children finish
}
find_units [sta::top_instance]

# Unit instance of a leaf instance, or "" outside every unit
array set owner_of {}
proc owner {instance} {
  set name [get_full_name $instance]
  if {[info exists ::owner_of($name)]} {
    return $::owner_of($name)
  }
  if {[dict exists $::units $name]} {
    set owner $name
  } elseif {[set parent [$instance parent]] eq "NULL"} {
    set owner ""
  } else {
    set owner [owner $parent]
  }
  set ::owner_of($name) $owner
  return $owner
}

proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

proc latest_arrival {pin} {
  set latest ""
  foreach transition {rise fall} {
    set value [sta::pin_property $pin arrival_max_$transition]
    if {[finite $value] && ($latest eq "" || $value > $latest)} {
      set latest $value
    }
  }
  return $latest
}

proc earliest_required {pin} {
  set earliest ""
  foreach transition {rise fall} {
    set arrival [sta::pin_property $pin arrival_max_$transition]
    set slack [sta::pin_property $pin slack_max_$transition]
    if {[finite $arrival] && [finite $slack]} {
      set value [expr {$arrival + $slack}]
      if {$earliest eq "" || $value < $earliest} {
        set earliest $value
      }
    }
  }
  return $earliest
}

# Nets by driver pin
# Every unit pin names the leaf driver of its net, so a net is timed once
# however many levels of hierarchy it crosses. Loads inside the driving unit
# are left out because they carry none of its boundary paths.
set output [open $::env(SBD_BUDGET_POINTS) w]
array set net_of {}
set nets 0
set unit_pins 0
dict for {name entry} $units {
  lassign $entry instance module
  set pins [$instance pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    set port [get_name $pin]
    if {$port in {clk rst_n}} {
      continue
    }
    set net [$pin net]
    if {$net eq "NULL"} {
      continue
    }
    set drivers [sta::net_driver_pins $net]
    if {[llength $drivers] != 1} {
      continue
    }
    set driver [lindex $drivers 0]
    set key [get_full_name $driver]
    if {![info exists net_of($key)]} {
      if {[$driver is_top_level_port]} {
        set net_of($key) port
      } else {
        set driver_unit [owner [$driver instance]]
        if {$driver_unit eq ""} {
          set net_of($key) outside
        } else {
          set required ""
          set loads 0
          foreach load [sta::net_load_pins $net] {
            if {![$load is_top_level_port] && [owner [$load instance]] eq $driver_unit} {
              continue
            }
            incr loads
            set value [earliest_required $load]
            if {$value ne "" && ($required eq "" || $value < $required)} {
              set required $value
            }
          }
          if {$loads == 0} {
            set net_of($key) inside
          } else {
            incr nets
            if {$nets == 1} {
              set first [clock milliseconds]
            }
            set net_of($key) n$nets
            set arrival [latest_arrival $driver]
            puts $output [join [list net n$nets [expr {$arrival eq "" ? "-" : [format %.1f $arrival]}] \
                                  [expr {$required eq "" ? "-" : [format %.1f $required]}] $key]]
          }
        }
      }
    }
    incr unit_pins
    puts $output [join [list pin $net_of($key) $module $name $port [sta::pin_direction $pin]]]
  }
  $pins finish
}
close $output
set end [clock milliseconds]
puts "unit instances [dict size $units], unit pins $unit_pins, boundary nets $nets"
if {$nets > 1} {
  puts [format "timing %.1f s, then %.0f boundary nets per second" \
          [expr {($first - $start) / 1000.0}] [expr {($nets - 1) * 1000.0 / max(1, $end - $first)}]]
}
