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
| `doc/implementation.rst` | synthesis, timing, layout and the gate-level checks |
| `doc/design_review.rst` | review cases, their fixes and the tests that cover them |
| `doc/verification.rst` | test plan, reference models, proofs, coverage and fault coverage |
| `doc/testbench.rst` | bus-functional models, memory, flash and fuse models, fault files |
| `sw/cmb_regs.h` | C register header |

## Layout

`rtl/` holds the RTL with one `.f` file list per shipped build, `dv/` the
bound checkers, unit testbenches, the top-level testbench, the reference
models, the proofs, the tests and the gate-level harness (`dv/gate/`),
`model/` the Murphi protocol models, `syn/` the Yosys and OpenSTA scripts with
the OpenROAD flow configuration in `syn/pnr/`, and `sw/` the register header.

## Running

| Command | What it does |
| --- | --- |
| `make test` | all unit and top-level tests of `dv/tests.txt` (the test command). `COVERAGE=1` builds them with line and cover-point coverage and then checks lines and branches of `rtl/` against 90% and every cover point of the test plan, with the exclusions of `dv/coverage_exclusions.txt`. `make coverage` is the same as `make test COVERAGE=1` |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs in `dv/formal`: the datalog buffer, and the scheduler's power budget and progress |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test, or against its equivalence proof for the rows in `dv/mutants/proofs.txt` |
| `make ra` | the redundancy-analysis figure over 2,000 type B fault maps (`analyzer_ra_maps`) |
| `make test-long` | the two tests of `dv/tests_long.txt` with a pause of 2^24 - 1 cycles (outside CI, about an hour each) |
| `make model` | the Murphi models with rumur (outside CI; needs Debian's `rumur`) |
| `make synth` | the whole cmb_top with Yosys, bottom-up with every unit type of `syn/units.tsv` once, then OpenSTA at the ASAP7 slow corner (outside CI) |
| `make synth-units` | every unit type of `syn/units.tsv` synthesized and timed alone, then a table (outside CI) |
| `make pnr PNR_UNIT=<unit>` | one unit of `syn/units.tsv` through the OpenROAD flow to a routed layout, with timing at the slow and fast corners (outside CI). Without `PNR_UNIT` it runs every unit of `syn/pnr/units.tsv` |
| `make gate GATE_UNIT=<unit>` | a netlist of `make pnr` (or of `make synth` with `GATE_UNIT=cmb_top`) in Icarus with the ASAP7 cell models, from X through reset, then the unit test if it has one (outside CI) |
| `make gate-top GATE_BUILD=<row>` | top-level tests of one row of `dv/gate/tests.txt` in Verilator, with the `make synth-unit` netlists of that row's unit types in place of their RTL (outside CI). `GATE_TYPES` and `TESTS` name a build of one's own, and without either every row runs |

`.ci/run` installs the Debian packages it needs and runs lint, elab and the
proofs side by side, then `make test COVERAGE=1`, then the mutants, which
take the test run's `build/sim/results.tsv` as their clean-RTL baseline
(`make mutants MUTANT_BASELINE=build/sim/results.tsv`). Verilator 5.052,
slang, Yosys, SymbiYosys with Yices and Bitwuzla, Icarus Verilog and
OpenROAD's ASAP7 platform come with the machine image.

## Features that work

- **Test access.** 1149.1 TAP with IDCODE, BYPASS, REG_ACCESS and STATUS, and
  a four-phase crossing to the test clock whose reset rules were checked with
  a Murphi model. The TAP controller and instruction register are reset and
  released by `trst_n` itself, so a debugger can scan from the first TCK
  after the release. APB4 slave, and an arbiter that serves one access at a time
  with the TAP first on a tie. All seven register windows are present, and a
  datalog can be drained through the TAP alone. A register write lands only
  while `rst_n` is high, and a TAP access that landed reports success even
  when `rst_n` follows in the next cycle.
- **Scheduler.** Series and parallel launching of the four RAM sequencers and
  the flash controller under a 16-bit power budget with an 8-bit weight for
  each of the 66 memories, demands registered at start, rejection of a
  controller over budget, abort, `bist_done`, `bist_fail` and `irq`. Every
  launch, end and abort falls in the cycle that the specification gives,
  from the start write and from the end of the controller that made room. A
  start is refused while the repair controller is busy.
- **RAM sequencers.** Four, each with a 32-element user program store, March
  C- and the diagnosis sequence in a constant table, every element field
  (direction, row-, column- and bank-fast order, linear, complement and stride
  modes, backgrounds, polarity, three 24-bit pauses, pure-pause elements,
  repeat 1 to 16, diagnosis mode), parallel runs one memory type at a time and
  sequential runs, the invalid-test checks, a 34-bit test cycle, abort, and
  the collar ring master. A group's collar count is a parameter of the
  sequencer, the ring master and the group, so a dedicated collar is a group
  of one. A group bench runs a group of one collar and one of nine.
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
  with a state-free encode stage, a one-cycle must-repair and fault-list stage,
  and a final allocation that tries the spare orders after the pass. Pending
  results, APPLY, CLEAR and apply-at-end. Soft repair registers reset only by
  `por_n`, driving `mem_repair`, chained to a repair controller that stores
  and loads a 1,040-bit fuse frame with header and CRC, with both handshake
  timeouts and the autoload after `por_n`.
- **Flash BIST.** One controller with an engine per bank, so the banks run
  their own steps in a parallel run and one after the other in a series run. A
  16-step program store (erase, program, read, pause, loop, end) with five
  patterns, two ranges, both directions, program and erase verify with their
  pulse limits, a blank check that reads each word just before it is
  programmed (the March element (r1, w, r)), 24-bit pulse, wait, pause and
  busy-timeout counts, abort, the endurance and pulse counters and a
  four-entry failure log. An abort in the cycle after bank 1's series start
  takes the start back, so bank 1 never shows at its pins. Each bank has a
  flash collar that passes the functional side through with no flop outside
  test.
- **Testbench.** Bus-functional models for the TAP and APB; a memory model for
  every type that injects stuck-at, transition, state and idempotent coupling,
  read destructive, deceptive read destructive, two-read dynamic, address
  decoder and retention faults through the scrambling table, and carries spare
  rows and columns that can hold faults; a flash bank model with the
  program and erase disturb faults, among them a source-line program disturb
  that only the blank check catches with a solid pattern; a fuse controller
  model. Transaction-level reference models for the operation stream and
  datalog (with credits, drops, resume and syndromes), the analyser and
  repair, the flash timing rules and the scheduler's launch cycles, with a
  cycle-exact pin scoreboard and a monitor that sums the weights of the
  memories in test every cycle against the budget. The TAP, APB, sequencer,
  address generator and ring master checkers are bound in the top-level
  testbench as well as in their unit benches. The top-level suite also runs
  the in-field power-on flow over APB, every reset alone with all five
  controllers busy, and APB and TAP accesses meeting on one register in every
  window. One test drives the TAP from OpenOCD over remote_bitbang. A RAM
  group bench reuses the memory models and reference models for a group of
  one collar (type D) and of nine (eight D and one E).
- **Proof.** `dv/formal/cmb_diag_capture.sby` proves by k-induction that the
  datalog buffer of group 0 drops, duplicates and reorders nothing under the
  stall policy and that the credits bound its occupancy.
  `dv/formal/cmb_scheduler.sby` proves, unbounded and over every weight
  setting, that the demand of the running controllers never exceeds `BUDGET`,
  that a controller is rejected exactly when its own demand is over it, that
  the registered demand is the one the weights give, and progress: each
  launch starts the controller that the rules name, a controller that fits
  waits at most four decisions, and a run ends two cycles after the last
  done.

## Measured results

The simulation figures come from the two-core CI run of the last row, on
commit bc963f3. The RTL changed after it only in the flash controller's
series hand-over and in the register path across `rst_n`, and the
eight-core CI run of the same row passed every test on the final RTL. Other
rows name their RTL.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Type A element, 3 operations over 16,384 words | at most k x N + 6 = 49,158 cycles, no idle cycle | 49,158 cycles | `make test` (`element_timing_a`) |
| Parallel March C- of group 0, each pass at the pins | 10 x N cycles, no idle cycle | A 163,840, B 40,960, C 5,120 cycles (exactly 10 x N) | `make test` (`parallel_group0_faults`) |
| Pure-pause element, 16 repeats of a 37-cycle pause | exact to the cycle | 592 pause cycles | `make test` (`pause_repeat16`) |
| Datalog records of the default diagnosis sequence over the fault primitives | every record names the cycle, element, operation, address and bit that the reference model predicts | 33 records over three groups, each equal to the model's in every field, and every covered fault logged once | `make test` (`faults_diagnosis_log`) |
| Full datalog buffer in mid-element, stall policy | a stall only between address groups, issue resumes at the next operation | 1,024 records, 99,524 stall cycles, every stall at the cycle the credit model predicts | `make test` (`diag_stall_mid_element`) |
| Datalog drained through the TAP alone | every record equal to the model's | 28 records, in order and equal to the model's, with 161,791 stall cycles at the pins | `make test` (`diag_tap_drain`) |
| Redundancy analysis, 2,000 random type B fault maps fed as March C- reads | at least 98% of the maps that the exhaustive solver finds repairable | 1,243 of 1,243 repaired (100.0%), and 757 of 757 unrepairable maps marked | `make ra` (`analyzer_ra_maps`) |
| Flash pulse widths and pauses at the pins | equal to the programmed counts | program pulses of 1, 2 and 37, erase pulses of 1, 2 and 1,000, pauses of 1, 2 and 1,000 cycles, all exact | `make test` (`flash_top_pulse_widths`) |
| Longest flash pause, FL_PAUSE = 2^24 - 1 | exact to the cycle | READ to READ 16,777,223 cycles = FL_READ_WAIT + 6 + FL_PAUSE | `make test` (`flash_pause_max`, unit level) |
| Flash program-verify, erase-verify and blank-check examples of the specification | cycle by cycle | every command and pulse edge at the specified cycle | `make test` (`flash_top_example_program`, `flash_top_example_erase`, `flash_top_example_blank`) |
| Source-line program disturb with a solid pattern | caught by the blank check, missed by a READ sweep before the PROGRAM step | caught on both banks going up and on bank 0 going down, and missed with no failure by the READ sweep | `make test` (`flash_top_blank_disturb`) |
| Scheduler launches, ends and aborts at the pins | the cycles of the specification | every start, end and abort equal to the model's cycle in the 16 top-level `sched_*` tests, first start in W + 4 | `make test` (`sched_*`) |
| Largest summed weight of the memories in test | never above the budget | 578 in parallel and 211 in series under 65,535, 12 of 12 and 9 of 9 in the wave runs, 4,080 of 4,080 with every weight at 255 | `make test` (`sched_admit_all`, `sched_waves`, `sched_weight_edges`) |
| Whole cmb_top synthesized, ASAP7 slow corner, ideal clocks, before placement | clk 2.222 ns and TCK 20 ns with no negative setup slack, and 222 ps of margin on clk | 581,198 cells, 80,099 flops, 79,122 µm². Worst setup slack +507.9 ps on clk and +3,866 ps on TCK, and every path between units at +688 ps or more. About 12 minutes and 2.4 GB at a load average near 10 | `make synth` |
| Units placed and routed, ASAP7, extracted parasitics, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | ten of the fifteen units of `syn/pnr/units.tsv` pass: scheduler, type A collar, compare line, type A analyser, type A repair register, flash collar, register arbiter, TAP, TAP register interface and APB slave (worst setup +289.1 ps at WC on the analyser, worst hold +8.1 ps at BC on the TAP register interface). The group 0 sequencer estimates -47.6 ps of setup after global routing, and the diagnosis capture, flash BIST, syndrome table and repair controller have no result on this RTL (see known issues) | `make pnr PNR_UNIT=<unit>` |
| Whole-block netlist from X in Icarus with the ASAP7 cell models | every control output known after the reset cycles of the specification | all 27 outputs known after reset, with `fuse_autoload` low and high (netlist of an RTL before the scheduler's pipelining, the flash blank check and the collar-count parameter; not run again on this RTL) | `make gate GATE_UNIT=cmb_top` |
| One top-level test on the synthesized netlist | passes against the reference model | two of the five builds of `dv/gate/tests.txt` run, on unit netlists of an earlier RTL (commit 7c8020f): the access build (TAP, TAP register interface, arbiter, APB slave, scheduler) passes `sched_admit_all` and `marchc_c_tap`. The flash and repair build passes `flash_top_example_program` and fails `repair_autoload_fused` (see known issues) | `make gate-top GATE_BUILD=<row>` |
| Datalog no-loss proof, group 0, stall policy | proven, unbounded | k-induction passes | `make formal` |
| Scheduler power budget and progress proof | proven, unbounded | all ten tasks pass by k-induction | `make formal` |
| RTL lines and branches over the test list, only `rtl/` counted, 41 exclusions with their reasons | at least 90% of each, and every cover point of the test plan hit | 99.6% of lines (3,087 of 3,099) and 99.0% of branches (1,183 of 1,195), all 32 cover points hit (commit 98d74ba) | `make test COVERAGE=1` |
| Mutants | killed or proved equivalent, at most 2 waived | 51 rows (60 drawn; m06, m07, m11, m19, m30, m40 and m41 removed because their lines are gone, m52 and m56 because they do not build): 40 killed, 10 proved equivalent, 1 waived, no survivor (commit 98d74ba) | `make mutants` |
| CI run time, `.ci/run` in a fresh clone with an empty HOME | aims at 30 minutes with coverage, formal and mutants in it, and must end within 120 minutes on a two-core machine | limited to two cores (`taskset -c 0,1`, every other process kept off them): 79 min 18 s of wall time and 9,354 s (156 min) of processor time, passed (commit bc963f3: lint, elab and formal 250 s, `make test COVERAGE=1` 3,548 s, `make mutants` 953 s). On eight cores, beside two layout runs (load average 10 to 13): 27 min 8 s of wall time and 9,296 s (155 min) of processor time, passed, 240 tests and 51 mutant rows (commit 98d74ba, the final RTL: lint, elab and formal 147 s, `make test COVERAGE=1` 1,104 s, `make mutants` 371 s) | `.ci/run` |

Synthesis, layout and gate-level figures in full are in
`doc/implementation.rst`, and the coverage, proof and mutant figures in
`doc/verification.rst`.

## Known issues

- **Layout.** Ten units of `syn/pnr/units.tsv` pass `make pnr` on this RTL
  (the table is in `doc/implementation.rst`). The group 0 sequencer, in its
  second layout, estimates -47.6 ps of setup slack at WC after global
  routing, from `s_reg_wdata` into the collar enable register, where hold
  repair put eleven buffers (433 ps) on the input ahead of the register-port
  decode; its routing had not finished. The next step is a registered write
  in the sequencer's register window, as the program store now has, or hold
  margins on the input ports that do not cost the setup path. The group 0
  diagnosis capture and the flash BIST have not been laid out, and the
  syndrome table and repair controller not on this RTL, so for them the
  figures of `make synth`, before placement with ideal clocks, are the only
  timing.
- **Top-level tests on unit netlists.** `make gate-top` has run two of its
  five builds, on netlists of the RTL before this version's scheduler,
  sequencer, analyser, flash and register-path changes. The access build
  (TAP, TAP register interface, arbiter, APB slave and scheduler) passes
  `sched_admit_all` and `marchc_c_tap`. In the flash and repair build
  `flash_top_example_program` passes, but `repair_autoload_fused` fails: the
  repair controller never finishes a fuse transfer. With the repair
  controller alone as a netlist the top build fails the same way, while the
  same netlist matches its RTL cycle for cycle in Icarus over 200,000 random
  cycles and passes every repair unit test in Verilator, so the cause, in the
  netlist or in the Verilator build of the top, is not known yet. The group,
  collar and group 2 and 3 builds have not run, so the sequencers, diagnosis
  captures, syndrome tables, compare lines, collars and analysers have not
  run a top-level test as netlists. The whole-block netlist did not build in
  Verilator (10 GB after 28 minutes), and its reset check in Icarus was last
  run on an older RTL.
- **APB across `rst_n`.** A TAP access that lands reports success even when
  `rst_n` follows it, but an APB write that lands in W + 1 and meets `rst_n`
  in W + 2 to W + 4 still completes with `pslverr`, as the APB rules of the
  specification say for every transfer in reset. Software that retries it
  repeats a write that has landed.
- **Flash hand-over with a held bank.** An abort in the cycle after bank 1's
  series start takes the start back. When bank 1 is still held busy from an
  earlier run's timeout, the start is not taken back, so bank 1 is started
  and then aborted instead of never starting. No test drives that case.
- **Specification and RTL.** The specification says that the clk-side result
  register of the crossing resets on `por_n`, but the RTL gives it no reset
  (it is written before it is read). The specification gives W + 2 as the
  earliest abort at the scheduler, but through the arbiter it arrives in
  W + 3, so the W + 2 path runs only in the scheduler's unit bench.
- The scheduler's `pending_reg` is cleared by `launch`, which is a subset of
  itself. The flow's netlist of the scheduler showed no unknown after reset
  in Icarus, but this is the shape that left the running flags unknown in an
  earlier netlist.
- The group bench ties off the repair controller's side of the group, so
  APPLY, CLEAR and the shorter repair chain of a small group are not tested
  there. The top-level suite tests them on groups of 16.
- The longest flash pause through the whole chip (`flash_top_pause_max` in
  `dv/tests_long.txt`) simulates all 64 memory models for 16.7 M cycles and
  has not been seen to finish. The same pause is measured in CI at the unit
  level. No test holds a pulse of 2^24 - 1 cycles.
- The crossing RTL waits for its synchronizers to show sampled levels after
  `por_n` before it arms. The Murphi model starts with the synchronizers
  already settled, so it does not check that part.
- The layout flow synthesizes with `-noabc`, which gives more cells than
  `make synth` (12,615 against 8,599 for the scheduler before its
  pipelining).
- The fast-corner SIMPLE library of the platform has XOR, XNOR and half-adder
  arcs that the slow-corner library lacks, and OpenSTA warns that it ignores
  them (STA-1111). The BC figures of paths through those cells may therefore
  not use the fast library's own arcs.
- The memory models' checks for unknown pin values cannot fire in Verilator,
  which has no X.
