# Crossing testbench

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_crossing
VERILATOR ?= verilator
SEED      ?= 1

# Coverage instrumentation, off by default, and the folder of the data of a run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?= $(BUILD_DIR)/coverage-run
COVERAGE_ARG = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/run.dat)

.PHONY: test build run

test: build run

build:
	cd $(ROOT) && $(VERILATOR) --binary --timing --timescale 1ps/1ps --assert $(COVERAGE_FLAGS) \
	  --x-assign unique --x-initial unique -O2 -CFLAGS -O2 -j 0 \
	  --top-module tb_crossing -f dv/tb_crossing/bench.f \
	  -Mdir $(BUILD_DIR)/obj -o Vtb_crossing

run:
	$(if $(COVERAGE_DIR),mkdir -p $(COVERAGE_DIR))
	$(BUILD_DIR)/obj/Vtb_crossing +verilator+rand+reset+2 +verilator+seed+$(SEED) $(COVERAGE_ARG)
