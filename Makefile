# Marostica-NoC build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

BUILDS := mesh router ni
TOP_mesh := mar_mesh
TOP_router := mar_router
TOP_ni := mar_ni

.PHONY: all ci lint elab test test-unit test-top perf formal model mutants mutants-draw synth pnr clean $(addprefix lint-,$(BUILDS))

all: lint elab test

ci: lint elab test mutants

# Lint every shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $* with verilator -Wall"
	@verilator --lint-only -Wall -f rtl/$*.f rtl/lint/waivers.vlt --top-module $(TOP_$*)
	@echo "lint: $* with slang"
	@slang -q -f rtl/$*.f --top $(TOP_$*) -Werror

# Elaborate the whole design in Yosys: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: mar_mesh (2x2) in yosys"
	@yosys -q -l $(BUILD)/elab/elab.log -s scripts/elab.ys > /dev/null
	@echo "elab: passed"

# Unit and top-level tests
test: test-unit test-top

test-unit:
	@bash scripts/run_tests.sh unit

test-top:
	@JOBS=$(JOBS) bash scripts/run_tests.sh top

# Performance measurements at 6x6
perf:
	@JOBS=$(JOBS) bash scripts/run_tests.sh perf

# Proofs in SymbiYosys (outside CI until every unit runs at the top level)
formal:
	@bash formal/run.sh

# Ordering protocol models (outside CI)
model:
	@$(MAKE) -s -C model model

# Planted test bugs: run the enabled rows of the mutant table
mutants:
	@JOBS=$(JOBS) python3 scripts/mutants.py run

mutants-draw:
	@python3 scripts/mutants.py draw

# Synthesis and timing of the whole mesh and of the router and interface
synth:
	@SYN_OUT=$(BUILD)/syn/mar_router bash syn/synth.sh mar_router rtl/router.f
	@SYN_OUT=$(BUILD)/syn/mar_ni SYN_DEFINES="-D MAR_ASAP7_MACROS" SYN_MACROS=fakeram7_64x256 bash syn/synth.sh mar_ni rtl/ni.f

pnr:
	@echo "pnr: the layout flow is not written yet" >&2
	@exit 1

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))
