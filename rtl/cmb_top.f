+incdir+include
wrappers/cmb_sync_2ff.v
wrappers/cmb_reset_sync.v
wrappers/cmb_rf_1r1w.v
access/cmb_tap.v
access/cmb_tap_regif_clk.v
access/cmb_tap_regif.v
access/cmb_reg_arbiter.v
access/cmb_apb_slave.v
sched/cmb_scheduler.v
seq/cmb_addr_gen.v
seq/cmb_ring_master.v
seq/cmb_seq_pass.v
seq/cmb_seq_search_forms.v
seq/cmb_seq_program.v
seq/cmb_seq_element.v
seq/cmb_seq_issue.v
seq/cmb_seq_regs.v
seq/cmb_ram_sequencer.v
diag/cmb_diag_capture.v
diag/cmb_diag_syndrome.v
collar/cmb_addr_scramble.v
collar/cmb_data_gen.v
collar/cmb_signature_crc.v
collar/cmb_ecc_register.v
collar/cmb_ring_node.v
collar/cmb_compare_desc.v
collar/cmb_ram_collar.v
flash/cmb_flash_regs.v
flash/cmb_flash_engine.v
flash/cmb_flash_bist.v
flash/cmb_flash_collar.v
repair/cmb_analyzer_encode.v
repair/cmb_analyzer_alloc.v
repair/cmb_redundancy_analyzer.v
repair/cmb_repair_register.v
repair/cmb_repair_ctrl.v
top/cmb_ram_group.v
top/cmb_top.v
