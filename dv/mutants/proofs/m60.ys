# m60: the analyser's eight-bit count adds 2 with every bit, which wraps back
# to the same 4-bit sum. Types A, B and D in turn, each gold copy against its
# gate copy register by register, with the encode stage flattened into the
# analyser.

read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=0 -I gold/include gold/repair/cmb_analyzer_encode.v gold/repair/cmb_analyzer_alloc.v gold/repair/cmb_redundancy_analyzer.v
proc
flatten
opt_clean
rename cmb_redundancy_analyzer gold
design -stash gold
read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=0 -I gate/include gate/repair/cmb_analyzer_encode.v gate/repair/cmb_analyzer_alloc.v gate/repair/cmb_redundancy_analyzer.v
proc
flatten
opt_clean
rename cmb_redundancy_analyzer gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
design -reset

read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=1 -I gold/include gold/repair/cmb_analyzer_encode.v gold/repair/cmb_analyzer_alloc.v gold/repair/cmb_redundancy_analyzer.v
proc
flatten
opt_clean
rename cmb_redundancy_analyzer gold
design -stash gold
read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=1 -I gate/include gate/repair/cmb_analyzer_encode.v gate/repair/cmb_analyzer_alloc.v gate/repair/cmb_redundancy_analyzer.v
proc
flatten
opt_clean
rename cmb_redundancy_analyzer gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
design -reset

read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=3 -I gold/include gold/repair/cmb_analyzer_encode.v gold/repair/cmb_analyzer_alloc.v gold/repair/cmb_redundancy_analyzer.v
proc
flatten
opt_clean
rename cmb_redundancy_analyzer gold
design -stash gold
read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=3 -I gate/include gate/repair/cmb_analyzer_encode.v gate/repair/cmb_analyzer_alloc.v gate/repair/cmb_redundancy_analyzer.v
proc
flatten
opt_clean
rename cmb_redundancy_analyzer gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
