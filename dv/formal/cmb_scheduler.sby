# Scheduler proofs, all unbounded.
#
# control   abc pdr over the locking, start, abort and result rules.
# budget    k-induction over the budget rule, assuming what control proves.
# demand    k-induction: the demand registered at a start is the one the
#           weights and COLLAR_EN give, assuming what control proves.
# progress  abc pdr: with every run ending within one cycle, the scheduler
#           is idle again within RUN_BOUND cycles.
#
# Reductions, each sound for the property it serves:
# - control, budget and progress cut the demand pipeline (the per-type sums,
#   the largest weight and the flash sum and maximum) and the weight
#   registers to free values. Every controller then registers an arbitrary
#   demand, which covers every weight setting at once, and the demand task
#   proves separately that the registered demand is the right one.
# - budget and demand assume the properties that control proves. Those hold
#   on the cut design, so they also hold on the full one.
# - the register master keeps one access outstanding and the controllers'
#   configuration changes only while the scheduler is idle, as the
#   specification requires.

[tasks]
control
budget
demand
progress

[options]
mode prove
budget: depth 1
demand: depth 1

[engines]
control: abc pdr
progress: abc pdr
budget: smtbmc yices
demand: smtbmc yices

[script]
~progress: read_slang --top cmb_scheduler_formal -I . cmb_scheduler.v cmb_scheduler_formal.sv
progress: read_slang --top cmb_scheduler_formal -G RUN_LIMIT=1 -D SCHED_PROGRESS -I . cmb_scheduler.v cmb_scheduler_formal.sv
prep -top cmb_scheduler_formal
flatten
memory_map
opt_clean
~demand: cutpoint w:dut.type_sum_reg w:dut.max_weight_reg w:dut.flash_sum_reg w:dut.flash_max_reg w:dut.weight_reg?*
control: chformal -remove c:budget_never_exceeded c:result_rejected_over_budget c:headroom_balance c:demand_held c:started_within_budget c:rejected_over_budget c:weight_held c:weight_write_applied c:weight_reads_back c:demand_matches_weights
budget: chformal -remove c:weight_held c:weight_write_applied c:weight_reads_back c:demand_matches_weights
budget: chformal -assert2assume c:* c:budget_never_exceeded %d c:result_rejected_over_budget %d c:headroom_balance %d c:demand_held %d c:started_within_budget %d c:rejected_over_budget %d
demand: chformal -assert2assume c:* c:weight_held %d c:weight_write_applied %d c:weight_reads_back %d c:demand_matches_weights %d
progress: chformal -assert -remove c:* c:run_ends_in_bound %d
opt_clean

[files]
../../rtl/include/cmb_memory_map.vh
../../rtl/sched/cmb_scheduler.v
cmb_scheduler_formal.sv
