+incdir+../rtl/include
tb/cmb_tb_pkg.sv
tb/cmb_tb_ecc_pkg.sv
tb/cmb_sram_model.sv
tb/cmb_tcam_model.sv
tb/cmb_tb_flash_pkg.sv
tb/cmb_flash_bank_model.sv
tb/cmb_fuse_model.sv
tb/cmb_tap_bfm.sv
tb/cmb_apb_bfm.sv
tb/cmb_tb_power_monitor.sv
tb/cmb_tb_top.sv
tb/cmb_tb_openocd.sv
tb/cmb_bitbang_dpi.c
