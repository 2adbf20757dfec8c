[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . --top fv_ownership sbd_regs_chain.v sbd_regs.v sbd_engine_regs.v sbd_sequencer.v sbd_sequencer_record.v fv_compare_stub.sv fv_unit.sv fv_ownership.sv
prep -top fv_ownership

[files]
../../rtl/sbd_defs.vh
../../rtl/sbd_regs.vh
../../rtl/sbd_regs_sel.vh
../../rtl/sbd_regs_chain.v
../../rtl/sbd_regs.v
../../rtl/sbd_engine_regs.v
../../rtl/sbd_sequencer.v
../../rtl/sbd_sequencer_record.v
fv_compare_stub.sv
fv_unit.sv
fv_ownership.sv
