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
           flash BIST, diagnosis capture, redundancy analysis, repair chain:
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
| `make model` | the Murphi models with rumur (outside CI) |
| `make synth` | Yosys and OpenSTA at the ASAP7 slow corner (outside CI) |

`.ci/run` installs the Debian packages it needs and runs lint, elab and test.
Verilator 5.052, slang, Yosys and OpenROAD's ASAP7 platform come with the
machine image.

## Features that work

## Measured results

## Known issues
