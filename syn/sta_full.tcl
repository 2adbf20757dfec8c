# Setup and hold of the joined netlist at the slow and fast corners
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
report_checks -path_delay min
puts "== summary"
report_worst_slack -max
report_worst_slack -min
report_tns
foreach corner {WC BC} {
  puts "worst setup slack $corner [format %.2f [sta::worst_slack -max -corner $corner]]"
  puts "worst hold slack $corner [format %.2f [sta::worst_slack -min -corner $corner]]"
}
puts "leaf cells [sta::network_leaf_instance_count]"
