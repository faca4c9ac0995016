# Scheduler proofs, all unbounded.
#
# control   abc pdr over the locking, start, abort and result rules, the
#           refusal of writes that would take BUDGET below the held flash
#           banks, and the invariants that the other tasks lean on.
# port      k-induction: the flash banks' weights hold what was written, and
#           a BUDGET or WEIGHT16 write that would take the budget below the
#           held banks is refused.
# ledger    k-induction: the harness keeps one charge per controller, which
#           is its demand while it runs and 0 otherwise, and the charges
#           move by the launch and finish sums.
# held      k-induction: the charged flash banks are those with fl_test high
#           two cycles back while the flash controller holds no demand, the
#           registered flash fit, launch and end amounts are its demand less
#           the right banks, and the headroom moves by what the charges and
#           the charged banks move by.
# heldsum   k-induction: the weight of the held banks never exceeds BUDGET,
#           in a run or between runs.
# headroom  k-induction: the headroom plus the charges and the charged banks'
#           weight always equals BUDGET, and a running controller keeps the
#           demand it started with.
# balance   abc pdr: the headroom plus the demand of the running controllers
#           and the charged banks' weight always equals BUDGET.
# budget    k-induction: the demand of the running controllers and the weight
#           of the held flash banks never exceed BUDGET together.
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
# - the tasks from control to progress (tag abstract) cut the sequencers'
#   demand pipeline (the per-type sums and the largest weight) and every
#   weight register but the flash banks' to free values. Every sequencer
#   then registers an arbitrary demand, which covers every weight setting
#   at once, and pipeline and values prove separately that the registered
#   demand is the right one. The flash stage and weights stay, because the
#   held banks are charged with those weights. Properties proven on the cut
#   design also hold on the full one.
# - the register master keeps one access outstanding, and the controllers'
#   configuration changes only while the scheduler is idle and not in the
#   cycle after a request on the global window, as the specification
#   requires.
# - fl_test is a free input that behaves as the flash controller drives it:
#   low after a reset, rising only while the flash controller runs, and
#   while it runs the banks in test weigh no more than its demand.
#
# In small experiments yices regrouped sums at once but stalled on the
# carries of the 17-bit headroom, and bitwuzla did the opposite, so each task
# uses the solver that closed it.

[tasks]
control  : abstract before_progress before_reject before_budget before_balance before_headroom before_heldsum before_held before_ledger before_port
port     : abstract before_progress before_reject before_budget before_balance before_headroom before_heldsum before_held before_ledger
ledger   : abstract before_progress before_reject before_budget before_balance before_headroom before_heldsum before_held
held     : abstract before_progress before_reject before_budget before_balance before_headroom before_heldsum
heldsum  : abstract before_progress before_reject before_budget before_balance before_headroom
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
port: depth 1
ledger: depth 1
held: depth 1
heldsum: depth 1
headroom: depth 1
budget: depth 1
reject: depth 1
progress: depth 1
weights: depth 1
pipeline: depth 1
values: depth 1

[engines]
control: abc pdr
port: smtbmc yices
ledger: smtbmc yices
held: smtbmc bitwuzla
heldsum: smtbmc yices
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
abstract: cutpoint w:dut.type_sum_reg* w:dut.max_weight_reg* w:dut.weight_reg?* w:dut.weight_reg?64? %d w:dut.weight_reg?65? %d
abstract: chformal -remove c:weight_held c:weight_write_applied c:weight_reads_back c:pipeline_matches_weights c:demand_matches_weights
before_progress: chformal -remove c:setup_matches c:pending_matches c:launch_as_specified c:launch_wait_bound c:run_ends_after_last_done
before_reject: chformal -remove c:started_within_budget c:rejected_over_budget c:result_rejected_over_budget c:pending_within_budget
before_budget: chformal -remove c:budget_never_exceeded
before_balance: chformal -remove c:headroom_balance
before_headroom: chformal -remove c:ledger_headroom c:demand_held
before_heldsum: chformal -remove c:held_within_budget c:flash_within_budget
before_held: chformal -remove c:headroom_moves_with_ledger c:flash_return_matches c:flash_fit_matches c:flash_cost_matches c:flash_uncharged c:held_charged c:flash_stage_held c:flash_covers_charged c:flash_covers_start c:flash_covers_test
before_port: chformal -remove c:refusal_at_request c:held_write_refused c:flash_weight_held c:flash_weight_write_applied c:weight_write_accepted
before_ledger: chformal -remove c:ledger_sums c:ledger_budget c:ledger_charges
port: chformal -assert2assume c:* c:refusal_at_request %d c:held_write_refused %d c:flash_weight_held %d c:flash_weight_write_applied %d c:weight_write_accepted %d
ledger: chformal -assert2assume c:* c:ledger_sums %d c:ledger_budget %d c:ledger_charges %d
held: chformal -assert2assume c:* c:headroom_moves_with_ledger %d c:flash_return_matches %d c:flash_fit_matches %d c:flash_cost_matches %d c:flash_uncharged %d c:held_charged %d c:flash_stage_held %d c:flash_covers_charged %d c:flash_covers_start %d c:flash_covers_test %d
heldsum: chformal -assert2assume c:* c:held_within_budget %d c:flash_within_budget %d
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
