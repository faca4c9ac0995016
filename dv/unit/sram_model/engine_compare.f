+incdir+../../../rtl/include
../../tb/cmb_tb_pkg.sv
tb_engine_reference_pkg.sv
tb_engine_compare.sv
