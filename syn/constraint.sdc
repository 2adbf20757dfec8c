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

# Ports of the block
# A unit port wired to a port of the block keeps the block's own budget,
# because its other side lies outside the block. These are found by name,
# and the table lists the ports that the block renames on the way down.
set block_port_names {s_apb_* irq s_axis_* m_dac_* m_obs_sel}
array set block_ports_renamed {
  sbd_chain         s_data
  sbd_chain_input   s_data
  sbd_engine        s_obs_data
  sbd_capture       s_obs_data
  sbd_capture_rules s_obs_data
}
set design [current_design]
set reset_ports [get_ports -quiet rst_n]
set data_inputs {}
set block_inputs {}
set unit_inputs {}
set block_outputs {}
set unit_outputs {}
set patterns $block_port_names
if {[info exists block_ports_renamed($design)]} {
  lappend patterns {*}$block_ports_renamed($design)
}
proc block_port {port} {
  if {$::design eq "sbd_dpd"} {
    return 1
  }
  regsub {\[[0-9]+\]$} [get_name $port] {} bus
  foreach pattern $::patterns {
    if {[string match $pattern $bus]} {
      return 1
    }
  }
  return 0
}
foreach port [all_inputs] {
  if {[get_name $port] in {clk rst_n}} {
    continue
  }
  lappend data_inputs $port
  if {[block_port $port]} {
    lappend block_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
foreach port [all_outputs] {
  if {[block_port $port]} {
    lappend block_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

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

# Budgets against clk, skipped where a unit has no such port
proc input_budget {ports max min} {
  if {[llength $ports] > 0} {
    set_input_delay -clock clk -max $max {*}$::reference $ports
    set_input_delay -clock clk -min $min {*}$::reference $ports
  }
}
proc output_budget {ports max min} {
  if {[llength $ports] > 0} {
    set_output_delay -clock clk -max $max {*}$::reference $ports
    set_output_delay -clock clk -min $min {*}$::reference $ports
  }
}

# Block budgets
# Up to 30 % of the cycle outside the block for setup, and 50 ps for hold
set block_max 900
set block_min 50
input_budget  $block_inputs  $block_max $block_min
output_budget $block_outputs $block_max $block_min

# Unit budgets
# Both units at a boundary share one point in the cycle, so a path through
# any number of units adds up to at most one cycle. For setup the point is
# the half cycle: the driving unit must settle its output by then and the
# receiving unit may take the rest. For hold it is 20 ps after the clock,
# which clock-to-output alone gives: the driving unit must keep its old
# value until then and the receiving unit may assume no earlier change.
# Note that a path crossing a unit from port to port has no time of its
# own, and that the wire between two units and the skew between their
# clock trees belong to the top level.
set boundary_max [expr {$clk_period / 2}]
set boundary_min 20
input_budget  $unit_inputs  $boundary_max $boundary_min
output_budget $unit_outputs [expr {$clk_period - $boundary_max}] [expr {-$boundary_min}]

# Derived unit budgets
# syn/budgets.txt moves the setup point of some boundary bits off the half
# cycle, from the timing of the whole block. Its rows replace the max delays
# set above, and the hold points stay. Layout times a copy of this file, so
# there the table is found through SBD_BUDGETS. Without the table every
# unit port stays at the half cycle.
if {[info exists ::env(SBD_BUDGETS)]} {
  set budget_table $::env(SBD_BUDGETS)
} else {
  set budget_table [file join [file dirname [file normalize [info script]]] budgets.txt]
}
set budget_ports [dict create]
foreach port $unit_inputs {
  dict set budget_ports "input [get_name $port]" $port
}
foreach port $unit_outputs {
  dict set budget_ports "output [get_name $port]" $port
}
set budget_groups [dict create]
if {[file exists $budget_table]} {
  set channel [open $budget_table]
  while {[gets $channel line] >= 0} {
    lassign $line module bus first last direction delay
    if {$module ne $design} {
      continue
    }
    if {$first eq "-"} {
      set names [list $bus]
    } else {
      set names {}
      for {set bit $first} {$bit <= $last} {incr bit} {
        lappend names "$bus\[$bit\]"
      }
    }
    foreach name $names {
      if {[dict exists $budget_ports "$direction $name"]} {
        dict lappend budget_groups "$direction $delay" [dict get $budget_ports "$direction $name"]
      }
    }
  }
  close $channel
}
dict for {group ports} $budget_groups {
  lassign $group direction delay
  set_${direction}_delay -clock clk -max $delay {*}$reference $ports
}

# Reset
# The reset enters the block within the block budget and then crosses the
# die to every unit through a buffer tree of its own, for which we keep
# 500 ps. A unit therefore sees it 1,400 ps into the cycle at the latest.
# The tree only adds delay, so the block's 50 ps also holds for hold.
set reset_tree 500
if {[llength $reset_ports] > 0} {
  if {$design eq "sbd_dpd"} {
    set reset_max $block_max
  } else {
    set reset_max [expr {$block_max + $reset_tree}]
  }
  input_budget $reset_ports $reset_max $block_min
}

# Port drive and load
# Placement puts a BUFx2 on every port, so each input is driven by the
# neighbour's output buffer and each output sees the neighbour's input
# buffer (0.5 fF) and about 20 um of wire (0.17 fF/um).
if {[llength $data_inputs] > 0} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
}
set_load 4 [all_outputs]

# Before placement the reset has no buffer tree yet, and one cell driving
# every flop of a unit would swamp its timing. It is therefore driven
# ideally until layout, where the tree is built and the reset is driven
# like any other input.
if {$sbd_stage eq "layout" && [llength $reset_ports] > 0} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_ports
}
