+incdir+rtl
rtl/sbd_ram_1r1w.v
rtl/sbd_ram_sp.v
rtl/sbd_cordic.v
rtl/sbd_cfr_search.v
rtl/sbd_cfr_gen.v
rtl/sbd_cfr_cancel.v
rtl/sbd_act_lane.v
rtl/sbd_actuator.v
rtl/sbd_regs.v
rtl/sbd_chain.v
rtl/sbd_dpd.v
