+incdir+include
seq/cmb_addr_gen.v
seq/cmb_ring_master.v
seq/cmb_seq_search_forms.v
seq/cmb_seq_program.v
seq/cmb_seq_regs.v
seq/cmb_seq_pass.v
seq/cmb_seq_element.v
seq/cmb_seq_issue.v
seq/cmb_ram_sequencer.v
