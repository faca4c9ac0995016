+incdir+../../../rtl/include
../../checkers/cmb_rf_1r1w_checker.sv
tb_diag_capture.sv
