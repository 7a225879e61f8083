# mrt_dpc_sim build
#
# make -f dv/dpc/sim/sim.mk        harness with both builds of the RTL (build/dpc_sim/mrt_dpc_sim)
# make -f dv/dpc/sim/sim.mk nortl  harness alone, for the plant's self-test
#
# The RTL comes from $(MRT_RTL_ROOT)/mrt_dpc.f and everything built goes below
# $(MRT_BUILD_ROOT)/dpc_sim. The reference model is built by its own makefile
# into $(MRT_BUILD_ROOT)/dpc_model.

SIM_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(SIM_DIR)/../../..)
SHARED_DIR := $(ROOT)/dv/common
MRT_RTL_ROOT ?= $(ROOT)/rtl
MRT_BUILD_ROOT ?= $(ROOT)/build
BUILD := $(MRT_BUILD_ROOT)/dpc_sim

VERILATOR ?= verilator
CXX ?= g++
AR ?= ar
JOBS ?= 2
TRACE ?= 1
COVERAGE ?= $(if $(filter 1,$(MRT_COVERAGE)),1,0)
CHECKERS ?= 1

RTL_LIST := $(MRT_RTL_ROOT)/mrt_dpc.f
REGS_CSV ?= $(ROOT)/sw/mrt_dpc_regs.csv
# Harness objects, compiled once for each set of flags; the mutant runner
# points HARNESS_DIR at a folder that all its mutants share
HARNESS_DIR ?=
CHECKERS_DIR := $(ROOT)/dv/dpc/checkers
CHECKERS_LIST := $(CHECKERS_DIR)/checkers.f

# Reference model, from its own makefile
MODEL_DIR ?= $(ROOT)/dv/dpc/model
MODEL_LIB ?= $(MRT_BUILD_ROOT)/dpc_model/libdpc_model.a
MODEL ?= $(if $(wildcard $(MODEL_DIR)/dpc_model.h),1,0)

# Bound checkers only when every file their list names is there
CHECKER_NAMES := $(filter-out +% -%,$(shell sed -e 's|//.*||' $(CHECKERS_LIST) 2>/dev/null))
CHECKERS_MISSING := $(filter-out $(wildcard $(addprefix $(CHECKERS_DIR)/,$(CHECKER_NAMES))),$(addprefix $(CHECKERS_DIR)/,$(CHECKER_NAMES)))
USE_CHECKERS := $(if $(and $(filter 1,$(CHECKERS)),$(wildcard $(CHECKERS_LIST)),$(if $(CHECKERS_MISSING),,1)),1,0)

SIM_BIN := $(BUILD)/mrt_dpc_sim
NORTL_BIN := $(BUILD)/mrt_dpc_sim_nortl
# The domain counts built into the binary; a mutant run builds only the one
# its test needs
DOMAIN_BUILDS ?= 4 1

CORE_SOURCES := $(addprefix $(SIM_DIR)/, \
  main.cpp options.cpp plant.cpp reg_map.cpp bench.cpp scenario.cpp stimulus.cpp \
  command_droop.cpp command_cap.cpp command_fault.cpp command_regs.cpp command_random.cpp selftest.cpp)
HEADERS := $(wildcard $(SIM_DIR)/*.h $(SHARED_DIR)/*.h)
MODEL_SOURCES := $(if $(filter 1,$(MODEL)),$(SIM_DIR)/model_link.cpp,$(SIM_DIR)/model_none.cpp)
MODEL_LINK := $(if $(filter 1,$(MODEL)),$(MODEL_LIB))
RTL_FILES := $(shell find $(MRT_RTL_ROOT) -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)
CHECKER_FILES := $(shell find $(CHECKERS_DIR) -type f 2>/dev/null)

VERILATOR_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
OPT := -O2
CXX_FLAGS := -std=c++17 -Wall -Wextra -I$(SIM_DIR) -I$(SHARED_DIR) -I$(MODEL_DIR)
VL_DEFINES := -DVM_TRACE=$(TRACE) -DVM_COVERAGE=$(COVERAGE) -DMRT_CHECKERS=$(USE_CHECKERS)
HARNESS_KEY := $(shell echo '$(CXX) $(OPT) $(CXX_FLAGS) $(VL_DEFINES) $(REGS_CSV)' | md5sum | cut -c1-10)
HARNESS_OBJ_DIR := $(if $(HARNESS_DIR),$(HARNESS_DIR)/dpc-$(HARNESS_KEY),$(BUILD)/harness)
REGS_TABLE := $(HARNESS_OBJ_DIR)/dpc_regs_table.inc
SHARED_SOURCES := $(SHARED_DIR)/report.cpp
CORE_OBJECTS := $(patsubst $(SIM_DIR)/%.cpp,$(HARNESS_OBJ_DIR)/%.o,$(CORE_SOURCES)) \
  $(patsubst $(SHARED_DIR)/%.cpp,$(HARNESS_OBJ_DIR)/%.o,$(SHARED_SOURCES))
VL_INCLUDES := -isystem $(VERILATOR_ROOT)/include -isystem $(VERILATOR_ROOT)/include/vltstd

# Optimization of the verilated C++; the mutant runner lowers it, because its
# short tests spend more time compiling than running
VL_OPT ?= OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2

# Each domain count is verilated under its own class prefix, so that one
# binary holds both builds and --domains picks one at run time
VERILATOR_FLAGS := --cc --build -j $(JOBS) --top-module mrt_dpc_top \
  --x-assign unique --x-initial unique --assert -Wno-fatal \
  $(if $(filter 1,$(TRACE)),--trace) $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user) \
  -MAKEFLAGS "$(VL_OPT)" \
  -CFLAGS "-std=c++17"

.PHONY: all nortl selftest clean-dpc-sim

all: $(SIM_BIN)

# One verilated library per domain count
define domain_build
$(BUILD)/obj$(1)/Vdpc$(1)__ALL.a: $(RTL_FILES) $(CHECKER_FILES) $(SIM_DIR)/sim.mk
	@test -f $(RTL_LIST) || { echo "sim.mk: $(RTL_LIST) is missing"; exit 1; }
	@mkdir -p $(BUILD)/obj$(1)
	@echo "sim.mk: verilating mrt_dpc_top with NumDomains $(1) (checkers $(USE_CHECKERS), coverage $(COVERAGE))"
	$(if $(filter 1,$(CHECKERS)),$(if $(filter 0,$(USE_CHECKERS)),@echo "sim.mk: checkers left out: $(if $(wildcard $(CHECKERS_LIST)),files missing: $(CHECKERS_MISSING),no $(CHECKERS_LIST))"))
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) --prefix Vdpc$(1) -GNumDomains=$(1) -Mdir $(BUILD)/obj$(1) \
	  -F $(RTL_LIST) $(if $(filter 1,$(USE_CHECKERS)),-F $(CHECKERS_LIST))

$(BUILD)/dut_d$(1).o: $(SIM_DIR)/dut_verilated.cpp $(HEADERS) $(BUILD)/obj$(1)/Vdpc$(1)__ALL.a
	$(CXX) $(OPT) $(CXX_FLAGS) $(VL_DEFINES) $(VL_INCLUDES) -isystem $(BUILD)/obj$(1) \
	  -DDPC_DOMAINS=$(1) -DDPC_TOP_HEADER='"Vdpc$(1).h"' -DDPC_TOP_CLASS=Vdpc$(1) -c -o $$@ $$<
endef
$(foreach count,$(DOMAIN_BUILDS),$(eval $(call domain_build,$(count))))

DOMAIN_OBJECTS := $(foreach count,$(DOMAIN_BUILDS),$(BUILD)/dut_d$(count).o)
BUILD_DEFINES := -DDPC_BUILD_D4=$(if $(filter 4,$(DOMAIN_BUILDS)),1,0) \
  -DDPC_BUILD_D1=$(if $(filter 1,$(DOMAIN_BUILDS)),1,0)
DOMAIN_LIBS := $(foreach count,$(DOMAIN_BUILDS),$(BUILD)/obj$(count)/Vdpc$(count)__ALL.a)

# Register field table, taken from the register header's source
# Each file is written under a name of its own and then moved, so that
# mutant builds that share the folder never see half a file.
$(REGS_TABLE): $(REGS_CSV) $(SIM_DIR)/sim.mk
	@test -f $(REGS_CSV) || { echo "sim.mk: $(REGS_CSV) is missing"; exit 1; }
	@mkdir -p $(HARNESS_OBJ_DIR)
	sed -e 's/\\/\\\\/g; s/"/\\"/g; s/.*/"&\\n"/' $(REGS_CSV) > $@.$$$$ && mv -f $@.$$$$ $@

# Harness objects
$(HARNESS_OBJ_DIR)/%.o: $(SIM_DIR)/%.cpp $(HEADERS) $(REGS_TABLE)
	$(CXX) $(OPT) $(CXX_FLAGS) -I$(HARNESS_OBJ_DIR) $(VL_DEFINES) -c -o $@.$$$$ $< && mv -f $@.$$$$ $@

$(HARNESS_OBJ_DIR)/%.o: $(SHARED_DIR)/%.cpp $(HEADERS)
	@mkdir -p $(HARNESS_OBJ_DIR)
	$(CXX) $(OPT) $(CXX_FLAGS) $(VL_DEFINES) -c -o $@.$$$$ $< && mv -f $@.$$$$ $@

# Verilator's runtime is compiled into each folder; link it once
$(SIM_BIN): $(CORE_OBJECTS) $(HEADERS) $(MODEL_SOURCES) $(SIM_DIR)/dut_select.cpp $(DOMAIN_OBJECTS) $(MODEL_LINK)
	@echo "sim.mk: linking mrt_dpc_sim (model $(MODEL))"
	$(CXX) $(OPT) $(CXX_FLAGS) $(VL_DEFINES) $(BUILD_DEFINES) -o $@ $(CORE_OBJECTS) $(MODEL_SOURCES) \
	  $(SIM_DIR)/dut_select.cpp $(DOMAIN_OBJECTS) $(DOMAIN_LIBS) \
	  $(BUILD)/obj$(firstword $(DOMAIN_BUILDS))/libverilated.a $(MODEL_LINK) -lpthread -latomic -lz

$(MODEL_LIB): $(wildcard $(MODEL_DIR)/*.h $(MODEL_DIR)/*.cpp $(MODEL_DIR)/Makefile)
	cd $(ROOT) && $(MAKE) -f $(MODEL_DIR)/Makefile

nortl: $(NORTL_BIN)

$(NORTL_BIN): $(CORE_OBJECTS) $(HEADERS) $(SIM_DIR)/dut_none.cpp $(SIM_DIR)/model_none.cpp $(SIM_DIR)/sim.mk
	@mkdir -p $(BUILD)
	@echo "sim.mk: building the harness without RTL"
	$(CXX) $(OPT) $(CXX_FLAGS) $(VL_DEFINES) -o $@ $(CORE_OBJECTS) $(SIM_DIR)/dut_none.cpp $(SIM_DIR)/model_none.cpp

selftest: $(NORTL_BIN)
	$(NORTL_BIN) selftest

clean-dpc-sim:
	rm -rf $(BUILD)
