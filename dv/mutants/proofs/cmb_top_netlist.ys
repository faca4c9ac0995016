# cmb_top and its four cmb_ram_group instances at the default parameters, with
# every other module as a black box. Each box's inputs are compared as
# outputs and its outputs are shared inputs, and the boxes' types, parameters
# and connections must match line for line.

read_slang --top cmb_top -F gold/cmb_top.f --blackboxed-module cmb_sync_2ff --blackboxed-module cmb_reset_sync --blackboxed-module cmb_rf_1r1w --blackboxed-module cmb_tap --blackboxed-module cmb_tap_regif_clk --blackboxed-module cmb_tap_regif --blackboxed-module cmb_reg_arbiter --blackboxed-module cmb_apb_slave --blackboxed-module cmb_scheduler --blackboxed-module cmb_addr_gen --blackboxed-module cmb_ring_master --blackboxed-module cmb_seq_pass --blackboxed-module cmb_seq_program --blackboxed-module cmb_seq_issue --blackboxed-module cmb_seq_regs --blackboxed-module cmb_ram_sequencer --blackboxed-module cmb_diag_capture --blackboxed-module cmb_diag_syndrome --blackboxed-module cmb_addr_scramble --blackboxed-module cmb_data_gen --blackboxed-module cmb_ring_node --blackboxed-module cmb_ram_collar --blackboxed-module cmb_compare_desc --blackboxed-module cmb_flash_regs --blackboxed-module cmb_flash_engine --blackboxed-module cmb_flash_bist --blackboxed-module cmb_flash_collar --blackboxed-module cmb_redundancy_analyzer --blackboxed-module cmb_repair_register --blackboxed-module cmb_repair_ctrl
proc
opt_clean
attrmap -remove src
tee -q -o gold_boxes.il dump t:cmb_*
expose -evert t:cmb_*
rename cmb_top gold
design -stash gold

read_slang --top cmb_top -F gate/cmb_top.f --blackboxed-module cmb_sync_2ff --blackboxed-module cmb_reset_sync --blackboxed-module cmb_rf_1r1w --blackboxed-module cmb_tap --blackboxed-module cmb_tap_regif_clk --blackboxed-module cmb_tap_regif --blackboxed-module cmb_reg_arbiter --blackboxed-module cmb_apb_slave --blackboxed-module cmb_scheduler --blackboxed-module cmb_addr_gen --blackboxed-module cmb_ring_master --blackboxed-module cmb_seq_pass --blackboxed-module cmb_seq_program --blackboxed-module cmb_seq_issue --blackboxed-module cmb_seq_regs --blackboxed-module cmb_ram_sequencer --blackboxed-module cmb_diag_capture --blackboxed-module cmb_diag_syndrome --blackboxed-module cmb_addr_scramble --blackboxed-module cmb_data_gen --blackboxed-module cmb_ring_node --blackboxed-module cmb_ram_collar --blackboxed-module cmb_compare_desc --blackboxed-module cmb_flash_regs --blackboxed-module cmb_flash_engine --blackboxed-module cmb_flash_bist --blackboxed-module cmb_flash_collar --blackboxed-module cmb_redundancy_analyzer --blackboxed-module cmb_repair_register --blackboxed-module cmb_repair_ctrl
proc
opt_clean
attrmap -remove src
tee -q -o gate_boxes.il dump t:cmb_*
expose -evert t:cmb_*
rename cmb_top gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
exec -expect-return 0 -- cmp gold_boxes.il gate_boxes.il
