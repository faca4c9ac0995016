[tasks]
safety
progress

[options]
mode bmc
safety: depth 10
progress: depth 24

[engines]
smtbmc bitwuzla

[script]
safety: read_slang --top cmb_scheduler_formal -I . cmb_scheduler.v cmb_scheduler_formal.sv
progress: read_slang --top cmb_scheduler_formal -G RUN_LIMIT=1 -D SCHED_PROGRESS -I . cmb_scheduler.v cmb_scheduler_formal.sv
prep -top cmb_scheduler_formal

[files]
../../rtl/include/cmb_memory_map.vh
../../rtl/sched/cmb_scheduler.v
cmb_scheduler_formal.sv
