+incdir+../../../rtl/include
../../../rtl/diag/cmb_diag_syndrome.v
../../checkers/cmb_diag_syndrome_checker.sv
tb_syndrome.sv
