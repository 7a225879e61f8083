# Murter-COT build and test
#
# Every tool reads the RTL through one file list, $(MRT_RTL_ROOT)/mrt.f, given
# with -F so that its paths count from its own folder. MRT_RTL_ROOT is rtl/ by
# default; point it at a copy of rtl/ to build that copy instead, as the mutant
# runner does. MRT_BUILD_ROOT is the folder for everything that is built. Both
# are exported, and test commands and testbench build scripts must take the RTL
# and their build folder from them (read $MRT_RTL_ROOT/mrt.f with -F, build
# below $MRT_BUILD_ROOT).
#
# The commands of the synthesis, layout and equivalence tools live in
# tools/tools.mk; tools/README.rst says which tool runs each step.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
MAKEFLAGS += --no-builtin-rules

export MRT_RTL_ROOT ?= $(CURDIR)/rtl
export MRT_BUILD_ROOT ?= $(CURDIR)/build

TOP := mrt_top
RTL_LIST := $(MRT_RTL_ROOT)/mrt.f
JOBS ?= $(shell nproc)

# Shipped builds and their top-level parameters
BUILDS := full no_tracking no_shedding neither
PARAMS_full := ENABLE_TRACKING=1 ENABLE_SHEDDING=1
PARAMS_no_tracking := ENABLE_TRACKING=0 ENABLE_SHEDDING=1
PARAMS_no_shedding := ENABLE_TRACKING=1 ENABLE_SHEDDING=0
PARAMS_neither := ENABLE_TRACKING=0 ENABLE_SHEDDING=0

# The droop and power controller: its own top, file list and builds
DPC_TOP := mrt_dpc_top
DPC_RTL_LIST := $(MRT_RTL_ROOT)/mrt_dpc.f
DPC_BUILDS := dpc4 dpc1
PARAMS_dpc4 := NumDomains=4
PARAMS_dpc1 := NumDomains=1

# Register header of the droop and power controller, written by the same
# generator as sw/mrt_regs.h
DPC_HEADER_ARGS := --table sw/mrt_dpc_regs.csv --reg-pkg rtl/dpc/regs/mrt_dpc_regs_pkg.sv \
  --pkg rtl/dpc/pkg/mrt_dpc_pkg.sv --out sw/mrt_dpc_regs.h --prefix MRT_DPC \
  --title "Murter-DPC register map" --enums dpc_cause_e:MRT_DPC_CAUSE_,dpc_span_e:MRT_DPC_SPAN_ \
  --array-suffix= --check-resets

# Test lists: top-level tests, the reduced build's, then one list for each
# unit testbench, then the droop and power controller's
TEST_LISTS := dv/tests/tests.txt dv/tests/reduced.txt $(sort $(wildcard dv/tb/*/tests.txt)) \
  $(wildcard dv/dpc/tests/tests.txt) $(sort $(wildcard dv/dpc/tb/*/tests.txt))
KNOWN_ISSUES := dv/tests/known_issues.txt dv/dpc/tests/known_issues.txt
RUN_TESTS := python3 dv/run_tests.py --jobs $(JOBS) $(addprefix --known-issues ,$(KNOWN_ISSUES))

LINT_DIR := $(MRT_BUILD_ROOT)/lint
COVERAGE_DIR := $(MRT_BUILD_ROOT)/coverage
FORMAL_DIR := $(MRT_BUILD_ROOT)/formal
FORMAL_JOBS := $(sort $(wildcard dv/formal/*.sby))
COVERAGE_MIN := 90
COVER_WAIVERS := dv/tests/cover_waivers.txt dv/dpc/tests/cover_waivers.txt
MUTANT_SHARES ?= 3
MUTANT_JOBS ?= $(shell echo $$(( ($$(nproc) + 2) / 3 )))

.PHONY: help lint lint-waivers lint-format elab test synth pnr pulse-gate formal coverage mutants \
  regs-headers clean

help:
	@echo "make lint       Verilator -Wall and slang on the four shipped builds and both DPC builds"
	@echo "make elab       synthesis lint of the full build and both DPC builds: no latch, loop,"
	@echo "                undriven or multiply driven net"
	@echo "make regs-headers  write sw/mrt_regs.h and sw/mrt_dpc_regs.h from their field tables"
	@echo "make test       unit and top-level tests (make test TESTS='a b' runs some)"
	@echo "make coverage   tests with line and branch coverage, $(COVERAGE_MIN)% or more, and the cover points"
	@echo "make formal     SymbiYosys proofs in dv/formal/"
	@echo "make simcheck   on-time unit tests, fault and DPC tests and the limiter bench with every bound checker, in the team's simulator"
	@echo "make mutants    the mutant shares of the units (dv/mutants/tests.txt)"
	@echo "make synth      synthesis of the full build against the ASAP7 slow corner"
	@echo "make pnr        place and route, then equivalence of the routed netlist"
	@echo "make pulse-gate one-cell pulse gate on every phase of the synthesized netlist"
	@echo "make gate-test  top_coarse_600k and top_rand_init on the synthesized netlist"
	@echo "make gate-reset the synthesized netlist leaves reset from unknown values"
	@echo "make synth-dpc  synthesis of mrt_dpc_top (four domains) against the ASAP7 slow corner"
	@echo "make pnr-dpc    place and route of the whole mrt_dpc_top, then equivalence of the routed netlist"
	@echo "make gate-test-dpc  three mrt_dpc_sim tests on the synthesized DPC netlist"
	@echo "make gate-reset-dpc the synthesized DPC netlist leaves reset from unknown values"

# Lint

LINT_RUNS := $(foreach build,$(BUILDS) $(DPC_BUILDS),verilator-$(build) slang-$(build))

# The droop and power controller's builds read their own top and file list
$(foreach build,$(DPC_BUILDS),lint-verilator-$(build) lint-slang-$(build)): TOP := $(DPC_TOP)
$(foreach build,$(DPC_BUILDS),lint-verilator-$(build) lint-slang-$(build)): RTL_LIST := $(DPC_RTL_LIST)

lint: lint-waivers lint-format $(addprefix lint-,$(LINT_RUNS))
	@echo "lint: $(words $(LINT_RUNS)) runs clean"

# Every RTL file as the formatter would write it
lint-format:
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format is not on PATH"; exit 1; }
	@bad=0; count=0; for file in $$(find $(MRT_RTL_ROOT) -name '*.sv' | sort); do \
	  count=$$((count + 1)); \
	  verible-verilog-format --verify "$$file" > /dev/null 2>&1 || { echo "lint: $$file is not formatted"; bad=1; }; \
	done; \
	[ $$count -gt 0 ] || { echo "lint: no RTL file found below $(MRT_RTL_ROOT)"; exit 1; }; \
	[ $$bad -eq 0 ] || { echo "lint: format check FAILED, run verible-verilog-format --inplace on the files above"; exit 1; }; \
	echo "lint: $$count RTL files formatted"

# Each waiver must have a comment line, its reason, right above it
lint-waivers:
	@awk '/^[[:space:]]*lint_off/ && prev !~ /^[[:space:]]*\/\// { print "lint: " FILENAME ":" FNR ": waiver without a reason above it"; bad = 1 } \
	  { prev = $$0 } END { exit bad }' lint/verilator.vlt
	@echo "lint: every waiver in lint/verilator.vlt has a reason"

lint-verilator-%:
	@mkdir -p $(LINT_DIR)
	@echo "lint: verilator, $* build"
	@verilator --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(PARAMS_$*)) \
	  $(CURDIR)/lint/verilator.vlt -F $(RTL_LIST) > $(LINT_DIR)/verilator-$*.log 2>&1 \
	  || { cat $(LINT_DIR)/verilator-$*.log; echo "lint: verilator, $* build FAILED"; exit 1; }
	@echo "lint: verilator, $* build clean"

# Waived in slang: a cast that widens a vector in a reduced build (nine lines
# against eight built, or one domain against four) is the same width in the
# full build, and is kept so that one source serves every build.
SLANG_WAIVERS := -Wno-useless-cast

lint-slang-%:
	@mkdir -p $(LINT_DIR)
	@echo "lint: slang, $* build"
	@slang --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) -Wextra -Werror $(SLANG_WAIVERS) \
	  -F $(RTL_LIST) > $(LINT_DIR)/slang-$*.log 2>&1 \
	  || { cat $(LINT_DIR)/slang-$*.log; echo "lint: slang, $* build FAILED"; exit 1; }
	@echo "lint: slang, $* build clean"

# Tests

# Asked for together with coverage, test takes its verdict from the coverage
# run, which runs the same lists under the same pass rule, so the suite runs
# once instead of twice
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
test: coverage
	@echo "test: every test passed in the coverage run"
else
test:
	@$(RUN_TESTS) $(addprefix --only ,$(TESTS)) $(TEST_LISTS)
endif

# Each test writes its coverage data to $MRT_COVERAGE_DIR/<test>.dat when
# MRT_COVERAGE is 1. The coverage build goes to a folder of its own and is kept
# between runs, while the data and logs start afresh. TESTS='a b' runs some of
# the tests, which checks the flow but cannot reach the targets.
coverage:
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage is not on PATH"; exit 1; }
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/tests $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/summary.txt \
	  $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/cover_points.txt
	@mkdir -p $(COVERAGE_DIR)/data
	@echo "coverage: running the tests with coverage"
	@MRT_COVERAGE=1 MRT_COVERAGE_DIR=$(COVERAGE_DIR)/data MRT_BUILD_ROOT=$(COVERAGE_DIR)/build \
	  $(RUN_TESTS) --log-dir $(COVERAGE_DIR)/tests $(addprefix --only ,$(TESTS)) $(TEST_LISTS)
	@shopt -s nullglob; data=($(COVERAGE_DIR)/data/*.dat); \
	if [ $${#data[@]} -eq 0 ]; then \
	  echo "coverage: FAILED, no test wrote coverage data to $(COVERAGE_DIR)/data"; exit 1; \
	fi; \
	echo "coverage: merging $${#data[@]} data files"; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat "$${data[@]}"; \
	verilator_coverage --write-info $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/merged.dat; \
	verilator_coverage --report summary $(COVERAGE_DIR)/merged.dat | tee $(COVERAGE_DIR)/summary.txt
	@status=0; \
	awk -v min=$(COVERAGE_MIN) ' \
	  $$1 == "line" || $$1 == "branch" { pct = $$3; sub(/%/, "", pct); seen[$$1] = 1; \
	    if (pct + 0 < min) { print "coverage: " $$1 " " pct "% is under " min "%"; bad = 1 } } \
	  END { if (!seen["line"] || !seen["branch"]) { print "coverage: the summary has no line or branch figure"; exit 1 } \
	        if (bad) exit 1; print "coverage: line and branch coverage reached " min "%" }' \
	  $(COVERAGE_DIR)/summary.txt || status=1; \
	echo "coverage: checking the cover points"; \
	python3 dv/cover_report.py $(addprefix --waivers ,$(COVER_WAIVERS)) --report $(COVERAGE_DIR)/cover_points.txt \
	  $(COVERAGE_DIR)/merged.dat || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi; \
	echo "coverage: passed"

# Formal

formal:
	@if [ -z "$(FORMAL_JOBS)" ]; then \
	  echo "formal: FAILED, there is no proof to run yet (no .sby file in dv/formal/)"; exit 1; \
	fi
	@command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@fail=0; for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  echo "formal: $$name"; \
	  if sby -f --prefix $(FORMAL_DIR)/$$name $$job > $(FORMAL_DIR)/$$name.log 2>&1; then \
	    echo "formal: $$name PASS"; \
	  else \
	    tail -n 20 $(FORMAL_DIR)/$$name.log; echo "formal: $$name FAIL"; fail=1; \
	  fi; \
	done; \
	[ $$fail -eq 0 ] || { echo "formal: FAILED"; exit 1; }; \
	echo "formal: all proofs passed"

# Mutants

mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) $(RUN_TESTS) --jobs $(MUTANT_SHARES) dv/mutants/tests.txt

# One-cell pulse gate on every phase
pulse-gate: synth
	@python3 syn/check_pulse_gate.py --netlist $(SYNTH_DIR)/$(TOP).v $(addprefix --lib ,$(SLOW_LIBS))

# Register headers
regs-headers:
	@python3 sw/gen_regs_header.py
	@python3 sw/gen_regs_header.py $(DPC_HEADER_ARGS)

clean:
	rm -rf build

include tools/tools.mk
