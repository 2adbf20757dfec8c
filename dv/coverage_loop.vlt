`verilator_config
// Chain datapath of the closed-loop coverage build
// The top-level cases reach every line of these files on their own, and the
// closed-loop runs spend most of their time in them, so their line counters
// are left out of the closed-loop bench only
coverage_off -file "*rtl/sbd_cfr_*.v"
coverage_off -file "*rtl/sbd_cordic.v"
coverage_off -file "*rtl/sbd_act_lane.v"
coverage_off -file "*rtl/sbd_act_history.v"
coverage_off -file "*rtl/sbd_act_output.v"
