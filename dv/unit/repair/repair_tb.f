+incdir+../../../rtl/include
../../../rtl/repair/cmb_repair_register.v
../../../rtl/repair/cmb_repair_ctrl.v
../../checkers/cmb_repair_register_checker.sv
../../checkers/cmb_repair_ctrl_checker.sv
tb_repair.sv
