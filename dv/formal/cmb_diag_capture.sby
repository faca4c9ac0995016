# Datalog buffer of group 0 (18 records) under the stall policy, by
# k-induction. The payload is abstracted to a tag: every failing loggable
# read carries its sequence number in shadow_cycle[4:0], and the rest of the
# record is free. Resume runs are left out because they never stall.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top cmb_diag_capture_formal -I . cmb_rf_1r1w.v cmb_addr_scramble.v cmb_diag_capture.v cmb_diag_capture_formal.sv
prep -top cmb_diag_capture_formal

[files]
../../rtl/include/cmb_memory_map.vh
../../rtl/wrappers/cmb_rf_1r1w.v
../../rtl/collar/cmb_addr_scramble.v
../../rtl/diag/cmb_diag_capture.v
cmb_diag_capture_formal.sv
