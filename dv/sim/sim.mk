# mrt_sim build
#
# make -f dv/sim/sim.mk                      harness with the RTL (build/sim/mrt_sim)
# make -f dv/sim/sim.mk ENABLE_TRACKING=0    reduced builds get their own binary
# make -f dv/sim/sim.mk nortl selftest       harness alone, no RTL needed
#
# The RTL comes from $(MRT_RTL_ROOT)/mrt.f and everything built goes below
# $(MRT_BUILD_ROOT)/sim. MRT_COVERAGE=1 adds line and branch coverage.

SIM_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(SIM_DIR)/../..)
MRT_RTL_ROOT ?= $(ROOT)/rtl
MRT_BUILD_ROOT ?= $(ROOT)/build
BUILD := $(MRT_BUILD_ROOT)/sim

VERILATOR ?= verilator
CXX ?= g++
JOBS ?= 4
ENABLE_TRACKING ?= 1
ENABLE_SHEDDING ?= 1
# Coverage builds leave tracing out, which they never use, to build faster
TRACE ?= $(if $(filter 1,$(MRT_COVERAGE)),0,1)
COVERAGE ?= $(if $(filter 1,$(MRT_COVERAGE)),1,0)
CHECKERS ?= 1
MODEL_CPP := $(shell grep -L 'int main' $(ROOT)/dv/model/*.cpp 2>/dev/null)
MODEL ?= $(if $(shell grep -l 'make_reference_model' $(MODEL_CPP) /dev/null 2>/dev/null),1,0)

RTL_LIST := $(MRT_RTL_ROOT)/mrt.f
CHECKERS_LIST := $(ROOT)/dv/checkers/checkers.f

# Bound checkers only when every file their list names is there
CHECKER_NAMES := $(filter-out +% -%,$(shell sed -e 's|//.*||' $(CHECKERS_LIST) 2>/dev/null))
CHECKERS_MISSING := $(filter-out $(wildcard $(addprefix $(ROOT)/dv/checkers/,$(CHECKER_NAMES))),$(addprefix $(ROOT)/dv/checkers/,$(CHECKER_NAMES)))
USE_CHECKERS := $(if $(and $(filter 1,$(CHECKERS)),$(wildcard $(CHECKERS_LIST)),$(if $(CHECKERS_MISSING),,1)),1,0)

# Binary and object folder per parameter set, so reduced builds never mix
VARIANT := $(if $(filter 0,$(ENABLE_TRACKING)),-notrack)$(if $(filter 0,$(ENABLE_SHEDDING)),-noshed)
SIM_BIN := $(BUILD)/mrt_sim$(VARIANT)
OBJ_DIR := $(BUILD)/obj$(VARIANT)
NORTL_BIN := $(BUILD)/mrt_sim_nortl

CORE_SOURCES := $(addprefix $(SIM_DIR)/, \
  main.cpp sim_options.cpp delay_line.cpp buck_plant.cpp samplers.cpp apb_master.cpp reg_map.cpp \
  monitors.cpp bench.cpp report.cpp session.cpp commands_run.cpp command_regs.cpp selftest.cpp \
  commands_recover.cpp)
CORE_SOURCES += $(SIM_DIR)/commands_corner.cpp
CORE_SOURCES += $(SIM_DIR)/commands_boost.cpp
CORE_SOURCES += $(SIM_DIR)/commands_protect.cpp
CORE_SOURCES += $(SIM_DIR)/commands_calfault.cpp
CORE_SOURCES += $(SIM_DIR)/scenario_steps.cpp
CORE_SOURCES += $(SIM_DIR)/rail_stops.cpp
HEADERS := $(wildcard $(SIM_DIR)/*.h)
MODEL_SOURCES := $(if $(filter 1,$(MODEL)),$(SIM_DIR)/model_link.cpp $(MODEL_CPP),$(SIM_DIR)/model_none.cpp)
MODEL_HEADERS := $(if $(filter 1,$(MODEL)),$(wildcard $(ROOT)/dv/model/*.h))
RTL_FILES := $(shell find $(MRT_RTL_ROOT) -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)
CHECKER_FILES := $(shell find $(ROOT)/dv/checkers -type f 2>/dev/null)

CXX_FLAGS := -std=c++17 -Wall -Wextra -I$(SIM_DIR) -I$(ROOT)/dv/model
PARAM_DEFINES := -DMRT_ENABLE_TRACKING=$(ENABLE_TRACKING) -DMRT_ENABLE_SHEDDING=$(ENABLE_SHEDDING) \
  -DMRT_CHECKERS=$(USE_CHECKERS) -DMRT_COVERAGE=$(COVERAGE)

VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --top-module mrt_top \
  --x-assign unique --x-initial unique --assert -Wno-fatal \
  -GENABLE_TRACKING=$(ENABLE_TRACKING) -GENABLE_SHEDDING=$(ENABLE_SHEDDING) \
  $(if $(filter 1,$(TRACE)),--trace) $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user) \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
  -CFLAGS "$(CXX_FLAGS) $(PARAM_DEFINES)"

.PHONY: all nortl selftest clean-sim

all: $(SIM_BIN)

$(SIM_BIN): $(CORE_SOURCES) $(HEADERS) $(MODEL_SOURCES) $(MODEL_HEADERS) $(SIM_DIR)/dut_verilated.cpp \
            $(RTL_FILES) $(CHECKER_FILES) $(SIM_DIR)/sim.mk
	@test -f $(RTL_LIST) || { echo "sim.mk: $(RTL_LIST) is missing; build the harness alone with 'nortl'"; exit 1; }
	@mkdir -p $(OBJ_DIR)
	@echo "sim.mk: verilating mrt_top (tracking $(ENABLE_TRACKING), shedding $(ENABLE_SHEDDING), model $(MODEL), checkers $(USE_CHECKERS), coverage $(COVERAGE))"
	$(if $(filter 1,$(CHECKERS)),$(if $(filter 0,$(USE_CHECKERS)),@echo "sim.mk: checkers left out because files are missing: $(CHECKERS_MISSING)"))
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) -Mdir $(OBJ_DIR) -o $(SIM_BIN) \
	  -F $(RTL_LIST) $(if $(filter 1,$(USE_CHECKERS)),-F $(CHECKERS_LIST)) \
	  $(CORE_SOURCES) $(MODEL_SOURCES) $(SIM_DIR)/dut_verilated.cpp

nortl: $(NORTL_BIN)

$(NORTL_BIN): $(CORE_SOURCES) $(HEADERS) $(SIM_DIR)/dut_none.cpp $(SIM_DIR)/model_none.cpp $(SIM_DIR)/sim.mk
	@mkdir -p $(BUILD)
	@echo "sim.mk: building the harness without RTL"
	$(CXX) -O2 $(CXX_FLAGS) -o $@ $(CORE_SOURCES) $(SIM_DIR)/dut_none.cpp $(SIM_DIR)/model_none.cpp

selftest: $(NORTL_BIN)
	$(NORTL_BIN) selftest

clean-sim:
	rm -rf $(BUILD)
