# Fast path unit testbench
#
# Run from the top of the repository: make -f dv/dpc/tb/fast/Makefile
# The RTL comes from $(MRT_RTL_ROOT) and the two builds, four domains and one,
# land in $(MRT_BUILD_ROOT)/tb_dpc_fast.

MRT_RTL_ROOT ?= $(CURDIR)/rtl
MRT_BUILD_ROOT ?= $(CURDIR)/build
BUILD_DIR := $(MRT_BUILD_ROOT)/tb_dpc_fast
TB_DIR := $(CURDIR)/dv/dpc/tb/fast
CHECKER_DIR := $(CURDIR)/dv/dpc/checkers

RTL_SOURCES := $(MRT_RTL_ROOT)/dpc/pkg/mrt_dpc_pkg.sv \
  $(wildcard $(MRT_RTL_ROOT)/dpc/sense/*.sv $(MRT_RTL_ROOT)/dpc/droop/*.sv \
  $(MRT_RTL_ROOT)/dpc/throttle/*.sv)
CHECKER_SOURCES := $(addprefix $(CHECKER_DIR)/,mrt_dpc_sense_chk.sv mrt_dpc_droop_chk.sv \
  mrt_dpc_throttle_chk.sv mrt_dpc_sense_bind.svh mrt_dpc_droop_bind.svh mrt_dpc_throttle_bind.svh)
TB_SOURCES := $(TB_DIR)/mrt_dpc_fast_tb.sv
BINDS := $(TB_DIR)/mrt_dpc_fast_binds.sv

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
  --x-assign unique --x-initial unique +incdir+$(CHECKER_DIR) --top-module mrt_dpc_fast_tb

.PHONY: all
all: $(BUILD_DIR)/four/Vmrt_dpc_fast_tb $(BUILD_DIR)/one/Vmrt_dpc_fast_tb

$(BUILD_DIR)/four/Vmrt_dpc_fast_tb: $(RTL_SOURCES) $(CHECKER_SOURCES) $(TB_SOURCES) $(BINDS) $(TB_DIR)/Makefile
	@mkdir -p $(@D)
	@echo "tb_dpc_fast: building the four-domain testbench"
	@verilator $(VERILATOR_FLAGS) -GNumDomains=4 --Mdir $(@D) $(RTL_SOURCES) \
	  $(filter %.sv,$(CHECKER_SOURCES)) $(BINDS) $(TB_SOURCES) > $(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; exit 1; }

$(BUILD_DIR)/one/Vmrt_dpc_fast_tb: $(RTL_SOURCES) $(CHECKER_SOURCES) $(TB_SOURCES) $(BINDS) $(TB_DIR)/Makefile
	@mkdir -p $(@D)
	@echo "tb_dpc_fast: building the one-domain testbench"
	@verilator $(VERILATOR_FLAGS) -GNumDomains=1 --Mdir $(@D) $(RTL_SOURCES) \
	  $(filter %.sv,$(CHECKER_SOURCES)) $(BINDS) $(TB_SOURCES) > $(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; exit 1; }
