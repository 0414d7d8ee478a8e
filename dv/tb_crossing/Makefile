# Crossing testbench

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_crossing
VERILATOR ?= verilator
SEED      ?= 1

.PHONY: test build run

test: build run

build:
	cd $(ROOT) && $(VERILATOR) --binary --timing --timescale 1ps/1ps --assert \
	  --x-assign unique --x-initial unique -O2 -CFLAGS -O2 -j 0 \
	  --top-module tb_crossing -f dv/tb_crossing/bench.f \
	  -Mdir $(BUILD_DIR)/obj -o Vtb_crossing

run:
	$(BUILD_DIR)/obj/Vtb_crossing +verilator+rand+reset+2 +verilator+seed+$(SEED)
