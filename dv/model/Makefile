# Reference model self-test
#
# Run from the top of the repository: make -f dv/model/Makefile selftest
# Everything built lands in $(MRT_BUILD_ROOT)/model.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

MRT_BUILD_ROOT ?= $(CURDIR)/build
CXX ?= g++

MODEL_DIR := $(CURDIR)/dv/model
SIM_DIR := $(CURDIR)/dv/sim
BUILD_DIR := $(MRT_BUILD_ROOT)/model
BINARY := $(BUILD_DIR)/mrt_model_selftest

SOURCES := $(wildcard $(MODEL_DIR)/*.cpp) $(MODEL_DIR)/test/mrt_model_selftest.cpp
HEADERS := $(wildcard $(MODEL_DIR)/*.h) $(SIM_DIR)/mrt_ports.h
CXX_FLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR) -I$(SIM_DIR)

.PHONY: all selftest

all: $(BINARY)

$(BINARY): $(SOURCES) $(HEADERS) $(MODEL_DIR)/Makefile
	@mkdir -p $(BUILD_DIR)
	@echo "model: building $(BINARY)"
	@$(CXX) $(CXX_FLAGS) -o $@ $(SOURCES)

selftest: $(BINARY)
	@$(BINARY)
