wrappers/cmb_sync_2ff.v
wrappers/cmb_reset_sync.v
access/cmb_tap.v
access/cmb_tap_regif_clk.v
access/cmb_tap_regif.v
access/cmb_reg_arbiter.v
access/cmb_apb_slave.v
