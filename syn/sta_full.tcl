# Setup at the slow corner and hold at the fast corner of the joined netlist
define_corners WC BC
foreach lib $::env(SBD_WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(SBD_BC_LIBS) { read_liberty -corner BC $lib }
read_verilog $::env(SBD_NETLIST)
link_design $::env(SBD_TOP)
read_sdc $::env(SBD_SDC)

puts "== setup, slow corner"
report_checks -path_delay max -corner WC -group_path_count 3 -format end
puts "== hold, fast corner"
report_checks -path_delay min -corner BC -group_path_count 3 -format end
puts "== worst setup path"
report_checks -path_delay max -corner WC -fields {fanout}
puts "== worst hold path"
report_checks -path_delay min -corner BC
puts "== summary"
report_worst_slack -max
report_worst_slack -min
report_tns
puts "worst setup slack WC [format %.2f [sta::worst_slack -max -corner WC]]"
puts "worst hold slack BC [format %.2f [sta::worst_slack -min -corner BC]]"
puts "leaf cells [sta::network_leaf_instance_count]"
