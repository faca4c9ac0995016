+incdir+../../../rtl/include
../../checkers/cmb_flash_bist_checker.sv
tb_flash_bank.sv
tb_flash.sv
