[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_slang -I . --top fv_cfr_search sbd_cordic.v sbd_cfr_peak.v sbd_cfr_alpha.v sbd_cfr_search_ctrl.v sbd_cfr_alloc.v sbd_cfr_search.v fv_cfr_search.sv
prep -top fv_cfr_search

[files]
../../rtl/sbd_defs.vh
../../rtl/sbd_cordic.v
../../rtl/sbd_cfr_peak.v
../../rtl/sbd_cfr_alpha.v
../../rtl/sbd_cfr_search_ctrl.v
../../rtl/sbd_cfr_alloc.v
../../rtl/sbd_cfr_search.v
fv_cfr_search.sv
