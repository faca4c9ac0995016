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
| `make formal` | SymbiYosys proofs in `dv/formal` (CI runs the datalog proof only, see known issues) |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test, or against its equivalence proof for the rows in `dv/mutants/proofs.txt` |
| `make ra` | the redundancy-analysis figure over 2,000 type B fault maps (`analyzer_ra_maps`) |
| `make test-long` | the two tests of `dv/tests_long.txt` with a pause of 2^24 - 1 cycles (outside CI, about an hour each) |
| `make model` | the Murphi models with rumur (outside CI; needs Debian's `rumur`) |
| `make synth` | Yosys and OpenSTA at the ASAP7 slow corner (outside CI) |
| `make synth-units` | `make synth` on each unit type of `syn/units.tsv`, then a table with the instance counts (outside CI) |
| `make pnr PNR_UNIT=<unit>` | one unit of `syn/units.tsv` through the OpenROAD flow to a routed layout, with timing at the slow and fast corners (outside CI). Without `PNR_UNIT` it runs every unit of `syn/pnr/units.tsv` |
| `make gate GATE_UNIT=scheduler` | a unit netlist of `make pnr` (routed, or synthesized with `GATE_STAGE=1_2_yosys`) in Icarus with the ASAP7 cell models, from X through reset, then its unit test if it has one (outside CI) |

`.ci/run` installs the Debian packages it needs and runs lint, elab, the
datalog proof, test and mutants. The mutants take the test run's
`build/sim/results.tsv` as their clean-RTL baseline (`make mutants
MUTANT_BASELINE=build/sim/results.tsv`).
Verilator 5.052, slang, Yosys, SymbiYosys with Yices and OpenROAD's ASAP7
platform come with the machine image.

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
| Every unit of cmb_top synthesized alone, ASAP7 slow corner, ideal clocks, ports at 30% of their clock's period, before placement | clk 2.222 ns and TCK 20 ns with no negative setup slack | 692,289 cells, 79,983 flops, 91,604 µm² summed over all instances. Worst setup slack +32.5 ps (clk, type A analyser, failing bits into the first stage) and +3,866 ps (TCK, TAP). Table below | `make synth-units` |
| Units placed and routed, ASAP7, extracted parasitics, ports at 30% of their clock's period (max) and 0 (min) | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, clk 2.222 ns and TCK 20 ns | TAP passes (setup +3,741 ps at WC, hold +5.4 ps at BC). The scheduler had not finished routing, and no other unit was run. Table below | `make pnr PNR_UNIT=tap` |
| Unit netlist started from X in Icarus with the ASAP7 cell models | every control output known after the reset cycles of the specification | scheduler, synthesized netlist of 12,615 cells: every output bit known after 2 reset cycles and idle for 8 cycles after the release, and the unit test (`sched_unit`, `sched_abort_early`) passes on the netlist | `make gate GATE_STAGE=1_2_yosys` |
| CI run time, `.ci/run` in a fresh clone with an empty HOME, eight cores | under 60 minutes | 54 minutes: 28 in `make test` (whole-block build 763 s, `flash_pause_max` 507 s) and 24 in `make mutants` (longest rows are the collar builds), with a synthesis run sharing the machine | `.ci/run` |
| Datalog no-loss proof, group 0, stall policy | proven, unbounded | k-induction passes | `make formal FORMAL_SBY=dv/formal/cmb_diag_capture.sby` |
| Mutants | killed or proved equivalent, at most 2 waived | 54 rows (59 drawn; m11, m19 and m30 removed because their lines are gone, m52 and m56 because they do not build): 44 killed, 6 proved equivalent, 1 waived, 3 known survivors | `make mutants` |
| Mutant equivalence proofs, wall time on the shared machine (load average 20 to 30) | each under the runner's 600 s limit | m23 48 s (four groups), m28, m29 and m59 23 to 46 s (one netlist proof each), m34 234 s, m53 1 s | `make mutants MUTANTS="m23 m28 m29 m34 m53 m59"` |
| Largest summed weight of the memories in test, full March C- of all five controllers | never above the budget | 551 in parallel and 238 in series under 65,535; 12 of 12 and 9 of 9 in the three-wave run; 4,080 of 4,080 with every weight at 255 | `make test` (`sched_admit_all`, `sched_waves`, `sched_weight_edges`) |

### Synthesis by unit

Each unit type was synthesized alone by `make synth-units`, which runs `make
synth SYNTH_NAME=<unit> SYNTH_TOP=<module> SYNTH_PARAMS=<parameters>
SYNTH_F=rtl/cmb_top.f` for every row of `syn/units.tsv` (for example
`SYNTH_TOP=cmb_ram_collar SYNTH_PARAMS="GROUP=0 COLLAR=0"` for a type A
collar). Figures are for one instance, at the ASAP7 slow corner with ideal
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
| Analyser, type A | 8 | 15,176 | 358 | 1,722.6 | +32.5 ps | |
| Analyser, type B | 8 | 7,835 | 325 | 909.5 | +320 ps | |
| Analyser, type D | 8 | 7,816 | 338 | 908.3 | +217 ps | |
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
| Register arbiter | 1 | 820 | 104 | 108.1 | +1,130 ps | |
| TAP | 1 | 274 | 58 | 44.3 | | +3,866 ps |
| TAP register interface | 1 | 1,489 | 383 | 240.4 | +1,368 ps | +13,742 ps |
| APB slave | 1 | 423 | 87 | 61.3 | +786 ps | |
| All instances | 144 | 692,289 | 79,983 | 91,603.8 | | |

The collars take 30% of the cells and the 24 analysers 36%, most of them in
the analysers' first stage. Before the collars of one memory type shared a
compare descriptor line, the collars alone came to 245,144 cells and 34,748
flops. They now come to 209,182 cells and 30,022 flops with the 11 lines, and
the whole sum fell from 728,251 cells and 96,648 µm² to 692,289 cells and
91,604 µm². The unit runs stay below 600 MB each.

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
- Three mutants survive and are listed with their reasons in
  `dv/mutants/known_survivors.txt`. m20 and m42 change a reset value that
  every run loads before use, and m25 a table arm that no program reaches.
  Their sequential equivalence proofs (a miter from reset, `&scorr` and abc
  pdr) were stopped undecided after 10 to 15 minutes, so they have neither a
  test nor a proof, and only one more may be waived. The proofs of m23 and
  m34 leave the registers without a reset free and separate in the two
  copies. For m20 and m25 that miter fails at once, because the issue
  stage's shadow payload has no reset and reaches an output before its first
  load, so it differs between the copies. Their undecided runs started every
  register without a reset at zero in both copies.
- `make formal` as a whole does not pass. The scheduler's headroom and values
  tasks were still undecided after 25 minutes, and later headroom runs with
  abc pdr and with bitwuzla were undecided too (see `doc/verification.rst`).
  The budget and reject tasks assume the headroom invariants, so the budget
  property is not proven yet. The progress bound in the scheduler harness has no task. CI runs the
  datalog proof alone. The scheduler's `abort_seen_reg` can never be set,
  because no abort can arrive while it sums, and the logic behind it is dead.
- The design treats `RUN_CFG[5]` as a resume run even when the program has
  no diagnosis element, while the reference model's resume needs one. After
  a non-logging run the capture model also keeps the last `DLOG_STATUS[12]`,
  which the design clears at every run start. No test reaches either case,
  and the specification does not yet say which is meant.
- The scheduler tests check each launch within 32 cycles of its event, not to
  the exact cycle, and `irq` within one cycle of `bist_done`. They do not
  cover an abort while the demand is computed, a start refused while the
  repair controller is busy, the demand of a diagnosis program, or an abort
  after a failing read.
- In the top-level testbench, the TAP driver's `trst_n` pulse is not lined up
  with TCK, so only the access unit test (`access_trst_release`) scans on the
  very first TCK after the release.
- The two in-field flow tests (`field_flow`, `field_flow_new_fault`) run full
  March C- of all 64 SRAMs several times and take about 4 to 8 minutes each.
  `fuse_req` rising after `por_n` is printed but not checked, and `por_n`
  with the autoload strap set is only tested from idle.
- In a resume run a read that the filter suppresses returns no credit. This
  differs from the credit rule of the specification but has no effect,
  because a resume run never stalls.
- The flash controller's `ctrl_done`, `ctrl_fail` and `ctrl_error` come
  combinationally from the busy sample in the cycle of a timeout.
- `make synth` on the whole cmb_top did not finish in two attempts. The
  first, with every unit in but before the shared compare descriptor lines,
  was stopped after 91 minutes on the loaded machine, still optimizing about
  872,000 generic gates, with a peak of 9.8 GB. The second, on the current
  RTL with the script's `-flatten` left out, finished the generic synthesis after about 80
  minutes (6.6 GB) and was still in the cell mapping with abc when it was
  stopped. The slang front end flattens the design as it reads it, so
  leaving out `-flatten` does not make the run hierarchical. So the
  whole-block cell count and the timing of paths between units (fail return
  OR, the shared expected word to up to 8 collars) are not known, and the
  figures above come from the units synthesized one at a time. The last
  whole-block figure, 315,949 cells, predates the diagnosis capture,
  analysers, repair and flash units. Three further reductions are open: the
  analyser's first stage as a tree (a trial cut a type A analyser from
  15,176 to 6,768 cells but was not finished), one ring shift register per
  group instead of one per collar, and the flop cell that synthesis picks.
- The logging tests run on APB only, because the credit model needs the
  cycle of each pop and the TAP driver does not show it.
- The crossing RTL waits for its synchronizers to show sampled levels after
  `por_n` before it arms. The Murphi model starts with the synchronizers
  already settled, so it does not check that part.
- `make coverage` does not exist yet.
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
