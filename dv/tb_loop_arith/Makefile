# Loop engine arithmetic units testbench (Verilator)

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_loop_arith
VERILATOR ?= verilator
SEED      ?= 1
PLUSARGS  ?=
TESTS     ?=

# Coverage instrumentation, off by default, and the folder of the data of a run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?= $(BUILD_DIR)/coverage-run
COVERAGE_ARG = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/run.dat)

RTL := $(ROOT)/rtl/prim/mgb_normalize.sv \
       $(ROOT)/rtl/prim/mgb_tag_pipe.sv \
       $(ROOT)/rtl/loop/mgb_loop_tables_pkg.sv \
       $(ROOT)/rtl/loop/mgb_loop_cordic.sv \
       $(ROOT)/rtl/loop/mgb_loop_mac.sv \
       $(ROOT)/rtl/loop/mgb_loop_recip.sv \
       $(ROOT)/rtl/loop/mgb_loop_log.sv
BENCH := $(ROOT)/dv/tb_loop_arith/tb_loop_arith.sv
CXX_SOURCES := $(ROOT)/dv/tb_loop_arith/tb_loop_arith_ref.cpp

.PHONY: test build run clean

test: build run

build: $(BUILD_DIR)/Vtb_loop_arith

$(BUILD_DIR)/Vtb_loop_arith: $(RTL) $(BENCH) $(CXX_SOURCES)
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 --top-module tb_loop_arith $(COVERAGE_FLAGS) \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS "-O2 -std=c++17" \
	  --Mdir $(BUILD_DIR)/obj -o $(BUILD_DIR)/Vtb_loop_arith \
	  $(ROOT)/rtl/lint_waivers.vlt $(RTL) $(BENCH) $(CXX_SOURCES)

# Random initial state in every flop; assertion failures stop the run
run:
	$(if $(COVERAGE_DIR),mkdir -p $(COVERAGE_DIR))
	$(BUILD_DIR)/Vtb_loop_arith +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(COVERAGE_ARG) \
	  $(if $(TESTS),+tests=$(TESTS)) $(PLUSARGS)

clean:
	rm -rf $(BUILD_DIR)
