# Martingale-OFDMRX build targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP := mgo_ofdmrx
DESIGN_LIST := rtl/mgo_ofdmrx.f
CHECK_LIST := rtl/mgo_chk.f
COMMON_LIST := rtl/mgo_common.f
COMMON_TOPS := mgo_sram_sp mgo_sram_tp mgo_clock_gate mgo_reset_sync mgo_fifo
CHECKERS := rtl/chk/mgo_handshake_chk.sv rtl/chk/mgo_fifo_chk.sv
BUILD := build

VERILATOR_LINT := verilator --lint-only --quiet -Wall

# A checker's disable iff samples the reset on the clock, which Verilator counts as a
# synchronous use of an asynchronous reset. The design alone is checked for that warning first.
CHECKER_WAIVERS := -Wno-SYNCASYNCNET
YOSYS := TMPDIR=/tmp yosys -q -l

.PHONY: all lint lint-common lint-design elab elab-common elab-design test test-% run-times coverage clean

all: lint elab test

lint: lint-common lint-design

elab: elab-common elab-design

# Check that every file list named on the line exists
define require_lists
for list in $(1); do \
  if [[ ! -f $$list ]]; then echo "ERROR: file list $$list is missing"; exit 1; fi; \
done
endef

# The common blocks import nothing from mgo_pkg, so its constants are unused when they are
# linted alone. The waiver covers that file only and is kept out of lint-design.
PKG_WAIVER := $(BUILD)/lint/pkg_unused.vlt

lint-common:
	@$(call require_lists,$(COMMON_LIST))
	@mkdir -p $(dir $(PKG_WAIVER))
	@printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/mgo_pkg.sv"\n' >$(PKG_WAIVER)
	@for top in $(COMMON_TOPS); do \
	  echo "verilator lint: $$top"; \
	  $(VERILATOR_LINT) --top-module $$top $(PKG_WAIVER) -f $(COMMON_LIST); \
	done
	@for checker in $(CHECKERS); do \
	  echo "verilator lint: $$checker"; \
	  $(VERILATOR_LINT) $$checker; \
	done
	@echo "slang: $(COMMON_LIST) and checkers"
	@slang -q -f $(COMMON_LIST) $(CHECKERS)

lint-design:
	@$(call require_lists,$(DESIGN_LIST) $(CHECK_LIST))
	@echo "verilator lint: $(TOP) reset usage without checkers"
	@verilator --lint-only --quiet -Wwarn-SYNCASYNCNET --top-module $(TOP) -f $(DESIGN_LIST)
	@echo "verilator lint: $(TOP) with checkers"
	@$(VERILATOR_LINT) $(CHECKER_WAIVERS) --top-module $(TOP) -f $(DESIGN_LIST) -f $(CHECK_LIST)
	@echo "slang: $(TOP)"
	@slang -q --top $(TOP) -f $(DESIGN_LIST)
	@echo "slang: $(TOP) with checkers"
	@slang -q --top $(TOP) -f $(DESIGN_LIST) -f $(CHECK_LIST)

elab-common:
	@$(call require_lists,$(COMMON_LIST))
	@mkdir -p $(BUILD)/elab
	@for top in $(COMMON_TOPS); do \
	  echo "yosys elab: $$top (latches outside mgo_clock_gate, loops, undriven and multiple drivers, reset sources)"; \
	  $(YOSYS) $(BUILD)/elab/$$top.log \
	    -p "read_slang -f $(COMMON_LIST) --top $$top; hierarchy -check -top $$top; script syn/elab.ys" \
	    || { echo "ERROR: elab of $$top failed, see $(BUILD)/elab/$$top.log"; exit 1; }; \
	done

elab-design:
	@$(call require_lists,$(DESIGN_LIST))
	@mkdir -p $(BUILD)/elab
	@echo "yosys elab: $(TOP) (latches outside mgo_clock_gate, loops, undriven and multiple drivers, reset sources)"
	@$(YOSYS) $(BUILD)/elab/$(TOP).log \
	  -p "read_slang -f $(DESIGN_LIST) --top $(TOP); hierarchy -check -top $(TOP); script syn/elab.ys; \
	  select -assert-min 1 @async_reset_nets" \
	  || { echo "ERROR: elab of $(TOP) failed, see $(BUILD)/elab/$(TOP).log"; exit 1; }

# The runners join the jobserver of make -j, so that lint, elab, builds, runs and mutants share its jobs.
# Their own pool (MGO_TEST_JOBS, MGO_MUTANT_JOBS) is used when make runs them one at a time.
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

test:
	+@MGO_TEST_BUILD=$(BUILD)/test dv/run_tests.sh

test-%:
	+@MGO_TEST_BUILD=$(BUILD)/test dv/run_tests.sh $*

# Rewrite the committed build and run times, which order the runs, from the last make test
run-times:
	@MGO_TEST_BUILD=$(BUILD)/test dv/run_tests.sh --record-times

# Line and branch coverage of the runs of make test, toggles too on the unit runs, outside CI.
# The listen-power test holds the whole quad, so it is built like the top-level tests.
COVERAGE_BUILD := $(BUILD)/coverage
# The counters that coverage adds inside always_comb blocks make Verilator report loops it cannot
# order statically (UNOPTFLAT). That costs simulation speed only, and make lint checks the design without them.
# Splitting the generated functions keeps the C++ compile of the coverage tables to minutes.
COVERAGE_ARGS := -Wno-UNOPTFLAT --output-split-cfuncs 1000
COVERAGE_ALL_TOP := top top_macros listen_power
COVERAGE_ALL_UNIT := $(filter-out $(COVERAGE_ALL_TOP),$(notdir $(patsubst %/files.f,%,$(wildcard dv/unit/*/files.f))))

# A measurement can be narrowed on the command line: COVERAGE_TESTS names the test directories that are
# built and run, COVERAGE_RUNS the runs whose data is merged, and COVERAGE_UNITS the units that are printed
# and held to the target. Left empty, each takes everything, which is what make coverage measures.
COVERAGE_TESTS :=
COVERAGE_RUNS :=
COVERAGE_UNITS :=
ifeq ($(strip $(COVERAGE_TESTS)),)
COVERAGE_TOP_TESTS := $(COVERAGE_ALL_TOP)
COVERAGE_UNIT_TESTS := $(COVERAGE_ALL_UNIT)
else
COVERAGE_TOP_TESTS := $(filter $(COVERAGE_ALL_TOP),$(COVERAGE_TESTS))
COVERAGE_UNIT_TESTS := $(filter-out $(COVERAGE_ALL_TOP),$(COVERAGE_TESTS))
endif
COVERAGE_REPORT_ARGS := $(if $(strip $(COVERAGE_UNITS)),--units "$(strip $(COVERAGE_UNITS))") \
  $(if $(strip $(COVERAGE_RUNS)),--runs "$(strip $(COVERAGE_RUNS))") $(if $(COVERAGE_TOP_TESTS),,--no-bins)

# Runs built with coverage take about twice as long, so their wall-clock limit is raised.
coverage: export MGO_TEST_TIMEOUT ?= 2400
coverage:
	@rm -rf $(COVERAGE_BUILD)
	+@start=$$(date +%s); status=0; \
	if [[ -n "$(strip $(COVERAGE_UNIT_TESTS))" ]]; then \
	  echo "coverage: unit runs with line, branch and toggle coverage"; \
	  MGO_TEST_BUILD=$(COVERAGE_BUILD) MGO_VERILATOR_ARGS="--coverage-line --coverage-toggle $(COVERAGE_ARGS)" \
	    dv/run_tests.sh $(COVERAGE_UNIT_TESTS) || status=1; \
	fi; \
	if [[ -n "$(strip $(COVERAGE_TOP_TESTS))" ]]; then \
	  echo "coverage: top-level runs with line and branch coverage"; \
	  MGO_TEST_BUILD=$(COVERAGE_BUILD) MGO_VERILATOR_ARGS="--coverage-line $(COVERAGE_ARGS)" \
	    dv/run_tests.sh $(COVERAGE_TOP_TESTS) || status=1; \
	fi; \
	python3 dv/coverage.py $(COVERAGE_BUILD) $(COVERAGE_REPORT_ARGS) || status=1; \
	echo "coverage took $$(( $$(date +%s) - start )) s"; \
	if [[ $$status -ne 0 ]]; then echo "FAIL coverage: a run failed or a target was missed, see above"; fi; \
	exit $$status

clean:
	rm -rf $(BUILD)

# Mutants
include dv/mutants/mutants.mk

# Targets that run outside CI
include $(wildcard syn/*.mk)
include dv/perf.mk
