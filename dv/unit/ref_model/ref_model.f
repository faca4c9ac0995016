+incdir+../../../rtl/include
../../tb/cmb_tb_pkg.sv
../../ref/cmb_ref_repair_pkg.sv
../../ref/cmb_ref_pkg.sv
../../ref/cmb_ref_sched_pkg.sv
../../ref/cmb_scoreboard.sv
tb_ref_model.sv
