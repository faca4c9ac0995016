# m23: the pass control's sequential flag reset value, for every group

[tasks]
group0
group1
group2
group3

[options]
mode prove

[engines]
abc &get -n; &scorr; &put; pdr

[script]
group0: read_slang --top cmb_seq_pass -G GROUP=0 -I gold/include gold/seq/cmb_seq_pass.v
group1: read_slang --top cmb_seq_pass -G GROUP=1 -I gold/include gold/seq/cmb_seq_pass.v
group2: read_slang --top cmb_seq_pass -G GROUP=2 -I gold/include gold/seq/cmb_seq_pass.v
group3: read_slang --top cmb_seq_pass -G GROUP=3 -I gold/include gold/seq/cmb_seq_pass.v
prep -top cmb_seq_pass
flatten
rename cmb_seq_pass gold
design -stash gold
group0: read_slang --top cmb_seq_pass -G GROUP=0 -I gate/include gate/seq/cmb_seq_pass.v
group1: read_slang --top cmb_seq_pass -G GROUP=1 -I gate/include gate/seq/cmb_seq_pass.v
group2: read_slang --top cmb_seq_pass -G GROUP=2 -I gate/include gate/seq/cmb_seq_pass.v
group3: read_slang --top cmb_seq_pass -G GROUP=3 -I gate/include gate/seq/cmb_seq_pass.v
prep -top cmb_seq_pass
flatten
rename cmb_seq_pass gate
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
