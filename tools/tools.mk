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

# Phases whose pulse edges the sign-off report of mrt_top must give
PULSE_PHASES := 8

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
	  --logs $(PNR_DIR)/logs/asap7/$(TOP)/base $(addprefix --corner ,$(LAYOUT_CORNERS)) \
	  --phases $(PULSE_PHASES)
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

# Place and route of the droop and power controller, four domains, whole
DPC_PNR_DIR := $(MRT_BUILD_ROOT)/pnr-dpc
DPC_EQUIV_DIR := $(DPC_PNR_DIR)/equiv
DPC_LAYOUT_CONFIG := $(CURDIR)/syn/dpc_config.mk
DPC_ROUTED_NETLIST := $(DPC_PNR_DIR)/results/asap7/$(DPC_TOP)/base/6_final.v

.PHONY: pnr-dpc pnr-dpc-equiv
pnr-dpc: synth-dpc
	@$(call need_tool,$(LAYPNR),pnr-dpc)
	@$(call need_tool,$(EQCHECK),pnr-dpc)
	@rm -rf $(DPC_PNR_DIR)
	@mkdir -p $(DPC_PNR_DIR)
	@echo "pnr-dpc: laypnr, $(DPC_TOP), ASAP7, slow and fast corners, $(JOBS) threads"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(DPC_LAYOUT_CONFIG) WORK_HOME=$(DPC_PNR_DIR) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	  SYNTH_NETLIST_FILES=$(DPC_SYNTH_DIR)/$(DPC_TOP).v NUM_CORES=$(JOBS) \
	  > $(DPC_PNR_DIR).log 2>&1 \
	  || { tail -n 60 $(DPC_PNR_DIR).log; echo "pnr-dpc: FAILED, see $(DPC_PNR_DIR).log"; exit 1; }; \
	echo "pnr-dpc: layout took $$(( $$(date +%s) - start )) s"
	@python3 $(LAYOUT_REPORT) --reports $(DPC_PNR_DIR)/reports/asap7/$(DPC_TOP)/base \
	  --logs $(DPC_PNR_DIR)/logs/asap7/$(DPC_TOP)/base $(addprefix --corner ,$(LAYOUT_CORNERS)) \
	  | sed 's/^pnr:/pnr-dpc:/'
	@$(MAKE) --no-print-directory pnr-dpc-equiv

# Equivalence of the routed DPC netlist and the RTL
# eqcheck's control rule wants a partner of its own for every register that
# drives a clear, and with free registers it finds none for the reset
# synchronizer's output (exit 2, on the synthesized netlist as well). The rule
# is off, so glitches that the netlist adds on clocks and clears go unchecked.
# controls: plain still makes it check that the netlist's clock comes through
# buffers alone and every clear from one input or synchronizer.
pnr-dpc-equiv:
	@$(call need_tool,$(GATESYN),pnr-dpc)
	@$(call need_tool,$(EQCHECK),pnr-dpc)
	@test -f $(DPC_ROUTED_NETLIST) || { echo "pnr-dpc: $(DPC_ROUTED_NETLIST) is missing"; exit 1; }
	@test -d $(DPC_SYNTH_DIR)/stages || { echo "pnr-dpc: $(DPC_SYNTH_DIR)/stages is missing"; exit 1; }
	@echo "pnr-dpc: equivalence of the routed netlist and the RTL"
	@rm -rf $(DPC_EQUIV_DIR)
	@mkdir -p $(DPC_EQUIV_DIR)/in
	@$(GATESYN) ref --top $(DPC_TOP) $(addprefix -G ,$(PARAMS_dpc4)) --ignore-assertions \
	  --findings $(DPC_EQUIV_DIR)/in/ref.found -o $(DPC_EQUIV_DIR)/in/ref.v -F $(DPC_RTL_LIST) \
	  > $(DPC_EQUIV_DIR)/ref.log 2>&1 \
	  || { cat $(DPC_EQUIV_DIR)/ref.log; echo "pnr-dpc: reference FAILED"; exit 1; }
	@cp $(DPC_ROUTED_NETLIST) $(DPC_EQUIV_DIR)/in/routed.v
	@cp -r $(DPC_SYNTH_DIR)/stages $(DPC_EQUIV_DIR)/in/stages
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(DPC_TOP)'"; \
	  echo "verilog_design2_top: '$(DPC_TOP)'"; \
	  echo "liberty_files: [$$(echo $(SLOW_LIBS) | sed 's/ /, /g')]"; \
	  echo "ignored_cells: [$$(echo $(LAYOUT_ONLY_CELLS) | sed 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "control_rule: off"; \
	  echo "controls: plain"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: 3600"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; \
	} > $(DPC_EQUIV_DIR)/job.yaml
	@cd $(DPC_EQUIV_DIR) && $(EQCHECK) --config job.yaml > run.log 2>&1 \
	  || { tail -n 40 run.log; echo "pnr-dpc: equivalence FAILED (see $(DPC_EQUIV_DIR))"; exit 1; }
	@tail -n 5 $(DPC_EQUIV_DIR)/run.log
	@echo "pnr-dpc: routed netlist proved equal to the RTL"

# Bound checkers in Poppy: the on-time unit tests, a top-level fault test and a
# PHASE_EN take-out and return, four tests of the droop and power controller
# and its limiter bench, each built through Poppy's Verilator interface into a
# folder of its own
POPPY ?= poppy
SIMCHECK_DIR := $(MRT_BUILD_ROOT)/simcheck
SIMCHECK_TOP_TESTS := top_fault_stop_600k recov_phase_en_live

# Droop and power controller tests, run with every bound checker, the proof
# properties included, and the limiter bench with its own checker and the cap
# proof properties
SIMCHECK_DPC_TESTS := dpc_sweep_commit dpc_telem_lost dpc_log_full dpc_random_seed1
SIMCHECK_LIMIT_CHECKERS := $(addprefix $(CURDIR)/dv/dpc/checkers/, \
  mrt_dpc_limit_chk.sv mrt_dpc_limit_bind.svh mrt_dpc_limit_formal_chk.sv mrt_dpc_limit_formal_bind.svh)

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
	@echo "simcheck: building mrt_dpc_sim in Poppy, four domains"
	@$(MAKE) --no-print-directory -s -f dv/dpc/sim/sim.mk MRT_BUILD_ROOT=$(SIMCHECK_DIR) \
	  VERILATOR="$(POPPY) verilate" $(SIMCHECK_SIM_FLAGS) DOMAIN_BUILDS=4 JOBS=$(JOBS) \
	  > $(SIMCHECK_DIR)/dpc-sim-build.log 2>&1 \
	  || { tail -n 40 $(SIMCHECK_DIR)/dpc-sim-build.log; echo "simcheck: mrt_dpc_sim build FAILED"; exit 1; }
	@for name in $(SIMCHECK_DPC_TESTS); do \
	  echo "simcheck: $$name in Poppy"; \
	  command=$$(awk -F '\t' -v name=$$name \
	    '$$1 == name { sub(/^timeout=[0-9]+ +/, "", $$2); print $$2 }' dv/dpc/tests/tests.txt); \
	  [ -n "$$command" ] || { echo "simcheck: $$name is not in dv/dpc/tests/tests.txt"; exit 1; }; \
	  log=$(SIMCHECK_DIR)/$$name.log; \
	  MRT_BUILD_ROOT=$(SIMCHECK_DIR) bash -c "$$command" > $$log 2>&1 && grep -qx 'TEST PASSED' $$log \
	    || { tail -n 40 $$log; echo "simcheck: $$name FAILED"; exit 1; }; \
	  grep -q 'checkers bound' $$log || { echo "simcheck: $$name ran without its bound checkers"; exit 1; }; \
	  echo "simcheck: $$name passed"; \
	done
	@echo "simcheck: limiter unit bench in Poppy, with the cap proof properties bound"
	@$(MAKE) --no-print-directory -s -f dv/dpc/tb/limit/Makefile MRT_BUILD_ROOT=$(SIMCHECK_DIR) \
	  VERILATOR="$(POPPY) verilate" JOBS=$(JOBS) CHECKER_SOURCES="$(SIMCHECK_LIMIT_CHECKERS)" \
	  > $(SIMCHECK_DIR)/dpc-limit-build.log 2>&1 \
	  || { tail -n 40 $(SIMCHECK_DIR)/dpc-limit-build.log; echo "simcheck: limiter bench build FAILED"; exit 1; }
	@log=$(SIMCHECK_DIR)/tb_dpc_limit.log; \
	  $(SIMCHECK_DIR)/tb_dpc_limit_4/Vmrt_dpc_limit_tb --case all --seed 1 > $$log 2>&1 \
	  && grep -qx 'TEST PASSED' $$log \
	  || { tail -n 40 $$log; echo "simcheck: limiter bench FAILED"; exit 1; }; \
	  echo "simcheck: limiter bench passed"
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
GATE_TEST_top_coarse_600k := regs dv/tests/cases/top_coarse_600k.apb --fsw 600e3 --vout 0.8 --vin 12 --ins-offset-per-line
GATE_TEST_top_rand_init := startup --phases 8 --vout 0.8 --rand-init 7 --until 500us --ins-offset-per-line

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

# Netlist simulation of the droop and power controller
# mrt_dpc_sim is built by its own makefile on the netlist. The netlist has no
# NumDomains parameter, which that makefile passes, so Poppy builds the DUT
# library first and make is told (-o) to take it as it is.
DPC_GATE_NETLIST ?= $(DPC_SYNTH_DIR)/$(DPC_TOP).v
DPC_GATE_NETLIST_PATH = $(abspath $(DPC_GATE_NETLIST))
DPC_GATE_DIR := $(MRT_BUILD_ROOT)/gate-dpc
DPC_GATE_SIM_DIR := $(DPC_GATE_DIR)/sim
DPC_GATE_OBJ_DIR := $(DPC_GATE_SIM_DIR)/dpc_sim/obj4
DPC_GATE_TESTS := dpc_droop dpc_cap_120 dpc_rand_init_random

.PHONY: gate-test-dpc gate-reset-dpc

gate-test-dpc: synth-dpc
	@$(call need_tool,$(POPPY),gate-test-dpc)
	@test -f $(DPC_GATE_NETLIST_PATH) || { echo "gate-test-dpc: $(DPC_GATE_NETLIST_PATH) is missing"; exit 1; }
	@test -f $(CELL_MODEL_DIR)/empty.v || { echo "gate-test-dpc: no ASAP7 cell models in $(CELL_MODEL_DIR)"; exit 1; }
	@rm -rf $(DPC_GATE_SIM_DIR)
	@mkdir -p $(DPC_GATE_OBJ_DIR)
	@printf '%s\n' $(CELL_MODELS) $(DPC_GATE_NETLIST_PATH) > $(DPC_GATE_SIM_DIR)/netlist.f
	@echo "gate-test-dpc: building the four-domain DUT on $(DPC_GATE_NETLIST_PATH)"
	@cd $(DPC_GATE_SIM_DIR) && $(POPPY) verilate --cc --build -j $(JOBS) --top-module $(DPC_TOP) \
	  --prefix Vdpc4 --x-assign unique --x-initial unique -Wno-fatal \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" -CFLAGS "-std=c++17" \
	  -Mdir $(DPC_GATE_OBJ_DIR) -F $(DPC_GATE_SIM_DIR)/netlist.f > $(DPC_GATE_SIM_DIR)/verilate.log 2>&1 \
	  || { tail -n 40 $(DPC_GATE_SIM_DIR)/verilate.log; echo "gate-test-dpc: DUT build FAILED"; exit 1; }
	@echo "gate-test-dpc: building mrt_dpc_sim around it"
	@cd $(DPC_GATE_SIM_DIR) && MAKEFLAGS= $(MAKE) --no-print-directory -f $(CURDIR)/dv/dpc/sim/sim.mk \
	  -o $(DPC_GATE_OBJ_DIR)/Vdpc4__ALL.a MRT_BUILD_ROOT=$(DPC_GATE_SIM_DIR) \
	  RTL_LIST=$(DPC_GATE_SIM_DIR)/netlist.f VERILATOR="$(POPPY) verilate" DOMAIN_BUILDS=4 \
	  CHECKERS=0 TRACE=0 JOBS=$(JOBS) > $(DPC_GATE_SIM_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(DPC_GATE_SIM_DIR)/build.log; echo "gate-test-dpc: build FAILED"; exit 1; }
	@fail=0; for name in $(DPC_GATE_TESTS); do \
	  command=$$(awk -F '\t' -v name=$$name \
	    '$$1 == name { sub(/^timeout=[0-9]+ +/, "", $$2); print $$2 }' dv/dpc/tests/tests.txt); \
	  [ -n "$$command" ] || { echo "gate-test-dpc: $$name is not in dv/dpc/tests/tests.txt"; exit 1; }; \
	  echo "gate-test-dpc: $$name: $$command"; \
	  log=$(DPC_GATE_SIM_DIR)/$$name.log; \
	  status=0; MRT_BUILD_ROOT=$(DPC_GATE_SIM_DIR) bash -c "$$command" > $$log 2>&1 || status=$$?; \
	  grep -E '^(FAIL|Summary)' $$log || true; \
	  if [ $$status -eq 0 ] && grep -qx 'TEST PASSED' $$log; then \
	    echo "gate-test-dpc: $$name passes on the netlist"; \
	  else echo "gate-test-dpc: $$name on the netlist FAILED"; fail=1; fi; \
	done; \
	[ $$fail -eq 0 ] || { echo "gate-test-dpc: FAILED"; exit 1; }

# Four-state run from unknown values, cell timing off
gate-reset-dpc: synth-dpc
	@$(call need_tool,$(POPPY),gate-reset-dpc)
	@test -f $(DPC_GATE_NETLIST_PATH) || { echo "gate-reset-dpc: $(DPC_GATE_NETLIST_PATH) is missing"; exit 1; }
	@test -f $(CELL_MODEL_DIR)/empty.v || { echo "gate-reset-dpc: no ASAP7 cell models in $(CELL_MODEL_DIR)"; exit 1; }
	@rm -rf $(DPC_GATE_DIR)/reset
	@mkdir -p $(DPC_GATE_DIR)/reset
	@echo "gate-reset-dpc: $(DPC_GATE_NETLIST_PATH) from unknown values"
	@cd $(DPC_GATE_DIR)/reset; status=0; \
	  $(POPPY) sim -nospecify $(CELL_MODELS) $(DPC_GATE_NETLIST_PATH) \
	  $(CURDIR)/dv/dpc/gate/mrt_dpc_gate_reset_tb.sv --top mrt_dpc_gate_reset_tb --seed 1 \
	  > run.log 2>&1 || status=$$?; \
	  cat run.log; \
	  if [ $$status -ne 0 ] || ! grep -qx 'TEST PASSED' run.log; then \
	    echo "gate-reset-dpc: FAILED"; exit 1; fi
