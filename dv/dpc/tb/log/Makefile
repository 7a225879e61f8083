# Event log unit testbench
#
# Run from the top of the repository: make -f dv/dpc/tb/log/Makefile
# NUM_DOMAINS picks the build (4 or 1). Everything built lands in
# $(MRT_BUILD_ROOT)/tb_dpc_log_$(NUM_DOMAINS). MRT_COVERAGE=1 adds line and
# branch coverage.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

MRT_RTL_ROOT ?= $(CURDIR)/rtl
MRT_BUILD_ROOT ?= $(CURDIR)/build
MRT_COVERAGE ?= 0
VERILATOR ?= verilator
JOBS ?= 2
NUM_DOMAINS ?= 4

TB_DIR := $(CURDIR)/dv/dpc/tb/log
COMMON_DIR := $(CURDIR)/dv/dpc/tb/common
CHECKER_DIR := $(CURDIR)/dv/dpc/checkers
BUILD_DIR := $(MRT_BUILD_ROOT)/tb_dpc_log_$(NUM_DOMAINS)
BINARY := $(BUILD_DIR)/Vmrt_dpc_log
NUM_SOURCES := $(shell echo $$(( $(NUM_DOMAINS) * 7 + 1 )))

RTL_SOURCES := $(MRT_RTL_ROOT)/dpc/pkg/mrt_dpc_pkg.sv $(MRT_RTL_ROOT)/dpc/log/mrt_dpc_log.sv
TB_SOURCES := $(TB_DIR)/mrt_dpc_log_tb_bind.sv
CPP_SOURCES := $(TB_DIR)/tb_log.cpp
CPP_HEADERS := $(wildcard $(COMMON_DIR)/*.h)
CHECKER_SOURCES := $(CHECKER_DIR)/mrt_dpc_log_chk.sv $(CHECKER_DIR)/mrt_dpc_log_bind.svh

COVERAGE_FLAGS := $(if $(filter 1,$(MRT_COVERAGE)),--coverage-line --coverage-user,)

.PHONY: all
all: $(BINARY)

$(BINARY): $(RTL_SOURCES) $(TB_SOURCES) $(CPP_SOURCES) $(CPP_HEADERS) $(CHECKER_SOURCES) $(TB_DIR)/Makefile
	@mkdir -p $(BUILD_DIR)
	@echo "tb_dpc_log: verilating $(NUM_DOMAINS) domains into $(BUILD_DIR)"
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --top-module mrt_dpc_log --Mdir $(BUILD_DIR) \
	  -o Vmrt_dpc_log --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -GNumSources=$(NUM_SOURCES) $(COVERAGE_FLAGS) -I$(CHECKER_DIR) \
	  -CFLAGS "-O2 -std=c++17 -I$(COMMON_DIR) -DMRT_NUM_DOMAINS=$(NUM_DOMAINS)" \
	  $(CURDIR)/lint/verilator.vlt $(RTL_SOURCES) $(CHECKER_DIR)/mrt_dpc_log_chk.sv $(TB_SOURCES) \
	  $(CPP_SOURCES) > $(BUILD_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD_DIR)/build.log; echo "tb_dpc_log: build FAILED"; exit 1; }
	@echo "tb_dpc_log: built $(BINARY)"
