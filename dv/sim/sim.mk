# mrt_sim build
#
# make -f dv/sim/sim.mk                      harness with the RTL (build/sim/mrt_sim)
# make -f dv/sim/sim.mk ENABLE_TRACKING=0    reduced builds get their own binary
# make -f dv/sim/sim.mk nortl selftest       harness alone, no RTL needed
#
# The RTL comes from $(MRT_RTL_ROOT)/mrt.f and everything built goes below
# $(MRT_BUILD_ROOT)/sim. MRT_COVERAGE=1 adds line and branch coverage.
#
# The bench and model sources do not include the Verilated model, so they are
# compiled once into HARNESS_DIR and every build links the same objects. Only
# dut_verilated.cpp is compiled with each model. The mutant runner points
# HARNESS_DIR at one folder for all its mutants.
#
# RELOCATABLE=1 verilates from inside $(MRT_RTL_ROOT) with relative paths and
# without output groups, so that a module gives the same C++ in every copy of
# the RTL, and then compiles only the generated files whose text changed.
# REUSE_FROM names the object folder of such a build of other RTL (the mutant
# runner gives its unchanged build), whose objects are copied in first when it
# was built with the same flags. A copy of the RTL with a one-line change then
# compiles the files that the change touches, not the whole model.

SIM_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(SIM_DIR)/../..)
MRT_RTL_ROOT ?= $(ROOT)/rtl
MRT_BUILD_ROOT ?= $(ROOT)/build
BUILD := $(MRT_BUILD_ROOT)/sim
SHARED_DIR := $(ROOT)/dv/common

VERILATOR ?= verilator
CXX ?= g++
JOBS ?= 4
ENABLE_TRACKING ?= 1
ENABLE_SHEDDING ?= 1
# Coverage builds leave tracing out, which they never use, to build faster
TRACE ?= $(if $(filter 1,$(MRT_COVERAGE)),0,1)
COVERAGE ?= $(if $(filter 1,$(MRT_COVERAGE)),1,0)
CHECKERS ?= 1

# C++ optimization of the model's eval code, its run-once code and the
# Verilator runtime. The run-once code is left unoptimized, because with
# coverage it holds one very large function that is slow to optimize. The
# runtime gets -O3 because the assertion control query that every bound
# assertion makes on every clock edge lives there.
OPT_FAST ?= -O2
OPT_SLOW ?= -O0
OPT_GLOBAL ?= -O3

# Coverage builds are linked with link-time optimization, which inlines that
# query into the model, where coverage makes it several times for each bound
# assertion. Other builds spend far less time in it and would lose the reuse
# of unchanged objects, so they are compiled as usual.
LTO ?= $(COVERAGE)
LTO_FLAGS := $(if $(filter 1,$(LTO)),-CFLAGS -flto -LDFLAGS "-flto=$(JOBS) -O2")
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
HARNESS_DIR ?= $(BUILD)/harness
REUSE_FROM ?=
RELOCATABLE ?= $(if $(REUSE_FROM),1,0)

CORE_SOURCES := $(addprefix $(SIM_DIR)/, \
  main.cpp sim_options.cpp delay_line.cpp buck_plant.cpp samplers.cpp reg_map.cpp \
  monitors.cpp bench.cpp session.cpp commands_run.cpp command_regs.cpp selftest.cpp \
  commands_recover.cpp)
CORE_SOURCES += $(SIM_DIR)/commands_corner.cpp
CORE_SOURCES += $(SIM_DIR)/commands_boost.cpp
CORE_SOURCES += $(SIM_DIR)/commands_protect.cpp
CORE_SOURCES += $(SIM_DIR)/commands_calfault.cpp
CORE_SOURCES += $(SIM_DIR)/scenario_steps.cpp
CORE_SOURCES += $(SIM_DIR)/rail_stops.cpp
CORE_SOURCES += $(SHARED_DIR)/report.cpp
HEADERS := $(wildcard $(SIM_DIR)/*.h $(SHARED_DIR)/*.h)
MODEL_SOURCES := $(if $(filter 1,$(MODEL)),$(SIM_DIR)/model_link.cpp $(MODEL_CPP),$(SIM_DIR)/model_none.cpp)
MODEL_HEADERS := $(if $(filter 1,$(MODEL)),$(wildcard $(ROOT)/dv/model/*.h))
RTL_FILES := $(shell find $(MRT_RTL_ROOT) -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)
CHECKER_FILES := $(shell find $(ROOT)/dv/checkers -type f 2>/dev/null)

CXX_FLAGS := -std=c++17 -Wall -Wextra -I$(SIM_DIR) -I$(SHARED_DIR) -I$(ROOT)/dv/model

# Bench and model objects shared by every build
HARNESS_SOURCES := $(CORE_SOURCES) $(MODEL_SOURCES)
HARNESS_OBJS := $(addprefix $(HARNESS_DIR)/,$(notdir $(HARNESS_SOURCES:.cpp=.o)))
ifneq ($(words $(HARNESS_OBJS)),$(words $(sort $(HARNESS_OBJS))))
  $(error sim.mk: two harness sources share a file name, which their objects cannot)
endif
PARAM_DEFINES := -DMRT_ENABLE_TRACKING=$(ENABLE_TRACKING) -DMRT_ENABLE_SHEDDING=$(ENABLE_SHEDDING) \
  -DMRT_CHECKERS=$(USE_CHECKERS) -DMRT_COVERAGE=$(COVERAGE)

VERILATOR_FLAGS := --cc --exe --top-module mrt_top \
  --x-assign unique --x-initial unique --assert -Wno-fatal \
  -GENABLE_TRACKING=$(ENABLE_TRACKING) -GENABLE_SHEDDING=$(ENABLE_SHEDDING) \
  $(if $(filter 1,$(TRACE)),--trace) $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user) \
  -CFLAGS "$(CXX_FLAGS) $(PARAM_DEFINES)" $(LTO_FLAGS)
MODEL_MAKEFLAGS := OPT_FAST=$(OPT_FAST) OPT_SLOW=$(OPT_SLOW) OPT_GLOBAL=$(OPT_GLOBAL)
CHECKER_ARGS := $(if $(filter 1,$(USE_CHECKERS)),-F $(CHECKERS_LIST))
BUILD_STAMP := $(VERILATOR_FLAGS) $(CHECKER_ARGS) $(MODEL_MAKEFLAGS) $(HARNESS_OBJS)

.PHONY: all harness nortl selftest clean-sim

all: $(SIM_BIN)

$(SIM_BIN): $(CORE_SOURCES) $(HEADERS) $(MODEL_SOURCES) $(MODEL_HEADERS) $(SIM_DIR)/dut_verilated.cpp \
            $(RTL_FILES) $(CHECKER_FILES) $(SIM_DIR)/sim.mk
	@test -f $(RTL_LIST) || { echo "sim.mk: $(RTL_LIST) is missing; build the harness alone with 'nortl'"; exit 1; }
	@mkdir -p $(OBJ_DIR)
	@echo "sim.mk: verilating mrt_top (tracking $(ENABLE_TRACKING), shedding $(ENABLE_SHEDDING), model $(MODEL), checkers $(USE_CHECKERS), coverage $(COVERAGE))"
	$(if $(filter 1,$(CHECKERS)),$(if $(filter 0,$(USE_CHECKERS)),@echo "sim.mk: checkers left out because files are missing: $(CHECKERS_MISSING)"))
	@mkdir -p $(HARNESS_DIR)
	flock $(HARNESS_DIR)/.lock $(MAKE) --no-print-directory -j $(JOBS) -f $(SIM_DIR)/sim.mk harness
# The model's own makefile does not list the harness objects as
# prerequisites, so the binary is removed to have it linked again
	@rm -f $(SIM_BIN)
ifeq ($(RELOCATABLE),1)
	@$(MAKE) --no-print-directory -f $(SIM_DIR)/sim.mk relocatable-model
else
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) --build -j $(JOBS) -MAKEFLAGS "$(MODEL_MAKEFLAGS)" \
	  -Mdir $(OBJ_DIR) -o $(SIM_BIN) -F $(RTL_LIST) $(CHECKER_ARGS) $(HARNESS_OBJS) $(SIM_DIR)/dut_verilated.cpp
endif

# Seed the object folder from REUSE_FROM, or keep its own objects, only when
# they were built with the same flags; then verilate beside it and copy in
# only the files whose text changed, so that make compiles those alone
.PHONY: relocatable-model
relocatable-model:
	@stamp='$(BUILD_STAMP)'; \
	if [ -n "$(REUSE_FROM)" ] && [ "$$(cat $(REUSE_FROM)/build_stamp 2> /dev/null)" = "$$stamp" ]; then \
	  echo "sim.mk: starting from the objects in $(REUSE_FROM)"; \
	  rm -rf $(OBJ_DIR); cp -a $(REUSE_FROM) $(OBJ_DIR); \
	elif [ "$$(cat $(OBJ_DIR)/build_stamp 2> /dev/null)" != "$$stamp" ]; then \
	  rm -rf $(OBJ_DIR); mkdir -p $(OBJ_DIR); \
	fi; \
	rm -rf $(OBJ_DIR).new; \
	cd $(MRT_RTL_ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) --output-groups 0 -Mdir $(OBJ_DIR).new -o ../$(notdir $(SIM_BIN)) \
	  -F mrt.f $(CHECKER_ARGS) $(HARNESS_OBJS) $(SIM_DIR)/dut_verilated.cpp; \
	changed=0; \
	for file in $(OBJ_DIR).new/*; do \
	  cmp -s $$file $(OBJ_DIR)/$${file##*/} || { cp $$file $(OBJ_DIR)/; changed=$$((changed + 1)); }; \
	done; \
	for file in $(OBJ_DIR)/*.cpp $(OBJ_DIR)/*.h; do \
	  [ -e $(OBJ_DIR).new/$${file##*/} ] || rm -f $$file; \
	done; \
	rm -rf $(OBJ_DIR).new; \
	echo "sim.mk: $$changed generated files changed"; \
	echo "$$stamp" > $(OBJ_DIR)/build_stamp; \
	$(MAKE) --no-print-directory -C $(OBJ_DIR) -f Vmrt_top.mk -j $(JOBS) $(MODEL_MAKEFLAGS)

# Runs under a lock, because builds side by side share these objects
harness: $(HARNESS_OBJS)

define harness_object
$(HARNESS_DIR)/$(notdir $(1:.cpp=.o)): $(1) $(SIM_DIR)/sim.mk
	@mkdir -p $(HARNESS_DIR)
	$(CXX) -O2 $(CXX_FLAGS) -MMD -MP -c -o $$@ $$<
endef
$(foreach source,$(HARNESS_SOURCES),$(eval $(call harness_object,$(source))))
-include $(HARNESS_OBJS:.o=.d)

nortl: $(NORTL_BIN)

$(NORTL_BIN): $(CORE_SOURCES) $(HEADERS) $(SIM_DIR)/dut_none.cpp $(SIM_DIR)/model_none.cpp $(SIM_DIR)/sim.mk
	@mkdir -p $(BUILD)
	@echo "sim.mk: building the harness without RTL"
	$(CXX) -O2 $(CXX_FLAGS) -o $@ $(CORE_SOURCES) $(SIM_DIR)/dut_none.cpp $(SIM_DIR)/model_none.cpp

selftest: $(NORTL_BIN)
	$(NORTL_BIN) selftest

clean-sim:
	rm -rf $(BUILD)
