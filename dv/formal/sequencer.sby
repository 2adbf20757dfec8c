[options]
mode prove
depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top fv_sequencer sbd_sequencer.v sbd_sequencer_record.v fv_compare_stub.sv fv_unit.sv fv_sequencer.sv
prep -top fv_sequencer

[files]
../../rtl/sbd_defs.vh
../../rtl/sbd_regs.vh
../../rtl/sbd_sequencer.v
../../rtl/sbd_sequencer_record.v
fv_compare_stub.sv
fv_unit.sv
fv_sequencer.sv
