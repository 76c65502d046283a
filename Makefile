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
	@bash scripts/run_tests.sh top

# Performance targets at 6x6
perf:
	@bash scripts/run_tests.sh perf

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

# Synthesis and timing of the router, the interface and the whole mesh
synth:
	@SYN_OUT=$(BUILD)/syn/mar_router bash syn/synth.sh mar_router rtl/router.f syn/mar_router.sdc
	@SYN_OUT=$(BUILD)/syn/mar_ni SYN_DEFINES="-D MAR_ASAP7_MACROS" SYN_MACROS=fakeram7_64x256 bash syn/synth.sh mar_ni rtl/ni.f syn/mar_ni.sdc
	@SYN_OUT=$(BUILD)/syn/mar_mesh bash syn/mesh.sh rtl/mesh.f $(BUILD)/syn/mar_router $(BUILD)/syn/mar_ni

# Layout of each unit in the OpenROAD flow (outside CI)
PNR_UNITS ?= mar_rt_in mar_rt_route mar_rt_vca mar_rt_swa mar_ni_req mar_ni_rob mar_ni_tgt mar_ni_port mar_cdc mar_regs mar_qos

pnr:
	@mkdir -p $(abspath $(BUILD))/pnr
	@for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit, log in $(BUILD)/pnr/$$unit.log"; \
	  $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_UNIT=$$unit \
	    FLOW_VARIANT=$$unit WORK_HOME=$(abspath $(BUILD))/pnr NUM_CORES=2 > $(BUILD)/pnr/$$unit.log 2>&1 || \
	    { echo "pnr: $$unit: flow failed" >&2; exit 1; }; \
	  bash syn/pnr/check.sh $(abspath $(BUILD))/pnr $$unit || exit 1; \
	done

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))
