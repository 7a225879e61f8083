# Calibration engine unit testbench
#
# Run from the top of the repository: make -f dv/tb/cal/Makefile
# The RTL comes from $(MRT_RTL_ROOT) and everything built lands in
# $(MRT_BUILD_ROOT)/tb_cal. MRT_COVERAGE=1 adds line and branch coverage.

UNIT := cal
INCLUDE_DIRS = $(SIM_DIR) $(SHARED_DIR) $(MODEL_DIR)
include $(CURDIR)/dv/tb/common/unit.mk

# Unit sources: packages and wrappers, the calibration engine, the testbench top
RTL_SOURCES := $(wildcard $(MRT_RTL_ROOT)/pkg/*.sv $(MRT_RTL_ROOT)/common/*.sv $(MRT_RTL_ROOT)/cal/*.sv)
TB_SOURCES := $(TB_DIR)/mrt_cal_tb.sv
CPP_SOURCES := $(TB_DIR)/tb_cal.cpp $(TB_DIR)/cal_bench.cpp $(TB_DIR)/cal_model.cpp $(TB_DIR)/cal_cases.cpp \
  $(SIM_DIR)/delay_line.cpp
CPP_HEADERS := $(wildcard $(TB_DIR)/*.h) $(SIM_DIR)/delay_line.h $(SHARED_DIR)/random.h $(SIM_DIR)/sim_options.h \
  $(MODEL_DIR)/mrt_check.h $(COMMON_HEADERS)

# Bound checker, when its files exist
CHECKER := $(wildcard $(CHECKER_DIR)/mrt_cal_chk.sv)
CHECKER_BIND := $(wildcard $(CHECKER_DIR)/mrt_cal_bind.svh)
CHECKER_FLAGS := $(if $(and $(CHECKER),$(CHECKER_BIND)),+define+MRT_CAL_BIND +incdir+$(CHECKER_DIR) $(CHECKER),)

# Cover points and their bind, read as sources of their own
COVER := $(wildcard $(CHECKER_DIR)/mrt_cal_sar_cover.sv $(CHECKER_DIR)/mrt_cal_track_cover.sv \
  $(CHECKER_DIR)/mrt_cal_handoff_cover.sv)
COVER_BIND := $(wildcard $(CHECKER_DIR)/mrt_cal_cover_bind.svh)
COVER_SOURCES := $(if $(and $(COVER),$(COVER_BIND)),$(COVER) $(COVER_BIND),)

.PHONY: all check-sources

all: $(BINARY)

check-sources:
	@test -f $(MRT_RTL_ROOT)/cal/mrt_cal.sv || \
	  { echo "tb_cal: $(MRT_RTL_ROOT)/cal/mrt_cal.sv does not exist yet"; exit 1; }

$(BINARY): $(RTL_SOURCES) $(TB_SOURCES) $(CPP_SOURCES) $(CPP_HEADERS) $(CHECKER) $(CHECKER_BIND) \
    $(COVER_SOURCES) $(TB_DIR)/Makefile $(COMMON_DIR)/unit.mk | check-sources
	@mkdir -p $(BUILD_DIR)
	@echo "tb_cal: verilating into $(BUILD_DIR)"
	@$(VERILATOR) $(VERILATOR_FLAGS) $(CURDIR)/lint/verilator.vlt \
	  -F $(MRT_RTL_ROOT)/mrt_base.f $(wildcard $(MRT_RTL_ROOT)/cal/*.sv) $(CHECKER_FLAGS) \
	  $(COVER_SOURCES) $(TB_SOURCES) $(CPP_SOURCES) > $(BUILD_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD_DIR)/build.log; echo "tb_cal: build FAILED"; exit 1; }
	@echo "tb_cal: built $(BINARY)"
