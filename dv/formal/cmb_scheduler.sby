# Scheduler proofs, all unbounded.
#
# control   abc pdr over the locking, start, abort and result rules and the
#           invariants that the other tasks lean on.
# ledger    k-induction: the harness keeps one charge per controller, which
#           is its demand while it runs and 0 otherwise, and the charges
#           move by the launch and finish sums.
# headroom  k-induction: the headroom plus the charges always equals BUDGET,
#           and a running controller keeps the demand it started with.
# balance   abc pdr: the headroom plus the demand of the running
#           controllers always equals BUDGET.
# budget    k-induction: the demand of the running controllers never exceeds
#           BUDGET.
# reject    k-induction: a controller is rejected exactly when its own demand
#           is over BUDGET.
# progress  k-induction: every launch decision starts exactly the controller
#           that the launch rules of the specification name, so a controller
#           that could be launched is passed over at most once for each
#           lower-index controller, and a run with nothing pending and
#           nothing running ends in the next cycle, two cycles after the
#           last done.
# weights   k-induction: the weights hold and read back what was written.
# pipeline  k-induction: in the cycle after summing, the first demand stage
#           holds the per-type sums and the largest weight of the weights as
#           written.
# values    k-induction: the demand registered at a start is the one that the
#           weights, COLLAR_EN and the sequential flag give.
#
# Every task assumes what the tasks above it prove and nothing else, so no
# task leans on its own properties or on a task that leans on it. Reductions,
# each sound for the property it serves:
# - the tasks from control to progress (tag abstract) cut the demand
#   pipeline (the per-type sums, the largest weight, the flash sum and
#   maximum) and the weight registers to free values. Every controller then
#   registers an arbitrary demand, which covers every weight setting at
#   once, and pipeline and values prove separately that the registered
#   demand is the right one. Properties proven on the cut design also hold
#   on the full one.
# - the register master keeps one access outstanding, and the controllers'
#   configuration changes only while the scheduler is idle and not in the
#   cycle after a request on the global window, as the specification
#   requires.
#
# In small experiments yices regrouped sums at once but stalled on the
# carries of the 17-bit headroom, and bitwuzla did the opposite, so each task
# uses the solver that closed it.

[tasks]
control  : abstract before_progress before_reject before_budget before_balance before_headroom before_ledger
ledger   : abstract before_progress before_reject before_budget before_balance before_headroom
headroom : abstract before_progress before_reject before_budget before_balance
balance  : abstract before_progress before_reject before_budget
budget   : abstract before_progress before_reject
reject   : abstract before_progress
progress : abstract
weights  : before_progress
pipeline : before_progress
values   : before_progress

[options]
mode prove
ledger: depth 1
headroom: depth 1
budget: depth 1
reject: depth 1
progress: depth 1
weights: depth 1
pipeline: depth 1
values: depth 1

[engines]
control: abc pdr
ledger: smtbmc yices
headroom: smtbmc bitwuzla
balance: abc pdr
budget: smtbmc yices
reject: smtbmc yices
progress: smtbmc bitwuzla
weights: smtbmc yices
pipeline: smtbmc bitwuzla
values: smtbmc bitwuzla

[script]
read_slang --top cmb_scheduler_formal -I . cmb_scheduler.v cmb_scheduler_formal.sv
prep -top cmb_scheduler_formal
flatten
memory_map
opt_clean
abstract: cutpoint w:dut.type_sum_reg* w:dut.max_weight_reg* w:dut.flash_sum_reg w:dut.flash_max_reg w:dut.weight_reg?*
abstract: chformal -remove c:weight_held c:weight_write_applied c:weight_reads_back c:pipeline_matches_weights c:demand_matches_weights
before_progress: chformal -remove c:setup_matches c:pending_matches c:launch_as_specified c:launch_wait_bound c:run_ends_after_last_done
before_reject: chformal -remove c:started_within_budget c:rejected_over_budget c:result_rejected_over_budget c:pending_within_budget
before_budget: chformal -remove c:budget_never_exceeded
before_balance: chformal -remove c:headroom_balance
before_headroom: chformal -remove c:ledger_headroom c:demand_held
before_ledger: chformal -remove c:ledger_sums c:ledger_budget c:ledger_charges
ledger: chformal -assert2assume c:* c:ledger_sums %d c:ledger_budget %d c:ledger_charges %d
headroom: chformal -assert2assume c:* c:ledger_headroom %d c:demand_held %d
balance: chformal -assert2assume c:* c:headroom_balance %d
budget: chformal -assert2assume c:* c:budget_never_exceeded %d
reject: chformal -assert2assume c:* c:started_within_budget %d c:rejected_over_budget %d c:result_rejected_over_budget %d c:pending_within_budget %d
progress: chformal -assert2assume c:* c:setup_matches %d c:pending_matches %d c:launch_as_specified %d c:launch_wait_bound %d c:run_ends_after_last_done %d
weights: chformal -remove c:pipeline_matches_weights c:demand_matches_weights
weights: chformal -assert2assume c:* c:weight_held %d c:weight_write_applied %d c:weight_reads_back %d
pipeline: chformal -remove c:demand_matches_weights
pipeline: chformal -assert2assume c:* c:pipeline_matches_weights %d
values: chformal -assert2assume c:* c:demand_matches_weights %d
opt_clean

[files]
../../rtl/include/cmb_memory_map.vh
../../rtl/sched/cmb_scheduler.v
cmb_scheduler_formal.sv
