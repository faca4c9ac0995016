# m53: the flash collar's pulse output flop reset value

[tasks]
collar

[options]
mode prove

[engines]
abc &get -n; &scorr; &put; pdr

[script]
collar: read_slang --top cmb_flash_collar gold/flash/cmb_flash_collar.v
prep -top cmb_flash_collar
rename cmb_flash_collar gold
design -stash gold
collar: read_slang --top cmb_flash_collar gate/flash/cmb_flash_collar.v
prep -top cmb_flash_collar
rename cmb_flash_collar gate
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
