# Lint, elaboration, simulation, model checking and synthesis

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
MAKEFLAGS += --no-builtin-rules

# Shipped builds, each described by rtl/<build>.f
BUILDS ?= cmb_top

# Top modules of a build whose name is not its top
TOPS_cmb_wrappers := cmb_sync_2ff cmb_reset_sync cmb_rf_1r1w
tops = $(or $(TOPS_$(1)),$(1))

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
SEED ?=
TESTS ?=
MODELS ?= $(wildcard model/*.m)
MODEL_TIMEOUT ?= 300

SYNTH_TOP ?= cmb_top
SYNTH_F ?= rtl/$(SYNTH_TOP).f
SYNTH_PARAMS ?=
SYNTH_NAME ?= $(SYNTH_TOP)
SYNTH_UNITS ?= syn/units.tsv
SYNTH_FLATTEN ?= 0
SYNTH_BLACKBOX ?=
# Address-space limit for Yosys and OpenSTA in bytes, so an overrun fails
# instead of pushing the machine into swap
SYNTH_MEMORY ?= 14000000000

# Verilog-2005 keywords for every .v file, so SystemVerilog stays out of the RTL.
# slang runs its default warning set as errors; -Weverything adds sign and
# unused-function warnings that the shared inventory functions trip in every
# module.
VERILATOR_LINT := verilator --lint-only -Wall --quiet +1364-2005ext+v \
  rtl/lint/verilator_waivers.vlt
SLANG_LINT := slang --quiet -Werror \
  --map-keyword-version '1364-2005+.../*.v' -f rtl/lint/slang_waivers.f

# ASAP7 slow corner (SS, 0.63 V, 100 C), RVT
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

.PHONY: all lint elab test test-long coverage ra mutants model formal synth synth-run synth-units pnr pnr-unit gate gate-unit gate-top gate-top-build clean
all: lint elab test

define require_filelist
test -f $(1) || { echo "$(1) not found"; exit 1; }
endef

# Lint
LINT_TARGETS := $(addprefix lint-,$(BUILDS))
.PHONY: $(LINT_TARGETS)
lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	@$(call require_filelist,rtl/$*.f)
	@for top in $(call tops,$*); do \
	  echo "lint $*: verilator --top-module $$top"; \
	  $(VERILATOR_LINT) --top-module $$top -F rtl/$*.f; \
	done
	@echo "lint $*: slang"
	@$(SLANG_LINT) $(addprefix --top ,$(call tops,$*)) -F rtl/$*.f

# Elaboration
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))
.PHONY: $(ELAB_TARGETS)
elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@$(call require_filelist,rtl/$*.f)
	@mkdir -p $(BUILD_DIR)/elab
	@for top in $(call tops,$*); do \
	  echo "elab $*: $$top"; \
	  log=$(BUILD_DIR)/elab/$$top.log; \
	  ELAB_F=rtl/$*.f ELAB_TOP=$$top yosys -q -l $$log -c syn/elab.tcl > /dev/null || { \
	    echo "elab $*: $$top failed, last lines of $$log:"; \
	    tail -n 40 $$log; \
	    exit 1; \
	  }; \
	done

# Simulation. COVERAGE=1 builds with line and cover-point coverage and
# reports it after the run, failed tests included, so their data shows as
# missing. Only rtl/ is counted.
COVERAGE ?=
SIM_DIR = $(BUILD_DIR)/sim
# Compiler cache of the simulation builds, kept for the next run and for make mutants
SIM_CACHE ?= $(BUILD_DIR)/ccache
test:
	@status=0; \
	python3 dv/run_tests.py --build-dir $(SIM_DIR) --cache $(SIM_CACHE) -j $(JOBS) $(if $(filter 1,$(COVERAGE)),--coverage) \
	  $(if $(SEED),--seed $(SEED)) $(TESTS) || status=$$?; \
	$(if $(filter 1,$(COVERAGE)),python3 dv/coverage_report.py --build-dir $(SIM_DIR) $(TESTS) || status=1;) \
	exit $$status

coverage:
	@$(MAKE) --no-print-directory test COVERAGE=1

# Redundancy-analysis figure on type B. The maps are generated again and must
# match the committed copy that the test reads.
ra:
	@mkdir -p $(BUILD_DIR)/ra
	@python3 dv/ra/ra_maps.py $(BUILD_DIR)/ra/ra_maps.txt
	@cmp -s $(BUILD_DIR)/ra/ra_maps.txt dv/tests/cases/ra_maps.txt || { \
	  echo "ra: dv/tests/cases/ra_maps.txt is not what dv/ra/ra_maps.py writes"; exit 1; }
	@python3 dv/run_tests.py --build-dir $(BUILD_DIR)/sim -j $(JOBS) analyzer_ra_maps

# Tests too long for CI
test-long:
	@python3 dv/run_tests.py --build-dir $(BUILD_DIR)/sim -j $(JOBS) \
	  --tests-file dv/tests_long.txt $(if $(SEED),--seed $(SEED)) $(TESTS)

# Mutation testing on copies of rtl/, every row unless MUTANTS names some.
# MUTANT_BASELINE names the results.tsv of a make test on the same tree and
# default seeds, whose passed tests then need no clean-RTL build here.
MUTANTS ?=
MUTANT_BASELINE ?=
mutants:
	@python3 dv/mutants/run.py --build-dir $(BUILD_DIR)/mutants --cache $(SIM_CACHE) -j $(JOBS) \
	  $(if $(MUTANT_BASELINE),--baseline-results $(MUTANT_BASELINE)) $(MUTANTS)

# Murphi models, outside CI
model:
	@test -n "$(strip $(MODELS))" || { echo "model: no Murphi models"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model
	@for source in $(MODELS); do \
	  name=$$(basename $$source .m); \
	  out=$(BUILD_DIR)/model/$$name; \
	  echo "model $$name"; \
	  rumur --output $$out.c $$source; \
	  cc -O2 -mcx16 -o $$out $$out.c -lpthread; \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) $$out < /dev/null > $$out.log 2>&1 || status=$$?; \
	  cat $$out.log; \
	  if [ $$status -eq 124 ]; then \
	    echo; echo "model $$name: timed out after $(MODEL_TIMEOUT) s"; exit 1; \
	  elif [ $$status -ne 0 ]; then \
	    echo; echo "model $$name: failed with status $$status"; exit 1; \
	  fi; \
	done

# Proofs, every dv/formal/*.sby; sby exits non-zero on FAIL, UNKNOWN or ERROR.
# sby runs from dv/formal because the paths in its files are relative to it.
FORMAL_SBY ?= $(wildcard dv/formal/*.sby)
FORMAL_JOBS ?= $(JOBS)
formal:
	@test -n "$(strip $(FORMAL_SBY))" || { echo "formal: no sby files"; exit 1; }
	@mkdir -p $(BUILD_DIR)/formal
	@for config in $(FORMAL_SBY); do \
	  name=$$(basename $$config .sby); \
	  log=$(abspath $(BUILD_DIR))/formal/$$name.log; \
	  echo "formal $$name"; \
	  ( cd $$(dirname $$config) && sby -f -j $(FORMAL_JOBS) --prefix $(abspath $(BUILD_DIR))/formal/$$name $$(basename $$config) ) > $$log 2>&1 || { \
	    grep -E 'summary|DONE' $$log; echo "formal $$name: failed or undecided"; exit 1; }; \
	  grep -E 'DONE' $$log; \
	done

# Synthesis and static timing at the ASAP7 slow corner, outside CI. make synth
# builds cmb_top bottom-up: every unit type of syn/units.tsv is synthesized
# once on its own (SYNTH_JOBS at a time), then the glue of cmb_top and its RAM
# groups is synthesized with the units as black boxes, each black box is bound
# to its type's netlist, and OpenSTA times the whole hierarchical netlist.
SYNTH_OUT = $(BUILD_DIR)/synth/$(SYNTH_NAME)
SYNTH_JOBS ?= 3
SYNTH_UNIT_NAMES = $(shell grep -v '^\#' $(SYNTH_UNITS) | cut -f 1)
# Longest runs first, so the jobs end close together
SYNTH_UNIT_FIRST = sequencer% diag_capture% flash_bist scheduler
SYNTH_UNIT_ORDER = $(filter $(SYNTH_UNIT_FIRST),$(SYNTH_UNIT_NAMES)) \
  $(filter-out $(SYNTH_UNIT_FIRST),$(SYNTH_UNIT_NAMES))
SYNTH_UNIT_STA ?= 0

synth:
	@mkdir -p $(BUILD_DIR)/synth
	@/usr/bin/time -v -o $(BUILD_DIR)/synth/units.time \
	  $(MAKE) --no-print-directory -j $(SYNTH_JOBS) $(addprefix synth-unit-,$(SYNTH_UNIT_ORDER))
	@$(MAKE) --no-print-directory synth-run SYNTH_NAME=cmb_top SYNTH_TOP=cmb_top SYNTH_F=rtl/cmb_top.f \
	  SYNTH_UNIT_DIR=$(BUILD_DIR)/synth
	@# File list of the whole netlist with the cell models, for gate-level simulation
	@{ echo $(abspath $(BUILD_DIR)/synth/cmb_top/netlist.v); ls $(GATE_CELL_DIR)/*RVT*.v; \
	  echo $(GATE_CELL_DIR)/empty.v; } > $(BUILD_DIR)/synth/cmb_top/gate.f
	@echo "synth: netlist and cell models listed in $(BUILD_DIR)/synth/cmb_top/gate.f"

# One unit type of syn/units.tsv alone and flattened. A dash stands for no
# parameters.
synth-unit-%:
	@row=$$(grep -v '^#' $(SYNTH_UNITS) | awk -F '\t' '$$1 == "$*"'); \
	test -n "$$row" || { echo "synth: $* is not a unit of $(SYNTH_UNITS)"; exit 1; }; \
	params=$$(cut -f 3 <<< "$$row"); \
	if [ "$$params" = - ]; then params=; fi; \
	$(MAKE) --no-print-directory synth-run SYNTH_NAME=$* SYNTH_TOP=$$(cut -f 2 <<< "$$row") \
	  SYNTH_PARAMS="$$params" SYNTH_F=rtl/cmb_top.f SYNTH_FLATTEN=1 SYNTH_STA=$(SYNTH_UNIT_STA) < /dev/null

# One Yosys run, then OpenSTA unless SYNTH_STA is 0
SYNTH_STA ?= 1
SYNTH_UNIT_DIR ?=
synth-run:
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@$(call require_filelist,$(SYNTH_F))
	@for lib in $(ASAP7_SS_LIBS); do \
	  test -f $$lib || { echo "synth: $$lib not found"; exit 1; }; \
	done
	@mkdir -p $(SYNTH_OUT)
	@echo "synth $(SYNTH_NAME): yosys"
	@# abc can hang with a long TMPDIR when TERM is unset or dumb
	@TMPDIR=/tmp SYNTH_TOP=$(SYNTH_TOP) SYNTH_F=$(SYNTH_F) SYNTH_OUT=$(SYNTH_OUT) \
	  SYNTH_PARAMS="$(SYNTH_PARAMS)" SYNTH_FLATTEN=$(SYNTH_FLATTEN) SYNTH_BLACKBOX="$(SYNTH_BLACKBOX)" \
	  SYNTH_UNITS=$(SYNTH_UNITS) SYNTH_UNIT_DIR=$(SYNTH_UNIT_DIR) SYNTH_LIBS="$(ASAP7_SS_LIBS)" \
	  /usr/bin/time -v -o $(SYNTH_OUT)/synth.time prlimit --as=$(SYNTH_MEMORY) \
	  yosys -q -l $(SYNTH_OUT)/synth.log -c syn/synth.tcl > /dev/null || { \
	    echo "synth: yosys failed, last lines of $(SYNTH_OUT)/synth.log:"; \
	    tail -n 40 $(SYNTH_OUT)/synth.log; \
	    exit 1; \
	  }
	@if [ "$(SYNTH_STA)" = 0 ]; then exit 0; fi; \
	echo "synth $(SYNTH_NAME): sta"; \
	TMPDIR=/tmp SYNTH_TOP=$(SYNTH_TOP) SYNTH_OUT=$(SYNTH_OUT) SYNTH_LIBS="$(ASAP7_SS_LIBS)" \
	  /usr/bin/time -v -o $(SYNTH_OUT)/sta.time prlimit --as=$(SYNTH_MEMORY) \
	  sta -no_init -no_splash -exit syn/sta.tcl < /dev/null > $(SYNTH_OUT)/sta.log 2>&1 || { \
	    echo "synth: sta failed, last lines of $(SYNTH_OUT)/sta.log:"; \
	    tail -n 40 $(SYNTH_OUT)/sta.log; \
	    exit 1; \
	  }; \
	cat $(SYNTH_OUT)/summary.txt

# Each unit type of syn/units.tsv synthesized and timed alone, then one table
# with the instance counts
synth-units:
	@test -f $(SYNTH_UNITS) || { echo "synth-units: $(SYNTH_UNITS) not found"; exit 1; }
	@$(MAKE) --no-print-directory -j $(SYNTH_JOBS) SYNTH_UNIT_STA=1 $(addprefix synth-unit-,$(SYNTH_UNIT_ORDER))
	@python3 syn/unit_table.py $(SYNTH_UNITS) $(BUILD_DIR)/synth > $(BUILD_DIR)/synth/units.md
	@cat $(BUILD_DIR)/synth/units.md

# Place and route of units through the OpenROAD flow, outside CI. Every unit of
# syn/pnr/units.tsv runs, several flows at a time within the machine's cores and
# memory, or PNR_UNIT names the units to run. Each flow is limited in time and
# in address space, to the memory of its row. PNR_KEEP=1 resumes a flow from
# the steps already done.
PNR_UNIT ?=
PNR_UNITS ?= syn/pnr/units.tsv
PNR_TIMEOUT ?= 21600
PNR_KEEP ?=
# Threads and address space of one flow, when not those of its row
PNR_CORES ?=
PNR_MEMORY ?=
PNR_DIR = $(abspath $(BUILD_DIR)/pnr)
# Cores and GB that the flows share
PNR_MACHINE_CORES ?= $(shell nproc)
PNR_MACHINE_MEMORY ?= $(shell awk '/^MemTotal:/ {printf "%.1f", $$2 * 1024 / 1e9 - 1}' /proc/meminfo)

pnr:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f $(PNR_UNITS) || { echo "pnr: $(PNR_UNITS) not found"; exit 1; }
	@missing=$$(comm -23 <(grep -v '^#' $(SYNTH_UNITS) | cut -f 1 | sort) <(grep -v '^#' $(PNR_UNITS) | cut -f 1 | sort)); \
	test -z "$$missing" || { echo "pnr: unit types of $(SYNTH_UNITS) without a layout row:" $$missing; exit 1; }
	@if [ -n "$(PNR_UNIT)" ]; then \
	  units="$(PNR_UNIT)"; \
	else \
	  units=$$(grep -v '^#' $(PNR_UNITS) | cut -f 1); \
	fi; \
	status=0; \
	mkdir -p $(PNR_DIR); \
	python3 syn/pnr/run_units.py --cores $(PNR_MACHINE_CORES) --memory $(PNR_MACHINE_MEMORY) \
	  --log-dir $(PNR_DIR)/logs $(PNR_UNITS) $$units -- $(MAKE) --no-print-directory pnr-unit || status=$$?; \
	python3 syn/pnr/pnr_table.py $(SYNTH_UNITS) $(PNR_DIR) $$units > $(PNR_DIR)/units.md; \
	cat $(PNR_DIR)/units.md; \
	exit $$status

pnr-unit:
	@row=$$(grep -v '^#' $(SYNTH_UNITS) | awk -F '\t' '$$1 == "$(PNR_ONE)"'); \
	test -n "$$row" || { echo "pnr: $(PNR_ONE) is not a unit of $(SYNTH_UNITS)"; exit 1; }; \
	top=$$(cut -f 2 <<< "$$row"); \
	params=$$(cut -f 3 <<< "$$row"); \
	if [ "$$params" = - ]; then params=; fi; \
	layout=$$(grep -v '^#' $(PNR_UNITS) | awk -F '\t' '$$1 == "$(PNR_ONE)"'); \
	test -n "$$layout" || { echo "pnr: $(PNR_ONE) is not a unit of $(PNR_UNITS)"; exit 1; }; \
	utilization=$$(cut -f 2 <<< "$$layout"); \
	memory=$(or $(PNR_MEMORY),$$(awk -v gb=$$(cut -f 3 <<< "$$layout") 'BEGIN {printf "%d", gb * 1e9}')); \
	threads=$(or $(PNR_CORES),$$(cut -f 4 <<< "$$layout")); \
	margin=$$(cut -f 5 <<< "$$layout"); \
	[[ "$$margin" =~ ^[0-9]+$$ ]] || { echo "pnr: $(PNR_ONE) has no setup margin in $(PNR_UNITS)"; exit 1; }; \
	out=$(PNR_DIR)/$(PNR_ONE); \
	if [ -z "$(PNR_KEEP)" ]; then rm -rf $$out; fi; \
	mkdir -p $$out; \
	commit=$$(git log -1 --format=%H -- rtl | cut -c 1-12); \
	git diff --quiet HEAD -- rtl || commit="$$commit+rtl-changes"; \
	echo $$commit > $$out/rtl_commit.txt; \
	echo "pnr $(PNR_ONE): $$top $$params, utilization $$utilization%, setup margin $$margin ps, $$threads threads, $$memory bytes, RTL $$commit"; \
	status=0; \
	/usr/bin/time -a -f '%e %M' -o $$out/time.txt \
	  timeout $(PNR_TIMEOUT) prlimit --as=$$memory \
	  $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	    DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	    WORK_HOME=$$out FLOW_VARIANT=base NUM_CORES=$$threads \
	    PNR_REPO=$(CURDIR) PNR_UNIT=$(PNR_ONE) PNR_TOP=$$top \
	    PNR_PARAMS="$$params" PNR_UTILIZATION=$$utilization PNR_SETUP_MARGIN=$$margin \
	    > $$out/flow.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then \
	  echo "pnr $(PNR_ONE): flow stopped with status $$status, last lines of $$out/flow.log:"; \
	  tail -n 30 $$out/flow.log; \
	  exit 1; \
	fi; \
	python3 syn/pnr/pnr_table.py --check $(SYNTH_UNITS) $(PNR_DIR) $(PNR_ONE)

# Gate-level check of a unit netlist from make pnr in Icarus with the ASAP7 cell models. The
# netlist starts from X, and a testbench written from its port list by
# dv/gate/gate_tb.py checks that reset makes every output known. A unit test
# of dv/unit/ that runs in Icarus is then run on the same netlist. Without
# GATE_UNIT every unit of syn/pnr/units.tsv with a netlist is checked.
GATE_UNIT ?= $(PNR_UNIT)
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# The routed netlist, or GATE_STAGE=1_2_yosys for the synthesized one
GATE_STAGE ?= 6_final
GATE_NETLIST = $(or $(GATE_NETLIST_$(GATE_UNIT)),$(PNR_DIR)/$(GATE_UNIT)/results/asap7/$(GATE_UNIT)/base/$(GATE_STAGE).v)
# GATE_UNIT=cmb_top takes the whole-block netlist of make synth
GATE_NETLIST_cmb_top = $(BUILD_DIR)/synth/cmb_top/netlist.v
# Plusargs of each run of the reset check, a dash for none
GATE_RESET_PLUSARGS_cmb_top = - +fuse_autoload=1
GATE_OUT = $(BUILD_DIR)/gate/$(GATE_UNIT)
GATE_TIMEOUT ?= 1800
GATE_UNIT_TEST_scheduler = dv/unit/sched/tb_scheduler.sv
# Plusargs of each run of the unit test, a dash for none
GATE_UNIT_PLUSARGS_scheduler = - +abort_early

gate:
	@test -n "$${FLOW_HOME:-}" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@if [ -n "$(GATE_UNIT)" ]; then \
	  units="$(GATE_UNIT)"; \
	else \
	  units=$$(grep -v '^#' $(PNR_UNITS) | cut -f 1); \
	fi; \
	failed=; \
	for unit in $$units; do \
	  $(MAKE) --no-print-directory gate-unit GATE_UNIT=$$unit < /dev/null || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate: failed:$$failed"; exit 1; fi

gate-unit:
	@test -f $(GATE_NETLIST) || { echo "gate $(GATE_UNIT): $(GATE_NETLIST) not found, run $(if $(GATE_NETLIST_$(GATE_UNIT)),make synth,make pnr PNR_UNIT=$(GATE_UNIT))"; exit 1; }
	@mkdir -p $(GATE_OUT)
	@echo '+timescale+1ns/1ps' > $(GATE_OUT)/timescale.f
	@top=$$(grep -v '^#' $(SYNTH_UNITS) | awk -F '\t' '$$1 == "$(GATE_UNIT)" {print $$2}'); \
	if [ "$(GATE_UNIT)" = cmb_top ]; then top=cmb_top; fi; \
	test -n "$$top" || { echo "gate: $(GATE_UNIT) is not a unit of $(SYNTH_UNITS)"; exit 1; }; \
	python3 dv/gate/gate_tb.py $(GATE_UNIT) $$top $(GATE_NETLIST) > $(GATE_OUT)/tb_gate.v
	@# The cell models use specify features that Icarus reports as unsupported and skips
	@/usr/bin/time -v -o $(GATE_OUT)/reset_build.time \
	  iverilog -g2012 -c $(GATE_OUT)/timescale.f -o $(GATE_OUT)/reset.vvp $(GATE_OUT)/tb_gate.v \
	  $(GATE_NETLIST) $(GATE_CELL_DIR)/*RVT*.v $(GATE_CELL_DIR)/empty.v > $(GATE_OUT)/reset_build.log 2>&1 || { \
	    echo "gate: build failed, see $(GATE_OUT)/reset_build.log"; exit 1; }
	@for plusarg in $(or $(GATE_RESET_PLUSARGS_$(GATE_UNIT)),-); do \
	  name=$${plusarg#+}; \
	  name=$${name//=/_}; \
	  log=$(GATE_OUT)/reset_$${name/#-/default}.log; \
	  timeout $(GATE_TIMEOUT) vvp -n $(GATE_OUT)/reset.vvp $${plusarg/#-/} > $$log 2>&1 || true; \
	  grep -E '^(PASS|FAIL)' $$log | sed "s/^/$$plusarg: /" || true; \
	  grep -q '^PASS gate_' $$log || { echo "gate $(GATE_UNIT): reset check $$plusarg failed, see $$log"; exit 1; }; \
	done
	@if [ -z "$(GATE_UNIT_TEST_$(GATE_UNIT))" ]; then \
	  echo "gate $(GATE_UNIT): no unit test runs on the netlist"; \
	  exit 0; \
	fi; \
	iverilog -g2012 -c $(GATE_OUT)/timescale.f -o $(GATE_OUT)/unit.vvp $(GATE_UNIT_TEST_$(GATE_UNIT)) \
	  $(GATE_NETLIST) $(GATE_CELL_DIR)/*RVT*.v $(GATE_CELL_DIR)/empty.v > $(GATE_OUT)/unit_build.log 2>&1 || { \
	    echo "gate: unit test build failed, see $(GATE_OUT)/unit_build.log"; exit 1; }; \
	for plusarg in $(GATE_UNIT_PLUSARGS_$(GATE_UNIT)); do \
	  name=$${plusarg#+}; \
	  log=$(GATE_OUT)/unit_$${name/#-/default}.log; \
	  timeout $(GATE_TIMEOUT) vvp -n $(GATE_OUT)/unit.vvp $${plusarg/#-/} > $$log 2>&1 || true; \
	  if grep -q 'TEST FAILED' $$log || ! grep -q '^TEST PASSED' $$log; then \
	    tail -n 3 $$log; \
	    echo "gate $(GATE_UNIT): unit test $$plusarg failed, see $$log"; exit 1; \
	  fi; \
	  echo "gate $(GATE_UNIT): unit test $(GATE_UNIT_TEST_$(GATE_UNIT)) $$plusarg passed on the netlist"; \
	done

# Top-level tests with the netlists of some unit types of syn/units.tsv in
# place of their RTL, the other instances of the same modules staying RTL. A
# row of dv/gate/tests.txt names a build's types and test, and without
# GATE_BUILD every row runs, one build after another. GATE_TYPES and TESTS
# (tests of dv/tests.txt) give a build of their own. A missing unit netlist
# is synthesized first. Unchanged sources are not written again, so Verilator
# skips a build that is up to date. Each process is limited in address space.
GATE_BUILD ?=
GATE_TYPES ?=
GATE_TOP_MEMORY ?= 8000000000
GATE_TOP_JOBS ?= 2
GATE_TOP_TIMEOUT_SCALE ?= 20
GATE_TOP_DIR = $(BUILD_DIR)/gate/top
GATE_TOP_ONE = $(GATE_TOP_DIR)/$(GATE_NAME)

gate-top:
	@test -n "$${FLOW_HOME:-}" || { echo "gate-top: FLOW_HOME is not set"; exit 1; }
	@if [ -n "$(strip $(GATE_TYPES))" ]; then \
	  test -n "$(strip $(TESTS))" || { echo "gate-top: GATE_TYPES needs TESTS"; exit 1; }; \
	  $(MAKE) --no-print-directory gate-top-build GATE_NAME=$(or $(GATE_BUILD),custom) \
	    GATE_TYPES="$(GATE_TYPES)" GATE_TESTS="$(TESTS)" < /dev/null; \
	  exit; \
	fi; \
	builds="$(GATE_BUILD)"; \
	if [ -z "$$builds" ]; then builds=$$(grep -v '^#' dv/gate/tests.txt | awk 'NF {print $$1}'); fi; \
	failed=; \
	for build in $$builds; do \
	  types=$$(python3 dv/gate/gate_top.py row --types $$build) || exit 1; \
	  tests=$$(python3 dv/gate/gate_top.py row --tests $$build) || exit 1; \
	  $(MAKE) --no-print-directory gate-top-build GATE_NAME=$$build GATE_TYPES="$$types" GATE_TESTS="$$tests" \
	    < /dev/null || failed="$$failed $$build"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate-top: failed:$$failed"; exit 1; fi

gate-top-build:
	@for type in $(GATE_TYPES); do \
	  test -f $(BUILD_DIR)/synth/$$type/netlist.v || $(MAKE) --no-print-directory synth-unit-$$type < /dev/null; \
	done
	@mkdir -p $(GATE_TOP_ONE)
	@python3 dv/gate/gate_top.py sources --synth-dir $(BUILD_DIR)/synth --out $(GATE_TOP_ONE)/sources $(GATE_TYPES)
	@python3 dv/gate/gate_top.py tests --build top_units --timeout-scale $(GATE_TOP_TIMEOUT_SCALE) \
	  --out $(GATE_TOP_ONE)/tests.txt $(GATE_TESTS)
	@echo "gate-top $(GATE_NAME): $(GATE_TYPES)"
	@status=0; \
	GATE_UNITS_F=$(abspath $(GATE_TOP_ONE))/sources/units.f \
	  /usr/bin/time -v -o $(GATE_TOP_ONE)/run.time prlimit --as=$(GATE_TOP_MEMORY) \
	  python3 dv/run_tests.py --build-dir $(GATE_TOP_ONE) --tests-file $(GATE_TOP_ONE)/tests.txt \
	  -j $(GATE_TOP_JOBS) $(if $(SEED),--seed $(SEED)) | tee $(GATE_TOP_ONE)/run.log || status=$$?; \
	python3 dv/gate/gate_top.py check $(GATE_TOP_ONE) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)/elab $(BUILD_DIR)/sim $(BUILD_DIR)/model $(BUILD_DIR)/synth $(BUILD_DIR)/formal $(BUILD_DIR)/mutants \
	  $(BUILD_DIR)/pnr $(BUILD_DIR)/gate
