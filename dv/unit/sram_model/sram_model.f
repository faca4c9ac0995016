+incdir+../../../rtl/include
../../tb/cmb_tb_pkg.sv
../../tb/cmb_sram_model.sv
tb_sram_request_pkg.sv
tb_sram_driver.sv
tb_sram_model.sv
