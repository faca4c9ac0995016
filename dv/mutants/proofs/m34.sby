# m34: the flash controller's aborted flag reset value

[tasks]
flash

[options]
mode prove

[engines]
abc &get -n; &scorr; &put; pdr

[script]
flash: read_slang --top cmb_flash_bist -I gold/include gold/flash/cmb_flash_regs.v gold/flash/cmb_flash_engine.v gold/flash/cmb_flash_bist.v
prep -top cmb_flash_bist
flatten
rename cmb_flash_bist gold
design -stash gold
flash: read_slang --top cmb_flash_bist -I gate/include gate/flash/cmb_flash_regs.v gate/flash/cmb_flash_engine.v gate/flash/cmb_flash_bist.v
prep -top cmb_flash_bist
flatten
rename cmb_flash_bist gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# Start both copies from one reset cycle
sim -clock in_clk -resetn in_rst_n -rstlen 1 -n 1 -w miter

# Undefined bits become free values, separately in each copy
opt_clean -purge
techmap
opt -fast
setundef -anyseq

[files]
gold
gate
