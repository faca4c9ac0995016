+incdir+include
wrappers/cmb_sync_2ff.v
wrappers/cmb_reset_sync.v
wrappers/cmb_rf_1r1w.v
