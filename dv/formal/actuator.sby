[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top fv_actuator sbd_ram_1r1w.v sbd_act_lane.v sbd_act_bank.v sbd_act_history.v sbd_act_output.v sbd_actuator.v fv_actuator.sv
prep -top fv_actuator

[files]
../../rtl/sbd_defs.vh
../../rtl/sbd_ram_1r1w.v
../../rtl/sbd_act_lane.v
../../rtl/sbd_act_bank.v
../../rtl/sbd_act_history.v
../../rtl/sbd_act_output.v
../../rtl/sbd_actuator.v
fv_actuator.sv
