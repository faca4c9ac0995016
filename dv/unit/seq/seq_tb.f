+incdir+../../../rtl/include
+incdir+.
../../checkers/cmb_addr_gen_checker.sv
../../checkers/cmb_ring_master_checker.sv
../../checkers/cmb_ram_sequencer_checker.sv
tb_seq_if.sv
tb_seq_pkg.sv
tb_seq.sv
