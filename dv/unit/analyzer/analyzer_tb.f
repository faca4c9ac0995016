+incdir+../../../rtl/include
../../../rtl/repair/cmb_analyzer_encode.v
../../../rtl/repair/cmb_analyzer_alloc.v
../../../rtl/repair/cmb_redundancy_analyzer.v
../../checkers/cmb_redundancy_analyzer_checker.sv
tb_analyzer.sv
