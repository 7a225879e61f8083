# On-time generator unit testbench
#
# Run from the top of the repository: make -f dv/tb/ontime/Makefile
# The RTL comes from $(MRT_RTL_ROOT) and everything built lands in
# $(MRT_BUILD_ROOT)/tb_ontime. MRT_COVERAGE=1 adds line and branch coverage.

UNIT := ontime
INCLUDE_DIRS = $(MODEL_DIR)
include $(CURDIR)/dv/tb/common/unit.mk

# Unit sources: packages and wrappers, the on-time generator, the testbench top
RTL_SOURCES := $(wildcard $(MRT_RTL_ROOT)/pkg/*.sv $(MRT_RTL_ROOT)/common/*.sv $(MRT_RTL_ROOT)/ontime/*.sv)
TB_SOURCES := $(TB_DIR)/mrt_ontime_tb.sv
CPP_SOURCES := $(TB_DIR)/tb_ontime.cpp $(TB_DIR)/ontime_bench.cpp $(TB_DIR)/ontime_checker.cpp \
  $(TB_DIR)/ontime_cases.cpp $(TB_DIR)/ontime_ton_exact.cpp $(MODEL_DIR)/mrt_ton.cpp
CPP_HEADERS := $(wildcard $(TB_DIR)/*.h) $(MODEL_DIR)/mrt_ton.h $(MODEL_DIR)/mrt_check.h $(COMMON_HEADERS)

# Bound checkers, when their files exist
CHECKER := $(wildcard $(CHECKER_DIR)/mrt_ontime_chk.sv)
CHECKER_BIND := $(wildcard $(CHECKER_DIR)/mrt_ontime_bind.svh)
CHECKER_FLAGS := $(if $(and $(CHECKER),$(CHECKER_BIND)),+define+MRT_ONTIME_BIND +incdir+$(CHECKER_DIR) $(CHECKER),)
FORMAL_CHECKER := $(wildcard $(CHECKER_DIR)/mrt_ontime_formal_chk.sv)
FORMAL_MODEL := $(wildcard $(CHECKER_DIR)/mrt_ontime_phase_model.sv)
FORMAL_CHECKER_BIND := $(wildcard $(CHECKER_DIR)/mrt_ontime_formal_bind.svh)
FORMAL_CHECKER_FILES := $(if $(and $(FORMAL_CHECKER),$(FORMAL_MODEL),$(FORMAL_CHECKER_BIND)),$(FORMAL_MODEL) $(FORMAL_CHECKER) \
  $(FORMAL_CHECKER_BIND),)

# Cover points and their bind, read as a source of their own
COVER := $(wildcard $(CHECKER_DIR)/mrt_ontime_cover.sv)
COVER_BIND := $(wildcard $(CHECKER_DIR)/mrt_ontime_cover_bind.svh)
COVER_SOURCES := $(if $(and $(COVER),$(COVER_BIND)),$(COVER) $(COVER_BIND),)

# Arithmetic check of the base on-time against exact rounding, outside the RTL
EXACT_CHECK := $(BUILD_DIR)/ton_exact_check
EXACT_SOURCES := $(TB_DIR)/ton_exact_check.cpp $(TB_DIR)/ontime_ton_exact.cpp $(MODEL_DIR)/mrt_ton.cpp

.PHONY: all check-sources

all: $(BINARY) $(EXACT_CHECK)

$(EXACT_CHECK): $(EXACT_SOURCES) $(TB_DIR)/ontime_ton_exact.h $(MODEL_DIR)/mrt_ton.h $(TB_DIR)/Makefile
	@mkdir -p $(BUILD_DIR)
	@echo "tb_ontime: building $(EXACT_CHECK)"
	@$(CXX) -O2 -std=c++17 -Wall -Wextra -pthread -I$(TB_DIR) -I$(MODEL_DIR) $(EXACT_SOURCES) -o $@

check-sources:
	@test -f $(MRT_RTL_ROOT)/ontime/mrt_ontime.sv || \
	  { echo "tb_ontime: $(MRT_RTL_ROOT)/ontime/mrt_ontime.sv does not exist yet"; exit 1; }

$(BINARY): $(RTL_SOURCES) $(TB_SOURCES) $(CPP_SOURCES) $(CPP_HEADERS) $(CHECKER) $(CHECKER_BIND) \
    $(FORMAL_CHECKER_FILES) $(COVER_SOURCES) $(TB_DIR)/Makefile $(COMMON_DIR)/unit.mk | check-sources
	@mkdir -p $(BUILD_DIR)
	@echo "tb_ontime: verilating into $(BUILD_DIR)"
	@$(VERILATOR) $(VERILATOR_FLAGS) $(CURDIR)/lint/verilator.vlt \
	  -F $(MRT_RTL_ROOT)/mrt_base.f $(wildcard $(MRT_RTL_ROOT)/ontime/*.sv) $(CHECKER_FLAGS) \
	  $(FORMAL_CHECKER_FILES) $(COVER_SOURCES) $(TB_SOURCES) $(CPP_SOURCES) > $(BUILD_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD_DIR)/build.log; echo "tb_ontime: build FAILED"; exit 1; }
	@echo "tb_ontime: built $(BINARY)"
