# Correlator and code generator unit testbench (Verilator)

ROOT     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_corr
BUILD    ?= $(BUILD_DIR)
PLUSARGS ?=
SEED     ?= 1

# Coverage instrumentation, off by default, and the folder of the data of a run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?= $(BUILD_DIR)/coverage-run
COVERAGE_ARG = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/run.dat)

# REDUCED=1 builds the correlator of the layout, at 16 channels and two
# commit entries (dv/tb_corr_reduced)
REDUCED ?= 0

RTL := $(ROOT)/rtl/mgb_pkg.sv \
       $(wildcard $(ROOT)/rtl/prim/*.sv) \
       $(wildcard $(ROOT)/rtl/codegen/*.sv) \
       $(wildcard $(ROOT)/rtl/correlator/*.sv) \
       $(if $(filter 1,$(REDUCED)),$(ROOT)/syn/units/mgb_correlator_reduced.sv)
BENCH := $(ROOT)/dv/model/mgb_model_pkg.sv $(ROOT)/dv/tb_corr/tb_corr.sv
CXX_SOURCES := $(ROOT)/dv/model/mgb_model.cpp $(ROOT)/dv/model/mgb_model_dpi.cpp \
               $(ROOT)/dv/model/mgb_model_loop.cpp $(ROOT)/dv/model/mgb_model_loop_dpi.cpp \
               $(ROOT)/dv/tb_corr/tb_corr_dpi.cpp

VERILATOR_FLAGS := --binary --timing --assert -j 0 --top-module tb_corr $(COVERAGE_FLAGS) \
                   --x-assign unique --x-initial unique \
                   -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
                   -I$(ROOT)/dv/tb_corr --output-split 4000 $(if $(filter 1,$(REDUCED)),-DTB_CORR_REDUCED) \
                   -CFLAGS "-O2 -std=c++17 -I$(ROOT)/dv/model"

.PHONY: all build run test test-long clean

all: test

$(BUILD)/Vtb_corr: $(RTL) $(BENCH) $(wildcard $(ROOT)/dv/tb_corr/*.svh) $(CXX_SOURCES) $(ROOT)/dv/model/mgb_model.h $(ROOT)/dv/model/mgb_model_loop.h
	mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) --Mdir $(BUILD) -o Vtb_corr \
	  $(ROOT)/rtl/lint_waivers.vlt $(RTL) $(BENCH) $(CXX_SOURCES)

build: $(BUILD)/Vtb_corr

# random initial state in every flop and RAM model; assertion failures are
# counted per test instead of stopping the run
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+1000000

test: build run

run:
	$(if $(COVERAGE_DIR),mkdir -p $(COVERAGE_DIR))
	$(BUILD)/Vtb_corr $(RUNFLAGS) $(COVERAGE_ARG) $(PLUSARGS)

test-long: $(BUILD)/Vtb_corr
	$(BUILD)/Vtb_corr $(RUNFLAGS) +long $(PLUSARGS)

clean:
	rm -rf $(BUILD)
