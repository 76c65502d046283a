# Marostica-NoC build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
PNR_CORES ?= 2
COVERAGE_BUILD := $(abspath $(BUILD))/cov

# Compile every generated file on its own, through ccache where it is installed, so that a
# rebuild after a one-line change recompiles only the files that changed
TB_GROUPS := --output-groups 0
COVERAGE_FLAGS := --coverage-line --coverage-user
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
endif

# Stages of a CI run, in order
CI_STAGES := lint elab test coverage formal mutants

BUILDS := mesh router ni
TOP_mesh := mar_mesh
TOP_router := mar_router
TOP_ni := mar_ni

.PHONY: all ci lint elab test test-unit test-top perf coverage coverage-report formal model mutants mutants-draw \
	synth gates pnr clean $(addprefix lint-,$(BUILDS))

all: lint elab test

# Run every stage even after a failure, give the wall and CPU time of each one and fail at
# the end. The test stage runs on coverage builds, so the coverage stage only reads their
# data. Elab and formal run one job at a time in a second lane beside the others, started
# first, because the longest proof holds one core for most of the formal stage and would
# leave the other idle.
CI_SIDE_STAGES := elab formal
CI_MAIN_STAGES := $(filter-out $(CI_SIDE_STAGES),$(CI_STAGES))

ci:
	@run_stage() { \
	  local stage=$$1 jobs=$$2 verdict spent TIMEFORMAT="%R s wall, %U s user, %S s sys"; \
	  echo "ci: stage $$stage"; \
	  if spent=$$( { time $(MAKE) --no-print-directory -j$$jobs $$stage CI_RUN=1 JOBS=$$jobs 1>&3 2>&4; } 2>&1 ); \
	  then verdict=passed; else verdict=FAILED; fi 3>&1 4>&2; \
	  echo "ci: stage $$stage $$verdict in $$spent"; \
	  [ $$verdict = passed ]; \
	}; \
	rm -f $(BUILD)/ci-side-failed; \
	( for stage in $(CI_SIDE_STAGES); do \
	    run_stage $$stage 1 2>&1 | sed -u -E "/^(ci|$$stage): /!s/^/$$stage: /"; \
	    [ $${PIPESTATUS[0]} -eq 0 ] || echo $$stage >> $(BUILD)/ci-side-failed; \
	  done ) & side=$$!; \
	failed=""; \
	for stage in $(CI_MAIN_STAGES); do \
	  run_stage $$stage $(JOBS) || failed="$$failed $$stage"; \
	done; \
	wait $$side || failed="$$failed side-lane"; \
	if [ -f $(BUILD)/ci-side-failed ]; then failed="$$failed $$(xargs < $(BUILD)/ci-side-failed)"; fi; \
	times > $(BUILD)/ci-times; \
	echo "ci: CPU time of all stages, user and sys: $$(tail -1 $(BUILD)/ci-times)"; \
	if [ -n "$$failed" ]; then echo "ci: failed stages:$$failed"; exit 1; fi; \
	echo "ci: every stage passed"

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

# Unit and top-level tests, on coverage builds in a CI run. The 6x6 testbench is built
# without coverage, because the unit tests and the 3x3 set meet the line and branch goals
# alone and the tests print their cover points in either build.
ifdef CI_RUN
TEST_ENV := BUILD=$(COVERAGE_BUILD) TB_VFLAGS="$(COVERAGE_FLAGS) $(TB_GROUPS)" TB_PLAIN_SIZES=6
else
TEST_ENV := TB_VFLAGS="$(TB_GROUPS)"
endif

# Run both suites side by side, since the unit tests run one at a time, and report
# every result even when one suite fails
test:
	@($(MAKE) --no-print-directory test-unit 2>&1 | sed -u 's/^/unit: /'; exit $${PIPESTATUS[0]}) & unit=$$!; \
	status=0; \
	$(MAKE) --no-print-directory test-top || status=1; \
	wait $$unit || status=1; \
	exit $$status

test-unit:
	@$(TEST_ENV) JOBS=$(JOBS) bash scripts/run_tests.sh unit

test-top:
	@$(TEST_ENV) JOBS=$(JOBS) bash scripts/run_tests.sh top

# Line, branch and cover-point coverage; a CI run reads the data of its test stage
ifdef CI_RUN
coverage: coverage-report
else
coverage:
	-@$(MAKE) --no-print-directory test CI_RUN=1
	@$(MAKE) --no-print-directory coverage-report
endif

coverage-report:
	@COVERAGE_BUILD=$(COVERAGE_BUILD) bash scripts/coverage.sh

# Performance measurements at 6x6
perf:
	@JOBS=$(JOBS) bash scripts/run_tests.sh perf

# Proofs in SymbiYosys
formal:
	@JOBS=$(JOBS) bash formal/run.sh

# Ordering, link and transpose flow models (outside CI)
model:
	@$(MAKE) -s -C model model

# Planted test bugs: run the enabled rows of the mutant table. The copies build without
# coverage, because their fault selects change a header that every generated file includes,
# so the test stage's objects cannot serve them anyway. The stage reports its own compiler
# cache hit rate from a log, since the cache may be shared.
mutants: export CCACHE_STATSLOG := $(abspath $(BUILD))/mutants-ccache.log
mutants:
	@rm -f $(CCACHE_STATSLOG)
	@JOBS=$(JOBS) TB_VFLAGS="$(TB_GROUPS)" python3 scripts/mutants.py run; status=$$?; \
	$(if $(OBJCACHE),echo "mutants: compiler cache during this stage"; ccache --show-log-stats | head -6;) exit $$status

mutants-draw:
	@python3 scripts/mutants.py draw

# Synthesis and timing of the router, the interface and the whole mesh
synth:
	@SYN_OUT=$(BUILD)/syn/mar_router SYN_DEFINES="-D MAR_ASAP7_MACROS" SYN_MACROS="fakeregfile_32x46" bash syn/synth.sh mar_router rtl/router.f syn/mar_router.sdc
	@SYN_OUT=$(BUILD)/syn/mar_ni SYN_DEFINES="-D MAR_ASAP7_MACROS" SYN_MACROS="fakeram7_64x256 fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46" bash syn/synth.sh mar_ni rtl/ni.f syn/mar_ni.sdc
	@SYN_OUT=$(BUILD)/syn/mar_mesh bash syn/mesh.sh rtl/mesh.f $(BUILD)/syn/mar_router $(BUILD)/syn/mar_ni

# Gate-level checks (outside CI): the synthesized router and interface run one top-level
# test in a 2x2 mesh in Verilator and start from X in Icarus. The interface netlist fixes
# the mesh size, so it is synthesized for 2x2 here; the router netlist is the one of synth.
GATE_ROUTER := $(BUILD)/syn/mar_router/mar_router.v
GATE_NI := $(BUILD)/gates/mar_ni/mar_ni.v

$(GATE_ROUTER): rtl/router.f rtl/include/mar_defs.vh $(filter %.v,$(shell cat rtl/router.f))
	@SYN_OUT=$(@D) SYN_DEFINES="-D MAR_ASAP7_MACROS" SYN_MACROS="fakeregfile_32x46" \
	  bash syn/synth.sh mar_router rtl/router.f syn/mar_router.sdc

$(GATE_NI): rtl/ni.f rtl/include/mar_defs.vh $(filter %.v,$(shell cat rtl/ni.f))
	@SYN_OUT=$(@D) SYN_DEFINES="-D MAR_ASAP7_MACROS -G MESH_X=2 -G MESH_Y=2" \
	  SYN_MACROS="fakeram7_64x256 fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46" bash syn/synth.sh mar_ni rtl/ni.f syn/mar_ni.sdc

gates: $(GATE_ROUTER) $(GATE_NI)
	@BUILD=$(BUILD) GATE_ROUTER=$(GATE_ROUTER) GATE_NI=$(GATE_NI) JOBS=$(JOBS) bash dv/gates/run.sh

# Layout of each unit in the OpenROAD flow (outside CI). The request side is laid out as its
# read and write halves, because no whole-unit layout finished on a 24 GB machine.
PNR_UNITS ?= mar_rt_in mar_rt_route mar_rt_vca mar_rt_swa mar_rt_link_tx mar_rt_link_rx mar_ni_req_rd mar_ni_req_wr mar_ni_rob mar_ni_tgt mar_ni_port mar_cdc mar_regs mar_qos

pnr:
	@mkdir -p $(abspath $(BUILD))/pnr
	@for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit, log in $(BUILD)/pnr/$$unit.log"; \
	  $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_UNIT=$$unit \
	    FLOW_VARIANT=$$unit WORK_HOME=$(abspath $(BUILD))/pnr NUM_CORES=$(PNR_CORES) > $(BUILD)/pnr/$$unit.log 2>&1 || \
	    { echo "pnr: $$unit: flow failed" >&2; exit 1; }; \
	  bash syn/pnr/check.sh $(abspath $(BUILD))/pnr $$unit || exit 1; \
	done

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))
