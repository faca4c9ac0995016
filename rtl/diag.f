+incdir+include
wrappers/cmb_rf_1r1w.v
collar/cmb_addr_scramble.v
diag/cmb_diag_capture.v
