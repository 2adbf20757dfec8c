# Setup and hold of a synthesized netlist at the slow and fast corners
define_corners WC BC
foreach lib $::env(SBD_WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(SBD_BC_LIBS) { read_liberty -corner BC $lib }
read_verilog $::env(SBD_NETLIST)
link_design $::env(SBD_TOP)
read_sdc $::env(SBD_SDC)

set corner_name {WC slow BC fast}
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    puts "== $check, [dict get $corner_name $corner] corner"
    report_checks -path_delay $min_max -corner $corner -group_path_count 3 -format end
  }
}
puts "== worst setup path"
report_checks -path_delay max -fields {fanout}
puts "== worst hold path"
report_checks -path_delay min -fields {fanout}

# Worst slack by the kind of path that ends worst at each endpoint. A path
# from an input port to an output port crosses the unit without a flop, and
# the unit budgets leave it no time. Only the layout units ask for this,
# because it walks every endpoint.
if {[info exists ::env(SBD_PATH_KINDS)]} {
  proc path_end {pin} {
    set name [get_full_name $pin]
    if {[string first / $name] >= 0} {
      return flop
    }
    if {$name eq "rst_n"} {
      return reset
    }
    return port
  }
  puts "== kinds of path"
  foreach corner {WC BC} {
    foreach {check min_max} {setup max hold min} {
      set worst [dict create]
      foreach path_end [find_timing_paths -path_delay $min_max -corner $corner \
                          -group_path_count 1000000 -endpoint_path_count 1] {
        set path [$path_end path]
        set kind "[path_end [[$path start_path] pin]] to [path_end [$path pin]]"
        set slack [$path_end slack]
        if {![dict exists $worst $kind] || $slack < [dict get $worst $kind]} {
          dict set worst $kind $slack
        }
      }
      foreach kind [lsort [dict keys $worst]] {
        puts [format "%s %s %-16s %9.1f" $check $corner $kind [expr {[dict get $worst $kind] * 1e12}]]
      }
    }
  }
}

puts "== summary"
report_worst_slack -max
report_worst_slack -min
report_tns
foreach corner {WC BC} {
  puts "worst setup slack $corner [format %.2f [sta::worst_slack -max -corner $corner]]"
  puts "worst hold slack $corner [format %.2f [sta::worst_slack -min -corner $corner]]"
}
puts "cells [llength [get_cells -hierarchical *]]"
