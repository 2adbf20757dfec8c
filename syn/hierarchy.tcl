# Hierarchy of the whole-block synthesis, read by the flow after it reads
# the RTL. Every layout unit is kept as a module of its own, so the joined
# netlist has the unit boundaries that the layout budgets are set at, and no
# logic moves across them. In the top, the chain and the engine are black
# boxes, and the size-based hierarchy pass stops on a black box without a
# cost, so they count as zero gates.
foreach module [split [string trim $::env(SBD_KEEP_UNITS)]] {
  yosys setattr -mod -set keep_hierarchy 1 "$module\$*"
}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    rtlil::set_attr -mod -uint $module gate_cost_equivalent 0
  }
}
