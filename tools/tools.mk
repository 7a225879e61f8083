# Team tool commands: synthesis lint, synthesis, layout and equivalence
#
# Included by the top-level Makefile, which sets TOP, RTL_LIST, PARAMS_full,
# the DPC_* names, MRT_BUILD_ROOT and JOBS.

GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

ELAB_DIR := $(MRT_BUILD_ROOT)/elab
SYNTH_DIR := $(MRT_BUILD_ROOT)/synth
PNR_DIR := $(MRT_BUILD_ROOT)/pnr
EQUIV_DIR := $(MRT_BUILD_ROOT)/pnr/equiv
TOOLS_DIR := $(CURDIR)/tools
SDC_FILE := $(CURDIR)/syn/mrt_top.sdc
LAYOUT_CONFIG := $(CURDIR)/syn/config.mk
LAYOUT_REPORT := $(CURDIR)/syn/pnr_report.py
PULSE_GATE_CHECK := $(CURDIR)/syn/check_pulse_gate.py
ROUTED_NETLIST := $(PNR_DIR)/results/asap7/$(TOP)/base/6_final.v

# Corners of syn/config.mk, by the names that the layout reports give them
LAYOUT_CORNERS := slow=WC fast=BC

# ASAP7 slow corner, regular threshold voltage; the first file sets the units
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

# Cells with no logic that the routed netlist holds
LAYOUT_ONLY_CELLS := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R \
  DECAPx10_ASAP7_75t_R

define need_tool
command -v $(1) > /dev/null || { echo "$(2): $(1) is not on PATH"; exit 1; }
endef

define need_flow
[ -n "$(FLOW_HOME)" ] && [ -d "$(FLOW_HOME)/platforms/asap7" ] \
  || { echo "$(1): FLOW_HOME does not point at OpenROAD-flow-scripts with the asap7 platform"; exit 1; }
endef

# Team tools that the checks in CI use
.PHONY: tools-check
tools-check:
	@for tool in $(GATESYN); do \
	  command -v $$tool > /dev/null || { echo "tools: ERROR: $$tool is not on PATH"; exit 1; }; \
	  echo "tools: $$($$tool --version | head -n 1)"; \
	done

# Synthesis lint: latches, loops, undriven and multiply driven nets, in the
# buck controller's full build and both builds of the droop and power
# controller (DPC_TOP, DPC_RTL_LIST, DPC_BUILDS and PARAMS_<build> come from the
# Makefile)
elab:
	@$(call need_tool,$(GATESYN),elab)
	@mkdir -p $(ELAB_DIR)
	@echo "elab: gatesyn lint, full build"
	@$(GATESYN) lint --top $(TOP) $(addprefix -G ,$(PARAMS_full)) --rules chip --no-latches \
	  --lists $(ELAB_DIR)/ -F $(RTL_LIST) > $(ELAB_DIR)/lint.log 2>&1 \
	  || { cat $(ELAB_DIR)/lint.log; echo "elab: FAILED"; exit 1; }
	@grep -E '^(Warning|ERROR)' $(ELAB_DIR)/lint.log || true
	@$(foreach build,$(DPC_BUILDS), \
	  echo "elab: gatesyn lint, $(DPC_TOP), $(build) build"; \
	  mkdir -p $(ELAB_DIR)/$(build); \
	  $(GATESYN) lint --top $(DPC_TOP) $(addprefix -G ,$(PARAMS_$(build))) --rules chip --no-latches \
	    --lists $(ELAB_DIR)/$(build)/ -F $(DPC_RTL_LIST) > $(ELAB_DIR)/lint-$(build).log 2>&1 \
	    || { cat $(ELAB_DIR)/lint-$(build).log; echo "elab: $(build) build FAILED"; exit 1; }; \
	  grep -E '^(Warning|ERROR)' $(ELAB_DIR)/lint-$(build).log || true;)
	@echo "elab: no latch, combinational loop, undriven or multiply driven net"

# Synthesis of the full build at the slow corner
synth:
	@$(call need_tool,$(GATESYN),synth)
	@$(call need_flow,synth)
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: gatesyn, full build, ASAP7 slow corner"
	@MRT_STAGE=synth $(GATESYN) $(TOOLS_DIR)/synth.tcl $(TOP) $(RTL_LIST) $(SDC_FILE) \
	  $(SYNTH_DIR) $(JOBS) $(SLOW_LIBS) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(SYNTH_DIR)/synth.log; echo "synth: FAILED"; exit 1; }
	@grep -E '^(Warning|Note: \[FLOW-04)' $(SYNTH_DIR)/synth.log || true
	@cat $(SYNTH_DIR)/summary.txt

# Synthesis of the droop and power controller, four domains, at the slow corner
DPC_SYNTH_DIR := $(MRT_BUILD_ROOT)/synth-dpc
DPC_SDC_FILE := $(CURDIR)/syn/mrt_dpc_top.sdc

.PHONY: synth-dpc
synth-dpc:
	@$(call need_tool,$(GATESYN),synth-dpc)
	@$(call need_flow,synth-dpc)
	@rm -rf $(DPC_SYNTH_DIR)
	@mkdir -p $(DPC_SYNTH_DIR)
	@echo "synth-dpc: gatesyn, $(DPC_TOP), ASAP7 slow corner"
	@MRT_STAGE=synth $(GATESYN) $(TOOLS_DIR)/synth.tcl $(DPC_TOP) $(DPC_RTL_LIST) $(DPC_SDC_FILE) \
	  $(DPC_SYNTH_DIR) $(JOBS) $(SLOW_LIBS) > $(DPC_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(DPC_SYNTH_DIR)/synth.log; echo "synth-dpc: FAILED"; exit 1; }
	@grep -E '^(Warning|Note: \[FLOW-04)' $(DPC_SYNTH_DIR)/synth.log || true
	@cat $(DPC_SYNTH_DIR)/summary.txt

# Place and route under OpenROAD-flow-scripts, from the synthesized netlist
pnr: synth
	@$(call need_tool,$(LAYPNR),pnr)
	@$(call need_tool,$(EQCHECK),pnr)
	@echo "pnr: laypnr, ASAP7, slow and fast corners"
	@$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(LAYOUT_CONFIG) WORK_HOME=$(PNR_DIR) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	  SYNTH_NETLIST_FILES=$(SYNTH_DIR)/$(TOP).v NUM_CORES=$(JOBS) \
	  > $(PNR_DIR).log 2>&1 \
	  || { tail -n 60 $(PNR_DIR).log; echo "pnr: FAILED, see $(PNR_DIR).log"; exit 1; }
	@python3 $(LAYOUT_REPORT) --reports $(PNR_DIR)/reports/asap7/$(TOP)/base \
	  --logs $(PNR_DIR)/logs/asap7/$(TOP)/base $(addprefix --corner ,$(LAYOUT_CORNERS))
	@sed 's/^/pnr: pulse gate delay in ps, /' $(PNR_DIR)/reports/asap7/$(TOP)/base/6_pulse_gate.rpt
	@python3 $(PULSE_GATE_CHECK) --allow-buffers --netlist $(ROUTED_NETLIST) $(addprefix --lib ,$(SLOW_LIBS))
	@$(MAKE) --no-print-directory pnr-equiv

# Equivalence of the routed netlist and the RTL
.PHONY: pnr-equiv
pnr-equiv:
	@$(call need_tool,$(GATESYN),pnr)
	@$(call need_tool,$(EQCHECK),pnr)
	@test -f $(ROUTED_NETLIST) || { echo "pnr: $(ROUTED_NETLIST) is missing"; exit 1; }
	@test -d $(SYNTH_DIR)/stages || { echo "pnr: $(SYNTH_DIR)/stages is missing"; exit 1; }
	@echo "pnr: equivalence of the routed netlist and the RTL"
	@rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)/in
	@$(GATESYN) ref --top $(TOP) $(addprefix -G ,$(PARAMS_full)) --ignore-assertions \
	  --findings $(EQUIV_DIR)/in/ref.found -o $(EQUIV_DIR)/in/ref.v -F $(RTL_LIST) \
	  > $(EQUIV_DIR)/ref.log 2>&1 \
	  || { cat $(EQUIV_DIR)/ref.log; echo "pnr: reference FAILED"; exit 1; }
	@cp $(ROUTED_NETLIST) $(EQUIV_DIR)/in/routed.v
	@cp -r $(SYNTH_DIR)/stages $(EQUIV_DIR)/in/stages
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: [$$(echo $(SLOW_LIBS) | sed 's/ /, /g')]"; \
	  echo "ignored_cells: [$$(echo $(LAYOUT_ONLY_CELLS) | sed 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "control_rule: off"; \
	  echo "clock: ['clk_i', $$(for i in 0 1 2 3 4 5 6 7 8; do printf "'dl_ring_clk_i[%d]', " $$i; done | sed 's/, $$//')]"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: 3600"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; \
	} > $(EQUIV_DIR)/job.yaml
	@cd $(EQUIV_DIR) && $(EQCHECK) --config job.yaml > run.log 2>&1 \
	  || { tail -n 40 run.log; echo "pnr: equivalence FAILED (see $(EQUIV_DIR))"; exit 1; }
	@tail -n 5 $(EQUIV_DIR)/run.log
	@echo "pnr: routed netlist proved equal to the RTL"

# Bound checkers in Poppy: the on-time unit tests, a top-level fault test and a
# PHASE_EN take-out and return, each built through Poppy's Verilator interface
# into a folder of its own
POPPY ?= poppy
SIMCHECK_DIR := $(MRT_BUILD_ROOT)/simcheck
SIMCHECK_TOP_TESTS := top_fault_stop_600k recov_phase_en_live

# Build mrt_sim without waveforms, because Poppy's trace class lacks the time
# unit calls that the harness makes when tracing is on
SIMCHECK_SIM_FLAGS := TRACE=0

# The runner's unit builds get an empty MAKEFLAGS, because a build folder given
# on this make's command line would otherwise override the one set for them
.PHONY: simcheck
simcheck:
	@$(call need_tool,$(POPPY),simcheck)
	@mkdir -p $(SIMCHECK_DIR)
	@echo "simcheck: $$($(POPPY) --version 2>&1 | head -n 1)"
	@echo "simcheck: on-time unit tests in Poppy"
	@MAKEFLAGS= JOBS=$(JOBS) MRT_BUILD_ROOT=$(SIMCHECK_DIR) VERILATOR="$(POPPY) verilate" \
	  $(RUN_TESTS) --log-dir $(SIMCHECK_DIR)/tests dv/tb/ontime/tests.txt
	@echo "simcheck: building mrt_sim in Poppy"
	@$(MAKE) --no-print-directory -s -f dv/sim/sim.mk MRT_BUILD_ROOT=$(SIMCHECK_DIR) \
	  VERILATOR="$(POPPY) verilate" $(SIMCHECK_SIM_FLAGS) JOBS=$(JOBS) > $(SIMCHECK_DIR)/sim-build.log 2>&1 \
	  || { tail -n 40 $(SIMCHECK_DIR)/sim-build.log; echo "simcheck: mrt_sim build FAILED"; exit 1; }
	@for name in $(SIMCHECK_TOP_TESTS); do \
	  echo "simcheck: $$name in Poppy"; \
	  command=$$(awk -F '\t' -v name=$$name \
	    '$$1 == name { sub(/^timeout=[0-9]+ +/, "", $$2); print $$2 }' dv/tests/tests.txt); \
	  [ -n "$$command" ] || { echo "simcheck: $$name is not in dv/tests/tests.txt"; exit 1; }; \
	  log=$(SIMCHECK_DIR)/$$name.log; \
	  MRT_BUILD_ROOT=$(SIMCHECK_DIR) bash -c "$$command" > $$log 2>&1 && grep -qx 'TEST PASSED' $$log \
	    || { tail -n 40 $$log; echo "simcheck: $$name FAILED"; exit 1; }; \
	  echo "simcheck: $$name passed"; \
	done
	@echo "simcheck: every test passed with its bound checkers"

# Netlist simulation with the ASAP7 cell models
GATE_NETLIST ?= $(SYNTH_DIR)/$(TOP).v
GATE_NETLIST_PATH = $(abspath $(GATE_NETLIST))
GATE_DIR := $(MRT_BUILD_ROOT)/gate
POPPY ?= poppy
CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(sort $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(CELL_MODEL_DIR)/empty.v
# Every harness source but the stand-ins for a build without RTL or model
GATE_SIM_SOURCES := $(filter-out %/dut_none.cpp %/model_none.cpp,$(sort $(wildcard $(CURDIR)/dv/sim/*.cpp $(CURDIR)/dv/common/*.cpp))) \
  $(addprefix $(CURDIR)/,$(shell grep -L 'int main' dv/model/*.cpp))
GATE_TEST_NAMES := top_coarse_600k top_rand_init
GATE_TEST_top_coarse_600k := regs dv/tests/cases/top_coarse_600k.apb --fsw 600e3 --vout 0.8 --vin 12
GATE_TEST_top_rand_init := startup --phases 8 --vout 0.8 --rand-init 7 --until 500us

define need_netlist
@test -f $(GATE_NETLIST_PATH) || { echo "$(1): $(GATE_NETLIST_PATH) is missing"; exit 1; }
@test -f $(CELL_MODEL_DIR)/empty.v || { echo "$(1): no ASAP7 cell models in $(CELL_MODEL_DIR)"; exit 1; }
endef

.PHONY: gate-test gate-reset

# mrt_sim on the netlist, built through Poppy's Verilator interface
# Registers without a reset start as the harness sets them (zero unless a run
# gives --rand-init), as in the RTL runs.
gate-test: synth
	@$(call need_tool,$(POPPY),gate-test)
	$(call need_netlist,gate-test)
	@rm -rf $(GATE_DIR)/sim
	@mkdir -p $(GATE_DIR)/sim
	@echo "gate-test: building mrt_sim on $(GATE_NETLIST_PATH)"
	@$(POPPY) verilate --cc --exe --build -j $(JOBS) --top-module $(TOP) \
	  --x-assign unique --x-initial unique -Wno-fatal \
	  -Mdir $(GATE_DIR)/sim/obj -o $(GATE_DIR)/sim/mrt_sim \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/sim -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -DMRT_ENABLE_TRACKING=1 -DMRT_ENABLE_SHEDDING=1 -DMRT_CHECKERS=0 -DMRT_COVERAGE=0" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
	  $(CELL_MODELS) $(GATE_NETLIST_PATH) $(GATE_SIM_SOURCES) > $(GATE_DIR)/sim/build.log 2>&1 \
	  || { tail -n 40 $(GATE_DIR)/sim/build.log; echo "gate-test: build FAILED"; exit 1; }
	@fail=0; \
	$(foreach test,$(GATE_TEST_NAMES), \
	  echo "gate-test: $(test): mrt_sim $(GATE_TEST_$(test))"; \
	  status=0; $(GATE_DIR)/sim/mrt_sim $(GATE_TEST_$(test)) > $(GATE_DIR)/sim/$(test).log 2>&1 || status=$$?; \
	  grep -E '^(PASS|FAIL|Summary)' $(GATE_DIR)/sim/$(test).log || true; \
	  if [ $$status -eq 0 ] && grep -qx 'TEST PASSED' $(GATE_DIR)/sim/$(test).log; then \
	    echo "gate-test: $(test) passes on the netlist"; \
	  else echo "gate-test: $(test) on the netlist FAILED"; fail=1; fi;) \
	[ $$fail -eq 0 ] || { echo "gate-test: FAILED"; exit 1; }

# Four-state run from unknown values, cell timing off
gate-reset: synth
	@$(call need_tool,$(POPPY),gate-reset)
	$(call need_netlist,gate-reset)
	@mkdir -p $(GATE_DIR)/reset
	@echo "gate-reset: $(GATE_NETLIST_PATH) from unknown values"
	@cd $(GATE_DIR)/reset && $(POPPY) sim -nospecify $(CELL_MODELS) $(GATE_NETLIST_PATH) \
	  $(CURDIR)/dv/gate/mrt_gate_reset_tb.sv --top mrt_gate_reset_tb --seed 1 > run.log 2>&1; \
	  status=$$?; cat run.log; \
	  if [ $$status -ne 0 ] || ! grep -qx 'TEST PASSED' run.log; then \
	    echo "gate-reset: FAILED"; exit 1; fi
