+incdir+include
flash/cmb_flash_regs.v
flash/cmb_flash_engine.v
flash/cmb_flash_bist.v
flash/cmb_flash_collar.v
