# Port delays of the unit stubs as the SDC sets them
foreach lib $::env(SBD_WC_LIBS) {
  read_liberty $lib
}
set ::env(SBD_STAGE) synth

# The stubs are linked one after the other in one session, so the libraries
# are read only once. Linking a design drops the constraints of the one before.
set units [open $::env(SBD_STUB_LIST)]
while {[gets $units line] >= 0} {
  lassign $line module stub output
  read_verilog $stub
  link_design $module
  read_sdc $::env(SBD_SDC)
  write_sdc -no_timestamp $output
}
close $units
