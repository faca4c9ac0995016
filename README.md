# Corsham-MBIST

Memory built-in self-test, diagnosis and repair for the 64 SRAMs, two
ternary CAMs and two NOR-flash banks of the zonal SoC, in hand-written Verilog-2005. A tester
reaches it through a 1149.1 TAP and the safety processor through APB. Four
RAM sequencers each drive a group of 16 collars (18 in group 2) on a broadcast test bus, a
flash controller drives both flash banks, and a scheduler starts the five
controllers under a power budget. Failures are logged cycle by cycle,
analysed for the spare rows and columns of the 24 repairable SRAMs, and the
repair is held in soft repair registers that a fuse chain stores and loads.

This is release 1.3. Release 1.1 added transparent runs for periodic tests in
the field, 1.2 ECC runs with syndrome capture on the memories that store
SECDED codewords, and 1.3 the two ternary CAMs of the network group with
search elements and a TCAM test program. The `ID` register at offset 0x000
reads 0xC3B10103 (part number 0xC3B1, major version 1, minor version 3), and
the TAP IDCODE is 0x1C3B1001, whose version field is 1.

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
| `doc/verification.rst` | test plan, reference models, proofs, coverage, mutants and CI time |
| `doc/testbench.rst` | bus-functional models, memory, flash and fuse models, fault files |
| `sw/cmb_regs.h` | C register header |

## Layout

`rtl/` holds the RTL with its `.f` file lists, `dv/` the checkers, testbenches,
reference models, proofs, tests and gate-level harness, `model/` the Murphi
models, `syn/` the synthesis, timing and OpenROAD scripts, and `sw/` the
register header.

## Running

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`cmb_top`) |
| `make elab` | Yosys elaboration, which must find no latch, loop, undriven or multiply driven net |
| `make test` | the unit and top-level tests of `dv/tests.txt`. `TESTS="a b"` picks tests, `JOBS=2` limits the parallel jobs and `SEED=n` overrides the seeds |
| `make test COVERAGE=1` | the same run with line and cover-point coverage, then the coverage report against 90% of lines and branches and every cover point (also `make coverage`) |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make mutants` | each row of `dv/mutants/mutants.tsv` on a copy of the RTL against its test, or against its proof for the rows of `dv/mutants/proofs.txt` |
| `make ra` | the redundancy-analysis figure over 2,000 type B fault maps |
| `make test-long` | `flash_top_pause_max` from `dv/tests_long.txt` (outside CI, an hour or more) |
| `make model` | the Murphi models with rumur (outside CI, needs Debian's `rumur`) |
| `make synth` | the whole cmb_top with Yosys, then OpenSTA at the ASAP7 slow corner (outside CI). `make synth-units` times every unit type of `syn/units.tsv` alone |
| `make pnr PNR_UNIT=<unit>` | one unit through the OpenROAD flow to a routed layout, timed at the slow and fast corners. Without `PNR_UNIT` every unit of `syn/pnr/units.tsv` runs (outside CI) |
| `make gate GATE_UNIT=<unit>` | a netlist of `make pnr` (or of `make synth` with `GATE_UNIT=cmb_top`) in Icarus with the ASAP7 cell models, from X through reset, then the unit test if it has one (outside CI) |
| `make gate-top GATE_BUILD=<row>` | top-level tests of one row of `dv/gate/tests.txt` in Verilator, with unit netlists in place of their RTL (outside CI) |

The block has about 742,000 cells, so `make pnr` lays it out unit by unit,
each unit type at its largest parameters, from one configuration and one SDC.
Synthesis, layout and the gate targets need `FLOW_HOME` set to the OpenROAD
flow folder.

`.ci/run` installs the Debian packages it needs and runs lint, elab and the
proofs side by side, then `make test COVERAGE=1`, then the mutants against
that run's results. The test runner starts the longest builds and tests
first from the cost table `dv/costs.txt`, and every simulation build of both
stages compiles through one ccache folder (`build/ccache`). Verilator 5.052,
slang, Yosys, SymbiYosys with Yices and Bitwuzla, Icarus Verilog and
OpenROAD's ASAP7 platform come with the machine image.

## Features

- **Test access.** A 1149.1 TAP and an APB4 slave reach all seven register
  windows through one arbiter, TAP first on a tie. The TAP side crosses to
  the test clock through a four-phase handshake checked in a Murphi model.
- **Scheduler.** The five controllers run in series or in parallel under a
  16-bit power budget, with an 8-bit weight per memory. In every scheduler
  test, each launch, rejection, abort and end falls in the cycle that the
  specification gives.
- **RAM sequencers.** Each holds a 32-element user program beside March C-
  and the diagnosis sequence, with every element field, 24-bit pauses and
  repeats. Invalid tests are skipped, and a group's collar count is a parameter.
- **RAM collars.** Each has the test mux, 0 to 3 input and 0 to 2 output
  stages, the scrambling table of its type, physical backgrounds, a per-bit
  comparator, a CRC-32 signature over the whole read word and the ring
  registers.
- **Transparent runs.** March C- or a user program tests a memory in the
  field and leaves every word as it found it. A prediction pass of reads
  fills each collar's signature, and the test pass writes from a base word
  that the address's first read loaded, then checks its signature against
  the prediction. A program check refuses, before anything is written, any
  program that would leave the contents complemented.
- **ECC runs.** Types A, B and D store (72,64) Hsiao codewords. An ECC run
  writes codewords with the collar's encoder and compares each read against
  the encoded expected word, whose check bits the compare line encodes one
  stage early. Each 72-bit slice is graded clean, corrected or failing from
  its error bits. Only failing reads fail the run, and corrected ones set a
  status bit. The datalog and the analysers still see every error bit. Each
  ECC collar counts corrected and failing reads and captures the first
  event's slice, syndrome, class and address in a ring register. A
  transparent ECC run grades the contents as found at each address once and
  counts latent errors without touching them. Raw runs stay the default.
- **Ternary CAM.** Collars 16 and 17 of group 2 test two 256 x 65 TCAMs
  (value, care and valid bits). Ordinary elements test the stored cells
  like any SRAM word. Search elements store exact or don't-care entries and
  search with the value word, a walking key or a don't-care key, and the
  collar compares hit, multi-hit and index with the expected outcome. The
  program summary tracks the array polarity so that only element forms with
  an exact expected index are valid. Program 3, the TCAM sequence, covers
  the cells, every comparator and match line, the priority encoder's index
  bits, multi-hit and the valid bit.
- **Diagnosis capture.** Every failing read gets a cycle-exact record.
  Credits stall the sequencer only between address groups, and a resume run
  completes a log after drops. Bitmap mode and March syndromes are included.
- **Repair.** An analyser on each of the 24 repairable collars allocates 2
  spare rows and 2 spare columns. Soft repair registers drive `mem_repair`
  and are stored to and loaded from fuses as a frame with a CRC. A ring
  register write either lands or sets `RING_CTRL.error`, and a fuse STORE
  or LOAD is refused while a RESOURCE write is on its way to a repair
  register.
- **Flash BIST.** Each bank has an engine with a 16-step program, program
  and erase verify, blank check, 24-bit pulse and pause counts, busy
  timeouts, abort, endurance counters and a failure log.
- **Testbench.** Bus-functional models drive the TAP and APB, the memory and
  flash models inject faults, a model stands in for the fuse controller, and
  reference models predict every controller. One test drives the TAP from
  OpenOCD over remote_bitbang.

## Measured results

The simulation figures are checked by the tests of `make test` on the RTL
with ECC runs, and the synthesis and layout rows name the commit of their RTL. The detail is in
`doc/implementation.rst` and `doc/verification.rst`.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Element of 3 operations over 16,384 type A words (2 input and 1 output stage) | at most k x N + 6 = 49,158 cycles, no idle cycle | 49,158 cycles | `make test` (`element_timing_a`) |
| Parallel March C- of group 0, each pass at the pins | 10 x N cycles, no idle cycle | exactly 10 x N on types A, B and C (163,840, 40,960 and 5,120 cycles) | `make test` (`parallel_group0_faults`) |
| Pure-pause element, 16 repeats of a 37-cycle pause | exact to the cycle | 592 pause cycles | `make test` (`pause_repeat16`) |
| Transparent (r0,w1) element over 16,384 type A words | (k + max(0, 3 + I + O - j)) x N + 6 = 114,694 cycles, the specification's count | 114,694 cycles | `make test` (`transparent_timing_a`) |
| ECC element of 3 operations over 16,384 type A words | at most k x N + 6 = 49,158 cycles, no idle cycle | 49,158 cycles | `make test` (`ecc_element_timing_a`) |
| ECC March C- on types A, B and D with each of the six backgrounds, fault-free | passes with no count | passes, every ECC register at 0, and every write at the pins a codeword in each slice by the testbench's own encoder | `make test` (`ecc_marchc_backgrounds_1`, `_2`) |
| ECC run with one stuck data bit, one stuck check bit, two or three faulty bits in a slice, and one in each type A slice | corrected or failing as the code says, with the model's counts, first syndrome, slice, class and address | every case as the model predicts, including three errors whose syndrome 8'h1F is a column, graded failing | `make test` (`ecc_single_bit`, `ecc_multi_bit`, `ecc_type_a_slices`) |
| ECC diagnosis run under the stall policy with a stuck I/O on type B | the buffer fills and stalls, every record equal to the model's | 2,048 corrected reads, each with a record equal to the model's, none dropped, 155,195 stall cycles, the run passing with `corrected` set | `make test` (`ecc_field_stall_log`) |
| Repair from an ECC run on type B, apply, rerun | the rerun passes | pending result equal to the model's (a spare row and a spare column), and the ECC rerun passes with its ECC register at 0 | `make test` (`ecc_field_repair_b`) |
| Group 0 in an ECC run, parallel and sequential, and a masked program | type C collars invalid, A and B tested; a masked program invalid for all | as specified in both runs, with no pin activity on invalid collars | `make test` (`ecc_group0_parallel`, `ecc_group0_sequential`, `ecc_masked_invalid`) |
| Transparent ECC March C- on codeword contents | nothing counted when fault-free; a latent single error counted once with its syndrome, a latent double error counted as failing; contents unchanged | as specified on types A (slices 0 and 1) and B, every word left bit for bit as found | `make test` (`ecc_transparent_latent`, `ecc_field_latent_a`, `ecc_field_latent_b`) |
| ECC collars and compare lines alone, ASAP7 slow corner, before placement | no negative setup slack at 2.222 ns | type A collar +649.7 ps, type D collar +716.8 ps, type A compare line +701.0 ps, type D compare line +702.3 ps, with no added stage, on the collar RTL that evaluates its idle logic only when it is used (commit 8a4fc91) | `make synth-units` |
| Transparent March C- from random contents, every group, parallel and sequential passes, fault-free | passes, every word as found, the pin stream equal to the model's | passes on every memory type, every word of all 64 memories as found, the stream, STATUS, SIGNATURE and PREDICTION equal to the model's | `make test` (`transparent_marchc_parallel`, `transparent_marchc_sequential`) |
| Fault primitives under transparent March C- on types A, B, C and F, one per memory | detected where the model says, every word outside the fault's cells as found | all nine primitives on each of the four types (36 faults, one per memory in a run) and 6 spare-cell faults, over three tests. Each result and both signatures equal the model's, and contents are as found outside the fault's cells | `make test` (`transparent_faults_1` to `_3`) |
| Word corrupted before an element's first read (read-destructive cell in the prediction pass, retention across a pause) | caught by the signature alone | STATUS reads 'h0085 (done, fail, signature_fail) with no failing compare, in both cases | `make test` (`transparent_signature_only`) |
| Invalid transparent programs of the program check | refused for every collar, contents untouched | all six refused with no pin activity, and a valid program with repeats and a pause passes with the contents as found | `make test` (`transparent_programs`) |
| In-field flow over APB beside other controllers under the budget | functional reads after the run return the data written before | 4,608 of 4,608 reads equal | `make test` (`transparent_field_flow`) |
| Signature claim, every error of up to 3 bits in one word at widths 32, 64, 72, 128 and 144 | changes the CRC | 440 single, 23,492 double and 934,984 triple errors checked exhaustively on the RTL's CRC, every one changes it | `make test` (`crc_signature`) |
| Search element of 3 operations over the 256 type H entries | at most k x N + 6, no idle cycle | 773 cycles (3 x 256 + 5) | `make test` (`tcam_element_timing`) |
| TCAM sequence (program 3) on group 2, parallel and sequential, fault-free | both TCAMs pass, D and E invalid with no pin activity, pin stream and STATUS equal the model's | as specified, 7,168 slots a TCAM | `make test` (`tcam_program_parallel`, `tcam_program_sequential`) |
| TCAM faults: comparator, match line, index bit and multi-hit stuck, and the stored-cell primitives | detected where the model says, every record equal to the model's | every fault class detected at its first failing search as derived from the specification, every record equal to the model's, including a failure at entry 255 in element 15 | `make test` (`tcam_faults_*`, `tcam_model_check`) |
| Full datalog buffer in a type H diagnosis element | stalls only between entries, every record equal to the model's, no stall when fault-free | 256 records and 13,486 stall cycles in the group bench, every record equal to the model's, and no stall in the fault-free runs | `make test` (`group_tcam_full_log`, `tcam_stall`) |
| Type H collar and the 18-collar group 2 sequencer, ASAP7 slow corner | no negative setup slack at 2.222 ns | collar +765.4 ps and its compare line +748.3 ps before placement, +610.5 ps at WC after routing (7,017 cells); sequencer +441.6 ps before placement, +27.9 ps at WC after routing on commit fd9c11e (39,518 cells, its worst path from the input port `analysis_busy` to the output port `ctrl_busy`) | `make synth-units`, `make pnr PNR_UNIT=collar_g2_h`, `make pnr PNR_UNIT=sequencer_g2` |
| Datalog of the diagnosis sequence over the fault primitives | every record as the reference model predicts | 33 records over three groups, each equal to the model's in every field | `make test` (`faults_diagnosis_log`) |
| Full datalog buffer in mid-element | stall only between address groups, resume at the next operation | 1,024 records and 99,526 stall cycles, every stall where the credit model puts it | `make test` (`diag_stall_mid_element`) |
| Datalog drained through the TAP alone | every record equal to the model's | 28 records, in order and equal to the model's | `make test` (`diag_tap_drain`) |
| Redundancy analysis, 2,000 random type B fault maps | at least 98% of the maps an exhaustive solver finds repairable | 1,243 of 1,243 (100%), and all 757 unrepairable maps marked | `make ra` (`analyzer_ra_maps`) |
| Flash pulse widths and pauses at the pins | equal to the programmed counts | pulses and pauses of 1, 2, 37 and 1,000 cycles, all exact | `make test` (`flash_top_pulse_widths`) |
| Longest flash pause, 2^24 - 1 cycles | exact to the cycle | 16,777,223 cycles from READ to READ at unit level, which is FL_READ_WAIT + 6 + FL_PAUSE. Through the whole block, 16,777,215 pause cycles at the pins and every flash pin event in the model's cycle, in 3,201 s of wall time (commit 7fcb678) | `make test` (`flash_pause_max`), `make test-long` (`flash_top_pause_max`) |
| Program-verify, erase-verify and blank-check examples | cycle by cycle as specified | every command and pulse edge in its specified cycle | `make test` (`flash_top_example_*`) |
| Source-line program disturb, solid pattern | caught by the blank check, which a READ sweep before PROGRAM misses | caught on both banks, and the READ sweep logs nothing | `make test` (`flash_top_blank_disturb`) |
| Scheduler launches, ends and aborts | the cycles of the specification | every one in the model's cycle over the 18 top-level scheduler tests | `make test` (`sched_*`) |
| Summed weight of the memories in test | never above the budget | at most 578 in parallel and 215 in series under 65,535, 4,080 of 4,080 with every weight at 255, and 10 and 11 of 12 beside a flash bank held after a timeout, where the next controller waits for the bank's release (`sched_held_bank`, `sched_held_demand`) | `make test` (`sched_*`) |
| Whole cmb_top, ASAP7 slow corner, before placement | no negative setup slack at 2.222 ns (clk) and 20 ns (TCK), and the TAP crossing within one clk period | 775,985 cells on commit fd9c11e, worst setup slack +349.4 ps on clk (the scheduler's held-bank charge into its headroom) and +3,866 ps on TCK, at least +535.0 ps between units, and +1,571.2 ps (clk to TCK) and +1,969.9 ps (TCK to clk) under the crossing bound | `make synth` |
| Units placed and routed, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | all seventeen units of `syn/pnr/units.tsv` passed, with worst setup +27.9 ps (group 2 sequencer) and worst hold +9.9 ps at BC (APB slave). On the RTL with the retimed warm reset and the held flash banks (commits e4a1484 and 0d22b87) the register arbiter, TAP register interface, APB slave, type A collar (+447.3 ps, 16,687 cells), type H collar, repair controller and scheduler (+70.5 ps) were laid out again, and the TAP register interface keeps +2,000.1 ps at WC under the crossing bound. The two sequencers, whose run end waits only for the run's own walks, were laid out on commit fd9c11e: group 0 +96.7 ps (43,486 cells) and group 2 +27.9 ps (39,518 cells). Each of these routed netlists passed `make gate`. The type A compare line and the type A analyser are of the RTL that evaluates their idle logic only when it is used (commits 8a4fc91 and 2971602), and the flash BIST (+370.3 ps) is of the release RTL | `make pnr PNR_UNIT=<unit>` |
| Whole-block netlist from X in Icarus | every control output known after reset | all 32 outputs known, with `fuse_autoload` low and high, on the netlist of commit fd9c11e (775,985 cells) | `make gate GATE_UNIT=cmb_top` |
| Synthesized netlist in a top-level test | passes one top-level test | the whole-block netlist did not build in Verilator (see the known issues). In its place, six builds run top-level tests with unit netlists, with seed 1. On commit fd9c11e all six builds passed all sixteen of their tests, among them `sched_held_bank` with the scheduler's netlist and `release_restart_in_walk` with the group 2 sequencer's, so every unit type has run as a netlist of the current RTL except the type H collar and its compare line, which no build holds. The largest build (group 0, 222,682 cell instances) built in 1,351 s on a loaded machine and peaked at 4.0 GB | `make gate-top GATE_BUILD=<row>` |
| Datalog no-loss proof, group 0 | proven | passes by k-induction, unbounded | `make formal` |
| Scheduler budget and progress proof | proven | all thirteen tasks pass, unbounded, with the held flash banks in the bounded sum | `make formal` |
| RTL line and branch coverage, 54 exclusions | 90% of each, every cover point hit | 99.4% of lines, 99.2% of branches and all 60 cover points, over the 404 tests of a `.ci/run` of commit f906c82 (two pinned cores, test stage 5,413 s) | `make test COVERAGE=1` |
| Mutants | 30 one-line faults, each killed or proved equivalent, at most 2 waived | 87 rows, with the draws over the ternary CAM lines (m80 to m90, of which m82 and m83 left when the form check moved to a module of its own, and m87 when the flash demand came to take the held banks) and over the held-bank, run-end and reset lines (m91 to m100, two of them proved equivalent): all pass `make mutants` in the `.ci/run` of commit f906c82, except m89, a listed survivor (see the known issues). 1 row is waived | `make mutants` |
| CI run time in a fresh clone with an empty HOME | aims at 30 minutes, and at most 120 minutes on two cores | commit f906c82 passed in 120 min 28 s on two pinned cores (`taskset -c 6,7`), over the limit, while the other six cores ran a layout with four threads and the gate-level top rows (load average 5 to 7): lint and proofs 631 s, `make test COVERAGE=1` 5,413 s with 10,728 s of processor time and 401 passed, `make mutants` 1,176 s with 2,346 s of processor time and 86 rows passing. The earlier two-core runs are in the known issues and `doc/verification.rst` | `.ci/run` |

## Known issues

- **CI time on two cores** (missed target). The goal is `.ci/run` in at most
  60 minutes on two pinned cores, and CI stops a run at 120 minutes. Commit
  f906c82 passed in 120 min 28 s on two pinned cores while the machine's
  other six cores ran a layout and the gate-level top rows, so a machine
  with two cores may now stop CI on time. Since commit 472d4c1 the suite has
  grown from 327 to 404 tests and from 70 to 87 mutant rows, and the test
  stage's processor time from 6,013 s to 10,728 s on the same kind of busy
  machine. The top-level build alone took 1,655 s of processor time in that
  run. On the machine's eight cores, otherwise nearly idle, a `.ci/run` of
  commit eacdfdd took 54.5 minutes. Commit 472d4c1 passed in 75 min 54 s on
  two pinned cores while the machine's other six cores were busy, which
  inflated its processor times by up to about 1.6 times. That is the best
  figure of two attempts. The first (commit 833fc3c) cut the testbench's
  fault engine, idle test processes and the runtime library's assertion
  control. The second made the collars and analysers evaluate their idle
  logic only when it is used, moved the bound checkers' multi-cycle
  sequences into registers and compiled the test module's functions once.
  The BFMs of that run also blocked on event controls, which changed the
  random weights of `sched_admit_all`, and they were put back after it.
  The tests now take about half their earlier processor time (3,446 s,
  against 7,104 s in the six-core run of commit 833fc3c). Most of what
  remains is builds (2,533 s, the `top` build 1,044 s of it), the lint and
  proof stage and the mutant builds. The collar bench change after that
  run cuts its build from about 460 s to 85 s of processor time, and no
  two-core run has measured it yet.
- **TCAM reset test** (new test that fails). `tcam_reset` expects the
  functional search two cycles into `rst_n` to return index 'h9c from the
  contents the test reads, and sees 'h9b. It is not yet known whether a
  test write still in the macro's input stage or the RTL is at fault, so it
  is listed in `dv/known_failures.txt`.
- **Abort in a sequencer's end cycle** (new test that fails).
  `sched_abort_at_seq_end` has the abort reach a group 0 sequencer that runs
  without analysis in the very cycle D of its own `ctrl_done`. The sequencer
  ends in D without `ctrl_error` and the run reads as passing, while the
  scheduler model counts the controller as aborted, because its D is after
  A. The abort rules of the specification do not say what an abort seen in
  the `ctrl_done` cycle does, so the test is listed in
  `dv/known_failures.txt` until they do. Aborts seen one cycle earlier, and
  an abort with D = A, end as specified.
- **Mutant m89** (survivor). It skips the form check's update in the cycle
  after a `PROG_LENGTH` change. The register port keeps two length writes at
  least two cycles apart, so no test that keeps the protocol has told it
  apart, and no equivalence proof has been run yet
  (`dv/mutants/known_survivors.txt`).
- **Transparent element timing** (limitation). A transparent element with
  a write leaves `max(0, 3 + I + O - j)` empty slots before its first write
  (at index `j`) at every address, so an (r0,w1) element on type A takes
  7 x N + 6 cycles instead of 2 x N + 6, and the rule of no idle cycle does
  not hold for it. The write needs the word that the address's first read
  returns, which reaches the collar 3 + I + O cycles after that read was
  issued. Filling the gap by reading the next addresses ahead would put a
  neighbour's read between this address's read and write and hide the
  coupling faults that the element is there to find. Ordinary elements keep
  k x N + 6 with no idle cycle.
- **Top-level test on the whole netlist** (missed target). The whole-block
  netlist did not build in Verilator on this machine (it ran out of memory
  at 9.7 GB after 28 minutes), so it runs only its reset check, in Icarus.
  In its place every unit type has run as a netlist in one or two top-level
  tests (`make gate-top`), with seed 1, the typical corner and no timing.
- **APB across `rst_n`** (limitation). An APB write that has landed still
  ends with `pslverr` when the warm reset reaches the slave before its
  `pready`, at the edge the specification's APB rules give, so a retry
  repeats it. A TAP write follows the landing rule of the specification.
- **Single-stage retimed reset** (limitation). The retimed warm reset that
  decides every landing in state `rst_n` does not clear is one flop behind
  the synchronizer's first stage, which falls between clock edges. If that
  flop goes metastable it has one `clk` period to settle before the flops
  it feeds sample it. A second stage would move every landing decision one
  more edge.
- **Held banks in the scheduler proof** (limitation). The budget proof takes
  as assumptions what the flash controller guarantees about `fl_test` (low
  after reset, rising only while the flash controller runs, and within
  `DEMAND4` while it runs). These are argued from the flash RTL and not
  proven against it. The last one is also a checker assertion
  (`flash_banks_within_demand`), so every test that runs the flash controller
  beside the scheduler checks it in simulation.
- **Flops cleared from their own bits** (limitation). The analysers'
  `list_valid_reg` and the sequencers' `remaining_collars_reg` and
  `remaining_types_reg` are cleared by terms taken from their own bits, the
  shape that once left the scheduler's running flags unknown in a netlist.
  The routed netlists of the analyser and the group 0 sequencer leave reset
  with every output known (`make gate`), so the shape did no harm there.
- **Mutant proofs** (limitation). The requirements name eqy or mcy for the
  equivalent mutants. The thirteen proofs are SymbiYosys miters and, for three
  rows, Yosys's equivalence passes, because eqy's partitioner had not
  finished after ten minutes on the 4,352-bit buses of their scope. m60 and
  m86 use the same passes, and eqy proved m86 on group 2 outside the runner.
- **Grading of latent errors** (limitation). A transparent ECC run grades a
  word as found by its syndrome, as the SoC's decoder would, so a latent
  error of three or more bits whose syndrome equals a column is counted as
  corrected. A compared read is graded by its count of error bits and never
  has this blind spot.
- **Group bench** (limitation). Its repair side is tied off, so APPLY, CLEAR
  and a short repair chain are tested only on groups of 16.
- **Longest pause** (limitation). The whole block takes about 55 minutes to
  simulate through 2^24 - 1 pause cycles, so `flash_top_pause_max` runs in
  `make test-long` and CI checks that pause at unit level only. No test holds
  a pulse that long.
- **Crossing model** (limitation). It starts with settled synchronizers, so
  the RTL's wait for sampled levels after `por_n` is not model-checked.
- **Layout synthesis** (limitation). The flow's `-noabc` synthesis gives more
  cells than `make synth` (12,615 against 8,599 for an earlier scheduler).
- **Fast-corner library** (limitation). OpenSTA ignores the XOR, XNOR and
  half-adder arcs that only the fast library has (STA-1111), so BC figures
  through those cells may not use that library's own arcs.
- **X checks** (limitation). The memory models' checks for unknown pins
  cannot fire in Verilator, which has no X.
