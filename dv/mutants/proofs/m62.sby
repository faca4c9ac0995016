# m62: the element's read count adds 2 with every one of its eight operations,
# which wraps back to the same 4-bit count. The module is combinational, so
# the miter needs no reset.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cmb_seq_element gold/seq/cmb_seq_element.v
prep -top cmb_seq_element
rename cmb_seq_element gold
design -stash gold
read_slang --top cmb_seq_element gate/seq/cmb_seq_element.v
prep -top cmb_seq_element
rename cmb_seq_element gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -anyseq

[files]
gold
gate
