../../checkers/cmb_tap_checker.sv
../../checkers/cmb_tap_regif_checker.sv
../../checkers/cmb_reg_arbiter_checker.sv
../../checkers/cmb_apb_slave_checker.sv
cmb_access_block_model.sv
cmb_tap_bfm.sv
cmb_apb_bfm.sv
cmb_access_tb.sv
