+incdir+../../../rtl/include
../../tb/cmb_tb_pkg.sv
../../tb/cmb_tcam_model.sv
tb_tcam_model.sv
