# Arithmetic primitives testbench

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_prim
VERILATOR ?= verilator
SEED      ?= 1

# Coverage instrumentation, off by default, and the folder of the data of a run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?= $(BUILD_DIR)/coverage-run
COVERAGE_ARG = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/run.dat)

RTL := $(ROOT)/rtl/prim/mgb_normalize.sv $(ROOT)/rtl/prim/mgb_tag_pipe.sv
BENCH := $(ROOT)/dv/tb_prim/tb_prim_normalize.sv $(ROOT)/dv/tb_prim/tb_prim_tag_pipe.sv \
  $(ROOT)/dv/tb_prim/tb_prim.sv

.PHONY: test build run clean

test: build run

build: $(BUILD_DIR)/Vtb_prim

$(BUILD_DIR)/Vtb_prim: $(RTL) $(BENCH)
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 --top-module tb_prim $(COVERAGE_FLAGS) \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS "-O2 -std=c++17" \
	  --Mdir $(BUILD_DIR)/obj -o $(BUILD_DIR)/Vtb_prim \
	  $(ROOT)/rtl/lint_waivers.vlt $(RTL) $(BENCH)

# Random initial state in every flop; assertion failures stop the run
run:
	$(if $(COVERAGE_DIR),mkdir -p $(COVERAGE_DIR))
	$(BUILD_DIR)/Vtb_prim +verilator+rand+reset+2 +verilator+seed+$(SEED) $(COVERAGE_ARG)

clean:
	rm -rf $(BUILD_DIR)
