# Datalog buffer under the stall policy, by k-induction, for group 0 (18
# records) and for group 2 (18 collars, 17 records). The payload is
# abstracted to a tag: every failing loggable read carries its sequence
# number in shadow_cycle[4:0], and the rest of the record is free. Resume
# runs are left out because they never stall.

[tasks]
group0
group2

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
group0: read_slang --top cmb_diag_capture_formal -I . cmb_rf_1r1w.v cmb_addr_scramble.v cmb_diag_capture.v cmb_diag_capture_formal.sv
group2: read_slang --top cmb_diag_capture_formal -G GROUP=2 -G COLLARS=18 -G DEPTH=17 -I . cmb_rf_1r1w.v cmb_addr_scramble.v cmb_diag_capture.v cmb_diag_capture_formal.sv
prep -top cmb_diag_capture_formal

[files]
../../rtl/include/cmb_memory_map.vh
../../rtl/wrappers/cmb_rf_1r1w.v
../../rtl/collar/cmb_addr_scramble.v
../../rtl/diag/cmb_diag_capture.v
cmb_diag_capture_formal.sv
