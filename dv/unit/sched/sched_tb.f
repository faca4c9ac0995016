+incdir+../../../rtl/include
../../../rtl/sched/cmb_scheduler.v
../../checkers/cmb_scheduler_checker.sv
tb_scheduler.sv
