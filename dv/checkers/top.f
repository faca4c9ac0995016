cmb_tap_checker.sv
cmb_tap_regif_checker.sv
cmb_reg_arbiter_checker.sv
cmb_apb_slave_checker.sv
cmb_ram_sequencer_checker.sv
cmb_addr_gen_checker.sv
cmb_ring_master_checker.sv
cmb_diag_capture_checker.sv
cmb_diag_syndrome_checker.sv
cmb_flash_bist_checker.sv
cmb_redundancy_analyzer_checker.sv
cmb_repair_ctrl_checker.sv
cmb_repair_register_checker.sv
