# Corsham-MBIST

Memory built-in self-test, diagnosis and repair for the 64 SRAMs and two
NOR-flash banks of the zonal SoC, in hand-written Verilog-2005. A tester
reaches it through a 1149.1 TAP and the safety processor through APB. Four
RAM sequencers each drive a group of 16 collars on a broadcast test bus, and
a scheduler starts them.

```
   tck/tms/tdi ──► cmb_tap ─► cmb_tap_regif ══(TCK│clk)══╗
   APB ─────────► cmb_apb_slave ─────────────────────────╬─► cmb_reg_arbiter
                                                          ║        │ register windows
                         ┌────────────────────────────────╨────────┤
                         ▼                                         ▼
                  cmb_scheduler ──start/abort/done──► cmb_ram_group x4
                   (budget, weights,                  ┌──────────────────────┐
                    bist_done/fail, irq)              │ cmb_ram_sequencer    │
                                                      │  program, addr gen,  │
                                                      │  ring master         │
                                                      │    │ test bus ▲ fail │
                                                      │    ▼          │      │
                                                      │ cmb_ram_collar x16 ──┼──► SRAM pins
                                                      └──────────────────────┘
                  cmb_flash_bist ──► cmb_flash_collar x2 ──► flash pins
           diagnosis capture, redundancy analysis, repair chain:
           specified in doc/interface.rst, not built yet (see known issues)
```

## Documents

| File | Contents |
| --- | --- |
| `doc/interface.rst` | specification of every port, register, protocol and record |
| `doc/architecture.rst` | the design, its units, pipeline, clocks and flow control |
| `doc/design_review.rst` | review cases, their fixes and the tests that cover them |
| `doc/verification.rst` | test plan and fault coverage of the default programs |
| `doc/testbench.rst` | bus-functional models, memory models and fault files |
| `sw/cmb_regs.h` | C register header |

## Layout

`rtl/` holds the RTL with one `.f` file list per shipped build, `dv/` the
bound checkers, unit testbenches, the top-level testbench, the reference model
and the tests, `model/` the Murphi protocol models, `syn/` the Yosys and
OpenSTA scripts, and `sw/` the register header.

## Running

| Command | What it does |
| --- | --- |
| `make test` | all unit and top-level tests (the test command) |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make model` | the Murphi models with rumur (outside CI; needs Debian's `rumur`) |
| `make formal` | SymbiYosys proofs in `dv/formal` (outside CI; see known issues) |
| `make synth` | Yosys and OpenSTA at the ASAP7 slow corner (outside CI) |

`.ci/run` installs the Debian packages it needs and runs lint, elab, mutants
and test, in about 25 minutes on eight cores.
Verilator 5.052, slang, Yosys and OpenROAD's ASAP7 platform come with the
machine image.

## Features that work

- **Test access.** 1149.1 TAP with IDCODE, BYPASS, REG_ACCESS and STATUS, and
  a four-phase crossing to the test clock whose reset rules were checked with
  a Murphi model. APB4 slave, and an arbiter that serves one access at a time
  with the TAP first on a tie.
- **Scheduler.** Series and parallel launching under a 16-bit power budget
  with an 8-bit weight for each of the 66 memories, demands registered at
  start, rejection of a controller over budget, abort, `bist_done`,
  `bist_fail` and `irq`.
- **RAM sequencers.** Four, each with a 32-element user program store, March
  C- and the diagnosis sequence in a constant table, every element field
  (direction, row-, column- and bank-fast order, linear, complement and stride
  modes, backgrounds, polarity, three 24-bit pauses, pure-pause elements,
  repeat 1 to 16, diagnosis mode), parallel runs one memory type at a time and
  sequential runs, the invalid-test checks, a 34-bit test cycle, abort, the
  datalog credit stall, and the collar ring master.
- **RAM collars.** All 64, with the functional and test mux, the input
  register on the macro pins, 0 to 3 input and 0 to 2 output stages, the
  scrambling table of each memory type with row mirroring, bit-line interleave
  and inverted storage, physical backgrounds and masks, a per-bit comparator, a
  32-bit MISR, and the STATUS, EXEC_STATUS, DIAGNOSIS, SIGNATURE and RESOURCE
  registers on the ring.
- **Flash BIST.** One controller with an engine per bank, so the banks run
  their own steps in a parallel run and one after the other in a series run. A
  16-step program store (erase, program, read, pause, loop, end) with five
  patterns, two ranges, both directions, program and erase verify with their
  pulse limits, 24-bit pulse, wait, pause and busy-timeout counts, abort, the
  endurance and pulse counters and a four-entry failure log. Each bank has a
  flash collar that passes the functional side through with no flop outside
  test.
- **Testbench.** Bus-functional models for the TAP and APB, a memory model for
  every type that injects stuck-at, transition, state and idempotent coupling,
  read destructive, deceptive read destructive, two-read dynamic, address
  decoder and retention faults through the scrambling table, a
  transaction-level reference model with a cycle-exact pin scoreboard, and one
  test that drives the TAP from OpenOCD over remote_bitbang.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Type A element, 3 operations over 16,384 words | at most k x N + 6 = 49,158 cycles, no idle cycle | 49,158 cycles | `make test` (`element_timing_a`) |
| Parallel March C- of group 0, each pass at the pins | 10 x N cycles, no idle cycle | A 163,840, B 40,960, C 5,120 cycles (exactly 10 x N) | `make test` (`parallel_group0_faults`) |
| Pure-pause element, 16 repeats of a 37-cycle pause | exact to the cycle | 592 pause cycles | `make test` (`pause_repeat16`) |
| cmb_top synthesis, ASAP7 slow corner, ideal clocks, before placement | clk 2.222 ns and TCK 20 ns with no negative slack | 315,949 cells, 44,512 µm², worst setup slack +675 ps (clk) and +3,866 ps (TCK), worst hold +17 ps | `make synth` |
| Flash program-verify and erase-verify examples of the specification | cycle by cycle | every command, pulse edge and busy edge at the specified cycle | `make test` (`flash_program_example`, `flash_erase_example`) |
| Flash pulse width | exactly FL_PROG_PULSE or FL_ERASE_PULSE cycles | 1 and 2 cycles exact | `make test` (`flash_pulse_width`) |
| cmb_flash_bist synthesis, ASAP7 slow corner, ideal clock | clk 2.222 ns with no negative slack | 18,615 cells, 2,589 µm², worst setup slack +259 ps, worst hold +11 ps | `make synth SYNTH_TOP=cmb_flash_bist SYNTH_F=rtl/flash.f` |
| Mutants killed | 30 drawn, at most 2 waived | 24 killed, 1 waived, 5 known survivors | `make mutants` |

The redundancy-analysis and datalog targets are not measured, because those
units are not built yet.

## Known issues

- The diagnosis capture (datalog, March syndromes, bitmap mode, resume), the
  redundancy analysers, repair registers and repair controller are specified
  in `doc/interface.rst` but not built. Until they are, the datalog and
  syndrome offsets of each sequencer window and the repair (0x6000) window
  answer with an error, `RUN_CFG` bits 3 to 7 have no effect, the group
  returns every datalog credit at once, `mem_repair` and the fuse outputs are
  0, and RESOURCE reads its repair field as 0 and ignores writes to it.
- `fault_free_diagnosis_log` and `faults_diagnosis_log` fail because the
  datalog window is missing. They are listed in `dv/known_failures.txt`, and
  `fault_free_diagnosis` and `faults_diagnosis` run the same programs with the
  datalog check skipped (the test prints that it skipped it).
- Five mutants survive and are listed with their reasons in
  `dv/mutants/known_survivors.txt` (m20, m23, m25, m28, m29): three change a
  reset value or a table arm that no run reaches, two change a generate
  condition that is false either way. None has a test or an eqy proof yet.
- `make formal` has a bounded proof of the scheduler's budget, locking and
  start rules (`dv/formal/cmb_scheduler.sby`), but with all 66 weights free
  the depth-10 run did not finish in over an hour, so nothing is proven yet.
  The same properties run as assertions in `sched_unit`.
- The crossing RTL waits for its synchronizers to show sampled levels after
  `por_n` before it arms. The Murphi model starts with the synchronizers
  already settled, so it does not check that part.
- `make coverage`, the datalog no-loss proof and `make pnr` do not exist yet.
  The synthesis figure is before placement with ideal clocks, so it is not
  the sign-off timing the requirements ask for.
- The memory models' checks for unknown pin values cannot fire in Verilator,
  which has no X.
