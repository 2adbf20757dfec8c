# 327.68 MHz, times in ps as ASAP7 expects
set clk_period 3052

# SBD_STAGE is synth for the netlist checks and layout for place and route
if {[info exists ::env(SBD_STAGE)]} {
  set sbd_stage $::env(SBD_STAGE)
} else {
  set sbd_stage synth
}
if {$sbd_stage ne "synth" && $sbd_stage ne "layout"} {
  error "SBD_STAGE must be synth or layout, not $sbd_stage"
}

# A purely combinational unit has no clock port, so its ports are timed
# against a virtual clock of the same period
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clk_period $clock_ports
} else {
  create_clock -name clk -period $clk_period
}

set reset_ports [get_ports -quiet rst_n]
set data_inputs [all_inputs]
foreach port [concat $clock_ports $reset_ports] {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}

# Port budgets: 30 % of the cycle outside the block at most, 50 ps hold.
# The flops of the neighbouring units sit on the same clock tree, so in
# layout the port delays count from the clock as it reaches one of our own
# flops, not from the clock root. Without that, every input that goes
# straight to a flop misses hold by the whole insertion delay.
set reference {}
if {$sbd_stage eq "layout"} {
  set clock_pins [all_registers -clock_pins]
  if {[llength $clock_pins] > 0} {
    set reference [list -reference_pin [lindex $clock_pins 0]]
  }
}
set_input_delay  -clock clk -max 900 {*}$reference $data_inputs
set_input_delay  -clock clk -min 50  {*}$reference $data_inputs
set_output_delay -clock clk -max 900 {*}$reference [all_outputs]
set_output_delay -clock clk -min 50  {*}$reference [all_outputs]

# The reset fans out to every flop and is only buffered during placement,
# so the netlist checks leave it untimed. In layout it gets the same budgets
# as the data pins, which also times the reset gating of the output valids.
if {[llength $reset_ports] > 0} {
  if {$sbd_stage eq "layout"} {
    set_input_delay -clock clk -max 900 {*}$reference $reset_ports
    set_input_delay -clock clk -min 50  {*}$reference $reset_ports
  } else {
    set_false_path -from $reset_ports
  }
}
