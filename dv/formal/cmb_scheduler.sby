# Scheduler proofs, all unbounded.
#
# control   abc pdr over the locking, start, abort and result rules and the
#           invariants that the other tasks lean on.
# headroom  k-induction: the headroom plus the demand of the running
#           controllers always equals BUDGET.
# budget    k-induction: the demand of the running controllers never exceeds
#           BUDGET.
# reject    k-induction: a controller is rejected exactly when its own demand
#           is over BUDGET.
# weights   k-induction: the weights hold and read back what was written.
# values    k-induction: the demand registered at a start is the one that the
#           weights, COLLAR_EN and the sequential flag give.
#
# The progress bound (SCHED_PROGRESS in the harness) has no task: abc pdr did
# not converge on it within several minutes.
#
# Reductions, each sound for the property it serves:
# - control, headroom, budget and reject cut the demand pipeline (the
#   per-type sums, the largest weight, the flash sum and maximum) and the
#   weight registers to free values. Every controller then registers an
#   arbitrary demand, which covers every weight setting at once, and values
#   proves separately that the registered demand is the right one.
# - the induction tasks assume what control proves, budget assumes what
#   headroom proves, reject assumes what both prove and values assumes what weights proves. No task assumes
#   its own properties or those of a task that assumes it. Properties proven
#   on the cut design also hold on the full one.
# - the register master keeps one access outstanding, and the controllers'
#   configuration changes only while the scheduler is idle, as the
#   specification requires.

[tasks]
control
headroom
budget
reject
weights
values

[options]
mode prove
headroom: depth 1
budget: depth 1
reject: depth 1
weights: depth 1
values: depth 1

[engines]
control: abc pdr
headroom: smtbmc yices
budget: smtbmc yices
reject: smtbmc yices
weights: smtbmc yices
values: smtbmc yices

[script]
read_slang --top cmb_scheduler_formal -I . cmb_scheduler.v cmb_scheduler_formal.sv
prep -top cmb_scheduler_formal
flatten
memory_map
opt_clean
control: cutpoint w:dut.type_sum_reg w:dut.max_weight_reg w:dut.flash_sum_reg w:dut.flash_max_reg w:dut.weight_reg?*
headroom: cutpoint w:dut.type_sum_reg w:dut.max_weight_reg w:dut.flash_sum_reg w:dut.flash_max_reg w:dut.weight_reg?*
budget: cutpoint w:dut.type_sum_reg w:dut.max_weight_reg w:dut.flash_sum_reg w:dut.flash_max_reg w:dut.weight_reg?*
reject: cutpoint w:dut.type_sum_reg w:dut.max_weight_reg w:dut.flash_sum_reg w:dut.flash_max_reg w:dut.weight_reg?*
control: chformal -remove c:budget_never_exceeded c:result_rejected_over_budget c:headroom_balance c:demand_held c:started_within_budget c:rejected_over_budget c:weight_held c:weight_write_applied c:weight_reads_back c:demand_matches_weights
headroom: chformal -remove c:weight_held c:weight_write_applied c:weight_reads_back c:demand_matches_weights
budget: chformal -remove c:weight_held c:weight_write_applied c:weight_reads_back c:demand_matches_weights
reject: chformal -remove c:weight_held c:weight_write_applied c:weight_reads_back c:demand_matches_weights
headroom: chformal -remove c:started_within_budget c:rejected_over_budget c:result_rejected_over_budget
budget: chformal -remove c:started_within_budget c:rejected_over_budget c:result_rejected_over_budget
headroom: chformal -remove c:budget_never_exceeded
headroom: chformal -assert2assume c:* c:headroom_balance %d c:demand_held %d
budget: chformal -assert2assume c:* c:budget_never_exceeded %d
reject: chformal -assert2assume c:* c:started_within_budget %d c:rejected_over_budget %d c:result_rejected_over_budget %d
weights: chformal -remove c:demand_matches_weights
weights: chformal -assert2assume c:* c:weight_held %d c:weight_write_applied %d c:weight_reads_back %d
values: chformal -assert2assume c:* c:demand_matches_weights %d
opt_clean

[files]
../../rtl/include/cmb_memory_map.vh
../../rtl/sched/cmb_scheduler.v
cmb_scheduler_formal.sv
