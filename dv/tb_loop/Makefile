# Loop engine unit testbench (Verilator)

ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_loop
BUILD     ?= $(BUILD_DIR)
PLUSARGS  ?=
SEED      ?= 1
TESTS     ?=

# Coverage instrumentation, off by default, and the folder of the data of a run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?= $(BUILD_DIR)/coverage-run
COVERAGE_ARG = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/run.dat)

# file list of the engine, paths relative to the repository root
LOOP_LIST ?= -f rtl/loop.f

BENCH := dv/model/mgb_model_pkg.sv dv/tb_loop/tb_loop.sv
CXX_SOURCES := dv/model/mgb_model.cpp dv/model/mgb_model_dpi.cpp dv/model/mgb_model_loop.cpp \
               dv/model/mgb_model_loop_dpi.cpp dv/tb_loop/tb_loop_plant.cpp
DEPENDS := $(wildcard $(ROOT)/rtl/loop.f $(ROOT)/rtl/loop/*.sv $(ROOT)/rtl/prim/*.sv) \
           $(ROOT)/rtl/mgb_pkg.sv $(addprefix $(ROOT)/,$(BENCH) $(CXX_SOURCES)) \
           $(wildcard $(ROOT)/dv/tb_loop/*.svh $(ROOT)/dv/model/*.h)

VERILATOR_FLAGS := --binary --timing --assert -j 2 --top-module tb_loop $(COVERAGE_FLAGS) \
                   --x-assign unique --x-initial unique \
                   -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
                   -Idv/tb_loop --output-split 4000 \
                   -CFLAGS "-O2 -std=c++17 -I$(ROOT)/dv/model"

.PHONY: all build run test test-long clean

all: test

$(BUILD)/Vtb_loop: $(DEPENDS)
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) --Mdir $(BUILD) -o Vtb_loop \
	  rtl/lint_waivers.vlt $(LOOP_LIST) $(BENCH) $(CXX_SOURCES)

build: $(BUILD)/Vtb_loop

# random initial state in every flop and RAM model; assertion failures are
# counted per test instead of stopping the run
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+1000000 \
            $(if $(TESTS),+test=$(TESTS))

test: $(BUILD)/Vtb_loop run

run:
	$(if $(COVERAGE_DIR),mkdir -p $(COVERAGE_DIR))
	$(BUILD)/Vtb_loop $(RUNFLAGS) $(COVERAGE_ARG) $(PLUSARGS)

test-long: $(BUILD)/Vtb_loop
	$(BUILD)/Vtb_loop $(RUNFLAGS) +long $(PLUSARGS)

clean:
	rm -rf $(BUILD)
