# Unit testbench build settings
#
# Set UNIT to the unit's folder name before including this file.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

MRT_RTL_ROOT ?= $(CURDIR)/rtl
MRT_BUILD_ROOT ?= $(CURDIR)/build
MRT_COVERAGE ?= 0
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

TB_DIR := $(CURDIR)/dv/tb/$(UNIT)
COMMON_DIR := $(CURDIR)/dv/tb/common
SIM_DIR := $(CURDIR)/dv/sim
SHARED_DIR := $(CURDIR)/dv/common
MODEL_DIR := $(CURDIR)/dv/model
CHECKER_DIR := $(CURDIR)/dv/checkers
BUILD_DIR := $(MRT_BUILD_ROOT)/tb_$(UNIT)
BINARY := $(BUILD_DIR)/Vmrt_$(UNIT)_tb
COMMON_HEADERS := $(wildcard $(COMMON_DIR)/*.h)

COVERAGE_FLAGS := $(if $(filter 1,$(MRT_COVERAGE)),--coverage-line --coverage-user,)

VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --top-module mrt_$(UNIT)_tb --Mdir $(BUILD_DIR) \
  -o Vmrt_$(UNIT)_tb --assert --x-assign unique --x-initial unique -Wno-fatal \
  -CFLAGS "-O2 -std=c++17 -I$(TB_DIR) -I$(COMMON_DIR) $(addprefix -I,$(INCLUDE_DIRS))" $(COVERAGE_FLAGS)
