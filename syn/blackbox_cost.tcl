# The size-based hierarchy pass stops on a black box without a cost. The top
# that holds them is kept anyway, so they count as zero gates.
foreach module $::env(SYNTH_BLACKBOXES) {
  rtlil::set_attr -mod -uint $module gate_cost_equivalent 0
}
