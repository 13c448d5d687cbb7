# Top-level testbench build

VERILATE ?= verilator
BUILD ?= build
TOP_BUILD := $(BUILD)/top
TOP_OBJCACHE ?= $(shell command -v ccache)
TOP_PARAMS := -GBLOCKS=32 -GPAGES=32 -GNUM_SETS=64 -GLOGICAL_FRAMES=115343
TOP_HARNESS := $(filter-out dv/top/model_selftest.cpp,$(wildcard dv/top/*.cpp))
TOP_MODELS := dv/top/common.cpp dv/top/dram_model.cpp dv/top/nand_model.cpp dv/top/ref_model.cpp
TOP_SOURCES := $(wildcard lint/verilator.vlt) -f rtl/iol_top.f -f dv/macro_models/macro_models.f $(wildcard dv/sva/*.sv)
TOP_FLAGS := --cc --exe --build -O2 --assert --x-assign unique --x-initial unique -Irtl/include \
	--top-module iol_top --timing --timescale 1ns/1ps -Wno-fatal $(TOP_PARAMS) -j 3 --build-jobs 3 -MAKEFLAGS OBJCACHE=$(TOP_OBJCACHE) \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O2
TOP_TEST ?= smoke
TOP_SEED ?= 1
TOP_ARGS ?=

.PHONY: top-build top-run top-selftest top-list

# Build the harness around the top level
top-build: $(TOP_BUILD)/Viol_top

$(TOP_BUILD)/Viol_top: $(TOP_HARNESS) $(wildcard dv/top/*.h) $(shell find rtl dv/macro_models dv/sva -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.f' 2>/dev/null)
	@mkdir -p $(TOP_BUILD)
	$(VERILATE) $(TOP_FLAGS) -Mdir $(TOP_BUILD) -o Viol_top $(TOP_SOURCES) $(TOP_HARNESS)

# Run one test: make top-run TOP_TEST=name TOP_SEED=n
top-run: $(TOP_BUILD)/Viol_top
	$(TOP_BUILD)/Viol_top +test=$(TOP_TEST) +seed=$(TOP_SEED) $(TOP_ARGS)

top-list: $(TOP_BUILD)/Viol_top
	$(TOP_BUILD)/Viol_top +list

# Check the models alone, without the design
top-selftest: $(TOP_BUILD)/model_selftest
	$(TOP_BUILD)/model_selftest

$(TOP_BUILD)/model_selftest: dv/top/model_selftest.cpp $(TOP_MODELS) $(wildcard dv/top/*.h)
	@mkdir -p $(TOP_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -o $@ dv/top/model_selftest.cpp $(TOP_MODELS)
