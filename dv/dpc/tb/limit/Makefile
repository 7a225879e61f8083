# Limiter unit testbench
#
# Run from the top of the repository: make -f dv/dpc/tb/limit/Makefile
# NUM_DOMAINS picks the build (4 or 1). Everything built lands in
# $(MRT_BUILD_ROOT)/tb_dpc_limit_$(NUM_DOMAINS). MRT_COVERAGE=1 adds line and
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

TB_DIR := $(CURDIR)/dv/dpc/tb/limit
COMMON_DIR := $(CURDIR)/dv/dpc/tb/common
CHECKER_DIR := $(CURDIR)/dv/dpc/checkers
BUILD_DIR := $(MRT_BUILD_ROOT)/tb_dpc_limit_$(NUM_DOMAINS)
BINARY := $(BUILD_DIR)/Vmrt_dpc_limit_tb

RTL_SOURCES := $(MRT_RTL_ROOT)/dpc/pkg/mrt_dpc_pkg.sv $(wildcard $(MRT_RTL_ROOT)/dpc/limit/*.sv)
TB_SOURCES := $(TB_DIR)/mrt_dpc_limit_tb.sv
CPP_SOURCES := $(TB_DIR)/tb_limit.cpp $(TB_DIR)/limit_model.cpp
CPP_HEADERS := $(wildcard $(TB_DIR)/*.h) $(wildcard $(COMMON_DIR)/*.h)
CHECKER_SOURCES := $(CHECKER_DIR)/mrt_dpc_limit_chk.sv $(CHECKER_DIR)/mrt_dpc_limit_bind.svh

COVERAGE_FLAGS := $(if $(filter 1,$(MRT_COVERAGE)),--coverage-line --coverage-user,)

.PHONY: all
all: $(BINARY)

$(BINARY): $(RTL_SOURCES) $(TB_SOURCES) $(CPP_SOURCES) $(CPP_HEADERS) $(CHECKER_SOURCES) $(TB_DIR)/Makefile
	@mkdir -p $(BUILD_DIR)
	@echo "tb_dpc_limit: verilating $(NUM_DOMAINS) domains into $(BUILD_DIR)"
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --top-module mrt_dpc_limit_tb --Mdir $(BUILD_DIR) \
	  -o Vmrt_dpc_limit_tb --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -GNumDomains=$(NUM_DOMAINS) $(COVERAGE_FLAGS) \
	  -CFLAGS "-O2 -std=c++17 -I$(TB_DIR) -I$(COMMON_DIR) -DMRT_NUM_DOMAINS=$(NUM_DOMAINS)" \
	  $(CURDIR)/lint/verilator.vlt $(RTL_SOURCES) $(CHECKER_SOURCES) $(TB_SOURCES) $(CPP_SOURCES) \
	  > $(BUILD_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD_DIR)/build.log; echo "tb_dpc_limit: build FAILED"; exit 1; }
	@echo "tb_dpc_limit: built $(BINARY)"
