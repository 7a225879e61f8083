# Droop and power controller reference model
#
# Run from the top of the repository: make -f dv/dpc/model/Makefile selftest
# The library and the self-test land in $(MRT_BUILD_ROOT)/dpc_model.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
MAKEFLAGS += --no-builtin-rules

MODEL_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_ROOT := $(abspath $(MODEL_DIR)/../../..)
MRT_BUILD_ROOT ?= $(REPO_ROOT)/build
CXX ?= g++
AR ?= ar

BUILD_DIR := $(MRT_BUILD_ROOT)/dpc_model
LIBRARY := $(BUILD_DIR)/libdpc_model.a
SELFTEST := $(BUILD_DIR)/dpc_model_selftest

SOURCES := $(filter-out $(MODEL_DIR)/selftest.cpp,$(wildcard $(MODEL_DIR)/*.cpp))
OBJECTS := $(patsubst $(MODEL_DIR)/%.cpp,$(BUILD_DIR)/%.o,$(SOURCES))
HEADERS := $(wildcard $(MODEL_DIR)/*.h)
CXX_FLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR)

.PHONY: all library selftest clean

all: $(LIBRARY) $(SELFTEST)

library: $(LIBRARY)

$(BUILD_DIR)/%.o: $(MODEL_DIR)/%.cpp $(HEADERS) $(MODEL_DIR)/Makefile
	@mkdir -p $(BUILD_DIR)
	@echo "dpc_model: compiling $(notdir $<)"
	@$(CXX) $(CXX_FLAGS) -c -o $@ $<

$(LIBRARY): $(OBJECTS)
	@rm -f $@
	@$(AR) rcs $@ $^
	@echo "dpc_model: built $@"

$(SELFTEST): $(MODEL_DIR)/selftest.cpp $(LIBRARY) $(HEADERS)
	@echo "dpc_model: linking $(notdir $@)"
	@$(CXX) $(CXX_FLAGS) -o $@ $< $(LIBRARY)

selftest: $(SELFTEST)
	@$(SELFTEST)

clean:
	@rm -rf $(BUILD_DIR)
