+incdir+../../../rtl/include
+incdir+.
../../../rtl/wrappers/cmb_rf_1r1w.v
../../../rtl/seq/cmb_addr_gen.v
../../../rtl/seq/cmb_ring_master.v
../../../rtl/seq/cmb_seq_pass.v
../../../rtl/seq/cmb_seq_program.v
../../../rtl/seq/cmb_seq_element.v
../../../rtl/seq/cmb_seq_issue.v
../../../rtl/seq/cmb_seq_regs.v
../../../rtl/seq/cmb_ram_sequencer.v
../../../rtl/diag/cmb_diag_capture.v
../../../rtl/diag/cmb_diag_syndrome.v
../../../rtl/collar/cmb_addr_scramble.v
../../../rtl/collar/cmb_data_gen.v
../../../rtl/collar/cmb_signature_crc.v
../../../rtl/collar/cmb_ecc_register.v
../../../rtl/collar/cmb_ring_node.v
../../../rtl/collar/cmb_compare_desc.v
../../../rtl/collar/cmb_ram_collar.v
../../../rtl/repair/cmb_analyzer_encode.v
../../../rtl/repair/cmb_analyzer_alloc.v
../../../rtl/repair/cmb_redundancy_analyzer.v
../../../rtl/repair/cmb_repair_register.v
../../../rtl/top/cmb_ram_group.v
../../checkers/cmb_ram_sequencer_checker.sv
../../checkers/cmb_addr_gen_checker.sv
../../checkers/cmb_ring_master_checker.sv
../../checkers/cmb_diag_capture_checker.sv
../../checkers/cmb_diag_syndrome_checker.sv
../../checkers/cmb_redundancy_analyzer_checker.sv
../../checkers/cmb_repair_register_checker.sv
../../tb/cmb_tb_pkg.sv
../../tb/cmb_sram_model.sv
../../tb/cmb_tcam_model.sv
../../ref/cmb_ref_repair_pkg.sv
../../ref/cmb_ref_pkg.sv
../../ref/cmb_scoreboard.sv
tb_group.sv
