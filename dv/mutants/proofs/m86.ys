# m86: the datalog window's zero fill is FAIL_WORDS bits wider, so its top
# bits fall off the 256-bit window and the window is unchanged. Each group's
# capture as cmb_ram_group builds it, gold copy against gate copy register by
# register, with the record buffer mapped to flops.

read_slang --top cmb_diag_capture -G GROUP=0 -G COLLARS=16 -G DEPTH=18 -I gold/include gold/wrappers/cmb_rf_1r1w.v gold/collar/cmb_addr_scramble.v gold/diag/cmb_diag_capture.v
proc
memory
flatten
opt_clean
rename cmb_diag_capture gold
design -stash gold
read_slang --top cmb_diag_capture -G GROUP=0 -G COLLARS=16 -G DEPTH=18 -I gate/include gate/wrappers/cmb_rf_1r1w.v gate/collar/cmb_addr_scramble.v gate/diag/cmb_diag_capture.v
proc
memory
flatten
opt_clean
rename cmb_diag_capture gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
design -reset

read_slang --top cmb_diag_capture -G GROUP=1 -G COLLARS=16 -G DEPTH=18 -I gold/include gold/wrappers/cmb_rf_1r1w.v gold/collar/cmb_addr_scramble.v gold/diag/cmb_diag_capture.v
proc
memory
flatten
opt_clean
rename cmb_diag_capture gold
design -stash gold
read_slang --top cmb_diag_capture -G GROUP=1 -G COLLARS=16 -G DEPTH=18 -I gate/include gate/wrappers/cmb_rf_1r1w.v gate/collar/cmb_addr_scramble.v gate/diag/cmb_diag_capture.v
proc
memory
flatten
opt_clean
rename cmb_diag_capture gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
design -reset

read_slang --top cmb_diag_capture -G GROUP=2 -G COLLARS=18 -G DEPTH=17 -I gold/include gold/wrappers/cmb_rf_1r1w.v gold/collar/cmb_addr_scramble.v gold/diag/cmb_diag_capture.v
proc
memory
flatten
opt_clean
rename cmb_diag_capture gold
design -stash gold
read_slang --top cmb_diag_capture -G GROUP=2 -G COLLARS=18 -G DEPTH=17 -I gate/include gate/wrappers/cmb_rf_1r1w.v gate/collar/cmb_addr_scramble.v gate/diag/cmb_diag_capture.v
proc
memory
flatten
opt_clean
rename cmb_diag_capture gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
design -reset

read_slang --top cmb_diag_capture -G GROUP=3 -G COLLARS=16 -G DEPTH=20 -I gold/include gold/wrappers/cmb_rf_1r1w.v gold/collar/cmb_addr_scramble.v gold/diag/cmb_diag_capture.v
proc
memory
flatten
opt_clean
rename cmb_diag_capture gold
design -stash gold
read_slang --top cmb_diag_capture -G GROUP=3 -G COLLARS=16 -G DEPTH=20 -I gate/include gate/wrappers/cmb_rf_1r1w.v gate/collar/cmb_addr_scramble.v gate/diag/cmb_diag_capture.v
proc
memory
flatten
opt_clean
rename cmb_diag_capture gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
