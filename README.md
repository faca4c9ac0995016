# Corsham-MBIST

Memory built-in self-test, diagnosis and repair for the 64 SRAMs and two
NOR-flash banks of the zonal SoC, in hand-written Verilog-2005. A tester
reaches it through a 1149.1 TAP and the safety processor through APB. Four
RAM sequencers each drive a group of 16 collars on a broadcast test bus, a
flash controller drives both flash banks, and a scheduler starts the five
controllers under a power budget. Failures are logged cycle by cycle,
analysed for the spare rows and columns of the 24 repairable SRAMs, and the
repair is held in soft repair registers that a fuse chain stores and loads.

```
   tck/tms/tdi ──► cmb_tap ─► cmb_tap_regif ══(TCK│clk)══╗
   APB ─────────► cmb_apb_slave ─────────────────────────╬─► cmb_reg_arbiter
                                                          ║        │ register windows
      ┌───────────────────────────────┬───────────────────╨────────┼──────────────────┐
      ▼                               ▼                            ▼                  ▼
 cmb_scheduler ─start/abort/done─► cmb_ram_group x4         cmb_flash_bist      cmb_repair_ctrl
  (budget, weights,               ┌────────────────────────┐  │ engine x2         │ fuse port
   bist_done/fail, irq)           │ cmb_ram_sequencer      │  ▼                   │ repair chain
      │                           │  program, addr gen,    │ cmb_flash_collar x2 │ (1,008 bits)
      └──────── start/done ──────►│  ring master           │  │                   │
                                  │ cmb_diag_capture       │  ▼ flash pins        │
                                  │  datalog, syndromes    │                      │
                                  │    │ test bus ▲ fail   │                      │
                                  │    ▼          │        │                      │
                                  │ cmb_ram_collar x16 ────┼──► SRAM pins         │
                                  │ cmb_redundancy_analyzer│                      │
                                  │ cmb_repair_register ◄──┼──────────────────────┘
                                  │  (collars 0-7, groups  │──► mem_repair
                                  │   0-2)                 │
                                  └────────────────────────┘
```

## Documents

| File | Contents |
| --- | --- |
| `doc/interface.rst` | specification of every port, register, protocol and record |
| `doc/architecture.rst` | the design, its units, pipeline, clocks and flow control |
| `doc/design_review.rst` | review cases, their fixes and the tests that cover them |
| `doc/verification.rst` | test plan, reference models, proofs and fault coverage |
| `doc/testbench.rst` | bus-functional models, memory, flash and fuse models, fault files |
| `sw/cmb_regs.h` | C register header |

## Layout

`rtl/` holds the RTL with one `.f` file list per shipped build, `dv/` the
bound checkers, unit testbenches, the top-level testbench, the reference
models, the proofs, the tests and the gate-level testbenches (`dv/gate/`),
`model/` the Murphi protocol models, `syn/` the Yosys and OpenSTA scripts with
the OpenROAD flow configuration in `syn/pnr/`, and `sw/` the register header.

## Running

| Command | What it does |
| --- | --- |
| `make test` | all unit and top-level tests of `dv/tests.txt` (the test command) |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs in `dv/formal`: the datalog buffer and the scheduler's power budget, about 3 minutes at eight jobs |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test, or against its equivalence proof for the rows in `dv/mutants/proofs.txt` |
| `make coverage` | the test list built again with line and cover-point coverage, then the lines and branches of each RTL file and the hits of every cover property, with the exclusions of `dv/coverage_exclusions.txt`. It fails under 90% or on a cover point that no test hits (outside CI) |
| `make ra` | the redundancy-analysis figure over 2,000 type B fault maps (`analyzer_ra_maps`) |
| `make test-long` | the two tests of `dv/tests_long.txt` with a pause of 2^24 - 1 cycles (outside CI, about an hour each) |
| `make model` | the Murphi models with rumur (outside CI; needs Debian's `rumur`) |
| `make synth` | Yosys and OpenSTA at the ASAP7 slow corner, hierarchical (outside CI) |
| `make synth-group` | `make synth` on cmb_top with the test access, the scheduler and one RAM group (`SYNTH_GROUP`, 3 unless given), and the other groups, the flash controller and collars and the repair controller left as empty boxes (outside CI) |
| `make synth-units` | `make synth` on each unit type of `syn/units.tsv`, then a table with the instance counts (outside CI) |
| `make pnr PNR_UNIT=<unit>` | one unit of `syn/units.tsv` through the OpenROAD flow to a routed layout, with timing at the slow and fast corners (outside CI). Without `PNR_UNIT` it runs every unit of `syn/pnr/units.tsv` |
| `make gate GATE_UNIT=scheduler` | a unit netlist of `make pnr` (routed, or synthesized with `GATE_STAGE=1_2_yosys`) in Icarus with the ASAP7 cell models, from X through reset, then its unit test if it has one (outside CI) |

`.ci/run` installs the Debian packages it needs and runs lint, elab, the
proofs, test and mutants. The mutants take the test run's
`build/sim/results.tsv` as their clean-RTL baseline (`make mutants
MUTANT_BASELINE=build/sim/results.tsv`).
Verilator 5.052, slang, Yosys, SymbiYosys with Yices and Bitwuzla, and
OpenROAD's ASAP7 platform come with the machine image.

## Features that work

- **Test access.** 1149.1 TAP with IDCODE, BYPASS, REG_ACCESS and STATUS, and
  a four-phase crossing to the test clock whose reset rules were checked with
  a Murphi model. The TAP controller and instruction register are reset and
  released by `trst_n` itself, so a debugger can scan from the first TCK
  after the release. APB4 slave, and an arbiter that serves one access at a time
  with the TAP first on a tie. All seven register windows are present.
- **Scheduler.** Series and parallel launching of the four RAM sequencers and
  the flash controller under a 16-bit power budget with an 8-bit weight for
  each of the 66 memories, demands registered at start, rejection of a
  controller over budget, abort, `bist_done`, `bist_fail` and `irq`. A start
  is refused while the repair controller is busy.
- **RAM sequencers.** Four, each with a 32-element user program store, March
  C- and the diagnosis sequence in a constant table, every element field
  (direction, row-, column- and bank-fast order, linear, complement and stride
  modes, backgrounds, polarity, three 24-bit pauses, pure-pause elements,
  repeat 1 to 16, diagnosis mode), parallel runs one memory type at a time and
  sequential runs, the invalid-test checks, a 34-bit test cycle, abort, and
  the collar ring master.
- **RAM collars.** All 64, with the functional and test mux, the input
  register on the macro pins, 0 to 3 input and 0 to 2 output stages, the
  scrambling table of each memory type with row mirroring, bit-line interleave
  and inverted storage, physical backgrounds and masks, a per-bit comparator, a
  32-bit MISR, and the STATUS, EXEC_STATUS, DIAGNOSIS, SIGNATURE and RESOURCE
  registers on the ring. The collars of one memory type in a group share one
  compare descriptor line, which rebuilds the expected word once for all of
  them.
- **Diagnosis capture.** One per sequencer. A record for every failing
  loggable read (34-bit test cycle, collar, element, operation, repeat,
  logical address or the physical coordinate in bitmap mode, failing bits),
  pushed into a flop-based buffer of 16 to 20 records. Issue credits stall the
  sequencer only between address groups, the drop policy keeps a clean prefix
  of each pass, and a resume run replays one collar's pass with suppression up
  to the last record held. An eight-entry March syndrome table with an address
  range, overflow and truncation flags.
- **Redundancy analysis and repair.** An analyser on each of the 24 repairable
  collars (types A, B and D) that takes one failing word a cycle in any run,
  with a state-free first stage, a one-cycle must-repair and fault-list stage,
  and a final allocation that tries the spare orders after the pass. Pending
  results, APPLY, CLEAR and apply-at-end. Soft repair registers reset only by
  `por_n`, driving `mem_repair`, chained to a repair controller that stores
  and loads a 1,040-bit fuse frame with header and CRC, with both handshake
  timeouts and the autoload after `por_n`.
- **Flash BIST.** One controller with an engine per bank, so the banks run
  their own steps in a parallel run and one after the other in a series run. A
  16-step program store (erase, program, read, pause, loop, end) with five
  patterns, two ranges, both directions, program and erase verify with their
  pulse limits, 24-bit pulse, wait, pause and busy-timeout counts, abort, the
  endurance and pulse counters and a four-entry failure log. Each bank has a
  flash collar that passes the functional side through with no flop outside
  test.
- **Testbench.** Bus-functional models for the TAP and APB; a memory model for
  every type that injects stuck-at, transition, state and idempotent coupling,
  read destructive, deceptive read destructive, two-read dynamic, address
  decoder and retention faults through the scrambling table, and carries spare
  rows and columns that can hold faults; a flash bank model with the
  program and erase disturb faults; a fuse controller model. Transaction-level
  reference models for the operation stream and datalog (with credits, drops,
  resume and syndromes), the analyser and repair, the flash timing rules and
  the scheduler, with a cycle-exact pin scoreboard and a monitor that sums
  the weights of the memories in test every cycle against the budget. The
  top-level suite also runs the in-field power-on flow over APB (autoload,
  March C- of all 64 SRAMs with analysis and apply-at-end, flash reads, a new
  fault repaired and stored, a second autoload), every reset alone with all
  five controllers busy, and APB and TAP accesses meeting on one register in
  every window. One test drives the TAP from OpenOCD over remote_bitbang.
- **Proof.** `dv/formal/cmb_diag_capture.sby` proves by k-induction that the
  datalog buffer of group 0 drops, duplicates and reorders nothing under the
  stall policy and that the credits bound its occupancy.
  `dv/formal/cmb_scheduler.sby` proves, unbounded and over every weight
  setting, that the demand of the running controllers never exceeds `BUDGET`,
  that a controller is rejected exactly when its own demand is over it, and
  that the registered demand is the one the weights give.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Type A element, 3 operations over 16,384 words | at most k x N + 6 = 49,158 cycles, no idle cycle | 49,158 cycles | `make test` (`element_timing_a`) |
| Parallel March C- of group 0, each pass at the pins | 10 x N cycles, no idle cycle | A 163,840, B 40,960, C 5,120 cycles (exactly 10 x N) | `make test` (`parallel_group0_faults`) |
| Pure-pause element, 16 repeats of a 37-cycle pause | exact to the cycle | 592 pause cycles | `make test` (`pause_repeat16`) |
| Datalog records of the default diagnosis sequence over the fault primitives | every record names the cycle, element, operation, address and bit that the reference model predicts | 31 records over three groups, each equal to the model's in every field, and every covered fault logged once | `make test` (`faults_diagnosis_log`) |
| Full datalog buffer in mid-element, stall policy | a stall only between address groups, issue resumes at the next operation | 1,024 records, 99,524 stall cycles, every stall at the cycle the credit model predicts, and `DLOG_STALLS` equal to the model's count | `make test` (`diag_stall_mid_element`) |
| Redundancy analysis, 2,000 random type B fault maps fed as March C- reads | at least 98% of the maps that the exhaustive solver finds repairable | 1,243 of 1,243 repaired (100.0%), and 757 of 757 unrepairable maps marked | `make ra` (`analyzer_ra_maps`) |
| Flash pulse widths and pauses at the pins | equal to the programmed counts | program pulses of 1, 2 and 37, erase pulses of 1, 2 and 1,000, pauses of 1, 2 and 1,000 cycles, all exact | `make test` (`flash_top_pulse_widths`) |
| Longest flash pause, FL_PAUSE = 2^24 - 1 | exact to the cycle | READ to READ 16,777,223 cycles = FL_READ_WAIT + 6 + FL_PAUSE | `make test` (`flash_pause_max`, unit level) |
| Flash program-verify and erase-verify examples of the specification | cycle by cycle | every command and pulse edge at the specified cycle | `make test` (`flash_top_example_program`, `flash_top_example_erase`) |
| Every unit of cmb_top synthesized alone, ASAP7 slow corner, ideal clocks, ports at 30% of their clock's period, before placement | clk 2.222 ns and TCK 20 ns with no negative setup slack | 579,147 cells, 79,983 flops, 78,934 µm² summed over all instances. Worst setup slack +73.6 ps (clk, scheduler) and +3,866 ps (TCK, TAP). Table below | `make synth-units` |
| Reduced run of cmb_top: TAP, crossing, APB, arbiter, scheduler and RAM group 3, the rest as empty boxes, hierarchical, ASAP7 slow corner, ideal clocks, ports at 30% of their clock's period, before placement | clk 2.222 ns and TCK 20 ns with no negative setup slack | 114,752 cells, 17,859 flops, 16,029.1 µm². Worst setup slack +481.0 ps on clk (reset synchronizer to `pready`, then +526.3 ps from the sequencer's pass state into the issue stage's next pause) and +3,866 ps on TCK (`tdo_en` to its port). Paths between units below. Yosys 6 min 17 s at 828 MB, OpenSTA 2 min 33 s at 632 MB | `make synth-group` |
| Units placed and routed, ASAP7, extracted parasitics, ports at 30% of their clock's period (max) and 0 (min) | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, clk 2.222 ns and TCK 20 ns | TAP passes (setup +3,741 ps at WC, hold +5.4 ps at BC). The scheduler had not finished routing, and no other unit was run. Table below | `make pnr PNR_UNIT=tap` |
| Unit netlist started from X in Icarus with the ASAP7 cell models | every control output known after the reset cycles of the specification | scheduler, synthesized netlist of 12,615 cells: every output bit known after 2 reset cycles and idle for 8 cycles after the release, and the unit test (`sched_unit`, `sched_abort_early`) passes on the netlist | `make gate GATE_STAGE=1_2_yosys` |
| CI run time, `.ci/run` in a fresh clone with an empty HOME, eight cores | aims at 30 minutes with formal, mutants and coverage in it; under 60 minutes on eight cores | 47 minutes on an otherwise idle machine: lint and elab about 2, `make formal` about 3 (the scheduler's nine tasks 130 s at eight jobs), `make test` 20 (205 tests), `make mutants` 22 (54 rows). Coverage is not in it | `.ci/run` |
| Datalog no-loss proof, group 0, stall policy | proven, unbounded | k-induction passes | `make formal FORMAL_SBY=dv/formal/cmb_diag_capture.sby` |
| Scheduler power budget proof | proven, unbounded | all nine tasks pass | `make formal FORMAL_SBY=dv/formal/cmb_scheduler.sby` |
| `make formal` wall time, both proofs, eight jobs, in CI | part of the CI time above | about 3 minutes, of which the scheduler's nine tasks took 130 s after the datalog proof. On the shared machine at two jobs it took 517 s (load average 7 to 13) and 816 s (14 to 22) | `make formal` |
| RTL lines and branches over the test list, only `rtl/` counted, 39 exclusions with their reasons | at least 90% of each, and every cover point of the test plan hit | 99.5% of lines (3,010 of 3,026) and 98.9% of branches (1,144 of 1,157), every file at least 90.1%, all 31 cover points hit. All 198 tests passed in 6,519 s at 3 jobs on the loaded machine, 3,300 s of it the block build. Measured on the RTL before the analyser's first stage became a tree and before the resume rule changed | `make coverage` |
| Coverage overhead on the loaded machine | none (it decides how coverage can join CI) | build `top` 3,300 s at 3 jobs against 3,009 s at 2 jobs without coverage. `fault_free_marchc` 265 s of processor time against 219 s, and `field_flow` 602 s against 424 s | `make coverage`, `make test` |
| Mutants | killed or proved equivalent, at most 2 waived | 54 rows (60 drawn; m11, m19, m30 and m40 removed because their lines are gone, m52 and m56 because they do not build): 43 killed, 10 proved equivalent, 1 waived, no known survivor | `make mutants` |
| Mutant equivalence proofs, wall time on the shared machine (load average 17 to 30) | each under the runner's 600 s limit | m20 17 s (four groups), m23 48 s (four groups), m25 142 s (three tasks), m28, m29 and m59 23 to 46 s (one netlist proof each), m34 234 s, m42 69 s (types A, B and D), m53 1 s, m60 190 s (three types) | `make mutants MUTANTS="m20 m23 m25 m28 m29 m34 m42 m53 m59 m60"` |
| Largest summed weight of the memories in test, full March C- of all five controllers | never above the budget | 578 in parallel and 211 in series under 65,535; 12 of 12 and 9 of 9 in the three-wave run; 4,080 of 4,080 with every weight at 255 | `make test` (`sched_admit_all`, `sched_waves`, `sched_weight_edges`) |

### Synthesis of the reduced top

The whole cmb_top has not finished synthesis yet (see known issues), so the
paths between units are taken from a reduced run, `make synth-group`. It
synthesizes cmb_top itself with the TAP, the crossing, the APB slave, the
arbiter, the scheduler and RAM group 3 (its sequencer, diagnosis capture,
syndrome table, three compare descriptor lines and 16 collars of types F, E
and G). Groups 0 to 2 with their analysers and repair registers, the repair
controller, and the flash controller and collars stay in the netlist as
empty boxes, so their outputs into the scheduler and the arbiter carry no
timing. Group 3 has no repairable memory, so no analyser path is in this
netlist. `make synth-group SYNTH_GROUP=0` keeps another group instead.

Yosys keeps the hierarchy (slang's `--keep-hierarchy`, then `synth` without
`-flatten`), so every module is optimized and mapped alone and OpenSTA links
the hierarchical netlist. slang writes one module for every instance, 100 in
this netlist. The cell count is about 5% above the sum of the same units
synthesized alone, because constants and unused outputs no longer cross the
module boundaries. The figures are at the ASAP7 slow corner with ideal
clocks, before placement.

| Path between units | Setup slack | Worst path |
| --- | ---: | --- |
| Fail return OR, collar compare register to the sequencer | +1,886 ps | collar 13 failing bits to the issue stage's fail bits, 6 cells |
| Expected word of a compare descriptor line to its collars | +1,243 ps | type F line's column into collar 1's diagnosis register, 21 cells |
| Test bus, sequencer issue register to the collars | +1,545 ps | issue payload into collar 4's write data, 10 cells |
| Ring, master out to a collar | +1,495 ps | ring register into collar 0's shift register, 11 cells |
| Ring, master through the collars and back | +1,587 ps | ring register to the master's receive register, 10 cells |
| Sequencer state into the scheduler | +805 ps | pass state to the scheduler's headroom, 30 cells |
| Collar enables into the scheduler | +532 ps | sequencer's RUN_CFG to the scheduler's largest weight, 42 cells |
| Scheduler start and abort to the controllers | +990 ps | abort into the issue stage's test cycle, 22 cells |
| TCK, TAP to the crossing | +19,550 ps | instruction register to the pending address, 9 cells |

No clk path is negative, so no RTL was changed. The worst path between units
ends in the scheduler, which is synthesized whole here, but its inputs from
groups 0 to 2 and the flash controller come from empty boxes, so their own
arrival times are not measured. It is the first path to check once the whole block
finishes.

### Synthesis by unit

Each unit type was synthesized alone by `make synth-units`, which runs `make
synth SYNTH_NAME=<unit> SYNTH_TOP=<module> SYNTH_PARAMS=<parameters>
SYNTH_F=rtl/cmb_top.f SYNTH_FLATTEN=1` for every row of `syn/units.tsv` (for
example `SYNTH_TOP=cmb_ram_collar SYNTH_PARAMS="GROUP=0 COLLAR=0"` for a type
A collar). Each unit is flattened, as it was when the table was measured.
Figures are for one instance, at the ASAP7 slow corner with ideal
clocks, and every port of the unit is timed at 30% of its clock's period. The
sum is an upper bound for the whole block, because a unit run keeps logic that
only drives outputs unused in cmb_top and cannot share logic between units.

| Unit | Instances | Cells | Flops | Area (µm²) | Setup slack clk | Setup slack TCK |
| --- | ---: | ---: | ---: | ---: | ---: | ---: |
| Collar, type A (groups 0, 1) | 8 | 5,534 | 779 | 769.8 | +678 ps | |
| Collar, type B (groups 0, 1) | 8 | 3,377 | 515 | 478.4 | +581 ps | |
| Collar, type C (groups 0, 1) | 16 | 1,988 | 280 | 267.2 | +690 ps | |
| Collar, type D (group 2) | 8 | 3,413 | 516 | 480.2 | +664 ps | |
| Collar, type E (group 2) | 8 | 2,916 | 435 | 412.0 | +627 ps | |
| Collar, type F (group 3) | 4 | 4,347 | 543 | 592.6 | +608 ps | |
| Collar, type E (group 3) | 4 | 2,972 | 435 | 416.1 | +627 ps | |
| Collar, type G (group 3) | 8 | 2,116 | 312 | 288.4 | +684 ps | |
| Compare descriptor lines, all 11 | 11 | 9,250 in all | 1,174 in all | 1,260.2 in all | +761 ps | |
| Analyser, type A | 8 | 6,705 | 358 | 775.6 | +264 ps | |
| Analyser, type B | 8 | 4,896 | 325 | 581.4 | +346 ps | |
| Analyser, type D | 8 | 5,084 | 338 | 599.7 | +297 ps | |
| Repair register, types A, B, D | 8 each | 521, 468, 486 | 85, 81, 83 | 73.2, 68.3, 70.5 | +745 ps | |
| Sequencer, groups 0 and 1 | 2 | 25,492 | 3,944 | 3,592.2 | +331 ps | |
| Sequencer, group 2 | 1 | 23,269 | 3,512 | 3,272.4 | +440 ps | |
| Sequencer, group 3 | 1 | 25,421 | 4,020 | 3,599.5 | +363 ps | |
| Diagnosis capture, groups 0 and 1 | 2 | 19,983 | 4,492 | 3,057.8 | +748 ps | |
| Diagnosis capture, group 2 | 1 | 12,256 | 2,756 | 1,877.3 | +719 ps | |
| Diagnosis capture, group 3 | 1 | 19,651 | 4,492 | 3,045.7 | +737 ps | |
| Syndrome table | 4 | 4,217 | 853 | 646.6 | +1,208 ps | |
| Repair controller | 1 | 4,777 | 242 | 535.1 | +1,156 ps | |
| Flash BIST | 1 | 18,880 | 2,687 | 2,605.3 | +325 ps | |
| Flash collar | 2 | 507 | 151 | 85.6 | +865 ps | |
| Scheduler | 1 | 8,599 | 874 | 1,137.0 | +73.6 ps | |
| Register arbiter | 1 | 814 | 104 | 107.6 | +1,145 ps | |
| TAP | 1 | 274 | 58 | 44.3 | | +3,866 ps |
| TAP register interface | 1 | 1,489 | 383 | 240.4 | +1,368 ps | +13,742 ps |
| APB slave | 1 | 423 | 87 | 61.3 | +786 ps | |
| All instances | 144 | 579,147 | 79,983 | 78,933.7 | | |

The collars take 36% of the cells and the 24 analysers 23%. Before the
collars of one memory type shared a compare descriptor line, the collars alone
came to 245,144 cells and 34,748 flops. They now come to 209,182 cells and
30,022 flops with the 11 lines, and the whole sum fell from 728,251 cells and
96,648 µm² to 692,289 cells and 91,604 µm². The analysers' first stage then
went from a prefix count of every failing bit to a tree of merges, which took
a type A analyser from 15,176 to 6,705 cells (B from 7,835 to 4,896, D from
7,816 to 5,084) and the sum to 579,147 cells and 78,934 µm². The unit runs
stay below 600 MB each.

The worst paths above start at input ports, so they carry the pessimistic 30%
port delay. In cmb_top the analyser's failing bits and the scheduler's collar
enables come from flops. The analysers and the TAP register interface show
-17.4 ps of hold slack at unit level, from an input port with zero minimum
delay straight into a flop, which does not occur inside cmb_top.

### Place and route by unit

`make pnr PNR_UNIT=<unit>` takes one row of `syn/units.tsv` through the stock
OpenROAD flow for ASAP7, from synthesis with the slang front end to a routed
layout. Every unit shares `syn/pnr/config.mk`, which gets the top module,
parameters and core utilization from the Makefile, and the constraints in
`syn/pnr/cmb_pnr.sdc`. The clocks are clk at 2.222 ns and TCK at 20 ns, and
every port except the clocks has a maximum delay of 30% of its clock's period
and a minimum delay of 0. The reset inputs fan out to every flop, so we time
them only from CTS on, once placement has buffered them
(`syn/pnr/reset_delays.tcl`). Timing is optimized at the slow corner
(SS) and checked at both the slow and the fast (FF) corner with the
parasitics extracted from the routed layout. A unit passes when every net is
routed, the router leaves no DRC violation, every port carries both delays
and no setup or hold slack is negative at either corner. Each flow run is
limited to 10 GB of address space and two hours, and the results go to
`build/pnr/<unit>`.

| Unit | Cells | Utilization | Unrouted nets | DRC | Setup WC | Hold WC | Setup BC | Hold BC | Wall time | Peak memory | Result |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| TAP (`tap`) | 325 | 42.9% | 0 | 0 | +3,741 ps | +6.2 ps | +3,882 ps | +5.4 ps | 21 min | 1.2 GB | pass |
| Scheduler (`scheduler`) | | | | | | | | | | | routing not finished, see known issues |

The TAP has no clk port, so its figures are those of TCK. Its smallest hold
slack is the removal check of `trst_n` at the state register, which resets
asynchronously.

Cells count every cell of the routed unit except fillers, taps and end caps,
so they include the clock tree, the hold buffers and the tie cells. Utilization is
that cell area over the core area. Wall time and peak memory were measured on
the shared machine at a load average of 16 to 32, with two threads.

## Known issues

- The longest flash pause through the whole chip (`flash_top_pause_max` in
  `dv/tests_long.txt`) simulates all 64 memory models for 16.7 M cycles and
  has not been seen to finish. The same pause is measured in CI at the unit
  level. No test holds a pulse of 2^24 - 1 cycles.
- The progress bound in the scheduler harness has no task, so it is not
  proven.
- CI takes 47 minutes on eight idle cores, against the requirements' aim of
  half an hour for lint, elab, test, coverage, formal and mutants (and of ten
  minutes on two cores for the first three). Coverage is not in it (see
  below). The block build and the longest tests set the test stage, and the
  collar builds set the mutant stage.
- The specification fixes neither the scheduler's exact start latency (only
  a limit of 16 cycles from the start write to the first operation) nor the
  delay from a controller's end to the launch that it makes room for. The
  scheduler tests therefore check a launch on the start against the 16-cycle
  limit and the launch order, and a launch after an end within 32 cycles of
  the last pin activity of the controller that ended. An abort written
  through APB right behind a start arrives after the demands are summed, so
  the rule that such an abort rejects every requested controller is tested
  only at the unit level (`sched_abort_early`).
- The two in-field flow tests (`field_flow`, `field_flow_new_fault`) run full
  March C- of all 64 SRAMs several times and take about 4 to 8 minutes each.
- The flash controller's `ctrl_done`, `ctrl_fail` and `ctrl_error` come
  combinationally from the busy sample in the cycle of a timeout.
- `make synth` on the whole cmb_top has not finished. The first two runs
  read the design flat: one was stopped after 91 minutes still optimizing
  about 872,000 generic gates (9.8 GB), the other finished the generic
  synthesis after about 80 minutes (6.6 GB) and was stopped in the cell
  mapping. `make synth` now keeps the hierarchy (slang's `--keep-hierarchy`,
  `synth` without `-flatten`, a hierarchical netlist linked by OpenSTA) and
  runs Yosys and OpenSTA under a 14 GB address limit. slang writes one module
  for every instance, 411 below cmb_top, even where the parameters are equal
  (the 24 analysers have three parameter sets). The third run, the first
  hierarchical one, was stopped after 74 minutes at a peak of 5.8 GB, in the
  generic abc step of `synth` at module 341 of 411. Each type A analyser took
  4 to 6 minutes there on the loaded machine and 10 analysers were still to
  come, followed by the cell mapping and timing, which would have run past
  the time available. The whole-block cell count and the timing of the
  analysers' inputs and of the repair controller are therefore still not
  known. The reduced run of `make synth-group` finished in under 9 minutes
  and gives the paths between the units of one group (see above). The
  stopped whole run predates the analyser's first stage as a tree, which cut
  a type A analyser from 15,176 to 6,705 cells (`make synth-units`). Three changes
  are open that would shorten the whole run or shrink the block: merging the
  modules of equal parameters before synthesis, one ring shift register per
  group instead of one per collar, and the flop cell that synthesis picks.
- The logging tests run on APB only, because the credit model needs the
  cycle of each pop and the TAP driver does not show it.
- The crossing RTL waits for its synchronizers to show sampled levels after
  `por_n` before it arms. The Murphi model starts with the synchronizers
  already settled, so it does not check that part.
- `make coverage` is not part of `.ci/run`. A coverage build and run of the
  whole test list costs about 1.2 to 1.4 times the processor time of `make
  test`, and CI would then take well over its 60 minutes, so coverage runs
  on its own (`make coverage`). The TAP, APB slave and sequencer checkers
  are bound only in their unit testbenches, so their cover points count the
  unit tests alone.
- `make pnr` has laid out only the TAP. The scheduler run (12,615 cells after
  synthesis, 749 hold buffers added at CTS) had not finished detailed routing
  when these figures were taken, 100 minutes in with two threads on the loaded
  machine. Its first routing pass left 3,390 DRC violations and the first
  repair pass 471, and its setup slack at the slow corner, estimated from
  global routing, was +19.5 ps. The other units of `syn/pnr/units.tsv` were
  not run. So for every unit but the TAP the synthesis figures, before
  placement with ideal clocks, are the only timing, and they are not the
  sign-off the requirements ask for. cmb_top is
  far past what the machine can lay out whole, and no reduced-size top was
  run.
- The flow synthesizes with `-noabc`, which gives more cells than `make
  synth` (12,615 against 8,599 for the scheduler).
- The fast-corner SIMPLE library of the platform has XOR, XNOR and half-adder
  arcs that the slow-corner library lacks, and OpenSTA warns that it ignores
  them (STA-1111). The BC figures of paths through those cells may therefore
  not use the fast library's own arcs.
- No top-level test has run on a synthesized netlist, because there is no
  whole-block netlist (see the `make synth` issue above). The gate-level check covers
  the scheduler alone, and on its synthesized netlist, since the routed one
  was not ready.
- The memory models' checks for unknown pin values cannot fire in Verilator,
  which has no X.
